# OpenROAD flow settings for lsc_top on IHP SG13G2, used up to synthesis (make lsc-synth) for
# the cell count and the pre-placement timing check of make lsc-sta. The parameters are the
# engine pair's (compared width and groups of lockstep comparator specification, section 10),
# which are also lsc_top's defaults.
export DESIGN_NAME        = lsc_top
export DESIGN_NICKNAME    = lsc_top
export PLATFORM           = ihp-sg13g2
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export REPO_ROOT         ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
export VERILOG_FILES      = $(addprefix $(REPO_ROOT)/,$(shell grep '^rtl/' $(REPO_ROOT)/rtl/lsc/lsc.f))
export VERILOG_INCLUDE_DIRS = $(REPO_ROOT)/rtl/lsc/include
export VERILOG_TOP_PARAMS = W 181 G 7 DELAY 2
export SDC_FILE           = $(REPO_ROOT)/flow/lsc/constraint.sdc
