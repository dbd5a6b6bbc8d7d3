# Synthesis

Every unit is synthesized with the stock OpenROAD flow scripts on ASAP7 from
one configuration (`config.mk`) and one constraint file (`constraint.sdc`).
The unit is picked by its module name and the build by the name of its file
list in `rtl/builds/`, so `make synth UNIT=msv_fp_div` synthesizes the divider
of the default build and `make synth UNIT=msv_top BUILD=k8` the whole K_MAX 8
design, flattened. Results go to `build/syn/<build>/<unit>/`, one line per run
is appended to `build/syn/<build>/results.txt`, and nothing from there is
committed.

| Target | What it runs |
|---|---|
| `make synth UNIT=<module> [BUILD=<build>]` | Yosys, then the floorplan step, then `sta.tcl` on the floorplanned netlist |
| `make synth UNIT=<module> SYN_STAGE=synth` | Yosys, then `sta.tcl` on the synthesized netlist |
| `make synth UNIT=<module> KEEP=1` | Yosys with the unit's kept blocks as black boxes, `cut.tcl`, then `sta.tcl` on the cut netlist |
| `make synth-ops` | every FP operator, floorplan level, with the speed ABC script |
| `make synth-units` | every unit of the default build (`SYN_UNITS`), synthesized netlist, area ABC script |
| `make synth-top [BUILD=k8]` | the whole design flattened, synthesized netlist, area ABC script |
| `make synth-join UNIT=<wrapper>` | the netlists of `SYN_JOIN_<wrapper>` joined under `syn/<wrapper>.v`, then `sta.tcl` |
| `make synth-hold UNIT=<module>` | the worst hold path from a register and the count of failing hold endpoints from input ports, on a netlist of `make synth` |

None of these is part of CI. `SYN_LOCK` puts a command prefix in front of the
timing step and `SYN_LOCK_SYNTH` in front of the Yosys step, such as a lock
shared with other large jobs, and `SYN_CAP` in front of every Yosys and
OpenROAD step, such as `timeout 90m`. A run with kept blocks writes to
`build/syn/<build>/<unit>-kept/`, so it does not overwrite the flattened run
of the same unit. `SHARE=0` skips the resource sharing pass of Yosys (section
Whole design). `ABC_AREA=1`
selects the flow's one-pass area mapping script instead of the five-pass
speed script, which took most of a seven-minute run on the 82,000-cell
Householder store. The area script's netlists are usually a little slower. A unit that is instantiated
with other parameters than its defaults is synthesized at its largest
instance (`SYN_PARAMS_<unit>` in `rules.mk`, so msv_xbuf is built with the
4,096 words of the U export).

## Constraints and timing

The constraints give one 3,000 ps clock on `clk`. Every other input has a
maximum delay of 300 ps and a minimum of 30 ps, and every output the same,
because the ports of a unit are registered on the far side. The analysis has
ideal clocks and no wire parasitics, so the figures are optimistic compared
with a placed and routed block.

The timing script adds the only timing exception, a false path from `rst_n`,
because the reset net is not buffered before placement. The reset's recovery
and removal checks therefore belong to the placed design. Synthesis leaves
high-fanout nets unbuffered, and one gate driving a few thousand pins then
dominates every report. The timing script therefore buffers them with the
gain-based `repair_design -pre_placement` (the flow buffers again after global
placement) before it reports the worst setup and hold path at the slow (WC)
and fast (BC) corners. It restructures no logic.

Every -20.0 ps hold figure in the tables below is an input port wired
straight to a macro pin. The `fakeram7` and `fakeregfile` Liberty models give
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

## FP32 operators

Measured with `make synth-ops` at floorplan level with the speed ABC script,
before the timing script buffered high-fanout nets (an operator has few).
Slack in ps, area in µm² from the Yosys report.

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

Every operator meets 3 ns at the slow corner. The worst path of the complex
multiply-add runs from an input port into a multiplier, because each operand
feeds two multipliers.

