[tasks]
spread_small spread small
spread_full spread full
link_small link small
link_full link full
order_small order small
order_full order full

[options]
mode prove
# k-induction depths. The spread needs two words to reach every state and
# one more to close the step. The link and order tasks are one-step
# inductive once the spread is assumed.
spread: depth 3
link: depth 1
order: depth 1

[engines]
smtbmc bitwuzla

[script]
spread_small: read_slang ag_vit_exact_acs.sv ag_vit_spread_formal.sv --top ag_vit_spread_formal -G PAIR_METRIC_W=3 -G METRIC_W=7 -G PAIR_MAX=7
spread_full: read_slang ag_vit_exact_acs.sv ag_vit_spread_formal.sv --top ag_vit_spread_formal
link_small: read_slang ag_vit_exact_acs.sv ag_vit_link_formal.sv --top ag_vit_link_formal -G PAIR_METRIC_W=3 -G METRIC_W=7 -G PAIR_MAX=7
link_full: read_slang ag_vit_exact_acs.sv ag_vit_link_formal.sv --top ag_vit_link_formal
order_small: read_slang -I . ag_vit_acs.v ag_vit_exact_acs.sv ag_vit_acs_formal.sv --top ag_vit_acs_formal -G PAIR_METRIC_W=3 -G METRIC_W=7 -G PAIR_MAX=7
order_full: read_slang -I . ag_vit_acs.v ag_vit_exact_acs.sv ag_vit_acs_formal.sv --top ag_vit_acs_formal
spread: prep -top ag_vit_spread_formal
link: prep -top ag_vit_link_formal
order: prep -top ag_vit_acs_formal
# Metric arrays become flip-flops, which the solvers handle far better than
# arrays.
memory_map
opt -fast

[files]
ag_vit_acs.v ../../rtl/ag_vit_acs.v
ag_defs.vh ../../rtl/include/ag_defs.vh
ag_vit_exact_acs.sv
ag_vit_spread_formal.sv
ag_vit_link_formal.sv
ag_vit_acs_formal.sv
