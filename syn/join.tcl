# Joins the synthesized netlists of separately built blocks under a wrapper netlist, flattened
yosys -import
set dir $::env(JOIN_DIR)

set libs {}
foreach lib $::env(JOIN_LIBS) {
  read_liberty -lib $lib
  lappend libs -liberty $lib
}
foreach netlist $::env(JOIN_NETLISTS) {
  read_verilog -defer $netlist
}
read_verilog -defer $::env(JOIN_WRAPPER)
hierarchy -check -top $::env(JOIN_TOP)
flatten
tee -o $::env(JOIN_STAT) stat {*}$libs
write_verilog -noattr $dir/1_synth.v