## Units of the default build

Measured with `make synth UNIT=<unit> SYN_STAGE=synth ABC_AREA=1`, the
settings of `make synth-units`, one unit at a time. Slack is in ps,
area in µm² from the Yosys report including macros. WC is the slow corner and
BC the fast one. The target is positive setup slack at both corners at
3,000 ps. The figures are for the RTL of commit 7fc9d0b, except the msv_dma
and D&C rows, which are for commit c07e00c, and the msv_cmd row, which is for
commit afa5bc1. On the way there msv_cmd missed 3 ns by 58.1 ps and then by
1.3 ps at the slow corner, on a path from CRING_SIZE through the ring
selection into `sel_ring_q`. The selection now compares the four head
releases pairwise in parallel and applies the refilling hold at the
selection flops, and the wb_time choice compares its candidate ends at
once, with no cycle moved at the ports or in the records.

| Unit | Cells | Area | Macros | WC setup | WC hold | BC setup | BC hold |
|---|---|---|---|---|---|---|---|
| msv_regs | 8,151 | 1,042 | 0 | 1856.5 | 25.5 | 2142.5 | 26.7 |
| msv_cmd | 160,521 | 20,147 | 0 | 629.6 | 12.6 | 1602.8 | 22.1 |
| msv_dma | 58,449 | 8,252 | 0 | 1217.9 | 39.6 | 1990.2 | 32.8 |
| msv_xbuf, U export (4,096 words) | 10,155 | 18,757 | 64 | 2271.6 | -20.0 | 2412.3 | -20.0 |
| msv_chbuf | 74,907 | 58,637 | 32 | 2315.4 | -20.0 | 2490.4 | -20.0 |
| msv_gram_lane (one of 64) | 19,351 | 2,049 | 0 | 1816.7 | 74.5 | 2433.3 | 49.6 |
| msv_hh_store | 82,464 | 19,843 | 128 | 1951.5 | -20.0 | 2317.5 | -20.0 |
| msv_hh_scalar | 92,009 | 11,069 | 0 | 826.4 | 11.1 | 1878.8 | 20.0 |
| msv_hh_lane (one of 32) | 72,015 | 7,993 | 0 | 954.3 | 11.1 | 1863.6 | 20.0 |
| msv_reflstore | 4,638 | 9,292 | 32 | 2298.4 | -20.0 | 2418.7 | -20.0 |
| msv_back_sort | 104,053 | 12,233 | 0 | 1558.6 | 11.1 | 2142.3 | 20.0 |
| msv_back_lane (one of 32) | 57,569 | 6,746 | 0 | 1167.8 | 11.1 | 1965.4 | 20.0 |
| msv_back_store | 62,208 | 12,173 | 64 | 2031.0 | -20.0 | 2224.7 | -20.0 |
| msv_dcsec_lane (one of 32 per engine) | 25,698 | 2,645 | 0 | 808.8 | 12.6 | 1628.5 | 22.1 |
| msv_dcvec_lane (one of 32 per engine) | 74,425 | 7,801 | 3 | 915.5 | 40.8 | 1681.4 | 16.3 |
| msv_dc_lane_ops (one of 32 per engine) | 43,371 | 4,946 | 0 | 878.6 | 11.1 | 1866.7 | 20.0 |

msv_hh_store was synthesized with the speed ABC script (`make synth
UNIT=msv_hh_store SYN_STAGE=synth`) and timed with the same script as the
rest. Every unit in the table meets 3 ns at both corners on its own. The D&C
lanes do not when their operator requests are timed through the lane
operator set (section D&C engine). The -20 ps hold figures are the
input-to-macro paths described above.

msv_back_sort is listed on its own because its network has two comparator
stages per register and was the suspected critical path of msv_back. It meets
3 ns with 1,559 ps to spare at the slow corner, so the network keeps its
register placement and `lat_back` is unchanged.

