[tasks]
space_ind
reach

[options]
space_ind: mode prove
space_ind: depth 4
reach: mode cover
reach: depth 28
reach: vcd_sim on

[engines]
space_ind: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
read_slang -I . crs_tmr_copy.v crs_tmr_word.v crs_copy_reg.v crs_secded_enc.v crs_secded_dec.v crs_record_plan.v crs_record_plan_formal.sv --top crs_record_plan_formal
prep -top crs_record_plan_formal

[files]
rtl/crs_tmr_copy.v
rtl/crs_tmr_word.v
rtl/crs_copy_reg.v
rtl/crs_secded_enc.v
rtl/crs_secded_dec.v
rtl/crs_record_plan.v
dv/formal/crs_record_plan_formal.sv
