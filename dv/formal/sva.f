-Irtl
rtl/crs_tmr_copy.v
rtl/crs_tmr_word.v
rtl/crs_secded_enc.v
rtl/crs_secded_dec.v
rtl/crs_axi_writer.v
dv/formal/crs_tmr_word_sva.sv
dv/formal/crs_secded_sva.sv
dv/formal/crs_axi_writer_sva.sv
dv/formal/tb_formal_sva.sv