The worst path of msv_cmd runs through the schedule calculator, which
evaluates the five latency functions in one cycle (`u_admit.u_calc.desc_s1` to
`lat_s2`). It meets 3 ns with 663 ps to spare at the slow corner on the
synthesized netlist.

### Units with kept blocks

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

The msv_hh and msv_gram figures are for commit d3792cb, and those of
msv_ubuild and msv_back for commit c07e00c (neither unit changed in
between). The lane, store, scalar chain and operator figures come from the
tables above, because those modules are unchanged since the commit they were
measured on. Rest cells do not count the kept instances.

| Unit | Kept blocks | Rest cells | Rest area | Unit area | WC setup | WC hold | BC setup | BC hold |
|---|---|---|---|---|---|---|---|---|
| msv_hh | 32 × msv_hh_lane, msv_hh_store, msv_hh_scalar, 62 × msv_fp_add | 27,477 | 3,310 | 304,692 | 1921.2 | 12.6 | 2221.6 | 22.1 |
| msv_gram | 64 × msv_gram_lane, 2 × msv_fp_i2f | 63,819 | 7,941 | 139,385 | 2046.1 | 11.1 | 2382.0 | 20.0 |
| msv_ubuild | 62 × msv_fp_add, 8 × msv_fp_mul, 32 × msv_fp_cmac, 64 × msv_fp_i2f, 8 × msv_fp_f2i16 | 64,447 | 25,438 | 146,244 | 1735.8 | -20.0 | 2229.6 | -20.0 |
| msv_back | 32 × msv_back_lane, msv_back_sort, msv_back_store, 62 × msv_fp_add, 67 × msv_fp_mul, msv_fp_recip, msv_fp_sqrt | 33,720 | 3,978 | 297,325 | 2004.1 | 11.1 | 2268.4 | 20.0 |

Slack is that of the rest, in ps. The unit areas add the operators at their
`make synth-ops` areas (speed script), because the operators were not run
again with the area script. The msv_hh and msv_gram runs reached their
20-minute and 5-minute limits in the extra path reports, after the four
corner reports, so `slack.py` wrote no results line and the slack figures
are read from `sta.log`. `sta.tcl` now reports the named paths before the
slow `kept_from` and `kept_to` reports. The msv_ubuild run finished every
report, and so did the msv_back run, which had been stopped before any report
at a 5-minute limit before.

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

The worst path of the msv_ubuild rest runs from the output of a scaling
multiplier into the shift table of the pack stage (1,736 ps at the slow
corner), and its worst path into a kept block from a V RAM into a complex
multiply-add (2,235 ps). Both plus the slowest operator, the complex
multiply-add at 817 ps, are above 2,400 ps. The worst path of the msv_back
rest runs from the job size to the pass span register (2,004 ps at the slow
corner), and with its slowest kept block, the square root at 992 ps, it is
above 2,400 ps. Its worst path into a kept block runs from the column
register to the store's read address (2,111 ps). Its worst path out of a
kept block is the sort network's index into the same address
(`u_sort.out_index` to `u_store.rd_addr`, 2,118 ps), a path from one kept
block through the rest into another, which the bound does not cover. It has
282 ps of logic in the rest.

### D&C engine

msv_dc_engine is synthesized with its 32 solver lanes, 32 merge lanes and 32
lane operator sets kept (`make synth UNIT=msv_dc_engine KEEP=1 ABC_AREA=1`),
and each of the three lane blocks on its own with `make synth UNIT=<lane>
SYN_STAGE=synth ABC_AREA=1` (rows in the table of units above). The lanes
hold no FP operator of their own. Each forms the operator requests of its
unit from its registered decode and the cross-lane buses, and
msv_dc_lane_ops selects between the two units' requests into its six
adders, three multipliers, divider and square root. The msv_dc_engine
row below is one engine, and msv_dc holds two. Figures for commit c07e00c.

