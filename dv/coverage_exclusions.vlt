`verilator_config

// Line and branch coverage exclusions of rtl/*.v, one coverage_off line each with its reason
// on the line above. There are none yet.
