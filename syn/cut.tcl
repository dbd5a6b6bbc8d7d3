# Turns the kept blocks of a unit's netlist into ports of the unit, for timing its own logic
yosys -import
set dir $::env(CUT_DIR)
set top $::env(CUT_TOP)

# Port directions of the kept blocks come from the elaborated design, where they are black boxes
read_rtlil $dir/1_1_yosys_canonicalize.rtlil
delete
read_verilog $dir/1_2_yosys.v

foreach block $::env(CUT_KEEP) {
  set cells [string trim [tee -q -s result.string select -list $top/t:$block]]
  puts "kept $block [llength [split $cells \n]]"
  if {$cells ne ""} {
    expose -evert $top/t:$block
  }
}
write_verilog -noattr $dir/1_2_cut.v
