-Irtl
rtl/crs_secded_enc.v
rtl/crs_secded_dec.v
rtl/crs_ram_flop.v
rtl/crs_ram_sp.v
rtl/crs_scrub.v
rtl/crs_ram_secded.v
rtl/crs_tmr_copy.v
rtl/crs_tmr_word.v
rtl/crs_dwt97_delay.v
rtl/crs_dwt97_mult.v
rtl/crs_dwt97_lift.v
rtl/crs_dwt97_path.v
rtl/crs_dwt97_errq.v
rtl/crs_dwt97_queues.v
rtl/crs_dwt97_flags.v
rtl/crs_dwt97.v
