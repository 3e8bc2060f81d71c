source $::env(PLATFORM_DIR)/pdn.tcl

# macro supplies
add_global_connection -net {VDD} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS!$} -ground
global_connect

# the macros bring their rails up on Metal4, and Metal5 stripes join them to the top grid
define_pdn_grid -macro -name {sram} -voltage_domains {CORE} -cells {RM_IHPSG13_1P_2048x64_c2_bm_bist} \
  -halo {2.0 2.0} -grid_over_boundary
add_pdn_stripe -grid {sram} -layer {Metal5} -width {2.810} -pitch {20.0} -offset {10.0}
add_pdn_connect -grid {sram} -layers {Metal4 Metal5}
add_pdn_connect -grid {sram} -layers {Metal5 TopMetal1}
