[tasks]
prove_small prove small
prove_full prove full
cover small

[options]
prove: mode prove
# k-induction depth. The induction closes from depth 4, because a count
# takes three edges from the NCO step to the regrouper. Depth 8 leaves
# margin.
prove: depth 8
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
small: read_slang -I . ag_interp_nco.v ag_interp_regroup.v ag_interp_formal.sv --top ag_interp_formal -G FRAC_W=3
full: read_slang -I . ag_interp_nco.v ag_interp_regroup.v ag_interp_formal.sv --top ag_interp_formal -G FRAC_W=14
prep -top ag_interp_formal

[files]
ag_interp_nco.v ../../rtl/ag_interp_nco.v
ag_interp_regroup.v ../../rtl/ag_interp_regroup.v
ag_defs.vh ../../rtl/include/ag_defs.vh
ag_interp_formal.sv