| Unit | Kept blocks | Rest cells | Rest area | Unit area | WC setup | WC hold | BC setup | BC hold |
|---|---|---|---|---|---|---|---|---|
| msv_dc_engine | 32 × msv_dcsec_lane, 32 × msv_dcvec_lane, 32 × msv_dc_lane_ops | 135,650 | 17,578 | 510,122 | stopped | stopped | stopped | stopped |

The rest is the sequencer, the output bank with its 16 `fakeregfile_128x64`
macros (4,400 µm²), the row permutation onto the output bank and the
cross-lane wiring. Counted the same way as msv_hh, one engine has about 4.7
million cells, of which the 32 merge lanes are half. The timing step of the
engine run was stopped after 83 minutes (99 minutes of processor time, 2.9 GB)
still in the pre-placement buffering (`repair_design`), before any report.
The cut netlist has 642,455 port bits, most of them lane pins, and every
cross-lane output fans out to 32 or 64 lane instances, so buffering takes far longer
than the size of the rest suggests. Only the area of the engine is known,
and the rest's own paths (sequencer, output bank, row permutation) have no
timing figure.

The lanes decode their requests one cycle ahead, so the control word
(`ctrl`) reaches no operator request within its cycle. msv_dc_seq gives the
state of its next cycle on an `ahead` output. From it msv_dc_geom_ahead
registers the lane geometry, the block base and the lane's offset in the
block included, and `msv_dcsec_decode` and `msv_dcvec_decode` register every
step compare of the request selects and the bus index of each streamed
operand. The merge lane's decode also registers which lanes hold the two
halves of its close-pole group at the coming tree step, so its pair select
is the live flags masked by that register, a priority pick and a one-hot
operand select. No cycle of the schedule moves, and `msv_dc_decode_chk`
checks every registered field against the value formed from the current
state.

The requests are still not registered before the operator set, so the
two-halves rule above does not settle them. `make synth-join
UNIT=msv_dc_slice` joins the three lane netlists as one lane slice of the
engine is wired (`msv_dc_slice.v`) and times them as one netlist. ABC
stopped with a segmentation fault on msv_dcvec_lane with the area script, so
that lane is synthesized with the speed script (`make synth UNIT=msv_dcvec_lane
SYN_STAGE=synth`) and the other two with the area script. The lane index is
a port of the lane runs and of the slice with the usual 300 ps input delay,
although the engine ties it to a constant.

On these lanes (commit 6dbacb8) the slice misses 3 ns at the slow corner by
24.7 ps (`make synth-join UNIT=msv_dc_slice`, +1,407.1 ps at the fast
corner, hold +30.6 ps and +20.2 ps). msv_dcsec_lane (25,457 cells,
+1,431.2 ps WC alone) and msv_dc_lane_ops (43,371 cells, +878.6 ps WC alone)
were synthesized with the area script and the merge lane with the speed
script. The worst path starts at a live flag (`live[19]`), runs through the
merge lane's pair window mask, priority pick and one-hot pole select (about
980 ps, of which about 300 ps are the buffers of the pick's fan-out to 64
operand bits) and ends in the first stage of the shared adder 2
(`u_ops.u_ops.g_add[2].u_add.stage_s1[20]`). The join was stopped before
its per-group reports, so the named paths of the slice have no figure. On
its own the merge lane has 80,639 cells, 8,284 µm² and 3 macros and meets
with 1,414.1 ps at the slow corner and 1,935.2 ps at the fast one, against
1,176.6 ps and 1,825.3 ps at commit bcdf15e. No request depends on `ctrl`
within the cycle any more. Its selects measured as named paths, in ps:

| Merge lane paths | WC setup | BC setup |
|---|---|---|
| from `pole` | 1892.9 | 2168.2 |
| from `weight_z` | 1755.3 | 2110.4 |
| from `root_tau` | 2037.4 | 2227.5 |
| from `root_org` | 2035.4 | 2226.7 |
| from `zh` | 2139.6 | 2276.0 |
| from `q_rd_data` | 2064.3 | 2244.1 |

