Known issues
============

This list holds every failing test, missed target, design fault not yet
fixed, untested area and feature not yet built, each with its reason.
Failing tests stay in the regression and are named in
``dv/known_failures.txt``, which ``make test`` reads so that they are
reported without failing the run.

Failing tests
-------------

No test of ``make test`` fails, and ``dv/known_failures.txt`` is empty.

Design faults not yet fixed
---------------------------

* The drain bound holds only while every write response on the port
  arrives within WRITE_ALLOW and within 448 cycles of its burst's last
  beat, with ``axi_awready`` and ``axi_wready`` high (interface
  specification, section Exports). Beyond 448 cycles an export of more
  than five short bursts waits for its bank's share of the write tracker
  and can get WRITE_OVERRUN although the memory answers within a larger
  WRITE_ALLOW. This is a stated limit of the port, not a hidden fault, but
  a WRITE_ALLOW above 448 buys less than its value suggests. Shown by
  ``make dma-share`` beyond the limit, where every export open at its
  reservation end stops there and ends as the specification says.
* A stopped export whose bursts are still outstanding holds its bank's
  share, so the next job's export of that bank can wait for them and carry
  WRITE_OVERRUN itself (interface specification, Concurrent events). The
  checker assertions cover the share counts, but no test provokes the
  second overrun.
* Power, not function (low): the matrix-vector reads of the Householder
  store enable every lane bank, including lanes at or below k and at or
  above K, whose words are not used.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Target
     - Required
     - Best figure
     - Measured by
   * - 3 ns at the slow corner, D&C lane slice
     - positive setup slack
     - -24.7 ps from a live flag through the merge lane's pair select
       into the shared adder 2, +1,407.1 ps at the fast corner
     - ``make synth-join UNIT=msv_dc_slice``
   * - CI time
     - about 30 minutes
     - 4,274 s (71 minutes) on this machine, 3,623 s the round before
     - ``.ci/run``

The latency cap is met. The schedule gives 5,843 cycles at M=64, K=16,
T=16, iters=10 (cap 6,000) and 10,810 at M=K=T=32 (cap 12,000), and the
top-level test ``latency`` measures 5,843 on every job it runs. The margin
under the cap is 157 cycles, mostly because the D&C stage is still about
360 cycles over its plan at K=16.

``make tb-latency`` ran at the requirements' full counts, each shape split
into eight parts of 250 random and 25 degenerate channels with seeds of
their own. All 2,200 jobs at M=64, K=16, T=16, iters=10 and all 2,200 at
M=K=T=32 ran at their table latency (5,843 and 10,810 cycles), spread 0.
A part took about 1,100 s of processor time at M=64 and about 2,200 s at
M=K=T=32, so the whole run needs about an hour of eight free cores. That
run used the RTL before the burst-count drain bound and the other
msv_cmd changes of this round. None of them changes a stage latency, and
the ``latency`` test of ``make test`` ran on the final RTL, but the full
count was not repeated.

The last whole run of ``.ci/run`` (fresh clone, empty HOME, commit
e7f5477) took 4,274 s (71 minutes), against 3,623 s for the one before.
Lint took 195 s, ``make test`` 2,663 s and ``make mutants`` 1,416 s, and
elab ran beside them in 484 s. The run had the machine to itself. It grew
with this round's tests and with the slower default-build D&C unit-test
build (1,090 s before its groups can run). The length of CI is set by
``make test`` and ``make mutants`` in series, and the time was cut three
times and is still more than twice the aim. The next step would be a
lighter default-build D&C unit test or mutants that start as soon as their
test's build is done.

Not built or not run
--------------------

