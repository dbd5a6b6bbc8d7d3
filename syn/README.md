# Synthesis

Every unit is synthesized with the stock OpenROAD flow scripts on ASAP7 from
one configuration (`config.mk`) and one constraint file (`constraint.sdc`).
The unit is picked by its module name and the build by the name of its file
list in `rtl/builds/`, so `make synth UNIT=msv_fp_div` synthesizes the divider
of the default build. Results go to `build/syn/<build>/<unit>/`, one line per run
is appended to `build/syn/<build>/results.txt`, and nothing from there is
committed.

| Target | What it runs |
|---|---|
| `make synth UNIT=<module> [BUILD=<build>]` | Yosys, then the floorplan step, then `sta.tcl` on the floorplanned netlist |
| `make synth UNIT=<module> SYN_STAGE=synth` | Yosys, then `sta.tcl` on the synthesized netlist |
| `make synth UNIT=<module> KEEP=1` | Yosys with the unit's kept blocks as black boxes, `cut.tcl`, then `sta.tcl` on the cut netlist |
| `make synth-ops` | every FP operator, floorplan level, with the speed ABC script |
| `make synth-units` | every unit of the default build (`SYN_UNITS`), synthesized netlist, area ABC script |
| `make synth-join UNIT=<wrapper>` | the netlists of `SYN_JOIN_<wrapper>` joined under `syn/<wrapper>.v`, then `sta.tcl` |
| `make synth-hold UNIT=<module>` | the worst hold path from a register and the count of failing hold endpoints from input ports, on a netlist of `make synth` |
| `make synth-netlist UNIT=<module>` | Yosys alone, for `make synth-abstract` |
| `make synth-abstract UNIT=<module> [ABSTRACTS=1]` | `hier.tcl` on the unit's synthesized netlist, or with `ABSTRACTS=1` Yosys with the unit's children as black boxes and `hier.tcl` with their abstracts (section Hierarchical timing) |
| `make synth-hier` | every level of the default build bottom up, from the operators to msv_top |

None of these is part of CI. `SYN_LOCK` puts a command prefix in front of the
timing step and `SYN_LOCK_SYNTH` in front of the Yosys step, such as a lock
shared with other large jobs, and `SYN_CAP` in front of every Yosys and
OpenROAD step, such as `timeout 90m`. A run with kept blocks writes to
`build/syn/<build>/<unit>-kept/` and a run over abstracts to
`build/syn/<build>/<unit>-hier/`, so neither overwrites the flattened run
of the same unit. `SHARE=0` skips the resource sharing pass of Yosys (section
Flattened runs dropped). `ABC_AREA=1`
selects the flow's one-pass area mapping script instead of the five-pass
speed script, which took most of a seven-minute run on the 82,000-cell
Householder store. The area script's netlists are usually a little slower. A unit that is instantiated
with other parameters than its defaults is synthesized at its largest
instance (`SYN_PARAMS_<unit>` in `rules.mk`, so msv_xbuf is built with the
4,096 words of the U export).

## Constraints and timing

The constraints give one 3,000 ps clock on `clk`. Every other input has a
maximum delay of 300 ps and a minimum of 30 ps, and every output the same,
because the ports of a unit are registered on the far side. The port delays
count from the clock at one of the block's own registers
(`-reference_pin`), because the far-side flops hang on the same clock tree.
The reference is the first register that OpenSTA lists, and OpenSTA counts a
macro with a clock-to-output arc as a register. In msv_reflstore and msv_xbuf
it is the read clock of the macro of bank 0, column 0. Synthesis has ideal
clocks, where that pin's clock arrives with the port's, and no wire
parasitics, so its figures are optimistic compared with a placed and routed
block. After clock tree synthesis the reference matters. Counted from the
clock port, every input of msv_dma_rd arrived a whole tree delay before the
clock reached its flops, 2,366 flops missed hold by up to 184.1 ps, and
hold repair stopped at its buffer limit (`RSZ-0060`) after 3,668 buffers.
Counted from a flop's clock pin, the same block had no hold violation after
clock tree synthesis.

The timing script adds the only timing exception, a false path from `rst_n`,
because the reset net is not buffered before placement. The reset's recovery
and removal checks therefore belong to the placed design. Synthesis leaves
high-fanout nets unbuffered, and one gate driving a few thousand pins then
dominates every report. The timing script therefore buffers them with the
gain-based `repair_design -pre_placement` (the flow buffers again after global
placement) before it reports the worst setup and hold path at the slow (WC)
and fast (BC) corners. It restructures no logic.

Every -20.0 ps hold figure in the tables below is an input port wired
straight to a macro pin. Only the runs of `make synth` and the older rows
of the abstract runs show it, because `hier.tcl` now puts a buffer on every
port of a block (section Hierarchical timing), so the same path passes
through one buffer and its tree there and meets hold. The `fakeram7` and `fakeregfile` Liberty models give
every input pin a flat 50 ps hold time, the same at both corners and for any
slew, and the constraints give an input 30 ps of minimum delay, so a port with
no gate between it and the macro misses by 20 ps. In msv_reflstore, for
example, the worst hold path at both corners runs from `back_refl_rd_addr[0]`
to `raddr_in[0]` of a `fakeregfile_128x64` through no cell at all.
`make synth-hold UNIT=msv_reflstore SYN_STAGE=synth` finds 2,496 endpoints
with negative hold slack from input ports on the same netlist. These are the
7 read address, 7 write address and 64 write data pins of each of the 32
macros, which the ports drive directly. The enables pass through the bank
decode and meet, and the worst hold path from a register has +102.6 ps at the
slow corner and +49.8 ps at the fast one.

In the assembled design these pins are driven by registers of the
neighbouring unit. A `DFFHQx4` has about 43 ps from clock to output at the
fast corner in these reports (88 ps at the slow one), still short of the
50 ps when it drives a macro pin directly, so a few ps of hold remain to be
fixed there too. That is the job of the timing repair after clock tree
synthesis (`repair_timing` in the flow's CTS step, which repairs setup and
hold), which adds delay buffers in front of the pins with the real clock
skew known. `slack.py` therefore fails a run on negative setup slack only.
While the input delays were counted from the clock port, the layouts of
msv_reflstore and msv_xbuf missed hold on every input by about the
insertion delay of their trees (0.4 to 0.9 ns), far more than the repair
could buffer. Counted from a register clock pin, the hold repair after
clock tree synthesis finishes in both blocks, although their macros still
see up to 530 ps of skew among themselves (section Results).

## Memories

