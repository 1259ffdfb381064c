[tasks]
prove
cover

[options]
prove: mode prove
# k-induction depth. The induction closes at depth 20 (not at 12), and
# depth 24 lets the base case reach the collisions, which need 21 steps.
prove: depth 24
cover: mode cover
# The collisions are first reached at step 21.
cover: depth 30

[engines]
smtbmc bitwuzla

[script]
read_slang -I . ag_sync.v ag_regs_bank.v ag_regs_status.v ag_regs_qual.v ag_regs_snap.v ag_regs_access.v ag_regs.v ag_regs_formal.sv --top ag_regs_formal
prep -top ag_regs_formal

[files]
ag_sync.v ../../rtl/ag_sync.v
ag_regs.v ../../rtl/ag_regs.v
ag_regs_bank.v ../../rtl/ag_regs_bank.v
ag_regs_status.v ../../rtl/ag_regs_status.v
ag_regs_qual.v ../../rtl/ag_regs_qual.v
ag_regs_snap.v ../../rtl/ag_regs_snap.v
ag_regs_access.v ../../rtl/ag_regs_access.v
ag_defs.vh ../../rtl/include/ag_defs.vh
ag_regmap.vh ../../rtl/include/ag_regmap.vh
ag_regs_formal.sv
