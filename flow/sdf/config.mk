# OpenROAD flow settings for sdf_top on IHP SG13G2, used up to synthesis (make sdf-synth) for
# the cell count and the pre-placement timing check of make sdf-sta.
export DESIGN_NAME        = sdf_top
export DESIGN_NICKNAME    = sdf_top
export PLATFORM           = ihp-sg13g2
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export REPO_ROOT         ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
export VERILOG_FILES      = $(addprefix $(REPO_ROOT)/,$(shell grep '^rtl/' $(REPO_ROOT)/rtl/sdf/sdf.f))
export VERILOG_INCLUDE_DIRS = $(REPO_ROOT)/rtl/sdf/include
export SDC_FILE           = $(REPO_ROOT)/flow/sdf/constraint.sdc
