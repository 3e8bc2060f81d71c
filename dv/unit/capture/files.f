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
rtl/crs_capture.v
rtl/crs_capture_readout.v
rtl/crs_capture_errq.v
rtl/crs_capture_poison.v
dv/models/RM_IHPSG13_1P_2048x64_c2_bm_bist.v
dv/checkers/crs_ram_flop_upset.sv
dv/checkers/crs_ram_secded_checker.sv
dv/checkers/crs_capture_checker.sv
dv/unit/capture/tb_capture.sv
