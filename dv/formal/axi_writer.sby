[tasks]
bmc
progress

[options]
bmc: mode bmc
bmc: depth 12
progress: mode prove
progress: depth 8
timeout 600

[engines]
bmc: smtbmc yices
progress: smtbmc yices

[script]
bmc: read_slang crs_tmr_copy.v crs_tmr_word.v crs_secded_enc.v crs_secded_dec.v crs_axi_writer.v crs_axi_writer_formal.sv --top crs_axi_writer_formal
progress: read_slang -D PROGRESS=3 crs_tmr_copy.v crs_tmr_word.v crs_secded_enc.v crs_secded_dec.v crs_axi_writer.v crs_axi_writer_formal.sv --top crs_axi_writer_formal
prep -top crs_axi_writer_formal

[files]
rtl/crs_tmr_copy.v
rtl/crs_tmr_word.v
rtl/crs_secded_enc.v
rtl/crs_secded_dec.v
rtl/crs_axi_writer.v
dv/formal/crs_axi_writer_formal.sv
