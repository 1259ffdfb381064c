[tasks]
reset
run

[options]
# The reset task is a BMC from the reset, the run task a 1-induction.
reset: mode bmc
reset: depth 6
run: mode prove
run: depth 1

[engines]
smtbmc bitwuzla

[script]
reset: read_slang -I . ag_interp.v ag_interp_nco.v ag_interp_lane.v ag_interp_table.v ag_interp_regroup.v ag_interp_mutant.v ag_interp_miter.sv --top ag_interp_miter
run: read_slang -I . -D AG_MUTANT_RUN ag_interp.v ag_interp_nco.v ag_interp_lane.v ag_interp_table.v ag_interp_regroup.v ag_interp_mutant.v ag_interp_miter.sv --top ag_interp_miter
prep -top ag_interp_miter
# Case tables become logic, so that the induction cannot choose their contents.
memory_map -rom-only
# An out-of-range select and any other undefined bit read as zero in both
# copies alike.
techmap t:$shiftx
setundef -zero

[files]
../../rtl/ag_interp.v
../../rtl/ag_interp_nco.v
../../rtl/ag_interp_lane.v
../../rtl/ag_interp_table.v
../../rtl/ag_interp_regroup.v
ag_interp_mutant.v
ag_interp_miter.sv
ag_mutant_sequence.vh
../../rtl/include/ag_defs.vh
