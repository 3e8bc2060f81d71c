lassign $argv platform kit out_dir threads

set macro RM_IHPSG13_1P_2048x64_c2_bm_bist

# Liberty comes from the kit itself, because the platform's copies are an older cell release and
# give the macro's A_DOUT a max_capacitance of 6.4e-14 pF; the first file read sets the units
read_liberty $kit/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty $kit/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib

# wires from the layout's own technology LEF, not the library's wire load model
read_lef -tech $platform/lef/sg13g2_tech.lef
read_lef -library $platform/lef/sg13g2_stdcell.lef
read_lef -library $platform/lef/${macro}.lef

set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}
set_thread_count $threads

proc read_file_list {path} {
  set sources {}
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    regsub {//.*} $line {} line
    foreach word $line {
      if {[regexp {^\+incdir\+(.*)$} $word -> folder]} {
        read_rtl -include $folder
      } else {
        lappend sources $word
      }
    }
  }
  close $handle
  return $sources
}

# registers keep their polarity so that the netlist can be proved against the RTL
set_design_rules -same_polarity
set_reset_inputs rst_n

# each TMR copy stays its own instance, because the three copies are equal registers that
# synthesis would otherwise merge into one
set_keep_hierarchy crs_tmr_copy

read_rtl -top crs_top -include rtl {*}[read_file_list rtl/crs_top.f]
link_design crs_top
read_sdc syn/crs_top.sdc

synthesize

write_netlist $out_dir/crs_top.v
report_results > $out_dir/results.rpt
report_design_area > $out_dir/area.rpt
report_cell_usage > $out_dir/cells.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_checks -path_delay max -path_count 20 > $out_dir/setup.rpt
report_checks -path_delay max -path_count 200 -format end > $out_dir/endpoints.rpt
report_checks -path_delay min -path_count 20 > $out_dir/hold.rpt
report_wns -max > $out_dir/wns.rpt
report_tns -max > $out_dir/tns.rpt
report_memories > $out_dir/memories.rpt
report_check_types > $out_dir/design_rules.rpt
write_register_record $out_dir/registers.tsv
