# Worst setup and hold path per corner, on the netlist named by MSV_STA_STEM
source $::env(SCRIPTS_DIR)/load.tcl
set stem $::env(MSV_STA_STEM)
if {[file exists $::env(RESULTS_DIR)/$stem.odb]} {
  load_design $stem.odb $stem.sdc
} else {
  load_design $stem.v $stem.sdc
}

# Reset nets are unbuffered before placement, so we time data pins only
set_false_path -from [get_ports rst_n]

# A kept block's clock pin becomes an output port of the cut netlist and carries no data
set_false_path -to [get_ports -quiet {*.clk}]

# MSV_STA_KEPT_INPUTS=0 leaves the kept blocks' outputs unconstrained. On msv_top, their 160,000
# input delays each seed an arrival tag of its own, and the first timing update does not finish.
if {[env_var_or_empty MSV_STA_KEPT_INPUTS] eq "0"} {
  set kept_outputs [get_ports -quiet -filter "direction == input" {*.*}]
  if {[llength $kept_outputs] > 0} {
    unset_input_delay -clock clk $kept_outputs
  }
}

# High-fanout nets leave synthesis unbuffered. We buffer them as the flow does after global
# placement, so the report shows logic paths instead of single gates driving hundreds of pins.
# MSV_STA_REPAIR=0 leaves them unbuffered, for a netlist where the buffering does not finish.
source $::env(PLATFORM_DIR)/setRC.tcl
if {[env_var_or_empty MSV_STA_REPAIR] ne "0"} {
  repair_design -pre_placement
}

foreach corner $::env(CORNERS) {
  puts "corner $corner setup"
  report_checks -path_delay max -scenes $corner -format full -digits 1
  puts "corner $corner hold"
  report_checks -path_delay min -scenes $corner -format full -digits 1
}

# Named paths, such as one select of lane outputs. A pattern that matches nothing is reported
# as such, so the results script fails the run.
set named {}
foreach item [env_var_or_empty MSV_STA_PATHS] {
  lassign [split $item :] kind pattern
  set objects [get_ports -quiet $pattern]
  if {[llength $objects] == 0} {
    set objects [get_pins -quiet $pattern]
  }
  if {[llength $objects] == 0} {
    puts "path $item unmatched"
    continue
  }
  lappend named [list $item $kind $objects]
}

# Then the paths leaving and entering the kept blocks, whose ports carry a dot in the cut
# netlist. These reports are slow on a unit with thousands of block pins.
foreach {kind direction} {from input to output} {
  if {[env_var_or_empty MSV_STA_KEPT] eq "0"} {
    break
  }
  set ports [get_ports -quiet -filter "direction == $direction" {*.*}]
  if {[llength $ports] > 0} {
    lappend named [list "kept_$kind" $kind $ports]
  }
}

foreach path $named {
  lassign $path name kind objects
  foreach corner $::env(CORNERS) {
    puts "path $name $corner setup"
    report_checks -path_delay max -scenes $corner -$kind $objects -format full -digits 1
  }
}
