-Irtl
rtl/crs_tmr_copy.v
rtl/crs_copy_reg.v
rtl/crs_tmr_word.v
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
dv/models/RM_IHPSG13_1P_2048x64_c2_bm_bist.v
dv/checkers/crs_ram_flop_upset.sv
dv/checkers/crs_ram_secded_checker.sv
dv/checkers/crs_tmr_word_checker.sv
dv/checkers/crs_record_checker.sv
dv/formal/crs_record_guard_sva.sv
dv/unit/record/tb_record.sv
dv/unit/record/tb_record_guard.sv