The RAM wrappers keep arrays of up to `FLOP_MAX_BITS` bits (4,096 by default,
the flow's own limit) in flops and tile larger ones from one macro size,
picked from the depth. The read data of a depth-tiled array is selected by the
bank of the last read. Simulation uses the flop model unless `MSV_RAM_MACROS`
is defined, and `make fpu-test` checks the tiled macro model against it for
every macro and for the lane bank shape of the Householder store (17 × 64).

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

The register file macros have a write mask, which is tied to all ones. Their
read data appears one cycle after the read, like the flop model's, and a read
of the address being written returns the old word in both, so moving an array
onto macros changes no schedule. The simulation models in `rtl/common/` are
our own and follow the pin names of the PDK's Liberty files. The flow treats
these modules as black boxes in favour of the Liberty views.

The Householder working matrix and the lane store of msv_back are many small
lane banks, each read and written once a cycle by its lane, which is exactly
the port set of a 1R1W register file. Each bank is below 4,096 bits, so those
two stores pass `FLOP_MAX_BITS = 0` to put every bank on a macro. The Gram
writes and the stage's own row writes go to different job banks, so no lane
bank ever sees two writes in one cycle.

Macros per unit on the default build, counted in the synthesis reports where
the unit was synthesized:

| Unit | Array | Macros |
|---|---|---|
| msv_hh (msv_hh_store) | 2 job banks × 32 lane banks of 17 × 64 | 128 × `fakeregfile_32x46` |
| msv_reflstore | 4 slots of 1,024 × 64 | 32 × `fakeregfile_128x64` |
| msv_back (msv_back_store) | 32 lane banks of 32 × 64 | 64 × `fakeregfile_32x46` |
| msv_chbuf | 8 granules × 4 parts of 32 × 256 | 32 × `fakeram7_64x256` |
| msv_xbuf (U export) | 2 banks × 4 lanes of 1,024 × 64 | 64 × `fakeregfile_128x64` |
| msv_ubuild | 32 lanes of 192 × 64, 4 pack buffers of 64 × 256 | 48 × `fakeregfile_128x64`, 16 × `fakeregfile_64x64` |
| msv_dc_engine (msv_dc_outbank) | 66 × 1,024 | 16 × `fakeregfile_128x64` |
| msv_dc_engine (msv_dcvec lane RAMs) | per lane: Q of 64 × 32, two U copies of 32 × 32 | 32 × `fakeregfile_64x64`, 64 × `fakeregfile_32x46` per engine (1 and 2 in each synthesized msv_dcvec_lane) |

The msv_dcvec lane RAMs are below the wrapper's flop limit, so they pass
`FLOP_MAX_BITS(0)` as the lane banks of msv_hh_store and msv_back_store do,
because together they hold 131 kbit per engine. The four group buffers of
msv_ubuild (2,048 bits each) are still flops. The wrapper rules give the V
RAMs of msv_ubuild two `fakeregfile_128x64` tiles each (64 in all), but lanes
0 to 15 never address the third slot, so synthesis removes their second tile
and 48 remain.

## Hierarchical timing

The design is far too large to synthesize flat (section Flattened runs
dropped), so we time it as is usual for a design of this size,
bottom up, one level at a time. Every distinct block is synthesized once, at
its largest instance, and timed on its own with the usual port budgets by
`hier.tcl`. The same script then writes a Liberty abstract of the block for
each corner with OpenSTA's `write_timing_model`, holding the setup and hold
time of every input against the clock, the clock-to-output delay of every
output and every combinational arc from an input to an output. It also
writes a LEF view with the block's pins, because OpenROAD links an instance
only against a LEF master. Both go to `build/syn/<build>/abstract/`.

A parent is synthesized with its children as black boxes (`make
synth-abstract UNIT=<parent> ABSTRACTS=1`, children listed in
`SYN_HIER_BLOCKS_<parent>` in `rules.mk`), which slang then leaves
unelaborated, and timed with the abstracts in their place. A path from a
register in one child through the parent's logic into a register of another
child is therefore timed with the children's own clock-to-output and setup
times instead of a 300 ps port budget. The parent writes its own abstract
for the level above. Each path is timed at the lowest level that holds both
of its ends: a path inside a block in the block's own run, and a path into,
out of or between blocks at their parent. `SYN_HIER_THROUGH=1` adds the worst
path through the pins of each kind of child, which is slow on a parent with
many child pins.

Before the block's figure and its abstract, `hier.tcl` puts a buffer
(`BUFx2`) on every input and output port with `buffer_ports`, and then runs
the same pre-placement buffering as `sta.tcl`. The parent drives an input
pin through real wires, so the pin must present one buffer's load. Without
that buffer an input pin of the abstract carried the whole load that the
port drives inside the block, because a block's run drives its inputs from
ideal ports and `repair_design` never buffers a net driven by one. That was
up to 212 fF, many times the largest load of an output table, and it made
msv_top miss 3 ns by 2.7 ns (section Whole design). An output pin gets a
driver of its own in the same way, so its delay in the abstract does not
depend on loads inside the block. The buffer in front of a macro pin also
puts a gate on the input-to-macro hold paths of the block's own run.

The abstracts are written with zero input and output delay at the block's
pins, because the budgets belong to the parent, after that buffering. The
setup and hold value of an input is one number, not a table over the input
slew, and an output's delay depends on its load only. The cell count, area
and macro count of a parent include every child with its own totals
(`<block>.txt` beside the abstract), so the figure of msv_top is that of
the whole design. The cell counts and areas are taken before the buffering,
so they leave out the port buffers and the buffer trees.

| Level | Blocks | Netlist |
|---|---|---|
| Operators | the eight FP32 operators | flattened, speed ABC script |
| Blocks | msv_dcsec_lane, msv_dcvec_lane, msv_dc_lane_ops, msv_hh_lane, msv_hh_scalar, msv_hh_store, msv_back_lane, msv_back_sort, msv_back_store, msv_gram_lane | flattened with their own operators, area script except msv_dcvec_lane and msv_hh_store |
| Units | msv_regs, msv_reflstore, msv_chbuf, msv_dma, msv_cmd | flattened, area script |
| Units over abstracts | msv_gram, msv_ubuild, msv_hh, msv_back | their blocks and FP operators as abstracts, area script |
| Engine | msv_dc_engine over its three lane blocks, then msv_dc over its two engines | area script |
| Whole design | msv_top over its units | the three msv_xbuf instances stay in the netlist of msv_top, because they differ in size |

`make synth-hier` runs the levels in this order (`SYN_HIER_LEAVES`, then
`SYN_HIER_PARENTS`) and collects one line per block in
`build/syn/<build>/hier.txt`. A single block is run as `make synth-netlist
UNIT=<block>` and `make synth-abstract UNIT=<block>`, and a parent as `make
synth-abstract UNIT=<parent> ABSTRACTS=1` once its children have abstracts.
`SYN_REUSE_NETLIST=1` times the netlists already in `build/syn/<build>/`
again without Yosys, for a change to the timing script alone. With `make
synth-hier` it skips `make synth-netlist` for the leaves, and with `make
synth-abstract ABSTRACTS=1` the synthesis of the parent. Nothing checks that
the RTL of those netlists is still the RTL of the clone, so it is only
for an RTL that has not changed since they were written.
The lane parameters of msv_gram (ACC_W) and msv_back (Y_DELAY, TAP_W) are the
module defaults at the default build, so the lanes' abstracts fit their
instances.

The reset is the one path that no level times. Each block's own run puts a
false path on its `rst_n` input, so its abstract has no arc on that pin, and
the release of the synchronized reset from `msv_reset_sync` into the units
is not timed at msv_top either. Its recovery and removal checks belong to the
placed design (section Constraints and timing).

### Flattened runs dropped

The flattened K_MAX 8 design (`make synth-top`) stopped in Yosys twice, after
70 minutes in the SAT-based resource sharing pass and, with `SHARE=0`, at
12.2 GB in the `opt` pass before ABC. The flattened msv_gram alone needed
13.3 GB in ABC, and the flattened msv_dc_engine did not leave the coarse
passes in 21 minutes. The K_MAX 8 run with kept blocks timed no path that
starts inside a kept block, because the input delays on its 160,772 kept
pins never finished their first timing update. The hierarchical runs time
the same paths at the full size, and none of their jobs is larger than the
largest block, so `make synth-top` and the kept list of msv_top were
removed. `KEEP=1` and `make synth-join` remain for the figures below that
were measured with them.

## FP32 operators

Measured with `make synth-netlist UNIT=<operator>` and `make synth-abstract
UNIT=<operator>` (the operator level of `make synth-hier`), speed ABC script,
synthesized netlist after the port buffers and the buffering of `hier.tcl`.
The rows are from `make synth-hier` at commit 91d9b34. Slack in ps, area in
µm² from the Liberty cell areas.

| Operator | Latency | Cells | Area | WC setup | WC hold | BC setup | BC hold | Target | Commit |
|---|---|---|---|---|---|---|---|---|---|
| `msv_fp_add` | 2 | 2,110 | 237 | 1178.7 | 46.3 | 2002.6 | 33.6 | `synth-abstract` | 91d9b34 |
| `msv_fp_mul` | 2 | 4,458 | 538 | 1204.6 | 44.8 | 1992.8 | 33.3 | `synth-abstract` | 91d9b34 |
| `msv_fp_cmac` | 6 | 23,871 | 2,855 | 609.5 | 46.4 | 1731.1 | 45.5 | `synth-abstract` | 91d9b34 |
| `msv_fp_div` | 8 | 9,573 | 1,230 | 893.3 | 38.2 | 2021.0 | 30.8 | `synth-abstract` | 91d9b34 |
| `msv_fp_recip` | 8 | 9,542 | 1,229 | 878.6 | 38.2 | 2021.1 | 30.8 | `synth-abstract` | 91d9b34 |
| `msv_fp_sqrt` | 8 | 8,749 | 1,100 | 710.7 | 38.2 | 1949.0 | 30.8 | `synth-abstract` | 91d9b34 |
| `msv_fp_i2f` | 2 | 1,312 | 154 | 2083.0 | 38.2 | 2417.2 | 30.8 | `synth-abstract` | 91d9b34 |
| `msv_fp_f2i16` | 2 | 616 | 74 | 2094.8 | 46.0 | 2421.5 | 33.5 | `synth-abstract` | 91d9b34 |

Every operator meets 3 ns at both corners. These figures are on the
synthesized netlist and lie below those of the floorplanned netlist that
`make synth-ops` times (by 17 to 281 ps before the port buffers, which add
up to 35 ps to a path from an input), because the floorplan step of the flow
also repairs setup timing (`repair_timing -setup`) by sizing and swapping
cells. The worst path of the complex multiply-add runs from an input port
into a multiplier, because each operand feeds two multipliers.

Each corner is timed in a session of its own, as for every abstract. The
earlier run of commit 2144960 loaded both corners in one session and gave
the same slow-corner figures, but fast-corner setup figures 2 to 37 ps lower.

## Blocks of the default build

Slack is in ps and area in µm² including macros. WC is the slow corner and BC
the fast one, and the target is positive setup slack at both corners at
3,000 ps. Every row comes from `make synth-netlist UNIT=<block>
ABC_AREA=<0 or 1>` and `make synth-abstract UNIT=<block>` (the block level of
`make synth-hier`), here from `make synth-hier` at commit 91d9b34.
msv_dcvec_lane and msv_hh_store are mapped with the speed ABC script, the rest
with the area script. The cell counts leave out the macros.

| Block | Cells | Area | Macros | WC setup | WC hold | BC setup | BC hold | Target | Commit |
|---|---|---|---|---|---|---|---|---|---|
| msv_dcsec_lane (32 per engine) | 23,694 | 2,512 | 0 | 1427.0 | 44.9 | 1931.2 | 33.1 | `synth-abstract` | 91d9b34 |
| msv_dcvec_lane (32 per engine) | 87,659 | 8,915 | 3 | 1497.7 | 61.1 | 1996.3 | 18.4 | `synth-abstract` | 91d9b34 |
| msv_dc_lane_ops (32 per engine) | 43,371 | 4,946 | 0 | 878.6 | 38.2 | 1870.1 | 30.8 | `synth-abstract` | 91d9b34 |
| msv_hh_lane (32) | 72,015 | 7,993 | 0 | 952.5 | 38.2 | 1865.3 | 30.8 | `synth-abstract` | 91d9b34 |
| msv_hh_scalar | 92,009 | 11,069 | 0 | 826.4 | 38.2 | 1880.9 | 30.8 | `synth-abstract` | 91d9b34 |
| msv_hh_store | 81,978 | 19,977 | 128 | 1967.4 | 75.4 | 2317.5 | 29.4 | `synth-abstract` | 91d9b34 |
| msv_back_lane (32) | 57,569 | 6,746 | 0 | 1138.6 | 38.2 | 1951.0 | 30.8 | `synth-abstract` | 91d9b34 |
| msv_back_sort | 104,053 | 12,233 | 0 | 1558.2 | 38.2 | 2159.1 | 30.8 | `synth-abstract` | 91d9b34 |
| msv_back_store | 62,144 | 12,173 | 64 | 2005.9 | 65.9 | 2219.5 | 23.0 | `synth-abstract` | 91d9b34 |
| msv_gram_lane (64) | 19,351 | 2,049 | 0 | 1816.7 | 104.8 | 2436.5 | 51.4 | `synth-abstract` | 91d9b34 |

Every block meets 3 ns at both corners on its own. The input-to-macro
hold paths of the stores, which missed by 20 ps without a gate in front of
the macro (section Constraints and timing), now pass through the port
buffer and its tree and meet. The port buffers cost the blocks up to 57.9
ps of slow-corner setup slack (msv_dcsec_lane), on paths that start at an
input. The merge lane grew by 7,200
cells and 630 µm² with the pair select tree (section D&C engine). The worst
slow-corner paths of the Householder lane and the back-transform lane run
from an input port into the first stage of a multiplier, and that of the
scalar chain lies inside the leading square root.

msv_back_sort is listed on its own because its network has two comparator
stages per register and was the suspected critical path of msv_back. It
meets 3 ns with 1,559 ps to spare at the slow corner, so the network keeps
its register placement and `lat_back` is unchanged.

## Units of the default build

The flattened units come from `make synth-netlist UNIT=<unit> ABC_AREA=1`
and `make synth-abstract UNIT=<unit>`, the units over abstracts from `make
synth-abstract UNIT=<unit> ABSTRACTS=1 ABC_AREA=1` once the abstracts of
their blocks and operators were written, one corner per session. The cells
and area of a unit over abstracts include its blocks. The U export buffer
stays in the netlist of msv_top. Its row is from `make synth UNIT=msv_xbuf
SYN_STAGE=synth ABC_AREA=1`, and its cell count includes the macros.

The rows of commit 91d9b34 are from `make synth-hier` on that commit. Against
commit b955d07, msv_cmd has 350 cells and 65 µm² more and 46.4 ps more
slow-corner slack (section msv_cmd by sub-block). msv_back and msv_ubuild,
whose write word enables are reset since commit 9ff5d35, have 13 and 527
cells fewer, msv_back has 807.9 ps of slow-corner setup slack instead of
797.3 ps, and msv_ubuild 67.0 ps of slow-corner hold instead of 71.9 ps. The
other units came out the same.

| Unit | Cells | Area | Macros | WC setup | WC hold | BC setup | BC hold | Target | Commit |
|---|---|---|---|---|---|---|---|---|---|
| msv_regs | 8,151 | 1,042 | 0 | 1806.9 | 52.8 | 2124.9 | 38.9 | `synth-abstract` | 91d9b34 |
| msv_reflstore | 4,606 | 9,292 | 32 | 2256.5 | 67.6 | 2399.0 | 25.9 | `synth-abstract` | 91d9b34 |
| msv_chbuf | 74,685 | 58,600 | 32 | 2286.5 | 44.0 | 2485.0 | 30.9 | `synth-abstract` | 91d9b34 |
| msv_dma | 70,788 | 9,735 | 0 | 1246.4 | 50.8 | 1997.9 | 35.6 | `synth-abstract` | 91d9b34 |
| msv_cmd | 129,758 | 16,963 | 0 | 942.2 | 41.6 | 1723.8 | 33.8 | `synth-abstract` | 91d9b34 |
| msv_xbuf, U export (4,096 words) | 10,155 | 18,757 | 64 | 2271.6 | -20.0 | 2412.3 | -20.0 | `synth` | 7fc9d0b |
| msv_gram, over abstracts | 1,304,907 | 139,397 | 0 | 2015.0 | 38.2 | 2370.5 | 30.8 | `synth-abstract ABSTRACTS=1` | 91d9b34 |
| msv_hh, over abstracts | 2,637,076 | 304,851 | 128 | 554.3 | 66.9 | 1824.5 | 33.1 | `synth-abstract ABSTRACTS=1` | 91d9b34 |
| msv_back, over abstracts | 2,489,909 | 297,382 | 64 | 807.9 | 71.4 | 1955.5 | 32.7 | `synth-abstract ABSTRACTS=1` | 91d9b34 |
| msv_ubuild, over abstracts | 1,083,108 | 146,224 | 64 | 448.4 | 67.0 | 1774.0 | 10.4 | `synth-abstract ABSTRACTS=1` | 91d9b34 |

Every unit meets 3 ns at both corners on its own. msv_gram, msv_hh and
msv_back are timed over abstracts, with every path between their blocks
timed at the unit. Their worst paths at both corners:

| Unit | From | Through | To |
|---|---|---|---|
| msv_gram | job input `cmd_gram_job[73]` | job decode | job entry register `entries[9]` |
| msv_hh | job size register `job_k[0]` | job size decode | lane 0's `first_op[0]`, whose abstract needs 1,748 ps of setup |
| msv_back | job size register `job_k[2]` | job size decode, then lane 26's combinational arc to `out_leaf[59]` (192 ps) | leaf adder 13 of the lane tree (`u_tree.g_level[0].g_node[13].u_add_im`), 1,521 ps of setup |

The msv_gram path is the one the kept-block run found (2,046.1 ps there,
2,015.0 ps now with the port buffers), so no path between a Gram lane and
the rest is slower. The msv_hh and msv_back
paths both end in a block whose first stage is a multiplier or an adder, and
the block's setup value holds most of that stage.

The worst path of msv_dma runs from the export abort mask
(`cmd_dma_exp_abort_banks[4]`) into the write scheduler's entries at both
corners, through 39 gates, as it did at commit b183a18 (1,257.7 ps) before
a column-first export set up its first column when the request is taken.
The worst path of msv_cmd is the timebase passed through to the register
block (`timebase[38]` to `cmd_regs_stat[34]`, 41 gates with the port
buffers), a path between two ports that the 300 ps budgets on both ends
dominate. msv_chbuf has 190 cells fewer since the
slice of a row to K_MAX × 32 bits moved in front of its read data
registers, although at the default build the slice keeps all 1,024 bits
of the row. Its worst path runs from the write valid into the chip enable (`ce_in`)
of a `fakeram7_64x256`. The worst paths of msv_regs (an APB address into `apb_prdata`) and
msv_reflstore (the bank of the last read into the read data) end at output
ports.

msv_ubuild is timed over the abstracts of its 174 FP operators, and its
worst path runs from the read flag of a V RAM in lane 17 into the complex
multiply-add of lane 15, a path between two operators through the unit's own
logic. Over operator abstracts written one corner per session its fast-corner
slack is 22 ps more than over those of commit 2144960, which had both
corners loaded, and its slow-corner figure is the same. Its worst hold path
at the fast corner (+10.4 ps) runs from a beat register of the pack buffers
through one buffer into the write data of a `fakeregfile_64x64`.

### msv_cmd by sub-block

The sub-blocks of msv_cmd are sized in a run with the hierarchy kept, `make
synth UNIT=msv_cmd SYN_STAGE=synth ABC_AREA=1 SYN_HIER=1
SYN_DIR=build/syn/default-subblocks`, whose statistics list each
sub-block's own cells and area (`reports/asap7/msv_cmd/base/synth_stat.txt`
in the run's folder). Such a run needs a `SYN_DIR` of its own, because its
folder has the name of the flattened run's, and the flow takes a netlist
already there as up to date. Nothing is optimized across the sub-block
boundaries, so the total lies above the flattened figure of the table above.
msv_cmd_admit and msv_cmd_jobs are given without the sub-block they contain
(msv_cmd_calc and msv_cmd_exports). Area in µm².

| Sub-block | Cells, 55b1b5a | Area, 55b1b5a | Cells, 91d9b34 | Area, 91d9b34 |
|---|---|---|---|---|
| msv_cmd, own logic | 521 | 69 | 521 | 68 |
| msv_cmd_time | 5,144 | 627 | 5,144 | 627 |
| msv_cmd_fetch | 24,065 | 3,071 | 24,204 | 3,082 |
| msv_cmd_admit, without msv_cmd_calc | 42,985 | 5,014 | 41,730 | 4,896 |
| msv_cmd_calc | 11,423 | 1,423 | 11,423 | 1,423 |
| msv_cmd_jobs, without msv_cmd_exports | 42,780 | 6,572 | 43,627 | 6,584 |
| msv_cmd_exports | 23,017 | 2,700 | 22,996 | 2,690 |
| msv_cmd, whole | 149,935 | 19,476 | 149,645 | 19,370 |

Commit 91d9b34 changed msv_cmd_exports, msv_cmd_jobs, msv_cmd_fetch and
the own logic of msv_cmd. msv_cmd_admit is the same RTL in both columns and
still moved by 1,255 cells (2.9 %), so a difference of a few percent
between two such runs is the mapping's and not the RTL's. The job table is
the largest sub-block, at 34 % of the area, followed by admission at 25 %,
fetch at 16 % and the export trackers at 14 %. The calculator's 1,011 flops
(369 µm²) include the 710 of the schedule it hands to admission. The worst
slow-corner path of the run lies in the calculator, from a descriptor field
(`u_calc/desc_q[45]`) into that schedule (`calc_admit_sched[616]`), with
1,095.5 ps.

The three changed sub-blocks were also synthesized and timed alone,
flattened, with `make synth UNIT=<block> SYN_STAGE=synth ABC_AREA=1` on
both commits. msv_cmd_jobs holds msv_cmd_exports here. These runs have no
port buffers, so the hold figures are those of an input port that drives a
flop directly (`timebase` into the timebase history of the export trackers,
and into the horizon register of fetch).

| Block | Cells | Area | WC setup | WC hold | BC setup | BC hold | Target | Commit |
|---|---|---|---|---|---|---|---|---|
| msv_cmd_exports | 23,068 | 2,691 | 1577.1 | 12.6 | 2083.8 | 22.1 | `synth SYN_STAGE=synth ABC_AREA=1` | 55b1b5a |
| msv_cmd_exports | 23,300 | 2,723 | 1635.3 | 12.6 | 2106.3 | 22.1 | `synth SYN_STAGE=synth ABC_AREA=1` | 91d9b34 |
| msv_cmd_jobs | 61,135 | 8,538 | 1610.7 | 12.6 | 2163.1 | 22.1 | `synth SYN_STAGE=synth ABC_AREA=1` | 55b1b5a |
| msv_cmd_jobs | 60,951 | 8,530 | 1592.0 | 12.6 | 2154.8 | 22.1 | `synth SYN_STAGE=synth ABC_AREA=1` | 91d9b34 |
| msv_cmd_fetch | 23,656 | 3,030 | 1254.5 | 25.4 | 1846.6 | 26.7 | `synth SYN_STAGE=synth ABC_AREA=1` | 55b1b5a |
| msv_cmd_fetch | 24,240 | 3,088 | 1236.9 | 25.4 | 1840.7 | 26.7 | `synth SYN_STAGE=synth ABC_AREA=1` | 91d9b34 |

Every block meets 3 ns at both corners with at least 1,236 ps to spare. The
worst slow-corner path is of the same kind on both commits. In
msv_cmd_exports, and in msv_cmd_jobs, which holds it, the path runs from
`time_now` through the reservation end check of a tracker into the
write-back cycle of a slot (`wb_cycle_q`). In fetch it runs from the ring
configuration (`regs_cmd_cfg`) to the output `fetch_admit_refilling[0]`.
Flattened, the export trackers grew by 232 cells (1.0 %) with the tracking
of a stale request, and the run with the hierarchy kept shows no growth
beyond its spread. The fetch change removes one gate and one output, so its
584 more cells are the mapping's variation.

### Units with kept blocks (older commits)

The units over abstracts in the table above replace the figures of this
section for msv_hh, msv_gram and msv_back. They are kept for the method and
for the comparison.

A unit whose lanes are too large to flatten is synthesized with `make synth
UNIT=<unit> KEEP=1 ABC_AREA=1`. The blocks listed in `SYN_KEEP_<unit>` in
`rules.mk` (the unit's lane, its stores and scalar chain, and every FP
operator) are black boxes in Yosys, which maps only the rest of the unit.
`cut.tcl` then turns each kept instance into ports of the unit (Yosys
`expose -evert`), and `sta.tcl` times that netlist with the usual 300 ps on
every port. The unit's area is the rest plus each kept block's own figure
times its count.

A path from a register inside a kept block is timed as if that register's
output arrived 300 ps after the clock, which is later than any clock-to-output
delay, so those figures are pessimistic. A path from the rest into a kept
block is timed in two halves, each allowing 300 ps for the other. Such a path
meets 3 ns if the slack of the rest's half plus the worst slack of the block
is at least 2,400 ps. `sta.tcl` reports the worst path into and out of the
kept blocks (`kept_to`, `kept_from`) for that check.

These are the latest figures of msv_hh, msv_gram and msv_back, which were
not run over abstracts yet. The msv_hh and msv_gram figures are
for commit d3792cb and the msv_back figure for commit c07e00c. The lane, store, scalar chain and operator figures come from the
tables above, because those modules are unchanged since the commit they were
measured on. Rest cells do not count the kept instances.

| Unit | Kept blocks | Rest cells | Rest area | Unit area | WC setup | WC hold | BC setup | BC hold |
|---|---|---|---|---|---|---|---|---|
| msv_hh | 32 × msv_hh_lane, msv_hh_store, msv_hh_scalar, 62 × msv_fp_add | 27,477 | 3,310 | 304,692 | 1921.2 | 12.6 | 2221.6 | 22.1 |
| msv_gram | 64 × msv_gram_lane, 2 × msv_fp_i2f | 63,819 | 7,941 | 139,385 | 2046.1 | 11.1 | 2382.0 | 20.0 |
| msv_back | 32 × msv_back_lane, msv_back_sort, msv_back_store, 62 × msv_fp_add, 67 × msv_fp_mul, msv_fp_recip, msv_fp_sqrt | 33,720 | 3,978 | 297,325 | 2004.1 | 11.1 | 2268.4 | 20.0 |

Slack is that of the rest, in ps. The unit areas add the operators at their
`make synth-ops` areas (speed script), because the operators were not run
again with the area script. The msv_hh and msv_gram runs reached their
20-minute and 5-minute limits in the extra path reports, after the four
corner reports, so `slack.py` wrote no results line and the slack figures
are read from `sta.log`. `sta.tcl` now reports the named paths before the
slow `kept_from` and `kept_to` reports. The msv_back run finished every
report.

The rest of msv_hh is the reflector blocks, the selects of the lane outputs
and the lane tree without its adders, about 1 % of the unit, and its 32
lanes are 256,000 µm². Counted the same way msv_hh has about 2.6 million
cells and msv_gram about 1.3 million. The rest of msv_gram is mostly its row
and column registers, and its worst path runs from the job input port into
them.

The worst path of the msv_hh rest runs from the step counter to the reflector
store address (`step_q` to `hh_refl_wr_addr`). The select of the lane
outputs onto `hh_dc_wr_data` lies wholly in the rest, from the lanes'
registered operator outputs to the port, so it meets 3 ns with at least
1,921 ps at the slow corner and 2,222 ps at the fast one. Its own report
and the `kept_from` and `kept_to` reports were cut off when the run reached
its 20-minute limit during the first of them. The worst slack of the rest
bounds every path into or out of a kept block: 1,921 ps plus the worst
block, the scalar chain at 826 ps, is 2,747 ps, above the 2,400 ps needed.
The same bound holds for msv_gram (2,046 ps plus 1,817 ps for the Gram
lane). A path that passes through the rest from one kept block into
another is not covered by this bound. The msv_gram run reached its time
limit in the `kept_to` report, after the `kept_from` one (2,379 ps at the
slow corner).

The worst path of the msv_back
rest runs from the job size to the pass span register (2,004 ps at the slow
corner), and with its slowest kept block, the square root at 992 ps, it is
above 2,400 ps. Its worst path into a kept block runs from the column
register to the store's read address (2,111 ps). Its worst path out of a
kept block is the sort network's index into the same address
(`u_sort.out_index` to `u_store.rd_addr`, 2,118 ps), a path from one kept
block through the rest into another, which the bound does not cover. It has
282 ps of logic in the rest.

## D&C engine

The lanes hold no FP operator of their own. Each forms the operator
requests of its unit from its registered decode and the cross-lane buses,
and msv_dc_lane_ops selects between the two units' requests into its six
adders, three multipliers, divider and square root. The lanes decode their
requests one cycle ahead from the sequencer's `ahead` output, so the
control word reaches no operator request within its cycle, and
`msv_dc_decode_chk` checks every registered field against the value formed
from the current state. The requests themselves are not registered before
the operator set, so a path from a cross-lane bus through a lane's request
select into an operator's first stage must fit in one cycle.

`make synth-join UNIT=msv_dc_slice` joins the three lane netlists as one
lane slice of the engine is wired (`msv_dc_slice.v`) and times them as one
flattened netlist. The lane index is a port of the lane runs and of the
slice with the usual 300 ps input delay, although the engine ties it to a
constant. On the RTL of commit 2144960 the slice meets 3 ns at both corners:

| Slice | Cells | Area | WC setup | WC hold | BC setup | BC hold |
|---|---|---|---|---|---|---|
| msv_dc_slice | 156,676 | 16,522 | 62.5 | 30.6 | 1431.7 | 22.2 |

| Slice paths | WC setup | BC setup |
|---|---|---|
| from `ctrl` | 1575.1 | 2143.0 |
| from `ahead` | 1672.2 | 2204.6 |
| from `pole` | 404.5 | 1611.1 |
| from `weight` | 485.2 | 1651.2 |

The worst path now starts at a live flag (`live[1]`), runs through the
solver lane's request select and ends in the first stage of the solver's
adder 0 (`u_ops.u_ops.g_add[0].u_add.stage_s1[19]`). The run was stopped
after the path reports above, so the paths from `live`, `q_rd_data` and
`lane` have no figure of their own, and `slack.py` wrote no results line.
The same slice timed with the three lanes' abstracts in place of their
netlists gave +66.7 ps at the slow corner on the same path, 4 ps more than
the flattened netlist. The wrapper now follows the merge lane's eight live
copies and the solver lane's single rho, and the slice was not run again on
them.

Before, the slice missed by 24.7 ps (commit 6dbacb8), on a path from a live
flag through the merge lane's close-pole pair pick, whose one-hot select
and its fan-out buffers to 64 operand bits took about 980 ps, into the
shared adder 2. The merge lane now picks the pair through a tree of 2:1
selects (`msv_dcvec_select`). For the left member a node takes its upper
child's pick when the upper child holds a live lane of the left half, and
otherwise the lower child's, and the right member mirrors this, so each
level waits only for the OR of its own live flags. No cycle of the schedule
moved. The checker `msv_dcvec_select_chk` compares the picked pair, its
poles and its weights with the last and first live positions of the tree
group formed from the current state. `make dc-test-k8-*` passes with it on
commit 29d35fd, and `make dc-test-default-*` passed with the same check in
its earlier place on commit 2144960 and was not run again. Earlier versions missed by 559 ps with no decode registered
(commit c07e00c) and by 163.1 ps with only the solver's decode registered
(commit bcdf15e).

msv_dc_engine is timed over the abstracts of its 32 solver lanes, 32 merge
lanes and 32 lane operator sets (`make synth-abstract UNIT=msv_dc_engine
ABSTRACTS=1 ABC_AREA=1`). Its rest is the sequencer, the output bank with
its 16 `fakeregfile_128x64` macros, the row permutation onto the output
bank and the cross-lane wiring. For the two newer rows the lane abstracts
were made on the RTL of the row's commit with `make synth-netlist` and
`make synth-abstract`, one corner per timing session. On the shared
machine Yosys took 13 and 22 minutes for the engine with the lanes as black
boxes, and each timing session about 10. The figures count the whole
engine, lanes included, and msv_dc holds two engines.

| Unit | Cells | Area | Macros | WC setup | WC hold | BC setup | BC hold | Target | Commit |
|---|---|---|---|---|---|---|---|---|---|
| msv_dc_engine | 5,149,689 | 546,332 | 112 | -346.2 | -20.0 | not run | not run | `synth-abstract ABSTRACTS=1` | 2144960 |
| msv_dc_engine | 5,143,391 | 546,394 | 112 | -215.5 | -20.0 | 1468.7 | -20.0 | `synth-abstract ABSTRACTS=1` | 6600b51 |
| msv_dc_engine | 5,086,975 | 541,553 | 112 | 202.1 | -20.0 | 1675.4 | -20.0 | `synth-abstract ABSTRACTS=1` | 29d35fd |
| msv_dc_engine | 5,086,975 | 541,553 | 112 | 105.0 | 64.5 | 1646.2 | 25.7 | `synth-abstract ABSTRACTS=1` | 91d9b34 |
| msv_dc | 10,219,346 | 1,089,835 | 224 | 1187.6 | 38.8 | 1985.1 | 30.8 | `synth-abstract ABSTRACTS=1` | 91d9b34 |

At commit 2144960 the worst path started at the live flag of merge lane 7
(`u_dcvec.g_lane[7].u_lane/lane_live`, 904 ps from the clock in the lane's
abstract at the load of the live bus), ran through the close-pole pair
select of merge lane 0 (703 ps) and ended in the request inputs of lane 0's
operator set, whose abstract needs 1,739 ps of setup. The live flag of one
lane fed the selects of all 64 lanes in the same cycle, and the
pre-placement buffering left that net alone, also with a design-wide
transition limit of 320 ps in a second run. The slice run above assumed
the 300 ps port budget for the same flag.

Each merge lane now holds one copy of its live flop for every group of
four engine lanes, and a copy drives the four merge and four solver lanes
of its group (`LIVE_GROUP_LANES` in `msv_dc_pkg`). The copies sit in
processes marked `keep`, because Yosys merges equal flops otherwise, and
the merge lane's netlist holds the eight copies beside its own live flop.
No cycle of the schedule moved. With the copies (commit 6600b51) the live
path no longer showed, and the worst path ran from the rho output of merge
lane 21 (1,129.5 ps from the clock) into the request inputs of lane 0's
operator set. The solver lane took the whole rho bus and selected its own
entry by its lane index, which is a port of the block, so every rho bit
drove all 32 solver lanes. Each solver lane now takes only its own rho
(commit 29d35fd).

On commit 29d35fd the engine meets 3 ns at the slow corner with 202.1 ps
to spare and at the fast corner with 1,675.4 ps, both corners on
abstracts written one corner per session. The worst path now starts at copy 0 of the live flag of
merge lane 30 (211.5 ps from the clock at the load of its group), runs
through the request select of solver lane 0 (917.8 ps) and ends in lane
0's operator set, whose abstract needs 1,668.6 ps of setup. The engine
has 56,416 cells fewer than at commit 6600b51, which are the rho selects
of its 32 solver lanes (1,763 cells each).

With the port buffers of `hier.tcl` the engine keeps 105.0 ps at the slow
corner and 1,646.2 ps at the fast one (`make synth-hier` at commit
91d9b34). Its worst path now starts at the rho output of merge lane 0
(`lane_rho[26]`, 858.8 ps from the clock), runs through the combinational
arc of solver lane 0 to its operator request (352.2 ps) and ends in lane
0's operator set, whose abstract needs 1,684.0 ps of setup. Every block
pin on it now has a buffer of its own, which the earlier abstracts did not
count.

The worst hold path of commit 29d35fd ran at both corners from the
`back_rd_valid` input port straight into an output bank macro pin (-20.0
ps, section Constraints and timing). With the port buffers that path
meets with 25.7 ps at the fast corner.

msv_dc is timed over two instances of the engine abstract (`make
synth-abstract UNIT=msv_dc ABSTRACTS=1 ABC_AREA=1`). Its own logic, the two
T buffers, the hand-off to msv_back and the two-cycle read port, adds 45,396
cells and 6,729 µm² to the two engines. It meets 3 ns with 1,187.6 ps to
spare at the slow corner and 1,985.1 ps at the fast one (`make synth-hier`
at commit 91d9b34). The worst path at
both corners runs from the `hh_dc_start` input through three gates into
the `start` pin of engine 0, whose abstract needs 1,453 ps of setup
there. The worst hold path runs from
the `back_dc_rd_valid` input into the read valid register of msv_dc.
Yosys took 15 seconds and each timing session under half a
minute.

## Whole design

msv_top of the default build is timed over the abstracts of its ten units
(`make synth-abstract UNIT=msv_top ABSTRACTS=1 ABC_AREA=1`, the last step of
`make synth-hier`) with the unit abstracts of the tables above. Its own
netlist holds the reset synchronizer, the three export buffers and the
wiring between the units. Every path between two units is timed there with
the clock-to-output and setup times of their abstracts, and every port of
msv_top has the maximum delay of 300 ps and the minimum of 30 ps of the
constraints. The row of commit 91d9b34 is the last step of `make
synth-hier` on that commit, which synthesized and timed every level again.
The whole run took 107 minutes on the shared machine, including eight small
runs of msv_cmd that took turns with it, and its largest Yosys step
(msv_dc_engine over its lanes) peaked at 3.5 GB.

| Design | Cells | Area | Macros | WC setup | WC hold | BC setup | BC hold | Target | Commit |
|---|---|---|---|---|---|---|---|---|---|
| msv_top | 18,041,314 | 2,104,146 | 648 | -2712.0 | 12.6 | 172.9 | 22.1 | `synth-abstract ABSTRACTS=1` | bfefd18 |
| msv_top | 18,042,826 | 2,104,402 | 648 | 788.2 | 64.6 | 1916.0 | 25.1 | `synth-abstract ABSTRACTS=1` | 45d4a38 |
| msv_top | 18,042,636 | 2,104,453 | 648 | 788.2 | 64.6 | 1931.0 | 25.1 | `synth-abstract ABSTRACTS=1` | 91d9b34 |

The whole design meets 3 ns at both corners over abstracts with buffered
ports, with 788.2 ps to spare at the slow corner and 1,931.0 ps at the fast
one. The cells and area are those of the units' netlists before any
buffering. Against commit 45d4a38 the design has 190 cells fewer and 51 µm²
more, which are the changes of msv_cmd, msv_back and msv_ubuild in the table
of units. The fast corner gained 15 ps, because the timebase inputs of the
msv_cmd abstract now need at most 759.8 ps of setup instead of 774.8 ps.

Without the port buffers (commit bfefd18) it missed at the slow corner by
2,712.0 ps on 43 endpoints, every one a bit of the reflector read data
from msv_reflstore into msv_back. In msv_back each bit of the read data
goes from the input port straight to its 32 lanes and to the operand of
the 32 phase multipliers (`g_phase[*].u_mul_re`), 65 pins and up to
212 fF. The abstract gave the pin that whole load, because the block's own
run drove it from an ideal port, and OpenSTA extrapolated the
clock-to-output table of msv_reflstore, which ended at 23 fF, to 4.4 ns.
The same bit now leaves msv_reflstore after 445.2 ps into one buffer of
msv_back and meets with 953.2 ps. The next path of that kind, the write
address `hh_refl_wr_addr` from msv_hh into the 32 macros of msv_reflstore
(160 fF), went from 2,283.3 ps to 852.7 ps and meets with 1,853.8 ps.

| Corner | Start | End | Logic at msv_top | Slack |
|---|---|---|---|---|
| WC setup | `u_dma`, out at `dma_xbuf_rd_beat[6]` after 2,161.8 ps | `raddr_in[6]` of a `fakeregfile_128x64` in `u_xbuf_gram`, 50 ps of setup | none, one net to 104 macro pins | 788.2 |
| BC setup | input `timebase[32]` | `u_cmd/timebase[32]`, 759.8 ps of setup in the abstract | the input buffer | 1931.0 |
| WC hold | input `timebase[11]` | `u_cmd/timebase[11]` | the input buffer | 64.6 |
| BC hold | `u_xbuf_sv.wr_valid_q` | `wen_in` of a `fakeregfile_128x64` in `u_xbuf_sv`, 50 ps of hold | an inverter, an AND and a buffer | 25.1 |

The worst slow-corner path is a net of msv_top itself. The read beat from
msv_dma drives the read address of the 104 macros of the three export
buffers, 520 fF, with no buffer, and OpenSTA extrapolates the output table
of the msv_dma abstract, which ends at 92 fF, to 2,161.8 ps and a
transition of 3.7 ns. The pre-placement buffering of msv_top leaves a net
alone when a block pin drives it, as it left the live flag of the D&C
engine before (section D&C engine), so such a net is timed unbuffered. The
figure is an extrapolation far past the table, and the transition is far
past what a placed design allows. In a diagnostic run outside the make
targets, with one more buffer (`insert_buffer`) after every block pin of
msv_top that drives more than four pins, `repair_design` built trees on
those 621 nets, and the slow corner kept 891.9 ps. Its worst path then ran
from the export abort mask of msv_cmd into msv_dma
(`cmd_dma_exp_abort_banks[5]`), with no gate of msv_top between. That run
is not a figure of the table, and the fast corner was not run that way.
Without a `-buffer_name` that command stopped OpenROAD with a segmentation
fault.

The asynchronous path group, the recovery checks of the export buffers'
flops from the reset synchronizer, has 2,878.1 ps at the slow corner.

The worst path of each level, at the slow corner, from the runs of the
tables above (commit 91d9b34):

| Level | Run | Worst path | WC setup |
|---|---|---|---|
| Operators | msv_fp_cmac | input `in_a[55]` into a multiplier's first stage, 56 gates | 609.5 |
| Blocks | msv_hh_scalar | the leading square root, step 2 into step 3, 55 gates | 826.4 |
| Units | msv_cmd | `timebase[38]` to `cmd_regs_stat[34]`, 41 gates | 942.2 |
| Units over abstracts | msv_ubuild | read flag of lane 17's V RAM into lane 15's complex multiply-add, 11 gates | 448.4 |
| Engine | msv_dc_engine | rho of merge lane 0 through solver lane 0's request into lane 0's operator set | 105.0 |
| Engine pair | msv_dc | `hh_dc_start` into the `start` pin of engine 0, 3 gates | 1187.6 |
| Whole design | msv_top | read beat of msv_dma into the address of the export buffers' macros, no gate | 788.2 |

`make synth-hier` ends with the figure of msv_top at each corner, or with
`msv_top: not timed`, after a line for every block, msv_top included,
that has no figure or misses 3 ns at a corner (`hier_summary.py`), and
fails in both of the latter cases.

Every hold figure that passes through an abstract, those of msv_top
included, is not a hold sign-off. An abstract holds one delay per arc, which OpenSTA uses for
setup and hold alike, so a hold check through it is not exact, and the
macro input pins need the hold repair after clock tree synthesis in any case (section Constraints and
timing).

## Layout

`make pnr` runs the stock OpenROAD flow on each block of the layout table
through placement, clock tree synthesis, routing and the finishing step, from
the same `config.mk` and `constraint.sdc` as synthesis. Only `UNIT`, `BUILD`
and `CORE_UTILIZATION` change from block to block, and the memory blocks take
their lower utilization from `PNR_UTIL_<unit>` in `pnr.mk`. The blocks with
macros (`PNR_NO_DUMMY_LOAD` in `pnr.mk`) also build their clock tree without
the dummy loads that CTS otherwise adds to even out the leaf loads. In
msv_reflstore the macro placer packed the macros in rows at their halo
spacing, CTS put two dummy loads beside their clock pins, and detailed
placement found no free site for them within its reach of 500 sites and 100
rows (`DPL-0036`). Results go to `build/pnr/<build>/<unit>/`, and one line per
block is appended to `build/pnr/results.txt`.

| Target | What it runs |
|---|---|
| `make pnr` | every block of `PNR_BLOCKS` in `pnr.mk` one after another (two at a time with `-j2`), then the table |
| `make pnr UNIT=<module> [BUILD=<build>] [CORE_UTILIZATION=<percent>]` | one block |
| `make pnr UNIT=<module> PNR_STAGE=synth` | one block up to a stage of the flow, here its synthesis and cell count |
| `make pnr-report` | the table from the reports already written |
| `make pnr-cts UNIT=<module> [PNR_CTS_TRY="<options>"] [PNR_CTS_REPAIR=1]` | the clock tree of a placed block with other options, timed before repair |
| `make gate` | the gate-level checks (section Gate-level simulation) |

`make pnr-cts` loads the placement of a block that `make pnr` (at least to
`PNR_STAGE=place`) left in `build/pnr/`, builds its clock tree with the
options of `PNR_CTS_TRY` (by default those of the flow) and times it on
placement parasitics before any repair. It prints the clock arrival at the
flops and at the macro clock pins at both corners, that of the reference
pin, the worst hold slack and the count of failing hold endpoints, and with
`PNR_CTS_REPAIR=1` the same after the hold repair. The log,
`build/pnr/<build>/<unit>/pnr_cts.log`, also lists every macro clock pin
with its arrival, its driver and the place of the macro. It writes no
result of the flow.

The finishing step of the flow sources `pnr_corners.tcl`, which writes
`msv_pnr.rpt` beside the flow's own reports. It holds the cells without tap
and filler cells, the cell area and utilization, the count of signal nets with
pins but no wire, and the worst setup and hold slack of each corner, on the
parasitics that OpenRCX extracts from the routed block. The worst paths of
both corners go to `msv_pnr_paths.rpt`. `pnr_report.py` reads that report and
the violation count of the last detailed routing iteration and prints one line
per block. A block passes when every net is routed, the router leaves no
violation and no corner has negative setup or hold slack. A missing report or
line fails the block.

The layout has no timing exception. `rst_n` keeps the port delays of every
other input, so its recovery and removal checks are timed through the buffer
tree that the flow builds after placement. The false path from `rst_n` in
`sta.tcl` belongs to the synthesis timing only, where the reset net is not yet
buffered (section Constraints and timing). Hold is repaired by the flow after
clock tree synthesis and again after global routing at both corners.

### Blocks

A block is laid out whole when it has fewer than about 40,000 cells, at the
default build or else at K_MAX 8. A larger unit is taken through its
submodules, and the logic of the parent outside them (its selects, sequencing
and port registers) is then covered by synthesis timing only, like the paths
between blocks. The flattened design is not laid out, because even at K_MAX 8
every stage holds eight lanes of its own FP operators.

| Unit | Blocks of `make pnr` | Why |
|---|---|---|
| FP operators | `msv_fp_add`, `msv_fp_mul`, `msv_fp_cmac`, `msv_fp_div`, `msv_fp_recip`, `msv_fp_sqrt`, `msv_fp_i2f`, `msv_fp_f2i16`, default build | whole, 649 to about 25,000 cells |
| msv_regs | `msv_regs`, default build | whole, 8,151 cells |
| msv_cmd | `msv_cmd_time`, `msv_cmd_fetch`, `msv_cmd_exports`, `msv_cmd_calc`, `msv_cmd_jobs`, `msv_cmd_admit`, default build | 160,521 cells whole |
| msv_dma | `msv_dma_pfq`, `msv_dma_wsched`, `msv_dma_rd`, `msv_dma_wr`, default build | 58,449 cells whole |
| msv_chbuf | `msv_chbuf` at K_MAX 8 | 74,907 cells at the default build, and the row selects shrink with K_MAX |
| msv_gram | `msv_gram_lane` (default build) and `msv_fp_i2f` | 64 lanes of 19,351 cells |
| msv_hh | `msv_reflstore` (default build), `msv_hh_store`, `msv_hh_scalar` and `msv_fp_lane_tree` at K_MAX 8, the lanes through `msv_fp_add` and `msv_fp_mul` | one lane alone has 72,015 cells |
| msv_dcsec | `msv_dcsec_lane`, default build | 25,698 cells per lane |
| msv_dcvec | `msv_dcvec_lane` at K_MAX 8 | 74,425 cells per lane at the default build |
| rest of msv_dc | `msv_dc_seq` and `msv_dc_outbank`, default build, and the lane operator set through its FP operators | msv_dc_lane_ops has 43,371 cells at every build |
| msv_back | `msv_back_sort`, `msv_back_sigma` and `msv_back_store` at K_MAX 8, the lanes through their FP operators | one lane has 57,569 cells |
| msv_ubuild | `msv_ubuild_tree`, `msv_ubuild_pack` and the FP operators, default build | 64,447 cells besides its 174 operators |
| msv_xbuf | `msv_xbuf` (U export, 4,096 words), default build | whole, 10,155 cells |

### Results

Figures from `make pnr` (one block with `make pnr UNIT=<unit> [BUILD=k8]`) for
the RTL of commit 877b083, and of commit b183a18 for msv_fp_sqrt,
msv_fp_cmac and msv_regs (the operators' RTL is the same in both), read by
`pnr_report.py`. Slack in ps after routing, on
extracted parasitics, area in µm² of the cells and macros, utilization of the
core.

| Block | Build | Cells | Macros | Area | Util. | WC setup | WC hold | BC setup | BC hold | DRC | Unrouted | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| msv_fp_i2f | default | 1,297 | 0 | 157 | 41.2 % | +1950.9 | +9.4 | +2415.4 | +18.4 | 0 | 0 | pass |
| msv_fp_f2i16 | default | 649 | 0 | 79 | 43.2 % | +2121.3 | +3.4 | +2440.3 | +13.8 | 0 | 0 | pass |
| msv_fp_add | default | 2,081 | 0 | 240 | 41.1 % | +1096.5 | +3.5 | +1964.0 | +12.8 | 0 | 0 | pass |
| msv_fp_mul | default | 4,393 | 0 | 543 | 40.7 % | +1015.0 | +20.3 | +1901.9 | +20.1 | 0 | 0 | pass |
| msv_fp_div | default | 9,337 | 0 | 1,253 | 40.9 % | +376.2 | +22.3 | +1834.6 | +14.4 | 0 | 0 | pass |
| msv_fp_recip | default | 9,234 | 0 | 1,245 | 40.8 % | +424.0 | +27.0 | +1828.5 | +20.3 | 0 | 0 | pass |
| msv_fp_sqrt | default | 8,442 | 0 | 1,114 | 40.8 % | +466.5 | +38.4 | +1847.6 | +21.8 | 0 | 0 | pass |
| msv_fp_cmac | default | 23,690 | 0 | 2,913 | 40.9 % | +503.2 | +55.7 | +1652.7 | +27.9 | 0 | 0 | pass |
| msv_reflstore | default | | 32 | | 20 % | | | | | | | not finished, stopped in detailed routing (commit a67b755) |
| msv_regs | default | 10,122 | 0 | 1,186 | 49.1 % | +1418.9 | +38.8 | +1924.6 | +20.2 | 0 | 0 | pass |
| msv_xbuf | default | | 64 | | 20 % | | | | | | | not finished, stopped in global routing (commit a67b755) |
| msv_dma_pfq | default | 7,152 | 0 | 983 | 44.0 % | +1501.4 | +28.5 | +2137.5 | +18.8 | 0 | 0 | pass (commit bd0472a) |
| msv_dma_wsched | default | 18,572 | 0 | 2,578 | 41.9 % | +802.4 | +19.0 | +1646.8 | +24.9 | 0 | 0 | pass (commit 0d2311d, third attempt) |
| msv_dma_rd | default | 17,324 | 0 | 2,616 | 43.1 % | +1725.0 | +28.3 | +2190.4 | +27.4 | 0 | 0 | pass (commit 0d2311d, third attempt) |
| msv_dma_wr | default | 27,711 | 0 | 3,899 | 41.9 % | +1674.8 | +30.6 | +2274.0 | +27.4 | 0 | 0 | pass (commit 0d2311d, second attempt) |
| msv_cmd_time | default | 4,173 | 0 | 527 | 45.4 % | +1237.2 | +14.5 | +2004.2 | +21.0 | 0 | 0 | pass (commit 0d2311d) |
| msv_cmd_fetch | default | 25,029 | 0 | 3,300 | 28.3 % | +700.0 | +26.4 | +1708.4 | +25.9 | 0 | 0 | pass (commit 0d2311d, second attempt) |
| msv_cmd_exports | default | 21,953 | 0 | 2,820 | 9.4 % | +675.9 | +54.9 | +1649.4 | +22.1 | 0 | 0 | pass (commit 91d9b34) |
| msv_cmd_calc | default | 11,096 | 0 | 1,454 | 42.3 % | +790.8 | +35.4 | +1997.0 | +26.9 | 0 | 0 | pass (commit 0d2311d) |
| msv_cmd_jobs | default | | | | | | | | | | | not run |
| msv_cmd_admit | default | | | | | | | | | | | not run |
| msv_gram_lane | default | 13,730 | 0 | 1,537 | 41.9 % | +1235.3 | +77.8 | +2123.3 | +50.3 | 0 | 0 | pass (commit 0d2311d) |
| msv_dcsec_lane | default | 27,030 | 0 | 2,803 | 26.5 % | +924.4 | +53.4 | +1635.3 | +24.6 | 0 | 0 | pass (commit 0d2311d, second attempt) |
| msv_dc_seq | default | 734 | 0 | 85 | 46.1 % | +1804.9 | +42.7 | +2226.9 | +33.6 | 0 | 0 | pass (commit 0d2311d) |
| msv_dc_outbank | default | | 16 | | 15 % | | | | | | | fail, stopped in clock tree synthesis |
| msv_ubuild_tree | default | | 0 | | 40 % | | | | | | | not finished, stopped in global routing (first attempt, commit 0d2311d) |
| msv_ubuild_pack | default | | 16 | | 20 % | | | | | | | fail, stopped in clock tree synthesis |
| msv_fp_lane_tree | k8 | | | | | | | | | | | not run |
| msv_back_sigma | k8 | 21,831 | 0 | 2,950 | 40.7 % | +355.4 | +46.4 | +1673.5 | +24.2 | 0 | 0 | pass (commit 0d2311d) |
| msv_back_store | k8 | | | | | | | | | | | not run |
| msv_back_sort | k8 | | | | | | | | | | | not run |
| msv_hh_scalar | k8 | | | | | | | | | | | not run |
| msv_chbuf | k8 | | | | | | | | | | | not run |
| msv_hh_store | k8 | | | | | | | | | | | not run |
| msv_dcvec_lane | k8 | | | | | | | | | | | not run |

Only the blocks with figures were laid out for this table. msv_fp_sqrt,
msv_fp_cmac and msv_regs were laid out later (commit b183a18), one after
the other on two cores beside other work, and took about 53, 103 and 18
minutes. The others were
queued behind them and not started, because the machine was shared with other
long jobs and detailed routing dominated every run: msv_fp_f2i16 (649 cells)
took about 15 minutes and msv_fp_recip (9,234 cells) about 80, so the queue
was stopped before msv_regs.

The four blocks of msv_dma were laid out one after the other on two cores
of a shared machine. msv_dma_pfq passed in 34 minutes (commit bd0472a).
msv_dma_wsched, msv_dma_rd and msv_dma_wr stopped in hold repair after
clock tree synthesis (`RSZ-0060`), with their port delays still counted
from the clock port. In msv_dma_rd 2,366 flops missed hold by up to
184.1 ps, nearly all of them loaded from input ports, and 3,668 buffers
left -39.7 ps. The second attempt of msv_dma_rd, with the port delays
counted from a flop's clock pin (commit 3b217b6, section Constraints and
timing), had no hold violation after clock tree synthesis. Its detailed
routing was still at 905 violations in its second iteration after about 80
minutes on the loaded machine when it was stopped to free memory for a CI
run, so it has no figure. The second attempt of msv_dma_wsched, with the
same constraints, found no hold violation after clock tree synthesis or
after global routing, and was stopped in its first pass of detailed
routing (1,717 violations at 70 %), unfinished. Their third attempts, on
the RTL of commit 0d2311d with the same constraints, both passed on three
cores beside other work: msv_dma_rd in about 38 minutes with 6.3 GB at
most, msv_dma_wsched in about 32 minutes with 6.7 GB. The second attempt
of msv_dma_wr, the first with these constraints, passed in about 41
minutes with 9.3 GB.

The blocks of msv_cmd carry the job table on their ports, 6,807 pins in
msv_cmd_exports and 4,247 in msv_cmd_fetch, and at 40 % utilization the
pin placer found too short a die perimeter (`PPL-0024`). `pnr.mk`
therefore gives msv_cmd_exports 8 % and msv_cmd_fetch 25 %. msv_cmd_exports
(RTL of commit 91d9b34) passed on its first attempt at 8 %, which the flow
reports as 9.4 % of the core, in about 110 minutes on two cores shared with
other work. Its detailed routing took five passes and held up to 15.8 GB,
because of the large die. msv_cmd_fetch, on its first attempt at 25 %,
passed clock tree synthesis and was stopped in the third pass of detailed
routing (675 violations left after the second) to free its 9 GB, because
the two routers together had filled the machine's memory. Its second
attempt, on the RTL of commit 0d2311d (the same msv_cmd_fetch), passed in
about 51 minutes on three cores with 9.9 GB at most, at 28.3 % of the
core. msv_cmd_jobs
has 60,951 cells flattened with msv_cmd_exports (`make synth
SYN_STAGE=synth`, commit 91d9b34), and a block of that size needs about
18 GB and several hours of routing, so it has not run. msv_cmd_time and
msv_cmd_calc (commit 0d2311d) passed at 40 % on their first attempts, in
about 8 and 15 minutes on three cores with 2.3 and 4.3 GB at most.
msv_cmd_admit has not run.

msv_gram_lane, msv_dc_seq and msv_back_sigma (K_MAX 8) passed at 40 % on
their first attempts (commit 0d2311d), in about 18, 4 and 35 minutes on
three cores. msv_back_sigma has the least slow-corner setup slack of the
table, +355.4 ps. The first attempt of msv_dcsec_lane stopped in pin
placement (`PPL-0024`, 4,300 pins on a 327 µm perimeter), so `pnr.mk`
gives it 24 %. Its second attempt routed in 43 minutes with 10.2 GB at
most. Its run was then interrupted, and its last two stages were run again
from the routed database. msv_ubuild_tree has 117,869 instances after
placement, and its first attempt was stopped in global routing because
its routing would not have ended in the time available.

msv_reflstore and msv_xbuf stopped in clock tree synthesis on their first
two attempts, and msv_ubuild_pack and msv_dc_outbank on their first. The
first attempt of msv_reflstore stopped when detailed placement after CTS
found no site for two dummy loads (section Layout), every other attempt in
the hold repair with `RSZ-0060`, the most buffers that the repair may
insert. The input delays were then counted from the clock port, so every
input arrived a whole tree delay before the clock reached the macros and
flops behind it. msv_reflstore still missed hold by 406.4 ps after 2,438
buffers (RTL of commit bd0472a) and msv_xbuf by 300.8 ps after 5,273
buffers (commit cd2698a, which registers its write port so that no input
drives a macro write pin). msv_ubuild_pack stopped with -246.7 ps after
5,284 buffers and msv_dc_outbank with -411.7 ps after 2,140 (commit
bd0472a). `pnr_report.py` gave each of them `FAIL: no sign-off report, no
detailed routing result`.

The third attempts of msv_reflstore and msv_xbuf (RTL of commit a67b755)
count the port delays from a register clock pin, which in both blocks is
the read clock of the macro of bank 0, column 0, and keep the clock tree
options of the second. In both the hold repair after clock tree synthesis
finished. msv_reflstore went on through global routing, whose repair found
no setup or hold violation on the global routes, and into detailed
routing. The router's first pass took about 65 minutes on two cores shared
with other jobs and left 4,583 violations, and the second was at 3,100
when the run was stopped, after about 100 minutes of routing, to free its
12 GB for a CI run. The block has no sign-off figures.
msv_xbuf was started on global routing only (`PNR_STAGE=grt`), because
detailed routing of msv_reflstore alone held 11.6 GB of the machine's
24 GB. Its global router found overflow, and we stopped it in its seventh
extra iteration, after 25 minutes, to leave the two cores to msv_reflstore.
The table keeps the state of both runs when last read.

`make pnr-cts` on the placements of these attempts gives the clock arrivals
below, in ps from the clock port, before any repair. WC is the latest
arrival at the slow corner and BC the earliest at the fast one. The core is
the side of the square core, and the hold buffers are those of the flow's
CTS step.

| Block | Core | Flops WC | Macros WC | Flops BC | Macros BC | Reference BC | Worst hold | Failing endpoints | Hold buffers |
|---|---|---|---|---|---|---|---|---|---|
| msv_reflstore | 216 µm | 444 to 454 | 387 to 672 | 255 to 263 | 269 to 501 | 438 | -68.6 | 194 | 433 |
| msv_xbuf | 309 µm | 623 to 730 | 499 to 1,171 | 403 to 488 | 358 to 888 | 480 | -400.4 | 1,564 | 2,628 |

The flops of each block arrive within 110 ps of each other, but the macros
spread over 232 ps in msv_reflstore and 530 ps in msv_xbuf. CTS builds one
H-tree for the macros and one for the flops, and evens out only their roots
with delay buffers. The macro placer puts the macros in rows along the
edges of the core, so the macro tree spans most of the core and reaches
the far macros over long branch wires. The worst hold path of
msv_reflstore runs from an input (`hh_refl_wr_data[23]`) into the write
data of the macro of bank 4, one of the latest, and that of msv_xbuf from
its write register (`wr_beat[8]`) into the write enable of a late macro.

In msv_reflstore the reference arrives late among the macros, which eases
hold at the inputs and tightens it at the outputs. Counted from a flop,
which arrives with the earliest macros, its inputs, which drive nothing
but macros, would miss against nearly every macro. In msv_xbuf the
reference lies near the middle of the macros. The choice stops mattering
only once the macros arrive together.

We tried other options on the same placements with an earlier copy of
`pnr_cts.tcl`. The hold buffers of msv_xbuf are those of its hold repair
(`PNR_CTS_REPAIR=1`), which with the flow's options inserted the same 2,628
as the flow. Each option row adds to the flow's options, and an empty cell
was not tried.

| Added options | msv_reflstore macros BC | Worst hold | Failing | msv_xbuf macros BC | Worst hold | Failing | Hold buffers |
|---|---|---|---|---|---|---|---|
| none | 269 to 501 | -68.6 | 194 | 358 to 888 | -400.4 | 1,564 | 2,628 |
| `-macro_clustering_size 2 -macro_clustering_max_diameter 5` | 276 to 507 | -94.7 | 64 | | | | |
| the same and `-balance_levels` | 276 to 507 | -94.7 | 64 | | | | |
| the same and `-distance_between_buffers 20` | 314 to 483 | -70.1 | 64 | | | | |
| the same and `-distance_between_buffers 40` | 271 to 500 | -87.4 | 64 | | | | |
| the same and `-no_obstruction_aware` | 277 to 514 | -50.5 | 64 | 393 to 920 | -381.6 | 1,413 | 1,894 |
| `-no_obstruction_aware` | | | | 358 to 879 | -401.0 | 1,626 | 2,663 |
| `-distance_between_buffers 30` | | | | 366 to 896 | -386.0 | 1,341 | 2,331 |

No option narrowed the macro spread by more than 64 ps at the fast corner.
`-macro_clustering_size 1` left the macro tree with no sinks after
clustering in this version of OpenROAD and is unusable. Pairing the two
clock pins of each macro on one leaf buffer and letting CTS place buffers
over the macros saved msv_xbuf 28 % of its hold buffers, but made the worst hold path
of msv_reflstore worse, so the flow's options stay. The spread comes from
the macro placement on the edges of a core that the 20 % utilization makes
large. A compact macro placement or a higher utilization is the next thing
to try, and neither was tried here.

msv_ubuild_pack and msv_dc_outbank were not laid out again. Their pack
buffers and outbank RAM take write addresses, enables or data from the
input ports, like msv_reflstore. On the placement of msv_dc_outbank we
timed the tree of the same CTS call with the input delays counted from the
clock pin of one of its flops instead of the port. The worst hold slack went
from -485.2 ps to -145.1 ps, and the hold repair still stopped at its buffer
limit with -119.9 ps left at the macro write data pins. The macros' clock
arrived there up to 503 ps after the port at the slow corner and the flops'
after 223 ps. This was a timing run only, before `constraint.sdc` counted
the port delays from a register clock pin.

## Gate-level simulation

No shipped build can be synthesized whole (section Whole design), so `make
gate` works unit by unit at K_MAX 8 (`GATE_BUILD`). For each unit of
`GATE_UNITS` it synthesizes the unit with the area script at the defines of
`GATE_BUILD`, runs the reset check below on that netlist, then builds the
top-level testbench with the netlist in place of the unit's RTL and runs one
test (`GATE_TEST`, `single` with seed 1 by default). `GATE_TOP=0` stops after
the reset check. Verilator does not run the UDP tables of the PDK's
sequential cells, so the testbench takes the PDK's combinational models and
two-state models of the flops and latches (`dv/gate/asap7_seq_2state.v`).
The checkers bound to the unit itself are left out, because they read its
internal signals. At the end `make gate` runs the reset check on the routed
netlist (`6_final.v`) of every block of `make pnr` that has one.

msv_gram, msv_hh, msv_back, msv_ubuild and the D&C engine (msv_dc_engine)
are too large to flatten (section Flattened runs dropped), so they are
checked the way they are timed. Each is synthesized with the blocks and FP
operators of `SYN_HIER_BLOCKS_<unit>` as black boxes, and each block that it
instantiates is synthesized once on its own, flattened with its operators. A block takes
the parameters that its instances carry in the unit's netlist
(`dv/gate/block_params.py`), and the rule stops if two instances of one block
differ. At K_MAX 8 the lanes of msv_back take `Y_DELAY` 14 instead of the
default 18, so their netlist is synthesized in the unit's own folder
(`build/gate/k8/msv_back/blocks/`), while a block without parameters, such as
an FP operator, shares the netlist of its own `gate-unit` run. The reset check
then runs on the unit's netlist together with all of its block netlists, so
every flop of the unit starts at X. There is no rule yet that puts such a set
of netlists into the top-level testbench, so `make gate-unit` on these five
prints a FAIL line for the top-level test after the reset check.

The reset check (`dv/gate/xstart.py`) runs in Icarus with the PDK's own cell
models (`*RVT*.v` and `empty.v`) and our macro models from `rtl/common/`, so
every flop and macro word starts at X. The inputs are X for the first four
cycles of reset and zero for the next four, then `rst_n` is released. On each
of the next 32 cycles every output bit must be known, except the data ports
listed in `dv/gate/data_ports.txt`, each with the valid or strobe that
qualifies it. A state bit without reset that holds its own value stays X and
fails the check. A data register that loads from the idle inputs during reset
does not. The listed ports are job descriptors, FP32 datapath registers,
operator results, RAM read data and the address, bank and data fields of a
read or write. Every valid, ready, start, done and state output of the
netlists below is known from the first cycle after reset. The word enables
of the writes of msv_back and msv_ubuild were X after reset in the runs
below. They are enables, so their registers are reset since commit 9ff5d35,
and `data_ports.txt` no longer lists them. The reset check of those
two units has not run again since.

Results of `make gate-unit UNIT=<unit> GATE_TOP=0` on the RTL of commit
bd0472a at K_MAX 8 (`rtl/builds/msv_k8.f`), and of `make gate-unit
UNIT=<unit>` where the last column shows a test. The msv_cmd row is from
both targets on commit 903f2d5. Cells are those of the area script, macros
included. For a unit over block netlists the figure is its own netlist plus
every block instance at the cell count of its netlist.

| Unit | Cells | Reset check from X | K_MAX 8 top-level test `single`, seed 1 |
|---|---|---|---|
| msv_regs | 8,144 | pass | pass, 9174 passed, 0 failed |
| msv_cmd | 127,890 | pass, data ports X: cmd_dma_exp_req, cmd_dma_pf_req, cmd_dma_rec_req, cmd_gram_job | pass, 9174 passed, 0 failed |
| msv_dma | 68,661 | pass, data ports X: dma_chbuf_wr_data, dma_chbuf_wr_part, dma_chbuf_wr_row, dma_cmd_desc_rsp, dma_cmd_exp_rsp, dma_cmd_pf_rsp, dma_cmd_rd_buserr, dma_cmd_rec_rsp, dma_cmd_wr_buserr, dma_xbuf_rd_bank, dma_xbuf_rd_beat, dma_xbuf_rd_kind | pass, 9174 passed, 0 failed |
| msv_chbuf | 18,912 | pass, data ports X: chbuf_gram_rd_data, chbuf_ub_rd_data | pass, 9174 passed, 0 failed |
| msv_reflstore | 362 | pass, data ports X: refl_back_rd_data | pass, 9174 passed, 0 failed |
| msv_dcsec_lane | 14,027 | pass, data ports X: lane_org, lane_tau, lane_weight | FAIL, testbench build: unpacked array ports |
| msv_dcvec_lane | 25,675 | pass, data ports X: lane_lam, lane_offdiag, lane_pole, lane_q_rd, lane_rank, lane_weight_z, lane_z_source, lane_zh | FAIL, testbench build: unpacked array ports |
| msv_dc_lane_ops | 43,371 | pass, data ports X: sec_res, vec_res | pass, 9174 passed, 0 failed |
| msv_fp_add | 2,634 | pass, data ports X: out_result | pass, 9174 passed, 0 failed |
| msv_fp_mul | 8,080 | pass, data ports X: out_result | not run |
| msv_fp_cmac | 30,686 | pass, data ports X: out_result | FAIL, testbench build: untyped port |
| msv_fp_div | 10,504 | pass, data ports X: out_result | not run |
| msv_fp_recip | 10,266 | pass, data ports X: out_result | not run |
| msv_fp_sqrt | 8,075 | pass, data ports X: out_result | not run |
| msv_fp_i2f | 1,020 | pass, data ports X: out_result | not run |
| msv_fp_f2i16 | 704 | pass, data ports X: out_result | not run |
| msv_gram, over block netlists | 294,843 (12,627 of its own, 16 lanes of 17,511, two msv_fp_i2f) | pass, data ports X: gram_chbuf_rd_row, gram_hh_job, gram_hh_wr_bank, gram_hh_wr_col, gram_hh_wr_data, gram_hh_wr_row, gram_xbuf_wr_addr, gram_xbuf_wr_bank, gram_xbuf_wr_data | no rule |
| msv_hh, over block netlists | 728,492 (7,521 of its own, 8 lanes of 72,015, msv_hh_scalar 92,009, msv_hh_store 15,966, 14 msv_fp_add) | pass, data ports X: hh_dc_job, hh_dc_wr_bank, hh_refl_wr_slot | no rule |
| msv_back, over block netlists | 738,595 (11,344 of its own, 8 lanes of 62,100, msv_back_sort 11,190, msv_back_store 10,524, 14 msv_fp_add, 19 msv_fp_mul, msv_fp_recip, msv_fp_sqrt) | pass, data ports X: back_dc_rd_bank, back_dc_rd_engine, back_refl_rd_slot, back_ub_job, back_ub_wr_bank, back_ub_wr_col, back_ub_wr_data, back_ub_wr_row, back_ub_wr_word_en, back_xbuf_wr_addr, back_xbuf_wr_bank, back_xbuf_wr_data, back_xbuf_wr_word_en | no rule |
| msv_ubuild, over block netlists | 491,070 (122,114 of its own, 14 msv_fp_add, 8 msv_fp_cmac, 8 msv_fp_f2i16, 16 msv_fp_i2f, 8 msv_fp_mul) | pass, data ports X: ub_chbuf_rd_row, ub_cmd_job, ub_xbuf_wr_addr, ub_xbuf_wr_bank, ub_xbuf_wr_data, ub_xbuf_wr_word_en | no rule |
| msv_dc_engine, over block netlists | 674,032 (9,448 of its own, 8 each of msv_dcsec_lane, msv_dcvec_lane and msv_dc_lane_ops) | pass, data ports X: back_rd_data | no rule |

msv_dc itself is not checked. Its engine is, but the T buffer and the logic
of msv_dc around its two engines are not, because the rule does not yet nest
one unit over block netlists inside another. The logic of msv_top itself
(the three export buffers and the reset synchronizer) is not checked either.

| Routed block | Build | Reset check from X |
|---|---|---|
| msv_fp_i2f | default | pass, data ports X: out_result |
| msv_fp_f2i16 | default | pass, data ports X: out_result |
| msv_fp_add | default | pass, data ports X: out_result |
| msv_fp_mul | default | pass, data ports X: out_result |
| msv_fp_div | default | pass, data ports X: out_result |
| msv_fp_recip | default | pass, data ports X: out_result |

The routed rows come from an earlier run of `make gate-blocks` and were not
run again for the table above.

msv_dma now passes. At commit 877b083 eight of its AXI outputs, which are
ports of msv_top, stayed X until their first burst, because the AR payload
flops of msv_dma_rd had no reset and the AW and W payloads came straight from
the storage of their FIFOs in msv_dma_wr. The AR payload flops are now reset
and the AW and W payloads are held at zero while their FIFO is empty, and
every AXI output is known from the first cycle after reset.

The msv_cmd, msv_dma, msv_chbuf, msv_reflstore, msv_regs, msv_dc_lane_ops
and msv_fp_add netlists of K_MAX 8 each passed `single` with seed 1 in the K_MAX 8
testbench. The earlier msv_cmd run had put a netlist of the default build into
that testbench and does not count. The testbench builds with the msv_dcsec_lane
and msv_dcvec_lane netlists stop in Verilator, because these lanes take
unpacked arrays (such as `pole [K_MAX]`) that the netlist turns into one
vector per port, so msv_dcsec and msv_dcvec no longer connect to them. A
wrapper that maps each array onto its vector would let them run. The
build with the msv_fp_cmac netlist stops for a like reason: msv_hh_scalar
drives its `in_b` port with a named assignment pattern (`'{re: ..., im:
...}`), which has no struct type to fill once the port is a plain 64-bit
vector. A typed wrapper would cover that case too.

A testbench build with the msv_cmd netlist took 13 to 17 minutes on the
shared machine, and one with a smaller unit 3 to 9 minutes with the rest of
the design in the compiler cache. The first build with the adder netlist
inlined in every one of its instances ran out of memory, which is why the
operators are verilated as blocks of their own.
