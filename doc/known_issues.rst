Known issues
============

This list holds every failing test, missed target, design fault not yet
fixed, untested area and feature not yet built, each with its reason.
Failing tests stay in the regression and are named in
``dv/known_failures.txt``, which ``make test`` reads so that they are
reported without failing the run.

Failing tests
-------------

No test of ``make test`` fails, and ``dv/known_failures.txt`` lists none.
In the last whole run of ``.ci/run`` every unit and model test and every
``ci`` run of the five builds passed (121 passed, 0 failed). The
four-ring runs of ``random`` and ``rings`` that used to fail now pass on
every build. Their failures had two causes. The testbench posted more
descriptors than the eight job slots hold, so a later job of another ring
was admitted ahead of a descriptor that waited for a slot, which the
specification allows, and the testbench now posts in order within the
slots. The RTL also let a head be selected in the one cycle after another
ring's head had landed but before it was eligible, and selection now
waits for that cycle (the msv_cmd unit test ``landing order`` and
``known order`` cases fail on the old RTL). The K_MAX 16 runs ``random``
seeds 3 and 5 (24 jobs, four rings), which failed on the old testbench,
pass on the new one.

Design faults not yet fixed
---------------------------

These were found by reading the RTL against the review of the job-slot,
export-end and shared-operator rules (Design review, last table). None
has a test yet.

* The drain bound of an export bank undercounts write bursts (medium).
  The bound D = 112 × ⌈B/16⌉ + WRITE_ALLOW counts one write-port turn per
  16 beats, but msv_dma_wsched sends Σ, every V column and every U column
  as bursts of their own and splits a burst at a 4 KB boundary. At K = 16,
  T = 3 with SIGMA and V, the 13 beats book one turn (D = 368 at
  WRITE_ALLOW 256) and leave as four bursts. With three other exports
  holding 16-beat bursts ready, the export can get WRITE_OVERRUN although
  memory answers within WRITE_ALLOW. U at M = 36, T = 16 (16 bursts against
  9 turns) and a K = 10 Gram export across a 4 KB boundary (2 against 1)
  are short in the same way. The Exports section of the interface
  specification points here.
* wb_time takes the later of the last answered export end and the last
  stopped export end by comparing timebase values (msv_cmd_jobs), so a
  backward timebase jump between the two ends can give the earlier one
  (low). The record carries TIMEBASE_JUMP in that case.
* The U RAM of the msv_dcvec lanes (``u_u_ram_b``) is read and written at
  the same address in one cycle in most top-level runs that use the D&C
  stage, and ``msv_ram_chk`` reports it as a warning (for example 2,010
  warnings over the first 15 K_MAX 16 runs). Every export stays bit-exact
  against the model with the flop RAMs, so the word read in that cycle is
  probably unused, but that has not been shown. The RAMs now map to
  register-file macros in synthesis, and the top level has not been run
  with the macro models (``+define+MSV_RAM_MACROS``), so whether the macro
  returns the same word on a collision is open. The seven D&C unit-test
  groups pass with the macro models at K_MAX 8 and raise no collision
  there.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Target
     - Required
     - Best figure
     - Measured by
   * - CI time
     - about 30 minutes
     - 4,217 s (70 minutes) on this machine with other work beside it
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
M=K=T=32, so the whole run needs about an hour of eight free cores. The
run used the RTL of the tree before the stale-read drop of msv_cmd_fetch,
which acts only when firmware clears ENABLE while a descriptor read is in
flight, and the latency test never does.

The last whole run of ``.ci/run`` took 4,217 s (70 minutes), against
6,042 s for the one before. It ran on this machine while other work ran
beside it: the latency count at the lowest priority for the whole run,
and for about 20 minutes another build, a formal run and a unit test.
Lint took 190 s. ``make test`` took 3,040 s, of which the default-build
D&C unit-test model took 1,132 s to build before its groups could run
(the five testbenches built beside it in 295 to 482 s each).
``make mutants`` took 984 s once the regression had filled the compiler
cache (34% of the compilations hit it). Elab ran beside both and took
3,355 s, and it is now the longest step: the default, M_MAX 32 and M_MAX 64
elaborations need 12.1 to 13.0 GB each, so they run one at a time (958,
1,301 and 709 s in that run), with the flattened K_MAX 16 build (309 s,
5.1 GB) under the same lock. The time was cut twice, by hierarchical
testbench builds and then by the compiler cache, narrowed mutant rows and
elab beside the mutants, and it is still more than twice the aim. The
next step would be a smaller elaboration of the K_MAX 32 builds, so that
two can run at once.

Not built or not run
--------------------

* msv_dc_engine has not been synthesized at any build, before or after
  the operator sharing. The default build was stopped after 21 minutes
  with Yosys at 5.2 GB still in the coarse passes, and the K_MAX 8 build
  after 16 minutes in the resource sharing pass. Its operators per lane
  (18 before, 11 after) are counted from the RTL.
* msv_hh and msv_gram were synthesized with their lanes, stores and FP
  operators kept as separate blocks (Synthesis, section Units with kept
  blocks), and the rest of each unit meets 3 ns at both corners. A path
  from one kept block through the rest into another is not bounded by
  these figures. msv_back with kept blocks has an area but its timing
  step was stopped before any report. msv_ubuild has not been synthesized
  whole or with kept blocks, and the flattened design has not been
  synthesized at any build (``make synth-top``). The kept-block areas use
  the FP operator areas of ``make synth-ops`` (speed script), not rerun
  with the area script. The msv_cmd and msv_dma figures are for RTL older
  than the selection, wb_time and stale-read changes.
