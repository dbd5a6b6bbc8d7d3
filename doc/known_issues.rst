Known issues
============

This list holds every failing test, missed target, design fault not yet
fixed, untested area and feature not yet built, each with its reason.
Failing tests stay in the regression and are named in
``dv/known_failures.txt``, which ``make test`` reads so that they are
reported without failing the run.

Failing tests
-------------

* ``overrun_jump`` (``full`` tier, K_MAX 8 and 16) fails with "the
  victim's export issued a burst, the test missed its case". Its stimulus
  keeps the victim export from any grant before its reservation end
  through the predecessor's stopped bursts in the bank's write share. A
  stopped export now gives its share back at the stop (design review,
  X12), so the premise is gone, not the RTL at fault. The test needs
  another way to hold the victim back, such as the responses of its own
  first five bursts or AWREADY. Both lines are in
  ``dv/known_failures.txt``.

No test of the ``ci`` tier fails.

Design faults not yet fixed
---------------------------

* An export whose first segment is a column (U in FP32, or V without Σ)
  joins the write port one cycle later than one that starts with a row
  (interface specification, Exports). With a single burst (N = 1) and a
  response after exactly WRITE_ALLOW cycles it misses its drain bound by
  one cycle and is stopped with WRITE_OVERRUN although memory answered
  within the allowance. The fix would load the first column when the
  request is taken. No test provokes the one-cycle miss (design review,
  X11).
* A stopped export still delays the next export of its bank in two ways
  that the specification states: responses return in issue order on the
  one AW ID, and the stopped export holds one of the eight export places
  until its responses arrive. A request waits for a place only while all
  eight are held, and then has no drain bound. No test provokes a place
  wait or more than 32 write bursts outstanding at the port.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Target
     - Required
     - Best figure
     - Measured by
   * - 3 ns at the slow corner, D&C engine over its lane abstracts
     - positive setup slack
     - -346.2 ps from the merge lanes' live flags through merge lane 0's
       pair select into lane 0's operator set (two runs)
     - ``make synth-abstract UNIT=msv_dc_engine ABSTRACTS=1 ABC_AREA=1
       SYN_HIER_CORNERS=WC``
   * - CI time
     - about 30 minutes, well under 45
     - 2,121 s (35 minutes) on this machine, the mutants last; 3,003 s
       the run before
     - ``.ci/run``

The D&C engine path starts at the live flag of lane 7, which drives all
64 lanes of the engine in the same cycle and leaves the pre-placement
buffering unbuffered (904 ps to the load). A second run with a 320 ps
transition limit on the whole design did not change it. A copy of the
live flop for each group of lanes, or the buffer tree after placement,
would shorten it. Neither was tried. The lane slice alone now meets 3 ns
(+62.5 ps at the slow corner, ``make synth-join UNIT=msv_dc_slice``) with
the close-pole pair picked through a tree of 2:1 selects, because the
slice assumes the usual 300 ps input delay on the live flags.

The last whole run of ``.ci/run`` (fresh clone of commit fe333c3, empty
HOME) passed in 2,121 s with the machine to itself: test 1,463 s, formal
209 s, elab 457 s and lint 463 s beside it, coverage 1 s after it, and the
mutants 2,119 s (verification plan, section Time of a CI run). The
mutants end last, because the eleven ``cmd`` rows take 61 to 536 s each.
The run used 12,816 s of CPU, so a CI machine of two cores would need at
least 107 minutes, close to the two-hour limit. That was not measured.

The latency cap is met. The schedule gives 5,843 cycles at M=64, K=16,
T=16, iters=10 (cap 6,000) and 10,810 at M=K=T=32 (cap 12,000), and the
top-level test ``latency`` measures 5,843 on every job it runs. The margin
under the cap is 157 cycles, mostly because the D&C stage is still about
360 cycles over its plan at K=16. ``make tb-latency`` ran at the
requirements' full counts on an earlier RTL (all 2,200 jobs of each shape
at their table latency, spread 0) and was not repeated on this RTL. No
change since then moved a stage latency, and the ``latency`` test ran on
the final RTL.

Not built or not run
--------------------

Synthesis and layout

* The whole design has not been timed through msv_top. On the RTL of
  commit b183a18 the operators, the three D&C lane blocks, the blocks of
  msv_hh, msv_back and msv_gram, msv_regs, msv_reflstore, msv_chbuf,
  msv_dma and msv_cmd have abstracts written one corner per session, and
  msv_gram, msv_hh, msv_back and msv_ubuild meet 3 ns over them at both
  corners. msv_dc_engine and msv_dc still need their abstracts before
  ``make synth-hier`` reaches msv_top. The whole default build therefore
  has no timing figure, and its area and macro count are only a sum of
  unit figures (about 2,096,463 µm² and 608 macros without the Gram and
  Σ/V export buffers, the T buffers and the glue logic). The D&C engine
  was timed at the slow corner only.
* The synchronized reset is not timed into the units at any level, because
  each block's own run puts a false path on its ``rst_n`` and its abstract
  has no arc on that pin. Its recovery and removal checks are left to the
  placed design.
* A hold figure through an abstract is not a hold sign-off, because an
  abstract holds one delay per arc for setup and hold alike.
* ``make pnr`` laid out 6 of the 35 blocks of its table (msv_fp_i2f,
  msv_fp_f2i16, msv_fp_add, msv_fp_mul, msv_fp_div and msv_fp_recip), each
  with every net routed, no router violation and positive setup and hold
  slack at both corners. The other 29, among them every block of
  msv_cmd, msv_dma, msv_gram, msv_hh, msv_dc, msv_back and msv_ubuild,
  were not started. The machine was shared with the rest of the work, and
  a 9,000-cell block took about 80 minutes to route.
