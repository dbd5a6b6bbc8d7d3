# Massa-SVD

Massa-SVD is a channel singular value decomposition subsystem for massive-MIMO
and distributed-MIMO radios, written in SystemVerilog. Each job takes a complex
int16 channel matrix H of up to 128 antennas by 32 layers and returns FP32
singular values and right and left singular vectors to a chosen rank T, on a
static schedule: a job starts on its release cycle and finishes a number of
cycles later that depends only on (M, K, T, iters).

The method is the four-step SVD of "Highly Parallel Singular Value
Decomposition for Low-Latency MIMO Processing": the Gram matrix B = H^H H,
Householder tridiagonalization of B, divide-and-conquer diagonalization of the
tridiagonal T, then Σ = sqrt(Λ), V = Q_T Q_D and U = H V Σ^-1 for the T
dominant columns.

```
            APB4                                       AXI4 256-bit master
              |                                               |
          msv_regs ---- msv_cmd -------------------------- msv_dma
          (registers,   (rings, selection, admission,     (descriptors, H prefetch,
           interrupt)    release, retire, records)          exports, records)
                          | start at release                 |         ^
                          v                                  v         | export buffers
 msv_chbuf ==H==> [1 msv_gram] -> [2 msv_hh] -> [3 msv_dc] -> [4 msv_back] -> [5 msv_ubuild]
     ^                 |  B          | T, reflectors  2 engines   |  Σ, V          |  U
     |                 v             v                            v                v
     +== H again ===== Gram export   reflector store              Σ/V export      U export
```

## Features

- Four descriptor rings with strict priority, absolute or slot-relative
  releases against a 64-bit timebase, admission against the reservations of
  every stage, D&C engine, channel granule and export bank, deadline tracking
  and completion records in per-ring completion rings.
- Five-stage job pipeline with double-buffered hand-offs, two D&C engines and
  a four-slot reflector store, so up to six jobs are in flight. Each D&C lane
  has one operator set (six adders, three multipliers, a divider and a square
  root) shared by the secular solver and the vector unit.
- Exact 40-bit Gram accumulation, FP32 arithmetic everywhere after it (round
  to nearest even, subnormals flushed), correctly rounded divide, reciprocal
  and square root, all fully pipelined.
- FP32 or block-scaled int16 U export, Gram export for zero-forcing detection.
- Build parameters M_MAX (32, 64, 128) and K_MAX (4, 8, 16, 32), one .f file
  list per tested build in `rtl/builds/`. The shipped builds `default`
  (M_MAX 128, K_MAX 32), `k16`, `k8`, `m64` and `m32` cover K_MAX 8 to 32,
  and `k4` (M_MAX 32, K_MAX 4) is a verification build for the stage proofs
  and the first end-to-end runs. Any other value stops elaboration.

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL, one folder per unit, packages and `msv_top.sv` |
| `dv/` | unit testbenches, the C reference model, the top-level testbench, regression and mutant scripts |
| `doc/` | specification (`interface.rst`, `pipeline.rst`, `numerics.rst`, `schedule.rst`, the stage listings `ops_*.rst`), design review, test plan, verification, known issues |
| `syn/` | ASAP7 synthesis and timing flow, per unit or whole |
| `sw/` | C register header |
| `formal/` | SymbiYosys proofs of msv_cmd, of the five stage sequencers and of the hand-off banks of the stage chain at K_MAX = 4 |

## Running

The test command is `make test`. `.ci/run` installs ccache and the other
distribution packages it needs with apt-get where they are missing and NumPy
and softfloatpy with pip, checks that every tool is on the path, and then runs
`make test` in the foreground with three jobs beside it: `make elab` and then
`make lint`, `make formal`, and `make mutants`, whose rows each start once
their catching test has run. `make coverage` follows `make test`. The
regression builds the K_MAX 8 testbench on the RAM macro models and the
M_MAX 32 testbench with line coverage and the test plan's cover points, and
`make coverage` merges their data. Each
step prints its time, and the last line is the `N passed, M failed` line of
`make test`. `dv/regress.py` starts each test as soon as its own build is
done, the longest first, within a memory limit. `make test` runs the `ci`
entries of `dv/regress.list` and the `ci` tier of `dv/tb/regression.list`,
`make test-full` runs both tiers of both lists, and `make tb-regress` runs
every top-level line on every build. Every Verilator build compiles through
ccache when it is on the path, with its cache in `build/ccache`.
The tools expected on the machine are Verilator 5.052, slang, Yosys with
read_slang, SymbiYosys with Yices, Verible, Icarus Verilog 13 for the
gate-level check, the OpenROAD flow scripts with ASAP7 for synthesis and
layout, Python 3.11 with NumPy, and gcc. The Python package softfloatpy checks
the FP operators. The float64 references of the accuracy harness are NumPy's
LAPACK-backed `svd` and `eigh`, so SciPy is not needed.

