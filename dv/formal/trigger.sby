[tasks]
own
reach

[options]
own: mode prove
reach: mode cover
reach: depth 8

[engines]
own: abc pdr
reach: smtbmc bitwuzla

[script]
read_slang -I . crs_copy_reg.v crs_tmr_copy.v crs_tmr_word.v crs_trigger_slot.v crs_trigger_hit.v crs_trigger_history.v crs_trigger_holdoff.v crs_ram_secded.v crs_scrub.v crs_secded_enc.v crs_secded_dec.v crs_ram_flop.v crs_ram_sp.v crs_err_tally.v crs_trigger.v crs_trigger_formal.sv --top crs_trigger_formal --blackboxed-module crs_trigger_hit --blackboxed-module crs_trigger_history --blackboxed-module crs_trigger_holdoff --blackboxed-module crs_ram_secded --blackboxed-module crs_err_tally
cutpoint -blackbox
prep -top crs_trigger_formal

[files]
rtl/crs_defs.vh
rtl/crs_copy_reg.v
rtl/crs_tmr_copy.v
rtl/crs_tmr_word.v
rtl/crs_trigger_slot.v
rtl/crs_trigger_hit.v
rtl/crs_trigger_history.v
rtl/crs_trigger_holdoff.v
rtl/crs_ram_secded.v
rtl/crs_scrub.v
rtl/crs_secded_enc.v
rtl/crs_secded_dec.v
rtl/crs_ram_flop.v
rtl/crs_ram_sp.v
rtl/crs_err_tally.v
rtl/crs_trigger.v
dv/formal/crs_trigger_formal.sv
