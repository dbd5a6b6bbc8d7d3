# Worst setup and hold path per corner, on the netlist named by MSV_STA_STEM
source $::env(SCRIPTS_DIR)/load.tcl
set stem $::env(MSV_STA_STEM)
load_design $stem.odb $stem.sdc

# Reset nets are unbuffered before placement, so we time data pins only
set_false_path -from [get_ports rst_n]

# High-fanout nets leave synthesis unbuffered. We buffer them as the flow does after global
# placement, so the report shows logic paths instead of single gates driving hundreds of pins.
source $::env(PLATFORM_DIR)/setRC.tcl
repair_design -pre_placement

foreach corner $::env(CORNERS) {
  puts "corner $corner setup"
  report_checks -path_delay max -scenes $corner -format full -digits 1
  puts "corner $corner hold"
  report_checks -path_delay min -scenes $corner -format full -digits 1
}
