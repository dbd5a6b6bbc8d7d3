Known issues
============

This list holds every failing test, missed target, untested area and
feature not yet built, each with its reason. Failing tests stay in the
regression and are named in ``dv/known_failures.txt``, which
``make test`` reads so that they are reported without failing the run.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Reason
   * - ``tb/default/latency/1``
     - The schedule now gives 5,843 cycles for M=64, K=16, T=16, iters=10,
       inside the cap of 6,000, and the D&C engine meets the new lat_dc in
       its unit test. The top-level test has not been run since, because it
       needs the default top-level testbench build, so it stays listed until
       it passes.
   * - ``tb/default/rings/1``
     - Three lower-priority candidates are rejected with RELEASE_CONFLICT
       although the higher-priority heads would still fit. The releases are
       296, 2,641 and 3,609 cycles apart. Part of the cause was a ring 0
       head admitted while lower rings were still fetching their heads, and
       selection now waits for every refill (interface specification,
       Selection). On a K_MAX 8 build the same seed then rejects 5 jobs
       instead of 7 (job 0 on ring 3 and four ring 2 jobs), so a second
       cause remains. The default build has not been re-run.
   * - ``tb/default/slow_writes/1``
     - Data corruption under slow memory, fixed in the RTL but not yet
       confirmed by this test. With write responses slower than the drain
       bound, job 3 (M=128, K=4, T=4, iters=1, all outputs) had 120 of its
       512 U words written with data of a newer job and 216 missing, where
       the specification allows missing words with WRITE_OVERRUN but no beat
       of a newer job. The cause was in msv_cmd. The late WRITE_OVERRUN
       response of job 1's U export, whose aborted bursts were still
       draining, released the reservation tracker of that U bank, which job 3
       held by then. Job 3's export was therefore not stopped at the end of
       its reservation and kept reading the bank while job 5's U builder
       rewrote it. The faster U builder made this visible, because it brings
       job 3's export request closer to job 1's abort. A tracker is now
       released only by a response of the job it tracks. The test stays on
       this list until it passes on the default build.
   * - ``tb/k8/overrun_gram/1``
     - A job whose only export overran before issuing any beat posts a
       wb_time although no write response arrived. The specification
       defines wb_time only by the last export response. The other overrun,
       stall, bus error and same-cycle tests pass on the K_MAX 8 build since
       the overrun and ring fixes.
   * - ``tb/default/overrun_*/1``, ``tb/default/stall_aw/1``,
       ``tb/default/stall_b/1``, ``tb/default/bus_error_rings/1``,
       ``tb/default/error_same_cycle/1``, ``tb/default/read_interleave/1``
     - These failed on the default build before the overrun and bus error
       fixes and the current WRITE_OVERRUN rule: overrun exports held words
       of the job two places later, BUSERR_INFO gave ring 0 for rings 1 to
       3, and WRITE_OVERRUN came with complete data. ``read_interleave`` got LATE_INPUT because its
       slow R channel needed more than PREFETCH_ALLOW, which the test now
       raises. None has been rerun on the default build since, because the
       build did not get its turn in time. ``stall_w`` passed there.
   * - ``dc-default-short-after-long``
     - Data corruption in the D&C stage, fixed in the RTL but not yet
       confirmed on the default build. A K = 1 job can reach the stage
       ``lat_hh(1)`` = 4 cycles after the previous job, which the schedule
       allows, while the other engine was still copying the earlier job's
       T. Both engines then read the T buffer in one cycle and the earlier
       job's Λ and Q_D were wrong (72 of 72 words at K = 8). The K_MAX = 8
       test now passes. The test stays on this list until it passes on the
       default build.
   * - ``tb/k8/random/1/JOBS=12``, ``tb/k8/random/2/JOBS=8_RESET=1``,
       ``tb/k16/random/1/JOBS=12``, ``tb/k16/random/2/JOBS=8_RESET=1``,
       the eight four-ring runs ``tb/k8/random/3`` to ``tb/k8/random/10``
       (``JOBS=24``), ``tb/k8/rings/1``
     - The same priority fault as ``tb/default/rings/1``, found by the
       four-ring runs of ``random``. Their releases are placed so that every
       higher-priority head stays admissible right after each lower-priority
       candidate (Verification, section "Top-level testbench"), yet some
       lower-priority candidates get RELEASE_CONFLICT. In ``random`` seed 1
       on the K_MAX 8 build the ring 2 head that follows the rejected ring 3
       job sits exactly at the limit of its Σ/V export bank. Every job that
       runs is exact, and the one-ring runs (``+RINGS=1``) pass on both
       builds. The four-ring runs of the other builds were not run, and
       they are expected to fail in the same way until the check is fixed.
   * - ``cmd`` (random stream, other seeds)
     - Run alone (``+TEST=random stream``) on seeds 1 to 120, 16 seeds end
       with one to three jobs rejected with RELEASE_CONFLICT that the
       reference model of the test expects to run, although their
       descriptors were posted thousands of cycles before their release.
       The reference model does not count the eight job slots, so a head
       that waits for a slot until its release is too close is suspected,
       but this has not been checked. Seed 7, which ``make cmd-test`` runs,
       passes.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Target
     - Required
     - Best figure
     - Measured by
   * - Latency at M=64, K=16, T=16, iters=10, measured at the top level
     - 6,000 cycles
     - 5,843 cycles in the schedule table, top-level test not re-run
     - ``make schedule``, top-level test ``latency``
   * - Latency with zero spread over 2,000 random and 200 degenerate channels
     - zero spread
     - zero spread over the jobs of the regression only
     - ``make tb-latency`` was not run at the full counts, because the
       full-size simulation runs at about 700 cycles a second