The slice figures before were -163.1 ps from `ctrl` and -194.3 ps from
`lane` at commit bcdf15e, on which only the solver lane decoded ahead, and
-559 ps at commit c07e00c, with no decode registered. Neither of the first
two paths exists now, because the group window, the base and the offset
come from registers. The remaining 25 ps would go with a copy of the pair
pick per operand or a register in part of the select. The path from
msv_dc_seq into the decode registers is timed only from the 300 ps budget
on `ahead`.

### Whole design

The whole design is synthesized at K_MAX 8 with the blocks of
`SYN_KEEP_msv_top` kept, the lanes, stores, scalar chain, D&C lane blocks and
FP operators:

    make synth UNIT=msv_top BUILD=k8 KEEP=1 ABC_AREA=1 SYN_KEPT_PATHS=0 SYN_KEPT_INPUTS=0 NUM_CORES=1

The kept instances are 8 × msv_hh_lane, msv_hh_store, msv_hh_scalar,
16 × msv_gram_lane, 8 × msv_back_lane, msv_back_sort, msv_back_store,
16 each of msv_dcsec_lane, msv_dcvec_lane and msv_dc_lane_ops (two engines
of eight lanes), and 42 × msv_fp_add, 27 × msv_fp_mul, 8 × msv_fp_cmac,
msv_fp_recip, msv_fp_sqrt, 18 × msv_fp_i2f and 8 × msv_fp_f2i16 outside
them. Figures for commit 9b2ec27. Slack in ps, area in µm² including the
macros of the rest. The rest cells do not count the 189 kept instances,
which the results line of `slack.py` includes (516,271).

| Unit | Rest cells | Rest area | Macros in the rest | WC setup | WC hold | BC setup | BC hold |
|---|---|---|---|---|---|---|---|
| msv_top, K_MAX 8 | 516,082 | 91,740 | 54 | 626.5 | 12.6 | 1811.0 | 12.1 |

The macros of the rest are 8 × `fakeram7_64x256` (msv_chbuf),
18 × `fakeregfile_128x64`, 16 × `fakeregfile_64x64` and
12 × `fakeregfile_32x46`. The kept blocks have not been synthesized at
K_MAX 8, because the cut netlist does not need them, so the area of the whole
design is not given.

The worst setup path at the slow corner is the schedule calculator of
msv_cmd again (`u_cmd.u_admit.u_calc.desc_s1[41]` to `lat_s2[182]`), as in
the msv_cmd row above. At the fast corner it runs from the `timebase` input
port to `u_cmd.u_fetch.fetch_admit_head`. The worst hold paths are
`timebase[0]` to `u_cmd.u_jobs.u_exports.timebase_history_q[0]` at the slow
corner and `u_ubuild.u_pack.beat[0]` into the address of a column buffer
macro of the pack stage at the fast one. The top level has its own reset
synchronizer, whose output is timed, so every report also holds a recovery
or removal path from `u_reset_sync.sync_q[1]` (at least 2,753 ps of
recovery and 83.8 ps of removal slack). `slack.py` takes the worse of the two
path groups.

`SYN_KEPT_INPUTS=0` removes the input delays from the kept blocks' outputs,
so no path that starts in a kept block is timed, and `SYN_KEPT_PATHS=0`
leaves out the reports into and out of the kept blocks. Paths from the rest
into a kept block are timed as before. With the usual constraints on all
160,772 port bits of the cut netlist, the timing step was stopped at its
90-minute limit (1 h 33 min of wall time, 2.6 GB) still inside the first
timing update of `repair_design`. A run without the buffering was stuck in
its first report in the same way after 20 minutes. Samples of both processes
showed OpenSTA seeding the input delay arrivals (`Search::inputDelayTag`),
which is why the kept outputs were left unconstrained. The engine run above
probably stopped for the same reason.

Run times and memory, from `/usr/bin/time -v` and the flow's own log:

