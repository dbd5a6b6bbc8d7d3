# Synthesis

Every unit is synthesized with the stock OpenROAD flow scripts on ASAP7 from
one configuration (`config.mk`) and one constraint file (`constraint.sdc`).
The unit is picked by its module name, so `make synth UNIT=msv_fp_div`
synthesizes the divider alone. The flow runs Yosys with the slang front end,
then the floorplan step, and `sta.tcl` reports the worst setup and hold path
of the floorplanned netlist at the slow (WC) and fast (BC) corners. Results go
to `build/fpu/syn/<unit>/`, and nothing from there is committed.

The constraints give one 3,000 ps clock on `clk`. Every other input has a
maximum delay of 300 ps and a minimum of 30 ps, and every output the same,
because the ports of a unit are registered on the far side. The timing script
adds a false path from `rst_n` because resets are not buffered before
placement. The analysis has ideal clocks and no wire parasitics, so the
figures are optimistic compared with a placed and routed block.

By default the file lists of every unit are read, with `rtl/fpu/files.f`
(the RAM and reset wrappers and the FP operators) first. `SYN_FILE_LISTS`
narrows that down, and `make synth-ops` uses only the FPU list.

## FP32 operators

Measured with `make synth-ops` (floorplan-level STA, slack in ps, area in
µm² from the Yosys report).

| Module         | Latency | WC setup | BC setup | WC hold | Area   |
|----------------|---------|----------|----------|---------|--------|
| `msv_fp_add`   | 2       | 1343.8   | 2044.6   | 11.1    | 237    |
| `msv_fp_mul`   | 2       | 1336.2   | 2047.6   | 11.1    | 538    |
| `msv_fp_cmac`  | 6       | 817.3    | 1790.5   | 11.1    | 2855   |
| `msv_fp_div`   | 8       | 1116.8   | 2097.6   | 11.1    | 1230   |
| `msv_fp_recip` | 8       | 1101.1   | 2087.5   | 11.1    | 1229   |
| `msv_fp_sqrt`  | 8       | 991.9    | 2029.2   | 11.1    | 1100   |
| `msv_fp_i2f`   | 2       | 2099.8   | 2419.6   | 11.1    | 154    |
| `msv_fp_f2i16` | 2       | 2158.9   | 2447.5   | 11.1    | 74     |

Every operator meets 3 ns at the slow corner with this analysis. The worst
path of the complex multiply-add runs from an input port into a multiplier,
because each operand feeds two multipliers.

## Memories

The RAM wrappers keep arrays of up to 4,096 bits in flops. Larger arrays are
tiled from one macro size, picked from the depth, and the read data of a
depth-tiled array is selected by the bank of the last read.

| Wrapper        | Depth      | Macro                 | Word width |
|----------------|------------|-----------------------|------------|
| `msv_ram_1p`   | up to 64   | `fakeram7_64x256`     | 256        |
| `msv_ram_1p`   | 65 to 128  | `fakeram7_128x64`     | 64         |
| `msv_ram_1p`   | over 256, width up to 39 | `fakeram7_2048x39` | 39 |
| `msv_ram_1p`   | other, width over 64 | `fakeram7_256x256` | 256   |
| `msv_ram_1p`   | other      | `fakeram7_256x32`     | 32         |
| `msv_ram_1r1w` | up to 32   | `fakeregfile_32x46`   | 46         |
| `msv_ram_1r1w` | 33 to 64   | `fakeregfile_64x64`   | 64         |
| `msv_ram_1r1w` | over 64    | `fakeregfile_128x64`  | 64         |

The register file macros have a write mask, which is tied to all ones. The
simulation models in `rtl/common/` are our own and follow the pin names of
the PDK's Liberty files. The flow treats these modules as black boxes in
favour of the Liberty views.

A unit made mostly of macros needs a lower utilization than the default 40%,
or the macro placer finds no room (`make synth UNIT=msv_ram_1p
CORE_UTILIZATION=5`). At the floorplan the hold slack from input ports to
macro pins is -20 ps at both corners. That is left to the hold repair after
clock tree synthesis.