The latency at M=64, K=16 was attacked three times: the U builder was
widened to whole beats and up to four columns a pass, msv_back writes V
four words a cycle, the D&C phases were overlapped (3,946 to 3,581 cycles),
and then the D&C close-pole step was cut from 30 to 17 cycles, the weight
sum moved beside the tree and each secular iteration overlapped with the
next (3,581 to 3,213 cycles). The D&C stage is still about 360 cycles over
its plan at K=16, mostly in the 40 secular iterations. The cap for M=K=32
(12,000 cycles) is met at 10,810.

Not built or not run
--------------------

* msv_hh, msv_back, msv_ubuild and msv_dc_engine have not been synthesized
  whole, the flattened run of msv_gram ended when ABC was killed at
  13.3 GB, and the flattened design has not been synthesized at any build
  (``make synth-top``). From
  one Householder lane (72,015 cells, 1.3 GB in Yosys), a flattened run of a
  stage with 32 lanes of FP operators is estimated at well over 5 GB and
  more than an hour. The other units, one Gram lane, one Householder lane,
  one back lane, the Householder, back and reflector stores and the sort
  network of msv_back were synthesized alone and meet 3 ns at both corners
  on the synthesized netlist (Synthesis, section Units of the default
  build).
  ``make pnr`` and the gate-level check from X in Icarus have not been run.
* Timing risks seen by reading, not measured: the schedule calculator
  evaluates all five latency functions in one cycle (it met 3 ns with 663 ps
  of slack in the unit synthesis, and a form with constant tables was backed
  out because Verilator did not finish evaluating them), the D&C lanes have one-cycle
  32-way selects, and msv_hh drives ``hh_dc_wr_data`` through a 32:1 select
  of its lanes' outputs.
* Area is large and unmeasured at the top level. Each D&C lane has 18 FP
  operators, 10 in msv_dcsec and 8 in msv_dcvec (1,152 over both
  engines). The reciprocals now run on the dividers, but the adders,
  multipliers, dividers and square roots of the two units are not shared,
  although the units are busy together only in the close-pole tree and
  the origin phase. The lane RAMs of msv_dcvec (131 kbit per engine) are
  flops.
* Coverage (90% of lines and branches) is not measured, and formal proofs
  are not in CI. ``make cmd-formal`` runs the bounded proofs of msv_cmd at
  K_MAX = 4 (depths 20, 16 and 14). In its last run on a heavily loaded
  machine the fetch proof (depth 16) and the three cover checks passed,
  while the jobs proof (depth 20, reached depth 17) and the admit proof
  (depth 14, reached depth 11) hit the runner's 1,500-second time-out. An
  undecided proof counts as failed, so both stand as open.
* ``make elab`` flattens only the K_MAX = 8 and 16 builds. The three
  K_MAX = 32 builds (default, M_MAX = 32 and 64) are checked module by
  module, so a loop that crosses units and exists only at K_MAX = 32
  would not be found.
* The top-level runs of the M_MAX 32, M_MAX 64 and default builds that
  draw over the whole range (``random``, ``corners``, ``u_int16``,
  ``mixed_iters``) are in the regression list but were not run before this
  landing, because their testbenches could not be built in time. They ran
  on the K_MAX 8 and K_MAX 16 builds only.
* A counter increment in the same cycle as its clear is covered by the
  msv_cmd unit test, not at the top level, because that cycle cannot be
  seen at the ports.
* ``msv_cmd_jobs.sv`` (661 lines) is past the house split size of about
  600 lines of logic.
* The time of a whole CI run after the build changes is not measured
  yet. Elaboration of the three K_MAX = 32 builds runs one at a time and
  is the step furthest from the half-hour aim.

Mutants
-------

The table ``dv/mutants/mutants.tsv`` holds 31 deliberate test bugs. One row
left the table when the D&C phase change rewrote its line, and a later draw
added two. Every row was run against its catching test in this landing,
and ``make mutants`` runs them all in CI.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Result
     - Rows
   * - Killed (28)
     - M01, M02, M03, M04, M05, M06, M07, M09, M10, M11, M12, M13, M14, M15,
       M16, M19, M20, M21, M23, M24, M25, M26, M27, M28, M29, M30, M31, M32
       (M02 by the cmd-test case ``window 0``, M03 by ``what-if lead``)
   * - Equivalent, waived (1)
     - M18 (reason in ``dv/mutants/waivers.txt``)
   * - Surviving, test still missing (2)
     - M08 (record slot full out of reset, whose new check fails on
       the mutated default build but whose runner rerun timed out), M22
       (extra Q RAM reads in the merge multiply, not seen by any group of
       the K_MAX = 8 D&C test and not run on the default build); reasons in
       ``dv/mutants/known_survivors.txt``

A surviving row that is not listed fails ``make mutants``.
