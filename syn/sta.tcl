# Worst setup and hold path of the floorplanned netlist, per corner
source $::env(SCRIPTS_DIR)/load.tcl
load_design 2_floorplan.odb 2_floorplan.sdc

# Reset nets are unbuffered before placement, so we time data pins only
set_false_path -from [get_ports rst_n]

foreach corner $::env(CORNERS) {
  puts "corner $corner setup"
  report_checks -path_delay max -scenes $corner -format full -digits 1
  puts "corner $corner hold"
  report_checks -path_delay min -scenes $corner -format full -digits 1
}