* The D&C lane slice still misses 3 ns at the slow corner, by 24.7 ps
  (``make synth-join UNIT=msv_dc_slice``, commit 6dbacb8), after three
  rounds: -559 ps with no decode registered, -163.1 ps with the solver's
  decode registered a cycle ahead, and -24.7 ps with the merge lane's pair
  windows and the lane base and offset registered as well. No request
  depends on the control word within its cycle now. The worst path runs
  from a live flag through the merge lane's priority pick and one-hot pole
  select, with about 300 ps of fan-out buffers, into the first stage of the
  shared adder 2. A copy of the pick per operand or a register in part of
  the select would close it. The join was stopped before its per-group
  reports, and ABC still needs the speed script for msv_dcvec_lane.
* msv_dc_engine has no timing figure of its own. It was synthesized with
  its 32 solver lanes, 32 merge lanes and 32 lane operator sets kept
  (``make synth UNIT=msv_dc_engine KEEP=1 ABC_AREA=1``): the rest is
  135,650 cells and 17,578 µm² with the 16 output-bank macros, about
  510,000 µm² and 4.7 million cells per engine with the lanes. Its timing
  step was stopped after 83 minutes (99 minutes of processor time, 2.9 GB)
  in the pre-placement buffering of the cut netlist, before any report.
  The flattened engine was not tried again after the two earlier attempts
  stopped in the coarse passes of Yosys.
* The whole design was synthesized at K_MAX 8 with its lanes, stores and
  D&C lane blocks kept (``make synth UNIT=msv_top BUILD=k8 KEEP=1
  ABC_AREA=1 SYN_KEPT_PATHS=0 SYN_KEPT_INPUTS=0``, RTL of commit 9b2ec27):
  the rest meets 3 ns at both corners (+626.5 ps setup at the slow corner,
  +12.1 ps hold), but only with the input delays of the 160,772 kept-block
  output bits dropped, so no path that starts inside a kept block is
  timed. With those delays the timing step stopped at its 90-minute cap in
  its first timing update. The kept blocks were not synthesized at K_MAX 8,
  so the whole design has no area. The flattened K_MAX 8 run
  (``make synth-top``) stopped at 70 minutes in the Yosys resource sharing
  pass, and again with that pass switched off (``SHARE=0``) after 41
  minutes in the ``opt`` pass before ABC, at 12.2 GB, stopped by hand. The
  full-size design was not synthesized whole, and the rest of this round's
  RTL changes (write tracker shares, export abort mask, Householder store
  read enables, D&C merge lane decode) was not synthesized.
