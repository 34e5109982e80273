# Power grid for usp_top on IHP SG13G2: the platform core grid (Metal1 rails, TopMetal1 and
# TopMetal2 stripes and ring) plus a grid over the SRAM macros. The macros carry VDD!,
# VDDARRAY! and VSS! as vertical Metal4 pins and block Metal1 to Metal4; horizontal Metal5
# stripes across each macro join those pins and reach the TopMetal1 core stripes above.

####################################
# global connections
####################################
# standard cells
add_global_connection -net {VDD} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -pin_pattern {^VSSE$}
# SRAM macros: periphery and array supplies both on VDD
add_global_connection -net {VDD} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS!$} -ground
global_connect

####################################
# voltage domains
####################################
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

####################################
# standard cell grid
####################################
define_pdn_grid -name {grid} -voltage_domains {CORE} -pins {TopMetal1 TopMetal2}
add_pdn_ring -grid {grid} -layers {TopMetal1 TopMetal2} -widths {5.0} -spacings {2.0} \
  -core_offsets {4.5} -connect_to_pads
add_pdn_stripe -grid {grid} -layer {Metal1} -width {0.44} -pitch {7.56} -offset {0} -followpins \
  -extend_to_core_ring
add_pdn_stripe -grid {grid} -layer {TopMetal1} -width {2.200} -pitch {75.6} -offset {13.600} \
  -extend_to_core_ring
add_pdn_stripe -grid {grid} -layer {TopMetal2} -width {2.200} -pitch {75.6} -offset {13.600} \
  -extend_to_core_ring
add_pdn_connect -grid {grid} -layers {Metal1 TopMetal1}
add_pdn_connect -grid {grid} -layers {TopMetal1 TopMetal2}

####################################
# SRAM macro grid
####################################
# Pitch 20 um with a 2 um pair gap: at least two VDD/VSS pairs cross the 38.8 um periphery
# band (VDD!) at the pin edge, the rest cross the array band (VDDARRAY!); Metal5 stays
# about 70 % free for signal routes over the macros.
define_pdn_grid -name {sram_grid} -voltage_domains {CORE} -macro \
  -cells {RM_IHPSG13_1P_1024x16_c2_bm_bist RM_IHPSG13_1P_512x64_c2_bm_bist} \
  -orient {R0 R180 MX MY} -halo {2.0 2.0 2.0 2.0}
add_pdn_stripe -grid {sram_grid} -layer {Metal5} -width {2.0} -spacing {2.0} -pitch {20.0} \
  -offset {4.0}
add_pdn_connect -grid {sram_grid} -layers {Metal4 Metal5}
add_pdn_connect -grid {sram_grid} -layers {Metal5 TopMetal1}
