# usage: gatesyn tools/synth.tcl OUT_DIR TOP FILE_LIST SDC LIB.. -- LEF..
set out_dir [lindex $argv 0]
set top [lindex $argv 1]
set file_list [lindex $argv 2]
set sdc_file [lindex $argv 3]
set rest [lrange $argv 4 end]
set split [lsearch -exact $rest --]
set libs [lrange $rest 0 [expr {$split - 1}]]
set lefs [lrange $rest [expr {$split + 1}] end]

# LIBRARIES
# The standard cells come first because the first Liberty file sets the units.
foreach lib $libs {
  read_liberty $lib
}
read_lef -tech [lindex $lefs 0]
foreach lef [lrange $lefs 1 end] {
  read_lef -library $lef
}
set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}
set_thread_count 8
# Registers keep their polarity, so the routed netlist can be proved register by register.
set_design_rules -same_polarity

# DESIGN
set handle [open $file_list]
set sources {}
foreach line [split [read $handle] "\n"] {
  set line [string trim [regsub {//.*} $line {}]]
  if {$line eq ""} {
    continue
  }
  if {[regexp {^\+incdir\+(.*)$} $line -> dir]} {
    read_rtl -include [string trimright $dir +]
  } else {
    lappend sources $line
  }
}
close $handle
read_rtl -top $top {*}$sources
link_design $top
read_sdc $sdc_file

# BUILD
synthesize -stages $out_dir/stages
write_netlist $out_dir/$top.v

# REPORTS
report_results
report_cell_usage
report_design_area
report_checks -path_delay max -group_path_count 3 -format full
report_checks -path_delay min -group_path_count 1 -format end
report_wns -max
report_tns -max
report_worst_slack -min
report_check_types -max_slew -max_capacitance -violators