* The kept-block runs (msv_hh, msv_gram, msv_back, msv_ubuild) bound a
  path from the rest into a kept block and out of one, but not a path from
  one kept block through the rest into another. msv_back has one of 282 ps
  of rest logic (sort index into the store's read address). The
  kept-block areas use the FP operator areas of ``make synth-ops`` (speed
  script).
* ``make pnr`` and the gate-level check from X in Icarus have not been
  run. ``syn/README.md`` gives how ``make pnr`` will take the design.
* Coverage (90% of lines and branches) is not measured, and the formal
  proofs are not in CI. ``make cmd-formal`` passes its five bounded proofs
  (depths 20, 20, 16, 20 and 10) and three cover tasks of msv_cmd at
  K_MAX = 4 (8 passed, 0 failed). No proof is unbounded: ``abc pdr``
  decided only one assertion in 420 s, and k-induction was not tried.
* The bounded proofs of msv_cmd stop short of some events. The schedule
  proof (``admit sched``) runs to depth 10 and so checks only an admission
  in cycle 9, the earliest, with no higher head checked, because cycle 9
  alone takes about two minutes. The stage spacing of a later or second
  admitted job is not proven. The job table proofs run to depth 20, and
  the record of a job in a reused slot, about 29 cycles from reset, is not
  reached. The split of the job table into msv_cmd_jobs and
  msv_cmd_exports was checked against the old module by an equivalence
  miter only to depth 8, besides the unit test and the proofs.
* The full tier of the top-level regression ran whole on M_MAX 64 (55 of
  55 lines passed) and K_MAX 16 (59 of 59) on the RTL of commit 4073d56,
  before this round's Householder store, write tracker, export abort and
  stopped-export changes (``make tb-test BUILD=<build>``). On the final
  RTL it ran only in part: the K_MAX 8 lines of the write port tests
  (``slow_writes``, overrun, stall and drain, 15 passed) and the new tests
  ``read_interleave`` (K_MAX 8, K_MAX 16 and M_MAX 32, three to five seeds
  each) and ``export_padding`` (K_MAX 8, K_MAX 16 and M_MAX 32). The full
  tiers of the default and M_MAX 32 builds were not run, so the
  default-build overrun, stall and ``read_interleave`` lines have never
  run. ``read_interleave`` on M_MAX 64 passed with only five interleaved
  beats on the older stimulus, and the resized test was not run there.
* The top level was run with the RAM macro models
  (``+define+MSV_RAM_MACROS``) only on three K_MAX 16 runs, which pass
  bit-exact with logs equal to the flop-RAM runs. The Householder store
  and the msv_dcvec lane RAMs now never read a word in the cycle it is
  written (their checkers fail on it), so what a macro returns in that
  case no longer matters there.
* No top-level test posts more descriptors than job slots on several
  rings with an expected outcome, because that outcome depends on retire
  times. The job slots are exercised by the one-ring streams (``random``
  with ``+RINGS=1``, 12 and 24 jobs), ``s3_late_rows`` and the msv_cmd
  unit test.
* The write port's turn bounds (102 cycles from a requester's join, 98
  after a burst, interface specification, Exports) are checked by ``make
  dma-share``, but in its 135 runs within the drain condition the longest
  turn was 82 cycles. No run builds the 21-beat backlog at a join, so the
  102 comes from reading msv_dma_wr and msv_dma_wsched. The share runs
  with AW and W stalls check answers, shares and export ends, and no run of
  the share test checks data.
* The admission check now computes every higher-priority head with the
  register values that the candidate read (review finding V5). ``make
  cmd-test`` and ``make cmd-formal`` pass on it, but no case writes
  PREFETCH_ALLOW or WRITE_ALLOW between the candidate's and a higher
  head's computation. The request slots of exports whose producers finish
  one cycle apart (V8) and the in-flight rule for TIMEBASE_JUMP (V4) were
  written from the RTL and have no test of their own.
* The U FP32 and Gram shapes of review finding R2-3 pass on the old RTL
  too, because no top-level traffic put them past the old bound, so their
  tests check only the new one.
* The Householder store fix (a later update row reads only the lanes it
  writes back) was shown by the msv_hh unit test on K_MAX 8, 16 and 32 (no
  collision, dumps byte-identical to the old RTL) and by ``corners`` seed 2
  and ``large_k`` seed 1 on M_MAX 32 (840 and 120 collisions before, none
  after, exports matching the model). ``large_k`` on M_MAX 64 was not run
  after the fix, and msv_hh_store was not synthesized again.
* msv_cmd meets 3 ns again (Synthesis, units table). The timing changes of
  the ring selection and of the wb_time choice were checked against the
  old modules by equivalence miters outside the repository: msv_cmd_admit
  at K_MAX 4 was proven equal, msv_cmd_exports only with the cycle width
  cut to 10 and 24 bits, because the 64-bit miter did not finish in 15
  minutes. The unit test, the proofs and the K_MAX 8 ci tier give the
  same results as before the change.
* The lane decode checker ``msv_dc_decode_chk`` (the geometry registered a
  cycle ahead equals that of the current level and K) runs in the D&C unit
  test only. The top-level testbench leaves it out, as it leaves out
  ``msv_dcvec_lane_chk``, because it binds inside the lane blocks that the
  testbench builds hierarchically, where the testbench's ``$assertoff``
  before the first reset does not reach.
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
runner counted any non-zero exit as a kill, and one M10 run in a helper's
branch was such a false kill before the rerun killed it for real.

M22 (extra Q RAM reads in the merge multiply) survived until this round.
It is now killed by ``dc-k8-every-size`` through a rule of the D&C lane RAM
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
