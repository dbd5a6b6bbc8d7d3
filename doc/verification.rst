Verification
============

Reference model
---------------

The reference model is a C transaction model of one job. It takes H and the
job parameters and returns every value that the block exports (B, σ, 1/σ,
V, U, the rank and the deflation count), bit for bit as the RTL must
produce them. It is written from the specification only: the operator rules
of ``doc/numerics.rst``, the five stage listings ``doc/ops_gram.rst``,
``doc/ops_hh.rst``, ``doc/ops_dc.rst``, ``doc/ops_back.rst`` and
``doc/ops_ubuild.rst``, and the latency functions of ``rtl/msv_sched_pkg.sv``.
Each stage is its own C function that runs the operations of its listing in
the listed order, so a unit testbench can check one stage alone and the
top-level scoreboard can check a whole job.

The FP32 operators are in ``dv/model/msv_fp.c``, one function per operator
of the numerics page. We read subnormal operands as signed zeros, compute
the result in binary64 and round it once to binary32. For add, subtract,
multiply, divide and square root of binary32 operands this double rounding
is innocuous (binary64 has more than 2 × 24 + 2 bits), and every such
result is a normal binary64 number, so the tininess test can be made on
the binary64 value. A result whose 24-bit rounding with an unbounded
exponent lies below 2^-126 becomes a zero of its sign, and every NaN
becomes 0x7fc00000. The code does not rely on the FTZ and DAZ bits of the
host, but it must be compiled with ``-ffp-contract=off`` and run in the
default round-to-nearest mode.

The model is plain C11 in six files that can be listed on a Verilator
command line. ``make model-lib`` also builds them into
``build/model/libmsv_model.so`` for Python (ctypes), and
``dv/model/msv_model_ctypes.py`` wraps that library for NumPy.

Calling the model from a testbench
----------------------------------

A testbench includes ``dv/model/msv_model_dpi.svh`` inside its module or
package and adds two variables of ``dv/model/rules.mk`` to its Verilator
command line: ``$(MODEL_DPI_SRCS)`` (the C files with the DPI layer) and
``$(MODEL_VERILATOR_FLAGS)`` (compiler flags and include path). It calls
``msv_model_set_build(msv_pkg::M_MAX, msv_pkg::K_MAX)`` once, because the
schedule and the parameter check depend on the build.

Every array argument is an open array of ``int`` and must be a fixed-size
unpacked array at least as long as the job needs. Each element is one
32-bit word. An FP32 value is its bit pattern, and a complex value takes two
elements, real part first. Every call returns a status: 0 for success and
-1 for parameters outside the build or an array that is too short (the C
side prints which).

.. list-table::
   :header-rows: 1

   * - Function
     - Arguments after the status
   * - ``msv_model_set_build``
     - ``m_max``, ``k_max``
   * - ``msv_model_latency``
     - ``m``, ``k``, ``t``, ``iters``, ``stage``. Returns the cycles of stage
       1 to 5, or of the whole job for stage 0, instead of a status
   * - ``msv_model_job``
     - ``m``, ``k``, ``t``, ``iters``, ``trunc_frac``, ``u_int16``, ``h[]``,
       then outputs ``gram[]``, ``sigma[]``, ``inv_sigma[]``, ``v[]``,
       ``u[]``, ``u_scale[]``, ``rank``, ``ndefl``
   * - ``msv_model_stage_gram``
     - ``m``, ``k``, ``h[]``, output ``gram[]``
   * - ``msv_model_stage_hh``
     - ``k``, ``gram[]``, outputs ``tdiag[]``, ``toff[]``, ``refl[]``
   * - ``msv_model_stage_dc``
     - ``k``, ``iters``, ``tdiag[]``, ``toff[]``, outputs ``lambda[]``,
       ``qd[]``, ``ndefl``
   * - ``msv_model_stage_back``
     - ``k``, ``t``, ``trunc_frac``, ``lambda[]``, ``qd[]``, ``refl[]``,
       outputs ``sigma[]``, ``inv_sigma[]``, ``v[]``, ``rank``
   * - ``msv_model_stage_ub``
     - ``m``, ``k``, ``t``, ``u_int16``, ``h[]``, ``v[]``, ``inv_sigma[]``,
       outputs ``u[]``, ``u_scale[]``
   * - ``msv_model_refl_written``
     - ``k``, ``word``. Returns 1 if the Householder stage writes complex
       word ``word`` of the reflector slot for a job of that K, else 0
   * - ``msv_model_dc_deflations``
     - ``level``. Returns the deflations of the last
       ``msv_model_stage_dc`` call at that merge level (1 to 5)
   * - ``msv_model_dc_rotations``
     - ``level``, ``step``. Returns how many of those deflations were
       close-pole rotations at tree step ``step`` of the level