* ``make pnr`` and the gate-level check from X in Icarus have not been
  run.
* Timing risks seen by reading, not measured: the schedule calculator
  evaluates all five latency functions in one cycle (it met 3 ns with 663 ps
  of slack in the unit synthesis, and a form with constant tables was backed
  out because Verilator did not finish evaluating them), and the D&C lanes
  have one-cycle 32-way selects. The 32:1 select of ``hh_dc_wr_data`` in
  msv_hh lies in the rest of the kept-block run, which has +1,921 ps of
  setup slack at the slow corner.
* Coverage (90% of lines and branches) is not measured, and the formal
  proofs are not in CI. ``make cmd-formal`` passes its five bounded proofs
  (depths 20, 20, 16, 20 and 10) and three cover tasks of msv_cmd at
  K_MAX = 4 (8 passed, 0 failed, about 6 minutes on the shared machine).
  No proof is unbounded: ``abc pdr`` decided only one assertion in 420 s,
  and k-induction was not tried.
* The bounded proofs of msv_cmd stop short of some events. The schedule
  proof (``admit sched``) runs to depth 10 and so checks only an admission
  in cycle 9, the earliest, with no higher head checked, because cycle 9
  alone takes about two minutes. The stage spacing of a later or second
  admitted job is not proven. The job table proofs run to depth 20, and
  the record of a job in a reused slot, about 29 cycles from reset, is not
  reached.
* Nine properties of the formal harnesses of msv_cmd have no concurrent
  assertion in ``rtl/ctrl/msv_cmd_chk.sv``, so they are not checked in
  simulation (listed in Verification, section Formal proofs of msv_cmd).
* Eleven findings of the review of the job-slot, export-end and
  shared-operator rules were wording gaps, now written into the
  specification, that no test covers yet (Design review, rows marked
  "None yet").
* The full tier of the top-level regression has not run on the M_MAX 32,
  M_MAX 64 and default builds since the fixes of this round, except the
  default-build error, stall and overrun tests, which pass. On K_MAX 16 it
  ran on the testbench before the in-order posting (36 of 42 runs passed,
  the six failures all four-ring streams), without random seeds 6 to 10
  and 13 to 16. The single-channel stall tests and ``read_interleave``
  were added to the full tier of K_MAX 16, M_MAX 32 and M_MAX 64 and have
  not run there.
* No top-level test posts more descriptors than job slots on several
  rings with an expected outcome, because that outcome depends on retire
  times. The job slots are exercised by the one-ring streams (``random``
  with ``+RINGS=1``, 12 and 24 jobs), ``s3_late_rows`` and the msv_cmd
  unit test.
* ``make tb-lint`` (Verible lint of the testbench, outside CI) stops on
  syntax that Verible does not parse in ``dv/tb/msv_tb_tests_errors.svh``.
* ``make elab`` flattens only the K_MAX = 8 and 16 builds. The three
  K_MAX = 32 builds (default, M_MAX = 32 and 64) are checked module by
  module, so a loop that crosses units and exists only at K_MAX = 32
  would not be found.
* A counter increment in the same cycle as its clear is covered by the
  msv_cmd unit test, not at the top level, because that cycle cannot be
  seen at the ports.
* ``msv_cmd_jobs.sv`` (686 lines) is past the house split size of about
  600 lines of logic.

Mutants
-------

The table ``dv/mutants/mutants.tsv`` holds 31 deliberate test bugs, each
applied to a copy of the RTL. ``make mutants`` runs them all in CI, each
against the narrowest test that kills it (``dma-k8`` for the msv_dma rows,
``back-k8`` for the msv_back rows but M18, ``dc-k8-sizes`` for M26 and
M29). The line numbers of the msv_cmd_fetch rows follow the edits of this
round, and the runner also finds a row by its text when that text occurs
once in the file.

The last whole run of ``.ci/run`` gave these results on the tree before
the stale-read fix of msv_cmd_fetch. M01 was reported as a failed row
because an edit above it had moved its line and its text occurs more than
once in the file, so the runner could not find it. Its line number is now
corrected in the table, and M01 was run again on the final tree
(``run_mutants.py --ids M01``, result below).

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Result
     - Rows
   * - Killed (29)
     - M01, M02, M03, M04, M05, M06, M07, M08, M09, M10, M11, M12, M13, M14,
       M15, M16, M19, M20, M21, M23, M24, M25, M26, M27, M28, M29, M30, M31,
       M32 (M08 by ``dma-k8``, which checks that every request port is ready
       and nothing is written after a reset without a request)
   * - Equivalent, waived (1)
     - M18 (reason in ``dv/mutants/waivers.txt``)
   * - Surviving, test still missing (1)
     - M22 (extra Q RAM reads in the merge multiply, not seen by any group
       of the K_MAX = 8 D&C test). By reading, the extra reads change only
       a held read word that nothing takes, but that argument rests on the
       phase order of the whole msv_dc_engine, and no equivalence proof was
       tried. Reason in ``dv/mutants/known_survivors.txt``.

A surviving row that is not listed fails ``make mutants``.
