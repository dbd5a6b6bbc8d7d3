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
   * - ``tb/default/rings/1``
     - Three lower-priority candidates are rejected with RELEASE_CONFLICT
       although the higher-priority heads would still fit. The releases are
       296, 2,641 and 3,609 cycles apart. Part of the cause was a ring 0
       head admitted while lower rings were still fetching their heads, and
       selection now waits for every refill (interface specification,
       Selection). On a K_MAX 8 build the same seed then rejects 5 jobs
       instead of 7 (job 0 on ring 3 and four ring 2 jobs), so a second
       cause remains. The default build has not been re-run.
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
   * - ``tb/<build>/random/1/JOBS=12`` on k8, k16 and m32,
       ``tb/<build>/random/2/JOBS=8_RESET=1`` on every build, the eight
       four-ring runs ``tb/k8/random/3`` to ``tb/k8/random/10``
       (``JOBS=24``), ``tb/k8/rings/1``
     - The same priority fault as ``tb/default/rings/1``, found by the
       four-ring runs of ``random``. Their releases are placed so that every
       higher-priority head stays admissible right after each lower-priority
       candidate (Verification, section "Top-level testbench"), yet some
       lower-priority candidates get RELEASE_CONFLICT. In ``random`` seed 1
       on the K_MAX 8 build the ring 2 head that follows the rejected ring 3
       job sits exactly at the limit of its Σ/V export bank. Every job that
       runs is exact, and the one-ring runs (``+RINGS=1``) pass on every
       build. Seed 1 passes on the default and M_MAX 64 builds.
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
   * - Latency with zero spread over 2,000 random and 200 degenerate
       channels, at both cap shapes
     - zero spread at the full counts
     - zero spread over 1,375 jobs at M=64 K=16 and 825 at M=K=T=32, not yet the full counts
     - ``make tb-latency`` (parts of it, see below)
   * - CI time
     - about 30 minutes
     - not measured whole, see below
     - ``.ci/run``

The latency cap is met. The schedule gives 5,843 cycles at M=64, K=16,
T=16, iters=10 (cap 6,000) and 10,810 at M=K=T=32 (cap 12,000), and the
top-level test ``latency`` measures 5,843 on every job it runs. The D&C
stage was cut twice in the end: first by overlapping its phases (3,946 to
3,581 cycles), then by a 17-cycle close-pole step, the weight bound formed
beside the deflation tree and secular iterations that start on the last
operands of the one before (3,581 to 3,213 cycles). The stage is still
about 360 cycles over its plan at K=16, mostly in the 40 secular
iterations, so the margin under the cap is 157 cycles.

``make tb-latency`` splits each shape into eight parts of 250 random and
25 degenerate channels. It ran once, on a machine shared with a CI run,
on RTL that differs from this landing only in the D&C lanes' reciprocals
(now formed on the dividers, the same values bit for bit) and in the
selection rule of msv_cmd, which changes admission but no latency.
Five of the eight parts at M=64, K=16 (1,250 random and 125 degenerate
channels) and three of the eight at M=K=T=32 (750 and 75) finished before
the end of the landing, every job at its table latency (5,843 and 10,810
cycles) with zero spread. The other eight parts had not finished, so the
full counts are still open.

The CI run of this landing was measured on the same shared machine, with
the latency run beside it, and with the steps partly overlapped by hand
while ``.ci/run`` itself was being changed to run elaboration beside the
regression. Lint took 216 s. Elaboration of the five builds took 2,465 s
(the three K_MAX 32 builds about 10 to 13 minutes each, one at a time).
``make test`` took 3,784 s, of which the default-build D&C unit-test model
took 1,063 s before any testbench started (it now builds beside them).
``make mutants`` had not finished when the landing closed. On an idle
machine we expect about 80 to 100 minutes in all, well over the aim.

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
* A counter increment in the same cycle as its clear is covered by the
  msv_cmd unit test, not at the top level, because that cycle cannot be
  seen at the ports.
* ``msv_cmd_jobs.sv`` (661 lines) is past the house split size of about
  600 lines of logic.
Mutants
-------

The table ``dv/mutants/mutants.tsv`` holds 31 deliberate test bugs. One row
left the table when the D&C phase change rewrote its line, and a later draw
added two. ``make mutants`` runs them all in CI. The results below are the
last ones recorded for each row. In this landing the rows of msv_cmd and
msv_dma were rerun after their tests changed (M01 to M04 killed before the
landing closed), and M22 follows its line into ``msv_dcvec_ram.sv``, where
the lane split moved it.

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
