# OpenROAD flow settings for sdf_top on IHP SG13G2: the synthesis of make sdf-synth (cell count,
# pre-placement timing of make sdf-sta) and the layout of make sdf-pnr, slow and fast corners.
export DESIGN_NAME        = sdf_top
export DESIGN_NICKNAME    = sdf_top
export PLATFORM           = ihp-sg13g2
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export CORNERS            = slow fast
export REPO_ROOT         ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
export VERILOG_FILES      = $(addprefix $(REPO_ROOT)/,$(shell grep '^rtl/' $(REPO_ROOT)/rtl/sdf/sdf.f))
export VERILOG_INCLUDE_DIRS = $(REPO_ROOT)/rtl/sdf/include
export SDC_FILE           = $(REPO_ROOT)/flow/sdf/constraint.sdc
# The flow's ABC mapping buffers every net of fanout above about three (gain-based buffering
# of its mapping script, not timing-driven): about half of the synthesized cells. They are
# removed at floorplan; the resizer buffers again from placement where slew, capacitance,
# fanout or timing need it.
export REMOVE_ABC_BUFFERS = 1
# About 0.78 mm2 of cells without those buffers (6,792 flops); the core of 1.36 x 1.36 mm
# leaves about half of it for routing, the power ring 40 um inside the die.
export DIE_AREA           = 0 0 1440 1440
export CORE_AREA          = 40 40 1400 1400
export PLACE_DENSITY      = 0.55
export HOLD_SLACK_MARGIN  = 0.1
# Per-corner sign-off figures after the final report, read by flow/report_pnr.py.
export POST_FINAL_REPORT_TCL = $(REPO_ROOT)/flow/corner_report.tcl
