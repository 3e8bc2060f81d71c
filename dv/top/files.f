-Irtl
-Idv/top
-f rtl/crs_top.f
dv/models/RM_IHPSG13_1P_2048x64_c2_bm_bist.v
dv/checkers/crs_ram_flop_upset.sv
dv/top/crs_tb_arrays.sv
dv/top/crs_tb_mem_ids.sv
-f dv/model/files.f
dv/top/crs_tb_energy.c
dv/top/crs_tb_events.c
dv/top/crs_tb_pkg.sv
dv/top/crs_tb_adc.sv
dv/top/crs_tb_axil.sv
dv/top/crs_tb_axi_mem.sv
dv/top/crs_tb_unit.sv
dv/checkers/crs_feature_checker.sv
dv/checkers/crs_top_checker.sv
dv/top/tb_top.sv