The arrays are dense for the job's own M, K and T, without the padding of
the export layouts.

.. list-table::
   :header-rows: 1

   * - Array
     - Elements
     - Order
   * - ``h``
     - M × K
     - ``h[m·K + k]``, real part in bits 15:0 and imaginary part in 31:16
   * - ``gram``
     - K(K + 1)
     - upper triangle row by row, as the Gram export
   * - ``tdiag``, ``toff``
     - K and K − 1
     - d_0 … d_{K−1} and e_0 … e_{K−2}
   * - ``refl``
     - K(K + 3)
     - reflector slot words of the stage 2 listing. Words the stage does
       not write are left as the caller passed them
   * - ``lambda``, ``qd``
     - K and K × K
     - Λ ascending, ``qd[r·K + c]`` = Q_D[r][c]
   * - ``sigma``, ``inv_sigma``
     - T each
     - descending, +0 where truncated
   * - ``v``
     - 2 × K × T
     - column by column, V[k][t] at ``2·(t·K + k)``
   * - ``u``
     - 2 × M × T
     - column by column, U[m][t] at ``2·(t·M + m)``, FP32 words, or with
       ``u_int16`` set the int16 parts sign-extended
   * - ``u_scale``
     - T
     - the shift s_t of each int16 column, 0 in the FP32 format

Checks of the model
-------------------

``make model-test`` runs the first four checks below.
``make model-test-dc-bounds`` and ``make accuracy`` are separate targets,
and ``make model-test-dc-probe`` is a separate regression entry because it
runs for several minutes. Each prints its figures and a final
``N passed, M failed`` line, and exits non-zero on any failure.

.. list-table::
   :header-rows: 1

   * - Target
     - What it checks
   * - ``model-test-fp``
     - Every operator against Berkeley SoftFloat (softfloatpy) with
       round to nearest even and tininess after rounding, plus the flush,
       DAZ and canonical NaN rules built on top. 100,000 operand sets per
       operator: every pair of 32 corner values, random bit patterns,
       cancellations, results near 2^-126 and near overflow, products just
       below 2^-126 where tininess before and after rounding differ, ties
       of the int40 conversion and halves of the int16 conversion.
   * - ``model-test-dpi``
     - On the default build, on M_MAX = 64, K_MAX = 16 and on M_MAX = 32,
       K_MAX = 8: the model's
       latency against ``msv_sched_pkg`` at every K, most M and T, and
       seven iteration counts. The Gram stage against integer sums rounded
       once by an integer-only conversion in the testbench. The U stage
       with an identity V, where U must equal H, and its int16 format,
       where each column must be H shifted so that its largest part lies
       in [2^14, 2^15). Every stage called alone against the whole job.
   * - ``model-test-stages``
     - For 11 shapes from 1 × 1 to 128 × 32, three draws each: B equal to
       the exact integer H^H H rounded once, T with the eigenvalues of B
       within 1e-4, Q_T rebuilt from the reflector slot unitary with
       B = Q_T T Q_T^H, Λ ascending, σ descending, U = H V Σ^-1 within
       1e-5, the int16 U within half a step of U × 2^s with its largest
       part in [2^14, 2^15), and the whole job equal to its stages. The
       sort rule of stage 4 on NaN, infinities, signed zeros, a subnormal
       and ties. The truncation rule
       against its own float32 rendering. Degenerate channels (all zero,
       −32768, duplicate columns, rank 2 of 8, equal-norm orthogonal
       Walsh columns, a zero leading element, a single non-zero sample or
       row) with no NaN or infinity, the expected rank, and deflations
       where merges must deflate. Directed int16 columns with values
       worked out from the format rules: a saturating sample, ties to
       even, the shift clamp at 127, and zero and truncated columns.
   * - ``model-test-listing``
     - A second rendering of the stage 2 to 5 listings in NumPy float32,
       written apart from the C code, compared word for word with the
       model: T, every written reflector word, Λ, Q_D, the deflation
       count, σ, 1/σ, V, the rank, U in both formats and the int16
       shifts, on eight random channels from
       2 × 2 to 32 × 32, on ten T matrices with close poles, where the
       rotation tree runs, and on the directed T of K = 2 and K = 14,
       whose secular steps land on a bracket end or round to tau = 0.
       It flushes tiny results before rounding and
       does not canonicalize NaNs, which only matters on inputs that
       these cases do not reach.
   * - ``model-test-dc-bounds``
     - The bounds that need converged D&C roots, on the same channels and
       on clustered T matrices: T Q_D = Q_D Λ, Q_D and V orthonormal and
       B V = V Λ, all within 1e-4, and a directed 2 × 2 T whose smaller
       root lands on an end of its bracket.
   * - ``model-test-dc-probe``
     - The D&C stage alone at iters = 10 on 120,000 synthetic T
       (K from 2 to 32, non-negative off-diagonals, random, clustered and
       graded diagonals) and one directed graded T of K = 14:
       ‖T Q_D − Q_D Λ‖_F / ‖T‖_F and max |Q_D^T Q_D − I| below 1e-4. Every
       T that misses is compared word for word with the NumPy rendering of
       the listing and tried again at iters = 15. Then 2,000 whole jobs on
       channels with up to 60 dB of column power spread and up to 99 % of
       the power in a common component, against the bounds of
       ``model-test-dc-bounds``.
   * - ``accuracy``
     - ``dv/accuracy/accuracy.py``, 200 i.i.d. Rayleigh draws per case at
       0 dB SNR per link, iters = 10. The achievable rate with K = 16,
       M = 128 from the post-processed SINR of U^H H V, and the capacity
       after dimension reduction of 8 panels of M = 32, K = 32, T = 16,
       each within 1 % of a float64 SVD. The worst max |V^H V − I| and
       ‖BV − VΛ‖_F / ‖B‖_F of all jobs, each below 1e-4. Misses are
       printed as a list.

