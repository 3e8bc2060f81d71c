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
rtl/crs_tree_bank.v
rtl/crs_tree_walker.v
rtl/crs_tree.v
dv/checkers/crs_tree_checker.sv
dv/checkers/crs_ram_secded_checker.sv
dv/unit/tree/tree_model.c
dv/unit/tree/tb_tree.sv