| Step | Wall time | Peak memory |
|---|---|---|
| Yosys with kept blocks (ABC 871 s of it) | 23 min 36 s | 6.8 GB |
| `cut.tcl` | 2 min 24 s | 4.8 GB |
| `sta.tcl`, kept outputs unconstrained | 9 min 37 s | 3.6 GB |
| `sta.tcl`, usual constraints | stopped at 90 min | 2.6 GB |

The OpenROAD steps run one thread each (`NUM_CORES=1`), because the flow
otherwise starts as many threads as the machine has cores.

The flattened design stalled in resource sharing before (see below). The
flow has no variable of its own for that pass, but its synthesis script
(`scripts/synth.tcl` of the flow) hands `SYNTH_ARGS` to the Yosys `synth`
command (`synth -flatten -run :fine`), which skips the `share` pass when
given `-noshare`. `config.mk` sets `SYNTH_ARGS` to `-noabc` and adds
`-noshare` when the run is made with `SHARE=0`. Without sharing, two
arithmetic operators that are never used in the same cycle are not merged,
so the netlist can only grow.

`make synth-top SHARE=0 SYN_LOCK_SYNTH="flock /tmp/msv-big.lock"` (K_MAX 8,
flattened, area script) went past the point where the run with sharing had
stalled, through the rest of the coarse passes, the memory mapping and the
technology mapping (`techmap`). It was stopped by hand after 41 minutes, with
Yosys at a peak of 12.2 GB in the `opt` pass after the technology mapping and
before ABC, so it did not reach its 90-minute limit and gave no netlist. The
flattened msv_gram alone needed 13.3 GB in ABC (below), so the flattened
design will need more memory than the 23 GB machine it was run on can spare
for one job.

### Not synthesized

msv_dc_engine has not been synthesized flattened at any build. The default
build was stopped after 21 minutes with Yosys at 5.2 GB and still in the
coarse passes (FSM extraction), and the K_MAX 8 build (`make synth
UNIT=msv_dc_engine BUILD=k8 SYN_STAGE=synth ABC_AREA=1`) after 16 minutes at
1.4 GB in the SAT-based resource sharing pass, both on RTL before the lane
operators were shared. It was not tried again, because the kept-block run
above measures the same logic.

The flattened design has not been synthesized at any build. `make
synth-top` with resource sharing was stopped at a 70-minute limit with Yosys
still in `share` (3.3 GB), and with `SHARE=0` by hand after 41 minutes at
12.2 GB before ABC (section Whole design). The kept blocks of msv_top have
not been synthesized at K_MAX 8, and no path in the whole design that starts
at a kept block has been timed, because that timing step was stopped at its
90-minute limit.

The flattened run of msv_gram (about 1.2 million cells) ended after 98
minutes when ABC was killed (status 9) at a peak of 13.3 GB, which is why it
is listed with kept blocks above.

## Layout

`make pnr` runs the stock OpenROAD flow on each block of the layout table
through placement, clock tree synthesis, routing and the finishing step, from
the same `config.mk` and `constraint.sdc` as synthesis. Only `UNIT`, `BUILD`
and `CORE_UTILIZATION` change from block to block, and the memory blocks take
their lower utilization from `PNR_UTIL_<unit>` in `pnr.mk`. Results go to
`build/pnr/<build>/<unit>/`, and one line per block is appended to
`build/pnr/results.txt`.

