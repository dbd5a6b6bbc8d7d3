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
- Build parameters M_MAX (32, 64, 128) and K_MAX (8, 16, 32), one .f file list
  per tested build in `rtl/builds/`.

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL, one folder per unit, packages and `msv_top.sv` |
| `dv/` | unit testbenches, the C reference model, the top-level testbench, regression and mutant scripts |
| `doc/` | specification (`interface.rst`, `pipeline.rst`, `numerics.rst`, `schedule.rst`, the stage listings `ops_*.rst`), design review, test plan, verification, known issues |
| `syn/` | ASAP7 synthesis and timing flow, per unit or whole |
| `sw/` | C register header |
| `formal/` | SymbiYosys proofs of msv_cmd at K_MAX = 4 |

## Running

The test command is `make test`, and `.ci/run` runs `make lint`, then `make
elab` in the background beside `make test` and then `make mutants`, after
installing ccache and the Python packages it needs, and prints the time of
each. `make test` runs the unit tests and the `ci` tier of
`dv/tb/regression.list`, `make test-full` runs the unit tests and both tiers,
and `make tb-regress` runs every top-level line on every build. Every
Verilator build compiles through ccache when it is on the path, with its
cache in `build/ccache`.
The tools expected on the machine are Verilator 5.052, slang, Yosys with
read_slang, SymbiYosys, Verible, Python 3.11 with NumPy and gcc, and the
Python package softfloatpy checks the FP operators. The float64 references of
the accuracy harness are NumPy's LAPACK-backed `svd` and `eigh`, so SciPy is
not needed.

| Command | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on every tested build, Verible format check of `rtl/` |
| `make elab` | Yosys elaboration: no latch, loop, undriven or multiply driven net |
| `make test` | unit tests, model tests and the `ci` tier of the top-level regression |
| `make test-full` | unit tests, model tests and both tiers of the top-level regression |
| `make mutants` | the mutant table against its catching tests |
| `make tb-build BUILD=<build>` | top-level testbench of one build (default, k8, k16, m32, m64) |
| `make tb-run BUILD=<build> TEST=<name> SEED=<n>` | one top-level test |
| `make schedule` | regenerates `doc/schedule_table.rst` |
| `make synth UNIT=<module>` | ASAP7 synthesis and floorplan timing of one unit (`KEEP=1` keeps its lanes, stores and operators as separate blocks) |
| `make tb-latency` | the latency count at the requirements' full channel counts, outside CI |
| `make cmd-formal` | bounded proofs of msv_cmd |
| `make dma-share` | write port turns, burst spans and export ends against the drain bound, over the write response latency, inside and beyond the bound's condition |
| `make tb-lint` | Verible lint of the top-level testbench |

## Measured results

Figures on the default build (M_MAX 128, K_MAX 32), each with the make
target that measured it. Cycles are 3 ns on the reference flow.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, M=64 K=16 T=16 iters=10 | at most 6,000 cycles | 5,843 cycles | `make schedule`, top-level test `latency` |
| Latency, M=K=T=32 iters=10 | at most 12,000 cycles | 10,810 cycles | `make schedule` |
| Latency spread over data | zero over 2,000 random and 200 degenerate channels per shape | zero over all 2,200 jobs at M=64 K=16 and all 2,200 at M=K=T=32 | `make tb-latency` |
| Interval bound, M=64 K=16 T=16 | at most 2,500 cycles | 1,607 cycles (largest stage occupancy, D&C halved) | `make schedule` |
| Achievable rate, K=16 M=128, 200 draws | within 1% of float64 | within 0.001% | `make accuracy` |
| Capacity after reduction, 8 panels M=K=32 T=16 | within 1% of float64 | within 0.001% | `make accuracy` |
| max \|V^H V − I\| | below 1e-4 | 1.5e-6 (K=16), 2.2e-6 (K=32) | `make accuracy` |
| \|BV − VΛ\|_F / \|B\|_F | below 1e-4 | 5.7e-7 (K=16), 9.6e-7 (K=32) | `make accuracy` |
| Householder step of length i | about 90 + i cycles | 84 + i cycles | `make hh-test` |
| Secular iteration at merge size L | about 50 + L cycles | L + 48 cycles, every level cycle-exact | `make dc-test-k8` |
| FP operators at 3 ns, slow corner | positive slack | +817 ps (cmac) to +2,159 ps (f2i16), floorplan-level STA | `make synth-ops`, table in `syn/README.md` |
| Units at 3 ns, both corners | positive setup slack | +630 ps (msv_cmd) to +2,315 ps (msv_chbuf) at the slow corner on the synthesized netlist, D&C lanes +809 to +916 ps each alone | `make synth UNIT=<unit> SYN_STAGE=synth ABC_AREA=1`, table in the synthesis README |
| Units with lanes, stores and operators kept as blocks | positive setup slack | rest of msv_hh +1,921 ps, msv_gram +2,046 ps, msv_back +2,004 ps, msv_ubuild +1,736 ps at the slow corner; rest of msv_dc_engine not finished (area 510,122 µm² per engine) | `make synth UNIT=<unit> KEEP=1 ABC_AREA=1` |
| D&C lane with its operator set | positive setup slack | whole slice -24.7 ps at the slow corner from a live flag through the merge lane's pair select (listed; -163 ps and -559 ps in earlier rounds) | `make synth-join UNIT=msv_dc_slice` |
| Whole design | synthesized and timed | K_MAX 8 with lanes, stores and D&C lane blocks kept: rest 516,082 cells, 91,740 µm², 54 macros, +626.5 ps setup at the slow corner, +12.1 ps hold, paths out of the kept blocks not timed; flattened run not finished | `make synth UNIT=msv_top BUILD=k8 KEEP=1 ABC_AREA=1 SYN_KEPT_PATHS=0 SYN_KEPT_INPUTS=0`, `make synth-top SHARE=0` |
| FP operators per D&C lane | one of a kind for each busy in the same cycle | 11 (18 before the sharing), 704 over both engines | counted from the RTL of `msv_dc_lane_ops` |

The accuracy figures come from the C reference model, which the RTL matches
bit for bit in the unit tests and in the top-level scoreboard. The stage
latencies of every tested build are in `doc/schedule_table.rst`.

The `ci` tier of the top-level regression runs on all five builds against
the C reference model, with every bound checker, random memory latency,
backpressure, errors, resets and timebase jumps, four-ring streams posted
in order within the eight job slots, and exports drained under write
traffic at their burst-count bound. In the last run of `.ci/run` all 129
entries of `make test` passed: 35 top-level runs on the default build, 22
on K_MAX 8 and 11 each on K_MAX 16, M_MAX 32 and M_MAX 64, and the 39 unit
and model tests. `make mutants` killed 30 of the 31 deliberate test bugs
and the last is waived as equivalent. The whole `.ci/run` took 4,274 s on
this machine, over the half-hour aim (see the known issues).

The known issues, missed targets and features not yet built are listed in
`doc/known_issues.rst`.
