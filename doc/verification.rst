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
and ``make model-test-dc-probe`` is kept out of the regression because it
fails on the known issue below. Each prints its figures and a final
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

``make model-test-dc-probe`` fails 24 of its 120,001 T matrices at
iters = 10, with a worst ‖T Q_D − Q_D Λ‖_F / ‖T‖_F of 1.0e-2, while Q_D
stays orthonormal to 1e-6. Every failing matrix is within the bound at
iters = 15. The cause is a root that lies very close to its own pole
because its weight is tiny against the gap to the next pole. The
iteration starts at the middle of the interval, and the step
``tn = add(tau, eta)`` then rounds to zero or to just below the bracket,
so it is rejected and the lane bisects, halving tau once an iteration.
The first step is accepted only when one ulp of tau has come down to about
the size of the root, which can take more than ten iterations. In the
directed K = 14 case a level 3 root 2.6e-5 above its pole, with a weight
of 5e-5 and a gap of 5e6, bisects 11 times before its first accepted step.

The model gives the same bits as the NumPy rendering of the listing on all
24 matrices, so this is a property of the listing. The 2,000 graded
channels of the same target stay below 5e-6 (‖BV − VΛ‖_F / ‖B‖_F), so T
matrices of this kind seem to be rare from real channels, but nothing in
the listing bounds them. We expect that starting the iteration nearer the
pole, or taking the step from the origin rather than from tau, would avoid
the bisections, but neither has been tried.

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

The design is verilated once per build into a library, with every lane of a
replicated lane module sharing one compiled block, and the testbench
classes are verilated around it with timing. A change to the testbench
recompiles only the testbench half. On a loaded machine with two compile
jobs a clean build of the K_MAX 8 or K_MAX 16 testbench took 13 to 15
minutes, and a rebuild after a testbench change 1 to 4 minutes.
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
     - Builds ``build/tb/<build>/obj/msv_tb_top`` for one of ``default``,
       ``k8``, ``k16``, ``m32`` and ``m64``
   * - ``make tb-run BUILD=<build> TEST=<name> SEED=<n> PLUSARGS=<args>``
     - Runs one test, log in ``build/tb/<build>/logs``
   * - ``make tb-test BUILD=<build>``, ``make tb-regress``
     - Run every line of ``dv/tb/regression.list`` of one build, or of all
       builds, in parallel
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
