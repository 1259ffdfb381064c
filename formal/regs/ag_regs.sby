[tasks]
prove
cover

[options]
prove: mode prove
# k-induction depth. The induction fails at depth 12 and closes at 20.
prove: depth 20
cover: mode cover
# The collisions are first reached at step 21.
cover: depth 30

[engines]
smtbmc bitwuzla

[script]
read_slang -I . ag_sync.v ag_regs_bank.v ag_regs_status.v ag_regs_qual.v ag_regs_snap.v ag_regs.v ag_regs_formal.sv --top ag_regs_formal
prep -top ag_regs_formal

[files]
ag_sync.v ../../rtl/ag_sync.v
ag_regs.v ../../rtl/ag_regs.v
ag_regs_bank.v ../../rtl/ag_regs_bank.v
ag_regs_status.v ../../rtl/ag_regs_status.v
ag_regs_qual.v ../../rtl/ag_regs_qual.v
ag_regs_snap.v ../../rtl/ag_regs_snap.v
ag_defs.vh ../../rtl/include/ag_defs.vh
ag_regmap.vh ../../rtl/include/ag_regmap.vh
ag_regs_formal.sv
