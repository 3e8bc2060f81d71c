-Irtl
rtl/crs_secded_enc.v
rtl/crs_secded_dec.v
rtl/crs_scrub.v
rtl/crs_ram_flop.v
rtl/crs_ram_sp.v
rtl/crs_ram_secded.v
rtl/crs_err_tally.v
rtl/crs_tmr_copy.v
rtl/crs_tmr_word.v
dv/models/RM_IHPSG13_1P_2048x64_c2_bm_bist.v
dv/checkers/crs_ram_flop_upset.sv
rtl/crs_feature.v
rtl/crs_feature_energy.v
rtl/crs_feature_energy_ratio.v
rtl/crs_feature_errq.v
rtl/crs_log2_table.v
dv/checkers/crs_feature_checker.sv
dv/checkers/crs_ram_secded_checker.sv
dv/unit/feature/feature_model.c
dv/unit/feature/tb_feature.sv
dv/top/crs_tb_mem_ids.sv
dv/model/crs_dsp.c
dv/top/crs_tb_energy.c
dv/unit/feature/energy_model.c
dv/unit/feature/tb_feature_energy.sv
-LDFLAGS -lm
