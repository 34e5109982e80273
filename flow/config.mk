# OpenROAD flow settings for usp_top on IHP SG13G2 (make pnr; outside the per-landing CI).
# Trimmed build, IHP SRAM macros behind usp_sram_sp (USP_SRAM_MACRO), slow and fast corners.
export DESIGN_NAME        = usp_top
export DESIGN_NICKNAME    = usp_top
export PLATFORM           = ihp-sg13g2
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export CORNERS            = slow fast
export REPO_ROOT         ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES      = $(addprefix $(REPO_ROOT)/,$(shell grep '^rtl/' $(REPO_ROOT)/rtl/usp_trimmed.f))
export VERILOG_INCLUDE_DIRS = $(REPO_ROOT)/rtl/include $(REPO_ROOT)/rtl/include/trimmed
export VERILOG_DEFINES    = -DUSP_SRAM_MACRO
export SDC_FILE           = $(REPO_ROOT)/flow/constraint.sdc
export ADDITIONAL_LEFS    = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lef/RM_IHPSG13_1P_1024x16_c2_bm_bist.lef \
                            $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lef/RM_IHPSG13_1P_512x64_c2_bm_bist.lef
export ADDITIONAL_SLOW_LIBS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_1P_1024x16_c2_bm_bist_slow_1p08V_125C.lib \
                            $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_1P_512x64_c2_bm_bist_slow_1p08V_125C.lib
export ADDITIONAL_FAST_LIBS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_1P_1024x16_c2_bm_bist_fast_1p32V_m55C.lib \
                            $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_1P_512x64_c2_bm_bist_fast_1p32V_m55C.lib
export ADDITIONAL_TYP_LIBS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_1P_1024x16_c2_bm_bist_typ_1p20V_25C.lib \
                            $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_1P_512x64_c2_bm_bist_typ_1p20V_25C.lib
export ADDITIONAL_GDS     = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/gds/RM_IHPSG13_1P_1024x16_c2_bm_bist.gds \
                            $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/gds/RM_IHPSG13_1P_512x64_c2_bm_bist.gds
# Five macros (2 x 237 x 336 um, 3 x 784 x 191 um) need about 0.61 mm2; the core leaves room
# for about 30,000 cells and the ring 20 um inside the die.
export DIE_AREA           = 0 0 1800 1300
export CORE_AREA          = 40 40 1760 1260
export MACRO_PLACE_HALO   = 20 20
# Fixed macro positions (pins facing the core centre) and a power grid that reaches the
# macros' Metal4 supply pins through Metal5 stripes.
export MACRO_PLACEMENT_TCL = $(REPO_ROOT)/flow/macro_place.tcl
export PDN_TCL            = $(REPO_ROOT)/flow/pdn.tcl
# Pins only where no macro stands between the pin and the standard-cell band: the whole
# right edge and the middle of the left edge (macro rows span y 60..396 and 1048..1239).
export PLACE_PINS_ARGS    = -exclude top:* -exclude bottom:* -exclude left:0-420 -exclude left:1020-1300
export PLACE_DENSITY      = 0.55
export HOLD_SLACK_MARGIN  = 0.1
# Hold at the SRAM macro inputs is repaired to a larger margin after global route, where the
# global-route estimate there is more optimistic than the extracted figure after detailed
# route; detailed route then routes the delay cells in its one pass. Per-corner sign-off
# figures after the final report (flow/hold_macro.tcl, flow/corner_report.tcl).
export POST_GLOBAL_ROUTE_TCL = $(REPO_ROOT)/flow/hold_macro.tcl
export POST_FINAL_REPORT_TCL = $(REPO_ROOT)/flow/corner_report.tcl
export USE_FILL           = 1