The harness quantizes each channel to int16 with 4,096 counts per unit
amplitude. A real or imaginary part of a CN(0, 1) entry clips only beyond
11 standard deviations, and a clipped sample stops the run as an error.
Both the model and the float64 reference are scored on the quantized
channel, so the difference is that of the decomposition alone.

With the stage 3 listing as it stands, ``make model-test``,
``make model-test-dc-bounds`` and ``make accuracy`` pass, and the
accuracy harness measures the figures below on 200 draws per case.

.. list-table:: Measured by ``make accuracy``
   :header-rows: 1

   * - Case
     - Rate or capacity against float64
     - Worst max |V^H V − I|
     - Worst ‖BV − VΛ‖_F / ‖B‖_F
   * - K = 16, M = 128
     - below 0.001 %
     - 1.4e-6
     - 5.7e-7
   * - 8 panels of M = 32, K = 32, T = 16
     - below 0.001 %
     - 1.8e-6
     - 9.6e-7

The latency of the model is a function of (M, K, T, iters) and the build
only, because ``msv_model_latency`` takes no data. ``model-test-stages``
also checks that it returns the same values before and after jobs on
random, zero and saturated channels.

Known issues
------------

``make model-test-dc-probe`` used to fail 24 of its 120,001 T matrices at
iters = 10 (worst ‖T Q_D − Q_D Λ‖_F / ‖T‖_F of 1.0e-2), on roots that lie
very close to their own pole. The step ``tn = add(tau, eta)`` rounded to
zero or past the pole there, and the lane bisected once an iteration. The
listing now scales tau by 2^-12 in that case (Stage 3 operations, merge
step 5), and the probe passes with a worst residual of 3.6e-5. The
margin to 1e-4 is still only a factor of three on the random family, so
the probe stays in the regression.

D&C unit testbench
------------------

The D&C stage has its own testbench (``dv/dc``), because its deflation
paths are hard to reach from a channel matrix. It drives ``msv_dc`` through
its ports only, as msv_hh and msv_back would. For every job it builds a
tridiagonal T, runs ``msv_model_stage_dc`` on it over DPI-C, writes T into
the job's bank, starts the job and then reads Λ and every row of Q_D back
through the read port of the engine's output bank. The testbench checks:

* every word of Λ and Q_D bit for bit against the model, including the +0
  padding beyond K;
* the finish pulse exactly ``lat_dc(k, iters)`` cycles after the start,
  taken from ``msv_sched_pkg`` at run time, so the test follows any change
  of the schedule;
