Known issues
============

This list holds every failing test, missed target, design fault not yet
fixed, untested area and feature not yet built, each with its reason.
Failing tests stay in the regression and are named in
``dv/known_failures.txt``, which ``make test`` reads so that they are
reported without failing the run.

Failing tests
-------------

No test fails.

Design faults not yet fixed
---------------------------

* A stopped export still delays the next export of its bank in two ways
  that the specification states: responses return in issue order on the
  one AW ID, and the stopped export holds one of the eight export places
  until its responses arrive. A request waits for a place only while all
  eight are held, and then has no drain bound. ``place_wait`` provokes a
  place wait with 40 write bursts outstanding and checks the cycles in
  which the places free.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Target
     - Required
     - Best figure
     - Measured by
   * - Layout of msv_reflstore at the 333 MHz clock
     - every net routed, no router violation, no negative setup or hold
       slack at the slow and fast corners
     - third attempt (commit a67b755): hold repair after clock tree
       synthesis finished with 433 buffers, no setup or hold violation after
       global routing, detailed routing stopped unfinished (4,583 violations
       after its first pass, 3,100 in its second)
     - ``make pnr UNIT=msv_reflstore``
   * - Layout of msv_xbuf at the 333 MHz clock
     - every net routed, no router violation, no negative setup or hold
       slack at the slow and fast corners
     - third attempt (commit a67b755): hold repair after clock tree
       synthesis finished with 2,628 buffers, global routing stopped in
       its overflow iterations, detailed routing not started
     - ``make pnr UNIT=msv_xbuf``

Both blocks stopped in the hold repair after clock tree synthesis on their
first two attempts, while the input delays were counted from the clock port
(synthesis README, section Results). Counted from a register clock pin, as
the constraints now do, the repair finished in both (433 buffers in
msv_reflstore, 2,628 in msv_xbuf). In both blocks that pin is the read
clock of the macro of bank 0, column 0, because OpenSTA counts a macro with
a clock-to-output arc as a register.

The clock trees are still badly skewed among the macros, by 232 ps in
msv_reflstore and 530 ps in msv_xbuf at the fast corner, against at most
110 ps among the flops (``make pnr-cts``). The macro placer puts the macros
along the edges of the large cores of these low-utilization blocks, and no
clock tree option that we tried narrowed the spread by more than 64 ps.
The hold repair pays for the skew with buffers, 2,628 of them in msv_xbuf
beside the 10,155 cells of its synthesized netlist, and the hold margin of
every path into a macro depends on which sink the constraints pick as the
reference. A compact macro placement or a higher utilization has not been
tried.

msv_ubuild_pack and msv_dc_outbank drive macro pins straight from input
ports too (the write address and enable of the pack buffers, the write
data and address of the outbank RAM). Their first attempts stopped in the
same hold repair, with the input delays counted from the clock port, and
they have not been laid out again. A timing run on the placement of
msv_dc_outbank with the input delays counted from one of its flops still
left -119.9 ps after the hold repair's buffer limit, because its tree
reached the macros up to 280 ps later than the flops. The other blocks
with macros were not checked for this.

The whole design now meets 3 ns at both corners over its unit abstracts
(+788.2 ps at the slow corner and +1,916.0 ps at the fast one, ``make
synth-abstract UNIT=msv_top ABSTRACTS=1 ABC_AREA=1``, commit b955d07,
synthesis README, section Whole design). It had missed by 2,712.0 ps on
the reflector read data into msv_back, because every abstract gave its
input pins the whole unbuffered load behind them. ``hier.tcl`` now puts a
buffer on every port of a block before its figure and its abstract, and
every abstract was written again with it. No RTL was changed for it.

The D&C engine over its lane abstracts meets 3 ns at both corners
(+105.0 ps at the slow corner and +1,646.2 ps at the fast one, ``make
synth-abstract UNIT=msv_dc_engine ABSTRACTS=1 ABC_AREA=1``, commit
b955d07), and msv_dc over two engines meets it with +1,187.6 ps and
+1,985.1 ps (``make synth-abstract UNIT=msv_dc ABSTRACTS=1 ABC_AREA=1``).
The engine had missed by 346.2 ps from the live flag of one merge lane, which drove all 64 lanes of the engine, and then by 215.5 ps
from the rho output of one merge lane, which drove all 32 solver lanes
(synthesis README, section D&C engine).

