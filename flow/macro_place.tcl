# Fixed SRAM macro placement for usp_top (core 40..1760 x 40..1260 um, see config.mk).
# The macro signal pins sit on the bottom edge, so every macro faces the core centre:
#   top row, R0 (pins down):   IMEM macros 0 and 1
#   bottom row, MX (pins up):  IMEM macro 2, coefficient RAMs of MAC0 and MAC1
# Standard cells fill the band between the rows and the right-hand strip.
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]

proc usp_macros_of { block master } {
  set found {}
  foreach inst [$block getInsts] {
    if { [[$inst getMaster] getName] == $master } {
      lappend found [$inst getName]
    }
  }
  return [lsort -dictionary $found]
}

proc usp_place { block dbu name x y orient } {
  set inst [$block findInst $name]
  $inst setOrient $orient
  $inst setLocation [expr { round($x * $dbu) }] [expr { round($y * $dbu) }]
  $inst setPlacementStatus FIRM
  puts "macro $name at ($x, $y) $orient"
}

set imem [usp_macros_of $block RM_IHPSG13_1P_512x64_c2_bm_bist]
set coef [usp_macros_of $block RM_IHPSG13_1P_1024x16_c2_bm_bist]
if { [llength $imem] != 3 || [llength $coef] != 2 } {
  error "expected 3 IMEM and 2 coefficient macros, found [llength $imem] and [llength $coef]"
}

# IMEM 784.48 x 191.34 um, coefficient RAM 236.8 x 336.46 um; 20 um halo between macros
# and to the core edge. With MX the location is still the lower-left corner of the bbox.
usp_place $block $dbu [lindex $imem 0]   60.0 1048.0 R0
usp_place $block $dbu [lindex $imem 1]  885.0 1048.0 R0
usp_place $block $dbu [lindex $imem 2]   60.0   60.0 MX
usp_place $block $dbu [lindex $coef 0]  885.0   60.0 MX
usp_place $block $dbu [lindex $coef 1] 1162.0   60.0 MX
