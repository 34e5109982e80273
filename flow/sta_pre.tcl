# OpenSTA timing of the make sta-pre netlist at the slow corner with the library's default wire
# load. Before placement only data pins are timed: the reset tree is not buffered yet.
# Reports the worst path, and the worst stage-D paths (instruction register through usp_rot,
# the register-file read and the crossbar to the operand registers, and to the register file).
# Env: PDK_ROOT, STA_NET.
set pdk "$::env(PDK_ROOT)/ihp-sg13g2/libs.ref"
read_liberty $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty $pdk/sg13g2_sram/lib/RM_IHPSG13_1P_1024x16_c2_bm_bist_slow_1p08V_125C.lib
read_liberty $pdk/sg13g2_sram/lib/RM_IHPSG13_1P_512x64_c2_bm_bist_slow_1p08V_125C.lib
read_verilog $::env(STA_NET)
link_design usp_top
read_sdc flow/constraint.sdc
set_wire_load_mode top
set_wire_load_model -name 1k
set_false_path -through [get_pins -hierarchical */RESET_B]

# Operand registers that the trimmed build keeps (absent links remove the others); the ALU
# A operand register is merged with the store data register it equals.
set ir_regs [get_cells -quiet {u_seq.seq_ir_q*}]
set opnd_regs [get_cells -quiet {u_mac0.mac_a_e1* u_mac0.mac_b_e1* u_mac1.mac_a_e1*
  u_mac1.mac_b_e1* u_alu.alu_a_e1* u_alu.alu_b_e1* alu_st_data_e1*}]
set rf_regs [get_cells -quiet {u_rf.rf_regs_q*}]
foreach {name group} [list "instruction register" $ir_regs "operand registers" $opnd_regs \
                        "register file" $rf_regs] {
  if {[llength $group] == 0} {
    error "sta-pre: no cells for the $name"
  }
}

puts "== sta-pre: worst path"
report_checks -path_delay max -digits 3 -fields {fanout cap slew}
puts "== sta-pre: stage D, instruction register to operand registers"
report_checks -path_delay max -from $ir_regs -to $opnd_regs -digits 3 -fields {fanout cap slew}
puts "== sta-pre: stage D, instruction register to register file"
report_checks -path_delay max -from $ir_regs -to $rf_regs -digits 3 -fields {fanout cap slew}
