# OpenROAD flow settings for env_top on IHP SG13G2, used up to synthesis (make env-synth) for
# the cell count and the pre-placement timing check of make env-sta.
export DESIGN_NAME        = env_top
export DESIGN_NICKNAME    = env_top
export PLATFORM           = ihp-sg13g2
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export REPO_ROOT         ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
export VERILOG_FILES      = $(addprefix $(REPO_ROOT)/,$(shell grep '^rtl/' $(REPO_ROOT)/rtl/env/env.f))
export VERILOG_INCLUDE_DIRS = $(REPO_ROOT)/rtl/env/include
export SDC_FILE           = $(REPO_ROOT)/flow/env/constraint.sdc
