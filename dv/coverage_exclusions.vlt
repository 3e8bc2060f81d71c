`verilator_config

// Line and branch coverage exclusions of rtl/*.v, one coverage_off line each with its reason
// on the line above.

// check_width and check_row only size and fill localparams, so they run at elaboration and never
// in simulation
coverage_off -file "rtl/crs_secded_enc.v" -lines 16-65

// check_width and data_column only size and fill localparams, so they run at elaboration
coverage_off -file "rtl/crs_secded_dec.v" -lines 21-70

// check_width only sizes CHECK_W, so it runs at elaboration
coverage_off -file "rtl/crs_ram_secded.v" -lines 33-56

// queue_slots only sets the DEPTH parameter of each level queue, so it runs at elaboration
coverage_off -file "rtl/crs_dwt97_queues.v" -lines 49-54

// cfg_mask and cfg_reset only set the MASK and RESET parameters of each word, so they run at
// elaboration
coverage_off -file "rtl/crs_reg_config.v" -lines 60-92
