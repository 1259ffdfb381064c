`verilator_config

// Class members are written and read through class handles, which the
// unused and undriven checks do not follow.
lint_off -rule UNUSEDSIGNAL -file "dv/tb/*"
lint_off -rule UNDRIVEN -file "dv/tb/*"

// The shared definitions are included whole and the testbench uses a part.
lint_off -rule UNUSEDPARAM -file "rtl/include/*"

// Testbench arithmetic is done in 32- and 64-bit integers on narrower
// register fields and addresses, and relies on the usual extension rules.
lint_off -rule WIDTHEXPAND -file "dv/tb/*"
lint_off -rule WIDTHTRUNC -file "dv/tb/*"

// Clock periods are set at run time by the DCO code and the APB frequency.
lint_off -rule ZERODLY -file "dv/tb/*"

// A file holds a group of related classes, named after the group.
lint_off -rule DECLFILENAME -file "dv/tb/*"
