[tasks]
desc
reach

[options]
desc: mode prove
desc: depth 4
reach: mode cover
reach: depth 12

[engines]
desc: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
read_slang -I . crs_tmr_copy.v crs_tmr_word.v crs_copy_reg.v crs_secded_enc.v crs_secded_dec.v crs_ram_flop.v crs_ram_sp.v crs_scrub.v crs_ram_secded.v crs_err_tally.v crs_pay_fifo.v crs_desc_buf.v crs_axi_writer.v crs_record_plan.v crs_record_errq.v crs_record.v crs_record_formal.sv --top crs_record_formal --blackboxed-module crs_pay_fifo --blackboxed-module crs_desc_buf --blackboxed-module crs_record_errq --blackboxed-module crs_record_plan
cutpoint -blackbox
prep -top crs_record_formal

[files]
rtl/crs_defs.vh
rtl/crs_tmr_copy.v
rtl/crs_tmr_word.v
rtl/crs_copy_reg.v
rtl/crs_secded_enc.v
rtl/crs_secded_dec.v
rtl/crs_ram_flop.v
rtl/crs_ram_sp.v
rtl/crs_scrub.v
rtl/crs_ram_secded.v
rtl/crs_err_tally.v
rtl/crs_pay_fifo.v
rtl/crs_desc_buf.v
rtl/crs_axi_writer.v
rtl/crs_record_plan.v
rtl/crs_record_errq.v
rtl/crs_record.v
dv/formal/crs_record_formal.sv