The latency cap is met. The schedule gives 5,843 cycles at M=64, K=16,
T=16, iters=10 (cap 6,000) and 10,810 at M=K=T=32 (cap 12,000), and the
top-level test ``latency`` measures 5,843 on every job it runs. The margin
under the cap is 157 cycles, mostly because the D&C stage is still about
360 cycles over its plan at K=16. On commit c1a8524 ``make tb-latency``
ran all eight parts at M=64, K=16 (2,200 jobs, every one at 5,843 cycles,
spread 0), two at a time on two shared cores, with the M=64 parts ordered
first (``TB_LATENCY_RUNS``) so that one shape would be complete.
At M=K=T=32 two of the eight parts finished there, and the other six
were run afterwards with the same testbench binary, seeds and plusargs
through ``dv/tb/run_test.sh``, as the target runs them, six at a time.
``dv/tb/latency_summary.sh`` over all sixteen parts then passed both
shapes: 2,200 of 2,200 jobs each, every one at its table latency
(spread 0). The RTL changes since c1a8524 are the reset of two word
enable registers and the msv_cmd export hand-over and bus error
interrupt. They change no stage schedule, the top-level ``latency`` test
gives the same cycles on them, and the full count was not repeated.

Not built or not run
--------------------

Synthesis and layout

* msv_top is timed over unit abstracts, not as one netlist. Every
  abstract has a buffer on each port, holds one setup and hold value per
  input, and was written on the synthesized netlist without wires. Every
  level was synthesized and its abstract written again by ``make
  synth-hier`` on commit 91d9b34.
* The pre-placement buffering at a parent leaves a net alone when a block
  pin drives it. The worst path of msv_top is such a net, the read beat
  from msv_dma to the read addresses of the 104 macros of the three export
  buffers (520 fF). Its 2,161.8 ps are extrapolated from an output table of
  the msv_dma abstract that ends at 92 fF, with a transition of 3.7 ns, so
  the figure of that path is not reliable. With a buffer after every block
  pin of msv_top that drives more than four pins, in a diagnostic run
  outside the make targets at the slow corner only, the trees on those
  nets left +891.9 ps, so the table figure errs on the safe side. No
  parent's run buffers such nets, and the parents below msv_top were not
  searched for them.
* The synchronized reset is not timed into the units at any level, because
  each block's own run puts a false path on its ``rst_n`` and its abstract
  has no arc on that pin. Its recovery and removal checks are left to the
  placed design. Only flops in the netlist of msv_top itself, such as
  those of the three export buffers, have their recovery checks timed
  there (+2,895.6 ps at the slow corner, commit b955d07).
* A hold figure through an abstract is not a hold sign-off, because an
  abstract holds one delay per arc for setup and hold alike.
* ``make pnr`` laid out 21 of the 35 blocks of its table (the eight FP
  operators, msv_regs, the four blocks of msv_dma, msv_cmd_time,
  msv_cmd_fetch, msv_cmd_exports, msv_cmd_calc, msv_gram_lane,
  msv_dcsec_lane, msv_dc_seq and msv_back_sigma), each with every net
  routed, no router violation and positive setup and hold slack at both
  corners.
  msv_reflstore and msv_xbuf stopped in clock tree synthesis on their first
  two attempts, and msv_ubuild_pack and msv_dc_outbank on their first, all
  on hold repair (above). The third attempts of msv_reflstore and msv_xbuf,
  with the port delays counted from a register clock pin, passed that
  repair, and each was stopped unfinished in routing (synthesis README,
  section Results). msv_ubuild_tree (117,869 instances) was stopped in
  global routing on its first attempt. The other 9, msv_cmd_jobs (60,951
  cells with msv_cmd_exports, about 18 GB to route), msv_cmd_admit and
  the K_MAX 8 blocks msv_fp_lane_tree, msv_back_store, msv_back_sort,
  msv_hh_scalar, msv_chbuf, msv_hh_store and msv_dcvec_lane, have not run.
  The machine was shared with the rest of the work, and a 24,000-cell
  block (msv_fp_cmac) took about 100 minutes on two cores.
* Gate level: the reset check from X (``make gate-unit UNIT=<unit>
  GATE_TOP=0``) passes at K_MAX 8 on commit bd0472a (msv_cmd on commit
  903f2d5) on every unit and block of ``GATE_UNITS``, with the payload
  outputs of ``dv/gate/data_ports.txt`` excepted. msv_gram, msv_hh, msv_back,
  msv_ubuild and msv_dc_engine are checked as their own netlist over the
  netlists of their blocks, because they are too large to flatten. msv_dc
  around its two engines and the logic of msv_top itself (the export
  buffers and the reset synchronizer) are not checked, and ``make gate`` as
  a whole was not run. The check watches 32 idle cycles only, so a listed
  payload port is never seen while its valid is high. Only the top-level
  runs do that.
