-Irtl
rtl/crs_sync2.v
rtl/crs_sync_vote.v
rtl/crs_tmr_copy.v
rtl/crs_tmr_word.v
rtl/crs_timebase.v
dv/checkers/crs_tmr_word_checker.sv
dv/unit/timebase/tb_timebase.sv
