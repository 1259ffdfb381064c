[tasks]
reset
run

[options]
reset: mode bmc
reset: depth 3
run: mode prove
run: depth 1

[engines]
smtbmc bitwuzla

[script]
reset: read_slang -I . ag_lvl_adapt.v ag_bundle_fifo.v ag_lvl_adapt_mutant.v ag_lvl_adapt_miter.sv --top ag_lvl_adapt_miter
run: read_slang -I . -D AG_MUTANT_RUN ag_lvl_adapt.v ag_bundle_fifo.v ag_lvl_adapt_mutant.v ag_lvl_adapt_miter.sv --top ag_lvl_adapt_miter
prep -top ag_lvl_adapt_miter
memory_map -rom-only
techmap t:$shiftx
setundef -zero

[files]
../../rtl/ag_lvl_adapt.v
../../rtl/ag_bundle_fifo.v
ag_lvl_adapt_mutant.v
ag_lvl_adapt_miter.sv
ag_mutant_sequence.vh
../../rtl/include/ag_defs.vh
../../rtl/include/ag_regmap.vh