| Command | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on every tested build, Verible format check of `rtl/` |
| `make elab` | slang and Yosys: no latch, loop, undriven or multiply driven net (K_MAX 4, 8 and 16 flattened, K_MAX 32 builds module by module), and `make elab-reject`, which checks that K_MAX 2, 12 and 64 and M_MAX 16, 48 and 256 stop slang, Verilator and Yosys |
| `make test` | unit tests, model tests and the `ci` tier of the top-level regression |
| `make test-full` | both tiers of the unit and top-level lists |
| `make coverage` | merges the coverage data of the instrumented runs of `make test COVERAGE=1` and checks 90% of lines and branches per unit and every test-plan cover point |
| `make formal` | every SymbiYosys task of CI: unbounded proofs of msv_cmd (fetch, admission, schedule calculator, job table), the five stage sequencers at K_MAX 4 and a model of the stage chain's hand-off banks, cover tasks |
| `make formal-open` | proofs too slow for CI, outside CI: the bounded response of the job table |
| `make mutants` | the mutant table against its catching tests |
| `make tb-build BUILD=<build>` | top-level testbench of one build (default, k8, k16, m32, m64, k4, and each with the suffix `macro` for the RAM macro models) |
| `make tb-run BUILD=<build> TEST=<name> SEED=<n>` | one top-level test |
| `make schedule` | regenerates `doc/schedule_table.rst` |
| `make synth UNIT=<module>` | ASAP7 synthesis and timing of one unit |
| `make synth-abstract UNIT=<module>`, `make synth-hier` | synthesis of a block over the Liberty abstracts of its children, and the whole hierarchy (`syn/README.md`) |
| `make pnr [UNIT=<module>]`, `make pnr-report` | the stock OpenROAD flow on ASAP7, block by block, and one line per block from its reports |
| `make gate`, `make gate-unit UNIT=<module>` | gate-level check: reset from X in Icarus and one top-level test with the unit's netlist in place of its RTL |
| `make tb-latency` | the latency count at the requirements' full channel counts, outside CI |
| `make cmd-formal` | the msv_cmd proofs of `make formal` alone |
| `make dma-share` | write port turns, burst spans and export ends against the drain bound, over the write response latency, inside and beyond the bound's condition |
| `make tb-lint` | Verible lint of the top-level testbench |

## Measured results

