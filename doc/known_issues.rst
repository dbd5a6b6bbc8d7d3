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
   * - ``tb/latency/1``
     - The schedule gives 6,211 cycles for M=64, K=16, T=16, iters=10 against
       the cap of 6,000 (see missed targets). The test measures zero spread
       and fails on the cap.
   * - ``tb/rings/1``
     - Three lower-priority candidates are rejected with RELEASE_CONFLICT
       although the higher-priority heads would still fit. The releases are
       296, 2,641 and 3,609 cycles apart. Part of the cause was a ring 0
       head admitted while lower rings were still fetching their heads, and
       selection now waits for every refill (interface specification,
       Selection). On a K_MAX 8 build the same seed then rejects 5 jobs
       instead of 7 (job 0 on ring 3 and four ring 2 jobs), so a second
       cause remains. The default build has not been re-run.
   * - ``cmd`` (random stream)
     - With the schedule calculator sweep run ahead of it, the random draws
       of the msv_cmd unit test ``random stream`` changed and job 23 of 24
       gets no record (record time-out, no head left, DRING_TAIL 8). The
       test posts 24 descriptors into a ring of 16 entries, so an
       overwritten descriptor of the test itself is suspected, but the
       selection rule changed in the same period and the cause is not
       confirmed.
   * - ``tb/slow_writes/1``
     - Data corruption under slow memory. With write responses slower than
       the drain bound, job 3 (M=128, K=4, T=4, iters=1, all outputs) has
       120 of its 512 U words written with data that is not its own and 216
       missing, where the specification allows missing words with
       WRITE_OVERRUN but no beat of a newer job. The test passed before the
       U builder was widened to beat writes, so the abort of an overrunning
       U export is suspected to come too late for the new write timing. It
       must be fixed before a release.
   * - ``model-dc-probe``
     - 24 of 120,001 synthetic tridiagonal matrices miss the 1e-4 residual
       at iters = 10 (worst 1.0e-2), because a root very close to its own
       pole bisects once per iteration. All are inside the bound at
       iters = 15, and 2,000 channels with up to 60 dB of column spread stay
       below 4.8e-6. The D&C listing needs a better start near the pole.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Target
     - Required
     - Best figure
     - Measured by
   * - Latency at M=64, K=16, T=16, iters=10
     - 6,000 cycles
     - 6,211 cycles
     - ``make schedule``, top-level test ``latency``
   * - Latency with zero spread over 2,000 random and 200 degenerate channels
     - zero spread
     - zero spread over the jobs of the regression only
     - ``make tb-latency`` was not run at the full counts, because the
       full-size simulation runs at about 700 cycles a second

The latency at M=64, K=16 was attacked twice: the U builder was widened to
whole beats and up to four columns a pass, msv_back writes V four words a
cycle, and the D&C phases were overlapped (3,946 to 3,581 cycles). The D&C
stage is still about 730 cycles over its plan at K=16, in the per-level
phases outside the secular iterations. The cap for M=K=32 (12,000 cycles)
is met at 11,327.

Not built or not run
--------------------

* The full design has not been synthesized (``make synth`` runs one unit at
  a time), and ``make pnr`` and the gate-level check from X in Icarus have
  not been run. Only the FP operators, msv_dma, msv_hh_store, the Householder lane tree (now msv_fp_lane_tree)
  and msv_reflstore were synthesized alone, at floorplan level.
* Timing risks seen by reading, not measured: the schedule calculator
  evaluates all five latency functions in one cycle (a form with constant
  tables filled by the msv_sched_pkg functions at elaboration was tried and
  backed out, because Verilator's constant-function evaluation of the tables
  did not finish a lint of msv_cmd in 15 minutes), the D&C lanes have
  one-cycle 32-way selects, the sort network has two comparator stages per
  register, and msv_hh drives ``hh_dc_wr_data`` through a 32:1 mux from
  its lanes.
* Area is large and unmeasured at the top level. Each D&C lane has its own
  set of 21 FP operators in msv_dcsec and msv_dcvec (1,344 over both
  engines), and the Householder lane banks are flops.
* Coverage (90% of lines and branches) is not measured, and formal proofs
  are not in CI. ``make cmd-formal`` runs the bounded proofs of msv_cmd at
  K_MAX = 4 (depths 20, 16 and 14). In its last run on a heavily loaded
  machine the fetch proof (depth 16) and the three cover checks passed,
  while the jobs proof (depth 20, reached depth 17) and the admit proof
  (depth 14, reached depth 11) hit the runner's 1,500-second time-out. An
  undecided proof counts as failed, so both stand as open.
* ``make elab`` flattens only the K_MAX = 8 and 16 builds. The default
  build is checked module by module (12 GB), and the M_MAX = 32 and 64
  builds are not elaborated by Yosys, only linted.
* The top-level testbench runs only the default build. The int16 U format
  is built and checked against the model in the unit test, but no
  top-level test asks for it.
* The D&C unit test compares against its own C reference of the listing,
  written by the stage's designer. The reference model's D&C stage, which
  is independent, is used by the top-level scoreboard only.
* The new undo path of the D&C stage is reached only at tree step 0 in the
  K_MAX = 8 unit test. No test forces close-pole rotations at higher tree
  steps.
* No test makes a read and a write error arrive in the same cycle (the
  write is reported and the read dropped), and the AXI memory models
  interleave the two read IDs only at burst boundaries.
* A counter increment in the same cycle as its clear is covered by the
  msv_cmd unit test, not at the top level, because that cycle cannot be
  seen at the ports.
* Channel-read and export-write bus errors report ring 0 in BUSERR_INFO,
  because those requests do not carry the ring.
* ``msv_cmd_jobs.sv`` (661 lines) and ``msv_dcvec_lane.sv`` (815
  lines) are past the house split size of about 600 lines of logic.
* CI takes well over its ten-minute aim: the top-level testbench alone
  needs a 10 to 20 minute build of 830 MB of generated C++.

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
     - M08 (record slot full out of reset), M22 (undecided on the default
       build); reasons in ``dv/mutants/known_survivors.txt``

A surviving row that is not listed fails ``make mutants``.
