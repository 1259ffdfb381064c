[tasks]
reset
run

[options]
# The reset task is a BMC from the reset, the run task a 1-induction.
reset: mode bmc
reset: depth 3
run: mode prove
run: depth 1

[engines]
smtbmc bitwuzla

[script]
reset: read_slang -I . ag_lvl_adapt.v ag_lvl_adapt_mutant.v ag_lvl_adapt_miter.sv --top ag_lvl_adapt_miter
run: read_slang -I . -D AG_MUTANT_RUN ag_lvl_adapt.v ag_lvl_adapt_mutant.v ag_lvl_adapt_miter.sv --top ag_lvl_adapt_miter
prep -top ag_lvl_adapt_miter
# Case tables become logic, so that the induction cannot choose their contents.
memory_map -rom-only
# An out-of-range select and any other undefined bit read as zero in both
# copies alike.
techmap t:$shiftx
setundef -zero

[files]
../../rtl/ag_lvl_adapt.v
ag_lvl_adapt_mutant.v
ag_lvl_adapt_miter.sv
ag_mutant_sequence.vh
../../rtl/include/ag_defs.vh
../../rtl/include/ag_regmap.vh
