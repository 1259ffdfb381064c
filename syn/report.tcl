source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_synth.sdc

set corner WC
set acs_pattern *vit_metric_q*
set summary_file $::env(REPORTS_DIR)/synth_summary.txt
set paths_file $::env(REPORTS_DIR)/synth_paths.txt

# The reset synchronizer outputs drive every asynchronous clear without a
# buffer tree until placement, so recovery and removal are left to the layout
# and only data pins are timed here.
set_false_path -to [all_registers -async_pins]

proc unit_of { name } {
  set slash [string first / $name]
  if { $slash < 0 } {
    return top
  }
  return [string range $name 0 [expr { $slash - 1 }]]
}

proc pin_unit { pin } {
  set name [get_full_name $pin]
  return [unit_of [string range $name 0 [expr { [string last / $name] - 1 }]]]
}

proc register_of { name } {
  set name [lindex [split $name $] 0]
  regsub -all {\[[0-9]+\]} $name {} name
  return $name
}

proc format_slack { slack } {
  return [format %.1f $slack]
}

# CELLS PER UNIT
set units {}
foreach inst [[ord::get_db_block] getInsts] {
  set unit [unit_of [$inst getName]]
  if { ![dict exists $units $unit] } {
    dict set units $unit [dict create cells 0 area 0.0]
    lappend unit_order $unit
  }
  dict with units $unit {
    incr cells
    set area [expr { $area + [[$inst getMaster] getArea] / 1.0e6 }]
  }
}
set unit_order [lsort $unit_order]

# REGISTERS AND LATCHES
set latches [all_registers -level_sensitive]
set reset_cells {}
foreach pin [all_registers -async_pins] {
  dict set reset_cells [get_full_name [get_cells -of_objects $pin]] 1
}
set no_reset {}
foreach cell [all_registers -edge_triggered -cells] {
  set name [get_full_name $cell]
  dict update units [unit_of $name] unit_entry {
    dict incr unit_entry registers
  }
  if { ![dict exists $reset_cells $name] } {
    dict incr no_reset "[unit_of $name] [register_of $name]"
  }
}

# WORST PATH PER UNIT
set data_pins [all_registers -data_pins]
set paths_out [open $paths_file w]
foreach unit $unit_order {
  set endpoints {}
  foreach pin $data_pins {
    if { [pin_unit $pin] eq $unit } {
      lappend endpoints $pin
    }
  }
  if { $unit eq "top" } {
    lappend endpoints {*}[all_outputs]
  }
  dict set units $unit slack {}
  dict set units $unit worst {}
  if { [llength $endpoints] == 0 } {
    continue
  }
  set path [lindex [find_timing_paths -path_delay max -corner $corner -to $endpoints] 0]
  if { $path eq "" } {
    continue
  }
  dict set units $unit slack [format_slack [get_property $path slack]]
  dict set units $unit worst "[get_full_name [get_property $path startpoint]] ->\
    [get_full_name [get_property $path endpoint]]"
  puts $paths_out "==== $unit"
  close $paths_out
  report_checks -path_delay max -corner $corner -to $endpoints -fields {fanout cap slew} \
    -digits 1 >> $paths_file
  set paths_out [open $paths_file a]
}

# FAILING ENDPOINTS
foreach unit $unit_order {
  dict set units $unit failing 0
  dict set units $unit tns 0.0
}
foreach path [find_timing_paths -path_delay max -corner $corner -slack_max 0 \
    -group_path_count 1000000 -endpoint_path_count 1] {
  set endpoint [get_property $path endpoint]
  if { [get_property $endpoint is_port] } {
    set unit top
  } else {
    set unit [pin_unit $endpoint]
  }
  dict with units $unit {
    incr failing
    set tns [expr { $tns + [get_property $path slack] }]
  }
}

# CONSTRAINT CHECKS
check_setup -verbose -unconstrained_endpoints -multiple_clock -no_clock -loops \
  -generated_clocks > $::env(REPORTS_DIR)/synth_check_setup.txt

# ACS LOOP
set metric_regs [get_cells -hierarchical $acs_pattern]
set path [lindex [find_timing_paths -path_delay max -corner $corner \
  -from $metric_regs -to $metric_regs] 0]
if { [llength $metric_regs] == 0 || $path eq "" } {
  error "no ACS loop path between registers matching $acs_pattern"
}
set acs_slack [format_slack [get_property $path slack]]
puts $paths_out "==== ACS loop"
close $paths_out
report_checks -path_delay max -corner $corner -from $metric_regs -to $metric_regs \
  -fields {fanout cap slew} -digits 1 >> $paths_file

# SUMMARY
set out [open $summary_file w]
set total_cells 0
set total_area 0.0
puts $out [format "%-16s %8s %8s %10s %10s %8s %10s  %s" \
  unit cells regs area_um2 wns_ps failing tns_ps "worst path"]
foreach unit $unit_order {
  dict with units $unit {
    if { ![info exists registers] } {
      set registers 0
    }
    puts $out [format "%-16s %8d %8d %10.1f %10s %8d %10.1f  %s" \
      $unit $cells $registers $area $slack $failing $tns $worst]
    set total_cells [expr { $total_cells + $cells }]
    set total_area [expr { $total_area + $area }]
    unset registers
  }
}
puts $out [format "%-16s %8d %8s %10.1f" total $total_cells "" $total_area]
puts $out ""
puts $out "cells $total_cells"
foreach clock [all_clocks] {
  puts $out "clock [get_name $clock] period [format %.1f [get_property $clock period]] ps"
}
puts $out "corner $corner"
set worst_slack [sta::time_sta_ui [sta::worst_slack_cmd max]]
puts $out "worst slack [format_slack $worst_slack] ps"
puts $out "ACS loop slack $acs_slack ps ([llength $metric_regs] metric registers)"
puts $out ""
puts $out "latches: [llength $latches]"
foreach cell $latches {
  puts $out "  [get_full_name $cell] [get_property $cell ref_name]"
}
puts $out "registers without reset: [dict size $no_reset] groups"
foreach key [lsort [dict keys $no_reset]] {
  puts $out "  $key [dict get $no_reset $key]"
}
close $out

# VERDICT
if { $worst_slack < 0 } {
  error "negative setup slack at corner $corner"
}
if { [llength $latches] > 0 } {
  error "latches in the netlist"
}
