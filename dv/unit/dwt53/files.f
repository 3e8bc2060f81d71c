-Irtl
rtl/crs_secded_enc.v
rtl/crs_secded_dec.v
rtl/crs_ram_flop.v
rtl/crs_ram_sp.v
rtl/crs_scrub.v
rtl/crs_ram_secded.v
rtl/crs_err_tally.v
rtl/crs_tmr_copy.v
rtl/crs_tmr_word.v
rtl/crs_dwt_sched.v
rtl/crs_dwt53_errq.v
rtl/crs_dwt53_outq.v
rtl/crs_dwt53_levels.v
rtl/crs_dwt53_lift.v
rtl/crs_dwt53.v
rtl/crs_rice_pack.v
rtl/crs_rice.v
dv/checkers/crs_ram_flop_upset.sv
dv/checkers/crs_dwt_checker.sv
dv/checkers/crs_rice_checker.sv
dv/unit/dwt53/tb_dwt53.sv
dv/unit/dwt53/dwt53_ref.c
dv/unit/rice/rice_ref.c