| Target | What it runs |
|---|---|
| `make pnr` | every block of `PNR_BLOCKS` in `pnr.mk` one after another (two at a time with `-j2`), then the table |
| `make pnr UNIT=<module> [BUILD=<build>] [CORE_UTILIZATION=<percent>]` | one block |
| `make pnr UNIT=<module> PNR_STAGE=synth` | one block up to a stage of the flow, here its synthesis and cell count |
| `make pnr-report` | the table from the reports already written |
| `make gate` | the gate-level checks (section Gate-level simulation) |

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
the RTL of commit 877b083, read by `pnr_report.py`. Slack in ps after routing, on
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
| msv_fp_sqrt | default | | | | | | | | | | | not run |
| msv_fp_cmac | default | | | | | | | | | | | not run |
| msv_reflstore | default | | | | | | | | | | | not run |
| msv_regs | default | | | | | | | | | | | not run |
| msv_xbuf | default | | | | | | | | | | | not run |
| msv_dma_pfq | default | | | | | | | | | | | not run |
| msv_dma_wsched | default | | | | | | | | | | | not run |
| msv_dma_rd | default | | | | | | | | | | | not run |
| msv_dma_wr | default | | | | | | | | | | | not run |
| msv_cmd_time | default | | | | | | | | | | | not run |
| msv_cmd_fetch | default | | | | | | | | | | | not run |
| msv_cmd_exports | default | | | | | | | | | | | not run |
| msv_cmd_calc | default | | | | | | | | | | | not run |
| msv_cmd_jobs | default | | | | | | | | | | | not run |
| msv_cmd_admit | default | | | | | | | | | | | not run |
| msv_gram_lane | default | | | | | | | | | | | not run |
| msv_dcsec_lane | default | | | | | | | | | | | not run |
| msv_dc_seq | default | | | | | | | | | | | not run |
| msv_dc_outbank | default | | | | | | | | | | | not run |
| msv_ubuild_tree | default | | | | | | | | | | | not run |
| msv_ubuild_pack | default | | | | | | | | | | | not run |
| msv_fp_lane_tree | k8 | | | | | | | | | | | not run |
| msv_back_sigma | k8 | | | | | | | | | | | not run |
| msv_back_store | k8 | | | | | | | | | | | not run |
| msv_back_sort | k8 | | | | | | | | | | | not run |
| msv_hh_scalar | k8 | | | | | | | | | | | not run |
| msv_chbuf | k8 | | | | | | | | | | | not run |
| msv_hh_store | k8 | | | | | | | | | | | not run |
| msv_dcvec_lane | k8 | | | | | | | | | | | not run |

Only the blocks with figures were laid out for this table. The others were
queued behind them and not started, because the machine was shared with other
long jobs and detailed routing dominated every run: msv_fp_f2i16 (649 cells)
took about 15 minutes and msv_fp_recip (9,234 cells) about 80, so the queue
was stopped before msv_regs. No block has needed a second
attempt.

## Gate-level simulation

No shipped build can be synthesized whole (section Whole design), so `make
gate` works unit by unit at K_MAX 8 (`GATE_BUILD`). For each unit of
`GATE_UNITS` it synthesizes the unit with the area script, runs the reset
check below on that netlist, then builds the top-level testbench with the
netlist in place of the unit's RTL and runs one test (`GATE_TEST`, `single`
with seed 1 by default). Verilator does not run the UDP tables of the PDK's
sequential cells, so the testbench takes the PDK's combinational models and
two-state models of the flops and latches (`dv/gate/asap7_seq_2state.v`).
The checkers bound to the unit itself are left out, because they read its
internal signals. At the end `make gate` runs the reset check on the routed
netlist (`6_final.v`) of every block of `make pnr` that has one.

The reset check (`dv/gate/xstart.py`) runs in Icarus with the PDK's own cell
models (`*RVT*.v` and `empty.v`) and our macro models from `rtl/common/`, so
every flop and macro word starts at X. The inputs are X for the first four
cycles of reset and zero for the next four, then `rst_n` is released. On each
of the next 32 cycles every output bit must be known, except the data ports
listed in `dv/gate/data_ports.txt`, each with the valid or strobe that
qualifies it. A state bit without reset that holds its own value stays X and
fails the check. A data register that loads from the idle inputs during reset
does not.

Results of `make gate-unit UNIT=<unit>` (`GATE_TOP=0` for the rows without a
top-level test) on the RTL of commit 877b083. These netlists were synthesized
with the defines of the default build (M_MAX 128, K_MAX 32), because the rule
took them from `BUILD` instead of `GATE_BUILD` when they were made. The FP
operators do not depend on the build. Cells are those of the area script.

