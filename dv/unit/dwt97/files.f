-Irtl
-f rtl/crs_dwt97.f
rtl/crs_dwt_sched.v
dv/checkers/crs_ram_flop_upset.sv
dv/checkers/crs_ram_secded_checker.sv
dv/checkers/crs_dwt_checker.sv
dv/checkers/crs_dwt97_checker.sv
dv/unit/dwt97/tb_dwt97_tap.sv
dv/unit/dwt97/tb_dwt97.sv
dv/unit/dwt97/dwt97_ref.c
dv/model/crs_dsp.c
-LDFLAGS -lm