* Gate level, top-level test ``single`` (seed 1) with a K_MAX 8 netlist in
  place of the RTL: it passes for msv_cmd (commit 903f2d5), msv_dma,
  msv_chbuf, msv_reflstore, msv_regs, msv_dc_lane_ops and msv_fp_add. The testbench
  build fails for msv_dcsec_lane and msv_dcvec_lane, whose unpacked array
  ports become one vector each in the netlist, and for msv_fp_cmac, whose
  struct port loses the type that an assignment pattern in msv_hh_scalar
  needs (synthesis README, section Gate-level simulation). There is no rule
  that puts a unit over block netlists into the testbench, so
  ``make gate`` fails on that step for msv_gram, msv_hh, msv_back,
  msv_ubuild and msv_dc_engine. The other six FP operators were not run
  for lack of time. The routed operator netlists were not checked again.

Formal proofs

* The five stage sequencers have unbounded latency proofs at K_MAX 4
  only, with their datapath cut away, and none at the shipped values of
  K_MAX.
* The cover tasks of ``make formal`` reach a hand-off of K = 2 or more
  for msv_hh and msv_back and only of K = 1 for msv_dc, whose first merge
  level lies about 200 cycles deep. A K = K_MAX hand-off was reached once
  outside CI for msv_hh (step 227, 6 minutes) and msv_back (step 79,
  7 minutes).
* K_MAX 4 is a verification build, not shipped. Its top-level runs
  (single, random and latency) are in the ``full`` tier, and it is linted
  and elaborated but has no coverage or synthesis run.
* That the hand-off bank a stage writes is free at its start is proven
  on a model of the stage chain (``chain banks``), not on the RTL of the
  stages. The model takes the stage spacing of the reservations as an
  assumption, which ``admit admit`` proves for the admission alone.
  The model runs at K_MAX 4. Its argument for the T bank (the shortest
  ``lat_gram`` of 11 cycles against a T copy of K cycles) also holds at
  K_MAX 8, where a run outside CI passed, but not at 16 and 32, where the
  model fails. There the bank is kept free by the engine's reservation,
  which we worked out from the latency formulas but did not prove. The bound
  checker msv_handoff_chk checks all five banks in every top-level run.
* That every decided job retires is proven as a bounded response
  (``jobs response``: its record answered within 563 cycles of its
  decision), not as liveness, because the SymbiYosys of this machine has
  no liveness engine. The bound holds under limits on the environment that
  are far shorter than the design's latencies (msv_dma takes a request
  within 3 cycles and answers within 12, a release at most 200 cycles
  after the decision, export ends within 400 cycles, a stage 5 finish 60
  cycles after the start), and the proof was run only with these values.
  It also assumes that a producer pulse lands only on an export bank
  whose previous job has ended or reached its reservation end, and never
  on a request pending behind the presented one. msv_cmd_chk checks both
  in simulation, but no proof derives them from admission. The proof does
  cover the pulse that lands on the bank of a request still presented
  past its reservation end, which the msv_cmd unit cases ``export
  hand-over`` bring about with the write port's places all held. That the
  older request is then stopped on its bank in the next cycle is checked
  by those cases only. A cover of the stale request under the proof's
  limits, run once outside CI, found no trace in 18 steps and was
  stopped in step 19 after 19 minutes. So it is not shown that the proof
  reaches that state under its limits. The unit cases reach it with the
  design's own latencies, and msv_cmd_chk holds both assumptions there.
  The task took 365 s of wall clock and 362 s of CPU
  alone (1,177 s of wall clock in an earlier run beside other solvers),
  so it runs in ``make formal-open`` only and CI does not check it. The
  bound has no concurrent assertion in a bound checker, because
  simulation does not keep the limits it depends on.
* ``admit admit`` assumes that the release of a computed candidate lies at
  most 2^33 cycles ahead of the request, which msv_cmd_fetch gives through
  the 32-bit ADMIT_WINDOW but which is not proven across the two units.
  Its cover task reaches two admissions, not one decided after two or
  three compared heads. Those decisions are reached by the msv_cmd unit
  tests ``decision time`` and ``landed lead behind three heads``.
* The schedule calculator's constant table per K is proven against the
  latency functions at K_MAX 4 (``calc steps``) and compared for every job
  shape of the default build by the msv_cmd unit test's calculator sweep,
  which runs in the ``full`` tier only (``cmd-sweep``). On the K_MAX 8 and
  16 builds it is checked only for the jobs that the top-level tests run,
  by the calculator's bound checker, and iters is not swept on any build
  (design review, Y6). Each proof covers one unit under
  assumptions, and the chain from fetch through admission to the job
  table is argued in the verification plan, not proven.