Figures on the default build (M_MAX 128, K_MAX 32), each with the make
target that measured it. Cycles are 3 ns on the reference flow.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, M=64 K=16 T=16 iters=10 | at most 6,000 cycles | 5,843 cycles | `make schedule`, top-level test `latency` |
| Latency, M=K=T=32 iters=10 | at most 12,000 cycles | 10,810 cycles | `make schedule` |
| Latency spread over data | zero over 2,000 random and 200 degenerate channels per shape | zero over all 2,200 jobs at M=64 K=16 (5,843 cycles each) and all 2,200 at M=K=T=32 (10,810 cycles each), commit c1a8524 (six of the sixteen parts run by hand with the target's command) | `make tb-latency` |
| Interval, stage bound, M=64 K=16 T=16 | at most 2,500 cycles | 1,607 cycles (largest stage occupancy, D&C halved) | `make schedule` |
| Interval at the reset PREFETCH_ALLOW and WRITE_ALLOW, M=64 K=16 T=16 iters=10 | at most 2,500 cycles | 1,717 cycles (channel granules), 2,262 for int16 U with every column across a 4 KB boundary (export banks), computed, not measured | none, worked in `doc/schedule.rst`, section Initiation interval |
| Achievable rate, K=16 M=128, 200 draws | within 1% of float64 | within 0.001% | `make accuracy` |
| Capacity after reduction, 8 panels M=K=32 T=16 | within 1% of float64 | within 0.001% | `make accuracy` |
| max \|V^H V − I\| | below 1e-4 | 1.5e-6 (K=16), 2.2e-6 (K=32) | `make accuracy` |
| \|BV − VΛ\|_F / \|B\|_F | below 1e-4 | 5.7e-7 (K=16), 9.6e-7 (K=32) | `make accuracy` |
| Householder step of length i | about 90 + i cycles | 84 + i cycles | `make hh-test` |
| Secular iteration at merge size L | about 50 + L cycles | L + 48 cycles, every level cycle-exact | `make dc-test-k8` |
| FP operators at 3 ns, slow corner | positive slack | +817 ps (cmac) to +2,159 ps (f2i16), floorplan-level STA | `make synth-ops`, table in `syn/README.md` |
| Blocks and units at 3 ns, both corners | positive setup slack | every block and unit, with buffered ports (commit 91d9b34): +448 ps (msv_ubuild over its operator abstracts) to +2,287 ps (msv_chbuf) at the slow corner, msv_cmd +942 ps flattened, msv_hh +554 ps, msv_back +808 ps and msv_gram +2,015 ps over their block abstracts, msv_dc +1,187.6 ps over its two engines | `make synth-hier` (`make synth-abstract UNIT=<unit> [ABSTRACTS=1]` for each level), tables in `syn/README.md` |
| D&C lane slice (solver lane, merge lane, operator set) | positive setup slack | +62.5 ps at the slow corner, +1,431.7 ps at the fast corner | `make synth-join UNIT=msv_dc_slice` |
| D&C engine over its lane abstracts | positive setup slack | +105.0 ps at the slow corner, +1,646.2 ps at the fast corner, with buffered ports (commit 91d9b34) | `make synth-abstract UNIT=msv_dc_engine ABSTRACTS=1 ABC_AREA=1`, a step of `make synth-hier` |
| Whole design | synthesized and timed | timed through msv_top over its unit abstracts with buffered ports, +788.2 ps setup and +64.6 ps hold at the slow corner, +1,931.0 ps and +25.1 ps at the fast corner, 18,042,636 cells, 2,104,453 µm² and 648 macros (commit 91d9b34). The worst path is an unbuffered 520 fF net of msv_top, whose delay is extrapolated from the msv_dma abstract | `make synth-hier`, whose last step is `make synth-abstract UNIT=msv_top ABSTRACTS=1 ABC_AREA=1`, section Whole design of `syn/README.md` |
| Layout at 3 ns, both corners | every net routed, no router violation, no negative setup or hold slack | 21 of the 35 blocks of the layout table laid out clean (the eight FP operators, msv_regs, the four blocks of msv_dma, msv_cmd_time, msv_cmd_fetch, msv_cmd_exports, msv_cmd_calc, msv_gram_lane, msv_dcsec_lane, msv_dc_seq and msv_back_sigma): worst slow-corner setup +355.4 ps (msv_back_sigma), worst hold +3.4 ps (msv_fp_f2i16); msv_reflstore and msv_xbuf missed hold after clock tree synthesis in their first two attempts (-406.4 ps and -300.8 ps left at the repair's buffer limit), and with the port delays counted from a register clock pin their third attempts passed that repair but were stopped in routing; msv_ubuild_pack and msv_dc_outbank stopped in their first, msv_ubuild_tree was stopped in global routing on its first; the other 9, among them msv_cmd_jobs, not run yet | `make pnr`, table in `syn/README.md` |
| Gate-level reset from X | every control output known | every unit and block netlist of `make gate` at K_MAX 8 passes on commit bd0472a (msv_cmd on 903f2d5): msv_regs, msv_cmd, msv_dma, msv_chbuf, msv_reflstore, the three D&C lane blocks and the eight FP operators flattened, msv_gram, msv_hh, msv_back, msv_ubuild and msv_dc_engine over the netlists of their blocks, payload outputs with a valid or start of their own excepted as listed in `dv/gate/data_ports.txt`; msv_dc around its engines and msv_top's own logic not checked; the netlists of msv_cmd, msv_dma, msv_chbuf, msv_reflstore, msv_regs, msv_dc_lane_ops and msv_fp_add also pass `single` (seed 1) in place of their RTL, msv_dcsec_lane, msv_dcvec_lane and msv_fp_cmac do not build in the testbench, and the other units have not run it | `make gate-unit UNIT=<unit> [GATE_TOP=0]`, table in `syn/README.md` |
| FP operators per D&C lane | one of a kind for each busy in the same cycle | 11 (18 before the sharing), 704 over both engines | counted from the RTL of `msv_dc_lane_ops` |

The accuracy figures come from the C reference model, which the RTL matches
bit for bit in the unit tests and in the top-level scoreboard. The stage
latencies of every tested build are in `doc/schedule_table.rst`.

The `ci` tier of the top-level regression runs on the default, K_MAX 16,
M_MAX 32 and M_MAX 64 builds and on K_MAX 8 with the RAM macro models (the
plain K_MAX 8 build runs in the `full` tier), against the C reference model,
with every bound checker, random memory latency, backpressure, errors,
resets and timebase jumps, four-ring streams, more jobs than job slots,
stopped exports and drain allowances above 448. In the last run of
`.ci/run` (fresh clone of commit 903f2d5, empty HOME, eight cores shared
with a regression of two jobs, 1,256 s and 6,447 s of CPU) all 114
entries of `make test` passed: 11 top-level runs on the default build, 55
on K_MAX 8 with the RAM macro models, 9 on K_MAX 16, 5 each on M_MAX 32
and M_MAX 64, and 29 unit and model tests. `make coverage` found every
unit at 95% of its lines and branches or more (msv_cmd lowest, 95.6% of
lines) and all 73 cover points of the test plan hit. `make formal` passed
24 of 24 tasks, and `make mutants` killed 29 of its 30 deliberate test
bugs, the last waived as equivalent. The last run on two cores
(`taskset -c 0,1`, commit 0610281) took 3,770 s and 7,441 s of CPU
(`doc/verification.rst`, section Time of a CI run).

The known issues, missed targets and features not yet built are listed in
`doc/known_issues.rst`.