* ``ndefl`` and the rest of the job context at the finish;
* for jobs of 10 or more iterations, the float64 bounds of the
  accuracy target on the returned values (eigenvalues against a Sturm
  bisection of T, max |Q_D^T Q_D − I| and ‖T Q_D − Q_D Λ‖_F / ‖T‖_F, all
  below 1e-4).

The constructed cases would pass vacuously if the listing stopped
deflating them, so the testbench asks the model what happened. A T with
zero couplings must deflate every lane of every merged block at each level
(``msv_model_dc_deflations`` against the block sizes of the split tree).
The close-pole cases must rotate at every level, and over the test every
tree step of every level must have rotated in at least one job
(``msv_model_dc_rotations``).

The close-pole cases come from a graded path. The torn poles are all near
zero, and the coupling that a level-l merge sees is about 2^21 times
that of level l − 1. The child spectra of every merge then lie inside its
close-pole tolerance, which scales with 2^-20 of the merge's own coupling,
so each merge collapses its runs of close poles over all its tree steps.
At K = 32 this
gives rotations at all 15 pairs of level and tree step in one job, and the
undo of merge step 8 then runs chains of rotations that share rows.

A job is started no earlier than the schedule allows: its engine must have
finished the previous job, and the previous start must lie at least
``lat_hh(k)`` cycles back, since msv_hh holds the job that long. T of a
job is written only after the job two back has loaded its copy (k + 6
cycles). Two finishes never fall in one cycle, because the engines share
``dc_back_start``, which the admission of stage 4 also rules out.

Every simulation starts from random flop and RAM contents
(``+verilator+rand+reset+2``) with assertions on, and ends with
``N passed, M failed``. A group runs as ``make dc-test-<build>-<group>``,
and ``make dc-test-default`` and ``make dc-test-k8`` run every group of the
default and the K_MAX = 8 build. The groups and their cases are in the test
plan, section "D&C unit test". ``make dc-test-ref`` runs the model's D&C
stage alone against ``numpy.linalg.eigvalsh`` over every K and the
degenerate cases, with the same bounds.

The C++ of the testbench is compiled after Verilator has exited, in 32
groups, so a default build needs about 4.2 GB at most (in Verilator). It
took 45 minutes with two compile jobs on a loaded machine, and the K_MAX = 8
build 7 to 20 minutes. On the default build the groups take 1 to 6 minutes
of CPU each (``back-to-back`` 74 s, ``close`` 150 s, ``iters`` 181 s,
``every-size`` 289 s, ``sizes`` 290 s, ``deflate`` 312 s), and on the
K_MAX = 8 build a few seconds.

Top-level testbench
-------------------

The top-level testbench (``dv/tb``) drives ``msv_top`` only through its
ports. It is a set of plain SystemVerilog classes in ``msv_tb_pkg``,
compiled by Verilator with timing, assertions and DPI-C, around one top
module ``msv_tb_top``. A test builds jobs, writes their channels and
descriptors into the memory model, rings the doorbell over APB, and lets
the firmware helpers collect the completion records. The scoreboard then
checks each record and the exports in memory against the reference model.

The same sources build against every shipped build. The build's limits
come from ``msv_pkg`` (M_MAX, K_MAX, LANES), the reference model is set to
them with ``msv_model_set_build`` before the first job, and the schedule
comes from ``msv_sched_pkg`` of that build, so nothing in the testbench
lists the builds or their sizes. Each build gets its own testbench binary.

