source $::env(SCRIPTS_DIR)/load.tcl

set unit $::env(DESIGN_NICKNAME)
set figures_file $::env(REPORTS_DIR)/pnr_figures.txt
set failures {}

proc fail { message } {
  global failures
  lappend failures $message
}

proc read_text { path } {
  if { ![file exists $path] } {
    fail "missing $path"
    return ""
  }
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

# ROUTER RESULT
# The log gives the violation count of the last router iteration, and the
# report lists each violation that is left.
set route_log [read_text $::env(LOG_DIR)/5_2_route.log]
set drc_log -1
foreach {match count} [regexp -all -inline {Number of violations = ([0-9]+)} $route_log] {
  set drc_log $count
}
if { $route_log ne "" && $drc_log < 0 } {
  fail "no violation count in 5_2_route.log"
}
set drc_report 0
set drc_path $::env(REPORTS_DIR)/5_route_drc.rpt
if { [file exists $drc_path] } {
  set drc_report [regexp -all -line {^\s*violation type:} [read_text $drc_path]]
} elseif { $drc_log != 0 } {
  fail "missing $drc_path"
}
set drc [expr { max($drc_log, $drc_report) }]
if { $drc != 0 } {
  fail "$drc router DRC violations"
}

# FINAL DATABASE
foreach name {6_final.odb 6_final.sdc 6_final.spef} {
  if { ![file exists $::env(RESULTS_DIR)/$name] } {
    fail "missing $::env(RESULTS_DIR)/$name"
  }
}
if { [llength $failures] } {
  puts "pnr check $unit: FAIL"
  foreach message $failures {
    puts "  $message"
  }
  exit 1
}
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# CELLS AND NETS
# Taps and fillers are left out of the cell count and area.
set block [ord::get_db_block]
set dbu [expr { double([$block getDbUnitsPerMicron]) }]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP} } {
    continue
  }
  incr cells
  set area [expr { $area + [$master getWidth] * [$master getHeight] / $dbu / $dbu }]
}
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] ni {SIGNAL CLOCK} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  } else {
    incr routed
  }
}
if { $unrouted != 0 } {
  fail "$unrouted unrouted nets"
}

# SLACK PER CORNER
# A unit without a timed path would pass every slack check, so that fails.
if { [llength [all_clocks]] == 0 } {
  fail "no clock in 6_final.sdc"
}
set slack {}
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set value [sta::worst_slack -corner $corner $min_max]
    if { abs($value) > 1.0e20 } {
      fail "no timed $check path at $corner"
      set text none
    } else {
      set text [format %.1f $value]
      if { $value < 0.0 } {
        fail "negative $check slack at $corner: $text ps"
        report_checks -corner $corner -path_delay [string range $min_max 1 end] \
          -format full_clock_expanded
      }
    }
    dict set slack $corner $check $text
  }
}

# RECOVERY AND REMOVAL
# Every asynchronous clear behind a synchronized reset port is timed, so a
# unit with reset flops and no timed recovery path fails.
set async_pins [all_registers -async_pins]
foreach corner $::env(CORNERS) {
  foreach {check min_max} {recovery max removal min} {
    set text none
    if { [llength $async_pins] } {
      set path [lindex [find_timing_paths -path_delay $min_max -corner $corner -to $async_pins] 0]
      if { $path eq "" } {
        fail "no timed $check path at $corner"
      } else {
        set value [get_property $path slack]
        set text [format %.1f $value]
        if { $value < 0.0 } {
          fail "negative $check slack at $corner: $text ps"
          report_checks -corner $corner -path_delay $min_max -to $async_pins \
            -format full_clock_expanded
        }
      }
    }
    dict set slack $corner $check $text
  }
}

# FIGURES
set line [format "%-14s %7d %10.1f" $unit $cells $area]
foreach corner $::env(CORNERS) {
  append line [format " %9s %9s %9s %9s" [dict get $slack $corner setup] [dict get $slack $corner hold] \
    [dict get $slack $corner recovery] [dict get $slack $corner removal]]
}
append line [format " %7d %4d %5d" $routed $unrouted $drc]
set header [format "%-14s %7s %10s" unit cells area_um2]
foreach corner $::env(CORNERS) {
  append header [format " %9s %9s %9s %9s" setup_$corner hold_$corner recov_$corner \
    remov_$corner]
}
append header [format " %7s %4s %5s" routed open drc]
set channel [open $figures_file w]
puts $channel $header
puts $channel $line
close $channel
puts $header
puts $line

if { [llength $failures] } {
  puts "pnr check $unit: FAIL"
  foreach message $failures {
    puts "  $message"
  }
  exit 1
}
puts "pnr check $unit: PASS"
