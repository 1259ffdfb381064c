`verilator_config

/* Every unit includes the shared definitions and uses only some of them.
   Verilator reports include lines under the including module, so the
   waiver matches the shared AG_ prefix instead of the file name. */
lint_off -rule UNUSEDPARAM -file "*" -match "*Parameter is not used: 'AG_*"

/* ag_cond takes the whole committed loop gain word and uses only the DC and
   asymmetry fields. The timing fields in the low half belong to ag_tr. */
lint_off -rule UNUSEDSIGNAL -file "rtl/ag_cond.v" -match "*regs_loop_gain*"