| Unit | Cells | Reset check from X | K_MAX 8 top-level test `single`, seed 1 |
|---|---|---|---|
| msv_regs | 8,151 | pass | pass, 9614 passed, 0 failed |
| msv_cmd | 133,047 | pass, data ports X: cmd_dma_exp_req, cmd_dma_pf_req, cmd_dma_rec_req, cmd_gram_job | not valid, see below |
| msv_dma | 64,915 | FAIL, X after reset: axi_araddr, axi_arid, axi_arlen, axi_awaddr, axi_awlen, axi_wdata, axi_wlast, axi_wstrb (data ports X: dma_chbuf_wr_data, dma_chbuf_wr_part, dma_chbuf_wr_row, dma_cmd_desc_rsp, dma_cmd_exp_rsp, dma_cmd_pf_rsp, dma_cmd_rd_buserr, dma_cmd_rec_rsp, dma_cmd_wr_buserr, dma_xbuf_rd_bank, dma_xbuf_rd_beat, dma_xbuf_rd_kind) | not run |
| msv_chbuf | 74,907 | pass, data ports X: chbuf_gram_rd_data, chbuf_ub_rd_data | not run |
| msv_reflstore | 4,638 | pass, data ports X: refl_back_rd_data | not run |
| msv_dcsec_lane | 25,457 | pass, data ports X: lane_org, lane_tau, lane_weight | not run |
| msv_dcvec_lane |  | not run | not run |
| msv_dc_lane_ops |  | not run | not run |
| msv_fp_add | 2,634 | pass, data ports X: out_result | pass, 9614 passed, 0 failed |
| msv_fp_mul | 8,080 | pass, data ports X: out_result | not run |
| msv_fp_cmac | 30,686 | pass, data ports X: out_result | not run |
| msv_fp_div | 10,504 | pass, data ports X: out_result | not run |
| msv_fp_recip | 10,266 | pass, data ports X: out_result | not run |
| msv_fp_sqrt | 8,075 | pass, data ports X: out_result | not run |
| msv_fp_i2f | 1,020 | pass, data ports X: out_result | not run |
| msv_fp_f2i16 | 704 | pass, data ports X: out_result | not run |

| Routed block | Build | Reset check from X |
|---|---|---|
| msv_fp_i2f | default | pass, data ports X: out_result |
| msv_fp_f2i16 | default | pass, data ports X: out_result |
| msv_fp_add | default | pass, data ports X: out_result |
| msv_fp_mul | default | pass, data ports X: out_result |
| msv_fp_div | default | pass, data ports X: out_result |
| msv_fp_recip | default | pass, data ports X: out_result |

msv_dma fails the check: eight of its AXI outputs, which are ports of
msv_top, are X until their first burst. `axi_arid`, `axi_araddr` and
`axi_arlen` come from flops of msv_dma_rd without reset, loaded only with an
address, and `axi_awaddr`, `axi_awlen`, `axi_wdata`, `axi_wstrb` and `axi_wlast`
from the heads of the AW and W FIFOs of msv_dma_wr, whose storage has no
reset. Every valid and ready of the unit is known. AXI ignores a payload while
its valid is low, but every top-level port must be known after reset, so this
is listed as an RTL fault until those payloads are reset or masked.

The msv_regs and msv_fp_add netlists passed the K_MAX 8 test although they
were synthesized at the default build. The msv_cmd run put a K_MAX 32 netlist
into the K_MAX 8 testbench, so its failure (channel reads at no valid address
from cycle 41, then a job with K = 0 at the Gram checker) says nothing about
the netlist and is not counted. It must be run again with a K_MAX 8 netlist.
The top-level tests of the other units were not run in this session. A
testbench build with one unit's netlist took 15 to 20 minutes on the shared
machine, and about 50 minutes with the 133,047 cells of msv_cmd. The
first build with the adder netlist inlined in every one of its instances ran
out of memory, which is why the operators are now verilated as blocks of
their own.