.. list-table::
   :header-rows: 1

   * - Class
     - Role
   * - ``msv_tb_axi_memory``
     - AXI4 slave with a sparse byte memory. Random ready and valid on every
       channel, random read and write latencies, interleaving of read data
       of different IDs beat by beat, slow address ranges and SLVERR or
       DECERR by address range. It can hold an error read beat and an error
       write response until both are due and return them in one cycle.
       Responses of one ID stay in order. It logs every error response the
       master accepts, and checks the master against the AXI rules of the
       interface specification.
   * - ``msv_tb_apb_driver``
     - APB4 master with random idle cycles, random PSTRB and PPROT (the
       block ignores both) and a check that every access completes without
       wait states outside reset.
   * - ``msv_tb_time_generator``
     - Timebase advancing by one a cycle from a random start, slot strobes
       at a programmable period, and forward or backward jumps at a chosen
       timebase value. It keeps the SLOT_TIME that the specification
       predicts, including the correction by every jump.
   * - ``msv_tb_firmware``
     - Ring setup, descriptor and channel placement, doorbells, completion
       polling through CRING_HEAD, and an interrupt handler that clears
       IRQ_STATUS and collects records.
   * - ``msv_tb_schedule``
     - The admission rules of the interface specification on the timebase:
       stage and engine reservations, granules and export banks with their
       drain bound. Tests use it to place releases at the earliest
       admissible cycle and to predict which jobs are rejected.
   * - ``msv_tb_scoreboard``
     - Runs ``msv_model_job`` for every job when it is posted, in the job's
       own U format, and checks every record field, the exports bit for bit
       and the per-ring order.
   * - ``msv_tb_env``
     - Reset, configuration, the cycle watchdog and the end-of-test checks
       of the RC counters.

Every write of the block must fall inside a byte range that the scoreboard
has opened: the requested exports of a posted job (column by column, so
the padding of V and U columns is closed) and the completion ring slots.
Any other byte with its strobe set fails the test at once. When a record
arrives, the job's ranges are closed again, so a late or repeated write is
caught too. Bytes that the block never wrote are tracked separately from
the data, which is how the scoreboard tells an untouched padding byte from
one that happens to hold the expected value.

For a job that ran, the scoreboard expects start_time to equal the
release, finish_time − start_time to equal ``msv_model_latency`` (which
must also equal ``msv_sched_pkg::lat_total``), wb_time to equal the
timebase of the last write response of the job's exports (or finish_time
when none was requested), DEADLINE_MISS exactly when wb_time is later than
release_time plus the deadline, WRITE_BUS_ERROR exactly when one of its
export bursts got an error response, and rank and ndefl from the model.
A job that did not run must have zero times, rank and ndefl, and must
not have written any export byte.

For U in the int16 format the scoreboard expects the shift of column t as a
signed byte at ``u_addr + t`` and sample m of column t as a 32-bit word at
``u_addr + 32 + u_stride × t + 4 × m``, both from the model, which returns
the int16 parts and the shifts. The shift bytes of columns at or above T and
the upper half of the last word of a column of odd M are zero in the U
builder listing, but the interface does not say that they are written, so
they are open to writes that must be zero. The firmware places such a job
with ``u_stride`` from 4 × M rounded up to 32 bytes, plus 0 or 32.

Tests that post jobs on several rings must respect the priority rule: a
candidate is rejected when a head of a higher-priority ring would not be
admissible as the next admission. The admission is sequence-dependent
(engines and export banks alternate), so a head that fits after every job
released before it may still fail right after a lower-priority candidate.
The tests' ``place_rings`` keeps a copy of the schedule after every
admission and places each job where it is admissible in order and in the
copy left by each lower-priority job admitted while it waited as a head.

There is one testbench binary per shipped build, in
``build/tb/<build>/obj``. The design is verilated on its own into a
library (``--lib-create``), and only the testbench is verilated with
``--timing``, around the library's wrapper module. Inside the library every
replicated lane module (``msv_gram_lane``, ``msv_hh_lane``,
``msv_dcsec_lane``, ``msv_dcvec_lane``, ``msv_dc_lane_ops`` and
``msv_back_lane``) is a
hierarchical block, listed in ``dv/tb/msv_tb_hier.vlt``. Their lane index
is a port, so the 64 Gram lanes or the 64 secular-solver lanes of the two
D&C engines are generated and compiled once. Verilator refuses
hierarchical blocks when classes with timing controls are verilated in the
same run, which is why the design is a library of its own. The testbench
never reaches into the design's hierarchy, so nothing is lost by the
split.

