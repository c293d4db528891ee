# Timing model of a synthesized lane
# Run with OpenSTA: LANE=scp_enc_lane LANE_NETLIST=net.v LANE_MODEL=out.lib sta -no_init -exit syn/lane_model.tcl

set platform $::env(FLOW_HOME)/platforms/asap7
set lane $::env(LANE)
set script_dir [file dirname [file normalize [info script]]]

# Read the slow-corner cells and the RAM macros
foreach group {SIMPLE INVBUF AO OA SEQ} {
  read_liberty [lindex [glob $platform/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*] 0]
}
foreach macro {fakeregfile_64x64 fakeregfile_32x46 fakeram7_2048x39
               fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram7_256x32} {
  read_liberty $platform/lib/NLDM/$macro.lib
}

puts "lane_model: reading $lane"
read_verilog $::env(LANE_NETLIST)
link_design $lane
read_sdc $script_dir/constraints.sdc

# Leave the reset out: its tree is built after placement, so its unbuffered fan-out says nothing yet
set_false_path -from [get_ports rst_ni]

# Report the worst paths across the lane's ports
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
puts "lane_model: worst paths from the inputs"
report_checks -from $data_inputs -format end -group_path_count 5
puts "lane_model: worst paths to the outputs"
report_checks -to [all_outputs] -format end -group_path_count 5
puts "lane_model: worst paths from the inputs to the outputs"
report_checks -from $data_inputs -to [all_outputs] -format end -group_path_count 5

write_timing_model -library_name ${lane}_model -cell_name $lane $::env(LANE_MODEL)
puts "lane_model: wrote $::env(LANE_MODEL)"
