-Irtl
rtl/crs_tmr_copy.v
rtl/crs_tmr_word.v
rtl/crs_tmr_counter.v
rtl/crs_secded_enc.v
rtl/crs_secded_dec.v
rtl/crs_scrub.v
rtl/crs_ram_flop.v
rtl/crs_ram_sp.v
rtl/crs_ram_secded.v
rtl/crs_err_tally.v
rtl/crs_axil_slave.v
rtl/crs_err_log.v
rtl/crs_bank_window.v
rtl/crs_reg_events.v
rtl/crs_reg_ring.v
rtl/crs_reg_banks.v
rtl/crs_reg_config.v
rtl/crs_reg_control.v
rtl/crs_reg_read.v
rtl/crs_regfile.v
dv/models/RM_IHPSG13_1P_2048x64_c2_bm_bist.v
dv/unit/regfile/crs_tmr_upset.sv
dv/checkers/crs_ram_secded_checker.sv
dv/checkers/crs_tmr_word_checker.sv
dv/checkers/crs_regfile_checker.sv
dv/unit/regfile/regs_table.c
dv/unit/regfile/tb_regfile.sv
