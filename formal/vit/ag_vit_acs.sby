[tasks]
select
spread
order

[options]
mode prove
# A task still open after 20 minutes ends as a failure.
timeout 1200
select: depth 1
# The spread needs two words to reach every state and one more to close the
# step. The order task is one-step inductive once the spread is assumed.
spread: depth 3
order: depth 1

[engines]
smtbmc bitwuzla

[script]
select: read_slang ag_vit_exact_acs.sv ag_vit_select_formal.sv --top ag_vit_select_formal
spread: read_slang ag_vit_exact_acs.sv ag_vit_spread_formal.sv --top ag_vit_spread_formal
order: read_slang -I . ag_vit_acs.v ag_vit_exact_acs.sv ag_vit_acs_formal.sv --top ag_vit_acs_formal
select: prep -top ag_vit_select_formal
spread: prep -top ag_vit_spread_formal
order: prep -top ag_vit_acs_formal
# Metric arrays become flip-flops, which the solvers handle far better than
# arrays.
memory_map
opt -fast

[files]
ag_vit_acs.v ../../rtl/ag_vit_acs.v
ag_defs.vh ../../rtl/include/ag_defs.vh
ag_vit_exact_acs.sv
ag_vit_select_formal.sv
ag_vit_spread_formal.sv
ag_vit_acs_formal.sv
