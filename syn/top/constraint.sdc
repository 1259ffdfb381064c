current_design ag_prml_top

set clk_period 2350
set pclk_period 10000

# CLOCKS
create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name pclk -period $pclk_period [get_ports pclk]

# The two domains are not timed against each other. Every crossing goes
# through ag_sync, and the four-phase handshake holds the request data stable
# until the acknowledge has been seen on the far side.
set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks pclk]

# CORE PORTS
set core_inputs [get_ports {adc_data[*] m_axis_tready}]
set core_outputs [get_ports {adc_en dco_word[*] m_axis_tvalid m_axis_tdata[*] m_axis_tuser[*] irq}]

set_input_delay -max [expr {$clk_period * 0.20}] -clock clk $core_inputs
set_input_delay -min [expr {$clk_period * 0.05}] -clock clk $core_inputs
set_output_delay -max [expr {$clk_period * 0.20}] -clock clk $core_outputs
set_output_delay -min 0 -clock clk $core_outputs

# APB PORTS
set apb_inputs [get_ports {paddr[*] psel penable pwrite pwdata[*] pstrb[*] pprot[*]}]
set apb_outputs [get_ports {prdata[*] pready pslverr}]

set_input_delay -max [expr {$pclk_period * 0.30}] -clock pclk $apb_inputs
set_input_delay -min [expr {$pclk_period * 0.05}] -clock pclk $apb_inputs
set_output_delay -max [expr {$pclk_period * 0.30}] -clock pclk $apb_outputs
set_output_delay -min 0 -clock pclk $apb_outputs

# RESETS
# Both resets assert asynchronously and are released through ag_rst_sync, so
# no path from the reset ports has a timing requirement.
set_false_path -from [get_ports {rst_n presetn}]
