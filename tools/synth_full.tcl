# Full-design synthesis with RAM macros
# Run from the repository top: gatesyn tools/synth_full.tcl OUT_DIR THREADS TOP [NAME=VALUE ..]

set out_dir [lindex $argv 0]
set threads [lindex $argv 1]
set top [lindex $argv 2]
set params [lrange $argv 3 end]
if {![info exists ::env(FLOW_HOME)]} {
  puts "synth: FLOW_HOME is not set, so the ASAP7 platform cannot be found"
  exit 1
}
set platform $::env(FLOW_HOME)/platforms/asap7
file mkdir $out_dir

# Read the slow-corner cells first, because the first library sets the time unit
puts "synth: reading slow-corner libraries"
foreach group {SIMPLE INVBUF AO OA SEQ} {
  read_liberty [glob $platform/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]
}
foreach macro {fakeregfile_64x64 fakeregfile_32x46 fakeram7_2048x39
               fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram7_256x32} {
  read_liberty $platform/lib/NLDM/$macro.lib
}
# Timing models of black boxes, if any
if {[info exists ::env(SYNTH_BOX_LIBS)]} {
  foreach box_lib $::env(SYNTH_BOX_LIBS) {
    read_liberty $box_lib
  }
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Collect the sources from the file list
set sources {}
set list_file [open rtl/scp.f]
foreach line [split [read $list_file] \n] {
  set line [string trim $line]
  if {$line eq "" || [string match +* $line] || [string match #* $line]} {
    continue
  }
  lappend sources $line
}
close $list_file

set rtl_options [list -top $top -include rtl/common]
foreach param $params {
  lappend rtl_options -parameter $param
}

# Keep the modules named in SYNTH_BLACKBOXES as instances, timed at their pins
if {[info exists ::env(SYNTH_BLACKBOXES)]} {
  foreach box $::env(SYNTH_BLACKBOXES) {
    puts "synth: $box stays a black box"
    lappend rtl_options -blackbox $box
  }
}
read_rtl {*}$rtl_options {*}$sources

# Keep register polarity for equivalence checking
set_design_rules -same_polarity
set_thread_count $threads

puts "synth: reading constraints"
read_sdc syn/constraints.sdc

puts "synth: building $top $params"
synthesize -stages $out_dir/stages

# Write reports and netlist
report_results > $out_dir/results.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 40 -format end > $out_dir/endpoints.txt
report_checks -path_count 5 > $out_dir/paths.txt
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
report_checks -from $data_inputs -path_count 40 -format end > $out_dir/inputs.txt
report_checks -to [all_outputs] -path_count 40 -format end > $out_dir/outputs.txt
report_cell_usage -flat > $out_dir/cells.txt
write_netlist $out_dir/$top.v
puts "synth: results in $out_dir"
