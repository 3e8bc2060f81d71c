// The testbench's test coroutine takes gcc about 20 minutes at -O1, and its tests run for seconds,
// so the testbench is compiled at -O0, which comes after the runner's -O1 on each compile line.
-CFLAGS -O0
-Irtl
rtl/crs_secded_enc.v
rtl/crs_secded_dec.v
rtl/crs_ram_flop.v
rtl/crs_ram_sp.v
rtl/crs_tmr_copy.v
rtl/crs_tmr_word.v
rtl/crs_scrub.v
rtl/crs_ram_secded.v
rtl/crs_err_tally.v
rtl/crs_dwt97_errq.v
rtl/crs_feature_errq.v
rtl/crs_dwt53_errq.v
rtl/crs_record_errq.v
rtl/crs_err_log.v
dv/models/RM_IHPSG13_1P_2048x64_c2_bm_bist.v
dv/checkers/crs_ram_flop_upset.sv
dv/checkers/crs_ram_secded_checker.sv
dv/unit/edac/secded_ref.c
dv/unit/edac/tb_edac.sv
dv/unit/edac/tb_errq_flips.sv
