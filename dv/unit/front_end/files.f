-Irtl
rtl/crs_secded_enc.v
rtl/crs_secded_dec.v
rtl/crs_ram_flop.v
rtl/crs_ram_sp.v
rtl/crs_tmr_copy.v
rtl/crs_tmr_word.v
rtl/crs_copy_reg.v
rtl/crs_scrub.v
rtl/crs_ram_secded.v
rtl/crs_err_tally.v
rtl/crs_tmr_copy.v
rtl/crs_tmr_word.v
rtl/crs_front_end_errq.v
rtl/crs_front_end_high_pass.v
rtl/crs_front_end_round.v
rtl/crs_front_end_ms_square.v
rtl/crs_front_end_ms_diff.v
rtl/crs_front_end_ms_update.v
rtl/crs_front_end_mean_square.v
rtl/crs_front_end_lane.v
rtl/crs_front_end.v
dv/models/RM_IHPSG13_1P_2048x64_c2_bm_bist.v
dv/checkers/crs_ram_flop_upset.sv
dv/checkers/crs_ram_secded_checker.sv
dv/checkers/crs_tmr_word_checker.sv
dv/checkers/crs_front_end_checker.sv
dv/unit/front_end/tb_front_end.sv
dv/unit/front_end/tb_front_end_errq.sv