Simulation

* The full tier of the unit and top-level lists last ran on commit
  aba498d, where all 40 unit entries and all 407 top-level lines on the
  eleven builds passed (verification plan, section Full tier on commit
  aba498d). The three ``place_takeover`` and three ``buserr_irq`` tests
  joined the list after that run. Their ``full`` lines on K_MAX 8 and 16
  passed when they were run alone on the same RTL, with seed 1 for the
  ``place_takeover`` tests and seeds 1 to 6 for the ``buserr_irq``
  tests.
* Line and branch coverage comes from the ``ci`` runs of ``k8macro`` and
  M_MAX 32. Code that only the K_MAX 16 build elaborates is therefore not
  in the figures. The default, K_MAX 16 and M_MAX 64 runs are not
  instrumented because they would cost up to twice as much. Unit-test
  builds are not instrumented.
* The plain K_MAX 8 build runs in the ``full`` tier only. CI runs K_MAX 8
  on the RAM macro models.
* The default-build D&C unit-test groups run in the ``full`` tier, so CI
  checks Λ and Q_D word by word at K = 8 only, and at K = 32 through σ, V
  and U.
* Elaboration checks the K_MAX 32 builds module by module, so a loop
  between units that exists only at K_MAX 32 is not found. The flattened
  K_MAX 8 and 16 builds find loops across units.
* ``slot_wait`` posts nine jobs on four rings over the eight job slots,
  one fixed stimulus on K_MAX 8 (seeds 1 and 2) and K_MAX 16.
  ``request_order`` and ``inflight_jump`` cover review findings V8 and V4.
  ``column_first`` checks every handshake of a U export at t with a Gram
  export at t + 1, and ``slot_jump_admitted`` a slot-relative release
  across a jump after admission, on K_MAX 8 and 16 only.
* ``place_wait`` measures the place-release cycles of stopped exports
  (design review, X3 and X4) through the first AW of the waiting
  requests, for a holder's last response and for a request stopped at
  its own F. The place of an export stopped at F without a granted burst
  and no request waiting (F + 2), and the order of exports that answer
  in one cycle, are not measured.
* ``drain_u_m36`` and ``drain_gram_4k`` fail on the RTL before the fix
  of review finding R2-3 (both victims carry WRITE_OVERRUN) and pass on
  this one. They were run on that RTL on K_MAX 16 only. The Gram shape
  gets past the old bound there only because the victim's bursts waited
  for the writer's unanswered ones, which the bank shares of the current
  write port rule out. Port traffic alone cannot take a two-burst export
  past one booked turn.
* The timing changes of the ring selection and of the wb_time choice were
  checked against the old modules by equivalence miters outside the
  repository, msv_cmd_exports only with the cycle width cut to 10 and 24
  bits.
* A counter increment in the same cycle as its clear is covered by the
  msv_cmd unit test, not at the top level, because that cycle cannot be
  seen at the ports.

Mutants
-------

The table ``dv/mutants/mutants.tsv`` holds 30 deliberate test bugs, each
applied to a copy of the RTL. ``make mutants`` runs them all in CI, each
against the catching test named in its row (``dma-k8`` for the msv_dma
rows, ``back-k8`` for the msv_back rows, ``dc-k8-sizes`` for M26 and
M29). When a row's line has moved, the runner finds its text where it
occurs once in the file, follows the line through the git history of the
file where the text occurs more than once (M01), and without history
takes the nearest occurrence. A row counts as killed only when its test
ran and failed, so a compiler killed for lack of memory or a crash before
the simulation started fails the row instead of killing it.

M22 (extra Q RAM reads in the merge multiply) is killed by
``dc-k8-every-size`` through a rule of the D&C lane RAM checker
(``msv_dcvec_ram_chk``): a Q read in the sort or the merge multiply
addresses a row of the lane's own child block. The mutant's extra reads in
the drain cycles wrap past the child block. By reading, they change no
exported word, but no equivalence proof was run.

The last whole run of ``.ci/run`` gave these results.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Result
     - Rows
   * - Killed (29)
     - M01 to M09, M11 to M16 and M19 to M32 (M08 by ``dma-k8``, which
       checks that every request port is ready and nothing is written after
       a reset without a request, M22 by ``dc-k8-every-size``)
   * - Equivalent, waived (1)
     - M18 (reason in ``dv/mutants/waivers.txt``)

A surviving row that is not listed fails ``make mutants``.
