# Where a unit's hold misses start: the worst hold path from a register, and the number of
# endpoints with negative hold slack from input ports, per corner
source $::env(SCRIPTS_DIR)/load.tcl
set stem $::env(MSV_STA_STEM)
if {[file exists $::env(RESULTS_DIR)/$stem.odb]} {
  load_design $stem.odb $stem.sdc
} else {
  load_design $stem.v $stem.sdc
}
set_false_path -from [get_ports rst_n]
source $::env(PLATFORM_DIR)/setRC.tcl
repair_design -pre_placement

foreach corner $::env(CORNERS) {
  puts "corner $corner hold from registers"
  report_checks -path_delay min -scenes $corner -from [all_registers] -format full -digits 1
  set paths [find_timing_paths -path_delay min -scenes $corner -from [all_inputs -no_clocks] \
               -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]
  puts "corner $corner negative hold endpoints from inputs: [llength $paths]"
}
