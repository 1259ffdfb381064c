set top ag_prml_top
set build [expr {[info exists ::env(BUILD)] ? $::env(BUILD) : "build"}]
set variant [expr {[info exists ::env(AG_VARIANT)] ? $::env(AG_VARIANT) : "s"}]
set variant_value [dict get {s 0 a 1} $variant]

yosys read_slang --top $top -G VARIANT=$variant_value -f rtl/ag_prml_$variant.f
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean

# Latches and initial values
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys select -assert-none a:init

# Raw resets reach only the reset synchronizers and, for rst_n, the single
# capture flop of the bridge in the pclk domain
yosys select -assert-count 3 w:rst_n %co1:+\[ALOAD,ARST\] c:* %i
yosys select -assert-count 1 w:rst_n %co1:+\[ALOAD,ARST\] w:pclk %co1:+\[CLK\] %i c:* %i
yosys select -assert-count 2 w:presetn %co1:+\[ALOAD,ARST\] c:* %i

# Undriven and multiply driven nets, combinational loops
yosys tee -o $build/elab/check_$variant.log check -assert

yosys tee -o $build/elab/stat_$variant.log stat -top $top