The bound checker modules (``rtl/*/msv_*_chk.sv``) are compiled into the
library, so their assertions run in every top-level test. The one exception
is the checker of ``msv_dcvec_lane``, which binds to bit selects of the
lane's internal arrays. Verilator 5.052 rejects that inside a hierarchical
block, so it runs in the D&C unit test only. ``TB_CHECKERS=none`` builds a
library without them in ``build/tb/<build>_nocheckers``, for comparing
simulation speed. The testbench turns assertions off at time zero and on
again after the second clock edge under reset. A flop with an asynchronous
reset that starts from a random value takes the reset only at an edge in
simulation, and rst_n is low from time zero, so the state sampled at the
first edge is not yet reset. Without this, reset assertions of
``msv_regs_chk`` and ``msv_cmd_chk`` fired in the first cycles of some
seeds.

``+SLACK=<n>`` moves every release that a test places at the earliest
admissible cycle n cycles later, which helps to bound an unexpected
rejection.

The testbench is built with ``--x-assign unique --x-initial unique``, and
every run uses ``+verilator+rand+reset+2`` with the test's seed. The cycle
watchdog (``+MAX_CYCLES``) ends a hung run as a failure. A test prints one
``cover`` line per cover point that it hit and ends with
``N passed, M failed``.

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``make tb-build BUILD=<build>``
     - Builds ``build/tb/<build>/obj/msv_tb_top``. ``BUILD`` is one of
       default (the default), k8, k16, m32 and m64
   * - ``make tb-run BUILD=<build> TEST=<name> SEED=<n> PLUSARGS=<args>``
     - Runs one test, log in ``build/tb/<build>/logs``
   * - ``make tb-test BUILD=<build>``
     - Runs every line of ``dv/tb/regression.list`` for one build, both
       tiers, and lists the cover points of the test plan that no test hit
   * - ``make tb-regress``
     - Runs every line of ``dv/tb/regression.list``, all builds and both
       tiers
   * - ``make tb-latency``
     - The latency test at the requirements' counts on the default build,
       2,000 random and 200 degenerate channels for each of the two
       shapes, split into ``TB_LATENCY_PARTS`` runs per shape (8 by
       default, seeds 101 to 108 and 201 to 208) that run
       ``TB_LATENCY_JOBS`` (8) at a time. Every part checks each job's
       latency and the cap, and ``dv/tb/latency_summary.sh`` joins the
       closing lines of the parts and passes only when every job ran and
       the smallest and the largest latency over all parts both equal the
       table value. It is not part of CI.
   * - ``make tb-lint``
     - Verible lint of the testbench sources

Continuous integration
----------------------

``.ci/run`` installs the Python packages it uses, checks that every tool
is on the path, and then runs four make targets, printing the time of
each: lint, then elab beside test (elaboration is mostly one Yosys process
and memory, the regression mostly processor time), then mutants. Every one
of them must pass, and a check that cannot run fails its target. The times
measured in this landing are in the known issues (Missed targets).

.. list-table::
   :header-rows: 1

   * - Step
     - Command
     - What runs
   * - lint
     - ``make -j5 lint``
     - Verilator ``-Wall`` and slang on the five shipped builds, and
       ``verible-verilog-format --verify`` on every file under ``rtl/``
       (a failure names the file)
   * - elab
     - ``make -j2 elab``
     - Yosys on the five shipped builds, flattened for K_MAX 8 and 16
   * - test
     - ``make test``
     - The unit tests of ``dv/regress.list`` and every ``ci`` line of
       ``dv/tb/regression.list``
   * - mutants
     - ``make mutants``
     - Every row of ``dv/mutants/mutants.tsv`` against its catching test

The top-level regression list has one run a line, ``<tier> <build>
<test> <seed> [+plusargs]``. The ``ci`` tier is what CI runs, and the
``full`` tier holds runs that are too long for it, each with its reason in
a comment. ``make tb-regress`` runs both tiers on every build. A run is
named ``tb/<build>/<test>/<seed>``, followed by its plusargs when it has
any, and that name is what ``dv/known_failures.txt`` lists.

``dv/regress.py`` first builds the model library, and then the D&C
unit-test model beside the testbenches of the builds that the selected runs
need, which build two at a time with ``TB_CXX_JOBS`` compile jobs each. The largest
compile process of the default testbench peaked at 0.85 GB, so two
builds of four jobs stay below 7 GB. The tests start when every build is
done, eight at a time, because a unit test may compile a large model of
its own (the default-build D&C testbench needs about 4 GB to verilate and
2.5 GB per compile job). A testbench
that fails to build fails its runs without starting them, so that make
does not try the build again for every run.

Elaboration
~~~~~~~~~~~

Yosys reads every shipped build with ``read_slang``, runs ``proc`` and
``check -assert``, and fails on any latch. The K_MAX 8 and 16 builds are
flattened first, so a combinational loop that crosses units is found too.
The K_MAX 32 builds (default, m32 and m64) are checked module by module
only. The default build needs about 12 GB unflattened, and flattening
copies every lane module once per instance, so we did not try it on the
shared machine. Loops that cross units are therefore checked on the
smaller builds, which have the same modules at smaller sizes, and the
known issues list the gap. The flattened K_MAX 16 build and the m32 build
both stopped at a 6 GB address-space limit, so every build except K_MAX 8
takes a lock in ``build/elab``, one at a time, and ``make -j2 elab`` runs
the K_MAX 8 build beside them. The flattened K_MAX 8 build took 5.6
minutes and 3.4 GB.

Testbench build
~~~~~~~~~~~~~~~

The figures below were taken while the machine was shared with other
builds and simulations, at a load average between 10 and 28 on eight
cores, so the wall-clock times are longer than on an idle machine. Generated C++ and CPU time depend much less on the
load.

.. list-table::
   :header-rows: 1

   * - Build
     - Generated C++
     - Wall clock
     - CPU (user + system)
     - Peak memory
   * - K_MAX 8, flat (before)
     - 143 MB
     - 40 min (2 jobs)
     - 982 s
     - 1.2 GB
   * - K_MAX 8, design library with lane blocks
     - 44 MB
     - 6.0 min (2 jobs)
     - 311 s
     - 0.45 GB
   * - default, design library with lane blocks
     - 102 MB
     - 8.8 min (4 jobs)
     - 637 s
     - 0.85 GB

The flat default build had taken about 20 minutes with four compile
jobs for about 830 MB of generated C++, eight times that of the library.
It was not measured again here, because it needs the machine-wide lock for
big jobs for 20 minutes. A wider set of hierarchical blocks (the whole
Householder, back, U builder, Gram, msv_cmd and msv_dma units and the D&C
engine on top of the lanes) gave about the same amount of C++ (90 MB) and
took 20 minutes with two jobs under a load of 20, so we kept the lanes
only. Verilation of the default design library takes about three minutes of
the build and runs on one core.

The split costs some simulation speed, because every lane block is
evaluated through its own wrapper. On the K_MAX 8 build, ``back_to_back``
seed 1 (17,002 cycles) took 7.0 s of CPU flat, 8.2 s with the lane
blocks and 9.5 s with the lane blocks and the bound checkers, and
``single`` seed 1 (32,712 cycles) 13.1 s, 15.3 s and 17.2 s. That is
about 2,500, 2,100 and 1,850 cycles per CPU second. The three binaries
ran side by side, so they saw the same load.

Plan for half an hour
~~~~~~~~~~~~~~~~~~~~~

CI has the machine to itself, so ``.ci/run`` sets ``TB_CXX_JOBS=4``. The
aim is 30 minutes on eight cores and 23 GB. The last measured run of
``.ci/run`` before the changes above took 3,647 s. The plan is:

* lint: the five Verilator runs in parallel (``-j5``). The K_MAX 8
  Verilator lint took 2.0 minutes (56 s of CPU, 0.8 GB), the default-build
  slang run 1.7 s and the format check 5.5 s. A K_MAX 32 lint took about
  four minutes in the last CI run, so the step should take about five.
* elab: the four large builds one at a time under the lock, with K_MAX 8
  beside them. This is the step that is furthest from the aim, because the
  default build alone needs 12 GB and cannot share the machine with
  another large elaboration.
* test: the default testbench now builds in under ten minutes, beside
  one other testbench. The ``ci`` tier keeps every top-level run that
  has passed.
* mutants: 31 rows, four at a time, each building its catching unit
  testbench in a copy of the tree. Rows cannot share a testbench build,
  because each one changes the RTL, but every copy takes the products
  that no RTL file feeds (the FP operator vectors, the D&C reference
  libraries and the model library) from the regression that ran before,
  with their times, so make does not remake them. A unit test that
  covers several builds (``back-test`` builds K_MAX 8, 16 and 32 in turn)
  stops at the first build that fails, so most killed rows pay for one
  build only. The default-build D&C rows start first, because they are
  the longest. The four FP operator rows took 434 s two at a time under
  a load of about 25, and about 100 s of CPU each, with the vectors taken
  from the regression (``make fpu-test`` alone took 230 s, vectors
  included).

Not measured here: the time of a whole ``.ci/run``, of ``make lint``,
of the default, m32 and m64 elaborations and of ``make mutants``, because
each needs the lock or most of the machine for a long time while the
other engineers were using it. CI prints the time of every step, and the
next run gives these figures.