* Gate level: the reset check from X passes on 14 unit netlists at K_MAX
  8. msv_dcvec_lane, msv_dc_lane_ops, msv_gram, msv_hh, msv_back and
  msv_ubuild were not checked. Only msv_regs and msv_fp_add have run a
  top-level test with their netlist in place of the RTL. The msv_cmd run
  used a netlist of the default build by a fault of the rule, now fixed,
  and was not repeated.

Formal proofs

* Of the stage sequencers only msv_gram has a latency proof (unbounded,
  ``abc pdr``). The msv_back proof at K_MAX 8 was undecided after 1,200 s
  and runs in ``make formal-open`` only. msv_hh, msv_dc and msv_ubuild
  have no harness. K_MAX 4 is not a shipped build, and there the table
  falls back to the 32-lane values of ``lat_hh`` and ``lat_back``, which is
  why the msv_back harness runs at K_MAX 8.
* That the hand-off bank a stage writes is free at its start has no proof
  of its own. It rests on the admission proof and the stage latencies.
* Every job retires is proven as safety only (the job keeps its slot
  until its record is sent, and the record is sent once), not as
  progress.
* Three proofs are bounded: ``admit sched`` at depth 10 (the first
  admission only, not a second), ``admit admit`` at depth 20 (a second
  admission, not a third) and ``fetch bmc`` at depth 16 (not a descriptor
  waiting for a returned job slot). Each proof covers one unit under
  assumptions, and the chain from fetch through admission to the job
  table is argued in the verification plan, not proven.

Simulation

* The full tier of the top-level regression has not run on the current
  RTL on any build. The newest control-plane tests ran on K_MAX 8
  and 16 only, and the RAM macro builds of the full tier were not run.
* Coverage comes from the K_MAX 8, ``k8macro``, K_MAX 16 and M_MAX 32
  runs of the ``ci`` tier. The default build's runs are not instrumented
  because they would cost up to twice as much. Unit-test builds are not
  instrumented.
* ``msv_dcvec_undo_chk`` (close-pole pair, one rotation per undo group, a
  permutation source, the half of a merge multiply read) runs in the D&C
  unit test only, because it reads the merge lane's select outputs, which
  have no clocked module below the hierarchical lane block. At the top
  level ``msv_dcvec_lane_chk`` is weaker than before, without the
  right-half condition and the permutation source. No planted fault was
  run against the new pair-pick assertion.
* The default-build D&C unit-test groups run in the ``full`` tier, so CI
  checks Λ and Q_D word by word at K = 8 only, and at K = 32 through σ, V
  and U.
* Elaboration checks the K_MAX 32 builds module by module, so a loop
  between units that exists only at K_MAX 32 is not found. The flattened
  K_MAX 8 and 16 builds find loops across units.
* ``slot_wait`` posts nine jobs on four rings over the eight job slots,
  one fixed stimulus on K_MAX 8 (seeds 1 and 2) and K_MAX 16.
  ``request_order`` and ``inflight_jump`` cover review findings V8 and V4.
  With a U export at t and a Gram export at t + 1 only the first address
  handshake is checked, and a slot-relative release across a jump after
  admission has no test.
* The place-release cycles of stopped exports (design review, X3 and X4)
  were written from the RTL and are not simulated.
* The U FP32 and Gram shapes of review finding R2-3 pass on the old RTL
  too, because no top-level traffic put them past the old bound, so their
  tests check only the new one.
* ``large_k`` on M_MAX 64 was not run after the Householder store fix of
  the previous round.
* The timing changes of the ring selection and of the wb_time choice were
  checked against the old modules by equivalence miters outside the
  repository, msv_cmd_exports only with the cycle width cut to 10 and 24
  bits.
* A counter increment in the same cycle as its clear is covered by the
  msv_cmd unit test, not at the top level, because that cycle cannot be
  seen at the ports.

Mutants
-------

The table ``dv/mutants/mutants.tsv`` holds 31 deliberate test bugs, each
applied to a copy of the RTL. ``make mutants`` runs them all in CI, each
against the narrowest test that kills it (``dma-k8`` for the msv_dma rows,
``back-k8`` for the msv_back rows but M18, ``dc-k8-sizes`` for M26 and
M29). When a row's line has moved, the runner finds its text where it
occurs once in the file, follows the line through the git history of the
file where the text occurs more than once (M01), and without history
takes the nearest occurrence. A row counts as killed only when its test
ran and failed, so a compiler killed for lack of memory or a crash before
the simulation started fails the row instead of killing it. An earlier
runner counted any non-zero exit as a kill, and one M10 run on a side
branch was such a false kill before the rerun killed it for real.

M22 (extra Q RAM reads in the merge multiply) survived at first. It is
now killed by ``dc-k8-every-size`` through a rule of the D&C lane RAM
checker (``msv_dcvec_ram_chk``): a Q read in the sort or the merge multiply
addresses a row of the lane's own child block. The mutant's extra reads in
the drain cycles wrap past the child block. By reading, they change no
exported word, but no equivalence proof was run.

The last whole run of ``.ci/run`` gave these results.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Result
     - Rows
   * - Killed (30)
     - M01 to M17 and M19 to M32 (M08 by ``dma-k8``, which checks that
       every request port is ready and nothing is written after a reset
       without a request, M22 by ``dc-k8-every-size``)
   * - Equivalent, waived (1)
     - M18 (reason in ``dv/mutants/waivers.txt``)

A surviving row that is not listed fails ``make mutants``.
