lassign $argv platform kit out_dir threads top file_list sdc for_proof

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

# each TMR copy, each kept register copy and each of the voted synchronizers stays its own
# instance, because the copies are equal registers that synthesis would otherwise merge into one;
# a unit may have none of them, and its file list may name one that only a generate branch that
# the unit does not build instantiates, so each is kept by a pattern, which fits none there and
# only warns instead of failing
set sources [read_file_list $file_list]
foreach module {crs_tmr_copy crs_copy_reg crs_sync2} {
  if {"rtl/$module.v" in $sources} {
    set_keep_hierarchy $module*
  }
}

read_rtl -top $top -include rtl {*}$sources
link_design $top
read_sdc $sdc

# the stages guide the equivalence check, and the reference is the RTL as read; a unit's own,
# because the whole design is proved unit by unit
if {$for_proof} {
  write_reference -findings $out_dir/reference.findings $out_dir/reference.v
  synthesize -stages $out_dir/stages
} else {
  synthesize
}

write_netlist $out_dir/$top.v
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
