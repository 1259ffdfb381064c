foreach lib $::env(WC_LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design ag_interp
read_sdc $::env(SDC)

set phase_regs [get_cells -hierarchical *interp_phase_q*]
puts "NCO phase registers: [llength $phase_regs]"
report_checks -path_delay max -from $phase_regs -to $phase_regs -format full_clock_expanded -digits 1
report_checks -path_delay max -group_path_count 5 -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1

set worst_slack [sta::time_sta_ui [sta::worst_slack_cmd max]]
if { $worst_slack < 0 } {
  error "negative setup slack"
}
