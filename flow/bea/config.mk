# OpenROAD flow settings for bea_top on IHP SG13G2, used up to synthesis (make bea-synth) for
# the cell count and the pre-placement timing check of make bea-sta.
export DESIGN_NAME        = bea_top
export DESIGN_NICKNAME    = bea_top
export PLATFORM           = ihp-sg13g2
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export REPO_ROOT         ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
export VERILOG_FILES      = $(addprefix $(REPO_ROOT)/,$(shell grep '^rtl/' $(REPO_ROOT)/rtl/bea/bea.f))
export VERILOG_INCLUDE_DIRS = $(REPO_ROOT)/rtl/bea/include
export SDC_FILE           = $(REPO_ROOT)/flow/bea/constraint.sdc
