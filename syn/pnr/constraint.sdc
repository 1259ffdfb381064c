set clk_period 2350
set pclk_period 10000

# CLOCKS
# A unit has the core clock, the APB clock or both.
set clocks {}
if { [llength [get_ports -quiet clk]] } {
  create_clock -name clk -period $clk_period [get_ports clk]
  lappend clocks clk
}
if { [llength [get_ports -quiet pclk]] } {
  create_clock -name pclk -period $pclk_period [get_ports pclk]
  lappend clocks pclk
}

# Every crossing between the two domains goes through ag_sync, and the
# four-phase handshake holds the request data stable until the acknowledge
# has been seen on the far side.
if { [llength $clocks] == 2 } {
  set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks pclk]
}

# RESETS
# A unit's rst_n and presetn come from the reset synchronizers of the top,
# released on clk and pclk, so their release is timed like any other input
# and the flops behind them get recovery and removal checks. Only the bridge
# sees the raw core reset, which clears its capture flop asynchronously to
# pclk and has no clock to be timed against.
set core_resets [get_ports -quiet rst_n]
set apb_resets [get_ports -quiet presetn]
if { [llength $core_resets] && [lsearch -exact $clocks clk] < 0 } {
  set_false_path -from $core_resets
  set core_resets {}
}

# PORTS
# APB ports belong to pclk and every other port to the core clock. A unit
# with one clock times all its ports on it, which puts the handshake side of
# the bridge on pclk. Unit ports face registers of the neighbouring units.
set apb_names {paddr* psel penable pwrite pwdata* pstrb* pprot* prdata* pready pslverr}
set apb_ports {}
if { [llength $clocks] == 2 } {
  foreach name $apb_names {
    foreach port [get_ports -quiet $name] {
      lappend apb_ports $port
    }
  }
}
foreach domain $clocks {
  if { $domain eq "pclk" } {
    set period $pclk_period
  } else {
    set period $clk_period
  }
  if { $domain eq "pclk" && [llength $clocks] == 2 } {
    set ports $apb_ports
  } else {
    set ports [get_ports -quiet *]
    foreach port [concat $apb_ports [get_ports -quiet {clk pclk rst_n presetn}]] {
      set ports [delete_from_list $ports $port]
    }
  }
  set inputs {}
  set outputs {}
  foreach port $ports {
    if { [get_property $port direction] eq "input" } {
      lappend inputs $port
    } else {
      lappend outputs $port
    }
  }
  if { [llength $inputs] } {
    set_input_delay -max [expr {$period * 0.20}] -clock $domain $inputs
    set_input_delay -min [expr {$period * 0.05}] -clock $domain $inputs
  }
  if { [llength $outputs] } {
    set_output_delay -max [expr {$period * 0.20}] -clock $domain $outputs
    set_output_delay -min [expr {$period * 0.05}] -clock $domain $outputs
  }
}

# RESET RELEASE
foreach {domain period resets} [list clk $clk_period $core_resets pclk $pclk_period $apb_resets] {
  if { [llength $resets] } {
    set_input_delay -max [expr {$period * 0.20}] -clock $domain $resets
    set_input_delay -min [expr {$period * 0.05}] -clock $domain $resets
  }
}
