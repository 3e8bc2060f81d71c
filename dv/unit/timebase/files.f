-Irtl
rtl/crs_sync2.v
rtl/crs_timebase.v
dv/unit/timebase/tb_timebase.sv
