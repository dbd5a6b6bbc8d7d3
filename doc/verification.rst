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
       ‖T Q_D − Q_D Λ‖_F / ‖T‖_F and max ``|Q_D^T Q_D − I|`` below 1e-4. Every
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
       each within 1 % of a float64 SVD. The worst max ``|V^H V − I|`` and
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
     - Worst max ``|V^H V − I|``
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
  bisection of T, max ``|Q_D^T Q_D − I|`` and ‖T Q_D − Q_D Λ‖_F / ‖T‖_F, all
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

The RAM wrapper checker (``msv_ram_chk``) is bound here as well as the
D&C checkers. The lane RAM checker (``msv_dcvec_ram_chk``) fails a read
and a write of the same Q or U address in one cycle, so the results never
depend on how a macro resolves that case. It also fails a Q read of the
sort or the merge multiply outside the rows of the lane's own child block.
The RAM address sum wraps modulo K_MAX, so such a read would otherwise
return a stale row of another block without any range error.
``make dc-test-k8macro`` runs the seven groups on the K_MAX = 8 build with
the lane RAMs on the fakeregfile models (``+define+MSV_RAM_MACROS``), and
``make dc-test`` leaves that build out.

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

The same sources build against every shipped build and the ``k4``
verification build. The build's limits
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
       write response until both are due and return them in one cycle,
       hold the data of one read burst until a chosen cycle, and answer a
       write burst at a chosen address a fixed number of cycles after its
       last beat.
       Responses of one ID stay in order. It logs every error response the
       master accepts, the longest wait from a write burst's last beat to
       its response and the most write bursts outstanding at once, can keep
       the cycles of every handshake of each answered write burst, and
       checks the master against the AXI rules of the interface
       specification.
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
       drain bound. The bound counts the write bursts that the port forms
       for each export at the job's own addresses, and keeps the
       WRITE_ALLOW that each job read at its check. Tests use it to place
       releases at the earliest admissible cycle and to predict which jobs
       are rejected.
   * - ``msv_tb_scoreboard``
     - Runs ``msv_model_job`` for every job when it is posted, in the job's
       own U format, and checks every record field, the exports bit for bit
       and the per-ring order.
   * - ``msv_tb_env``
     - Reset, configuration, the cycle watchdog and the end-of-test checks
       of the ``CNT_*`` counters.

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
With WRITE_OVERRUN, wb_time must be the latest end of the job's exports as
the interface specification defines it (section "Exports"). The record does
not say which export was stopped, so an export whose responses all came
before its reservation end may end at either of the two, and one without
any response must end at its reservation end.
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
The order holds only if every job is a head before any later job is
selected. A descriptor that waits for a job slot is not a head, so these
streams are posted by ``post_in_order``, one job at a time with its own
doorbell and never more than eight jobs without a record. Each release
then also leaves the lead after the latest cycle by which the record of
the job eight places earlier is read (its stage 5 finish or last export
bank end, plus 2,000 cycles for the record write and its read).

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
library, so their assertions run in every top-level test. Verilator also
applies a bind whose target is a hierarchical block to that block's port
stub in the library's own run, where the block's internal signals do not
exist. The checkers of the D&C lanes therefore bind to modules inside the
lanes, which only the lane's own run sees: ``msv_dc_decode_chk`` to
``msv_dcsec_decode`` and ``msv_dcvec_decode``, ``msv_dcvec_lane_chk``
to ``msv_dcvec_ram`` and ``msv_dcvec_select_chk`` to ``msv_dcvec_select``.
The decode modules see the sequencer's lookahead rather than its state, so
the decode checker registers the lookahead, which ``msv_dc_engine_chk``
holds equal to the next state. The select is combinational, and it takes
the lane's clock and reset only for its checker, which checks the
close-pole pair with its poles and weights, a source for the permutation
and one rotation per undo group on the select's own outputs. The RAM
checker checks that a Q read of the merge multiply is taken, on the left
half or on a right half that has the column. The same checkers run in the
D&C unit test. ``TB_CHECKERS=none`` builds a library without any checker
in ``build/tb/<build>_nocheckers``, for comparing simulation speed.

The RAM wrapper checker (``msv_ram_chk``) is bound to every
``msv_ram_1r1w`` and ``msv_ram_1p``. Besides known enables and addresses
in range, it fails a read and a write of one address in the same cycle
(``a_no_collision``). The flop model returns the old word then, but the
fakeram and fakeregfile macros that take the arrays above
``FLOP_MAX_BITS`` in synthesis leave that word undefined, so no result may
depend on it. The Householder store checker and the D&C lane RAM checker
hold their own RAMs to the same rule. The checker is compiled into the
top-level library and into the unit tests of the RAM wrappers (``make
fpu-test``), the channel stages, msv_dma, msv_hh, the D&C stage and
msv_back.

A failed assertion with ``$error`` stops the simulation at once, because
Verilator's error limit (``+verilator+error+limit``) is one by default.
The binary exits with status 1 before the testbench prints its closing
line, so the run fails in every flow, by its exit status or by the missing
``N passed, M failed`` line. ``make fpu-test`` checks this on the RAM
checker. It runs ``tb_ram`` a second time with ``+COLLIDE``, which reads
and writes address 5 of a small flop RAM in one cycle, and passes only if
that run exits non-zero on ``a_no_collision``.

The testbench turns assertions off at time zero and on again after the
second clock edge under reset. A flop with an asynchronous reset that
starts from a random value takes the reset only at an edge in simulation,
and rst_n is low from time zero, so the state sampled at the first edge is
not yet reset. Without this, reset assertions of ``msv_regs_chk`` and
``msv_cmd_chk`` fired in the first cycles of some seeds. That does not
reach into the hierarchical blocks, so every lane checker is disabled by
its own reset input (``disable iff``). That reset comes from the
synchronizer, whose output is random until its first clock edge, so each
lane checker also waits for an edge with reset low. The lane RAM and the
select have no flops, and they take the reset for their checkers only.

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

Formal proofs
-------------

``make formal`` runs SymbiYosys on ten harnesses. Nine of them wrap one
unit with free inputs, and the tenth is a model of the stage chain (section
Hand-off banks). ``make formal-open`` runs the proofs that do not finish
within the time of CI, at present ``jobs response``. Assumptions restrict
the inputs to what the neighbouring units can drive: responses only to
accepted requests, a head that holds its descriptor until it is taken, a
time that counts up by one, job parameters that passed the admission
check, and a stage start only on a free stage. The control harnesses in
``formal/cmd`` run at K_MAX = 4 and M_MAX = 8. The stage harnesses in
``formal/stages`` run at K_MAX = 4, the msv_gram one at M_MAX = 8 and the
others at M_MAX = 32, the values of the ``k4`` build.

A proof is either unbounded or bounded. An unbounded proof holds in every
reachable state. We get it by k-induction (``smtbmc yices`` or ``smtbmc bitwuzla`` in prove mode,
where k is the induction depth) with helper invariants written as further
assertions, or by ``abc pdr``, which finds its own invariant. A bounded
proof (``abc bmc3``) holds for every input sequence of the stated number of
cycles from reset and says nothing beyond it. A cover task shows that the
events the assertions talk about are reached, so that a proof cannot pass
because its guard is never true.

.. list-table::
   :header-rows: 1

   * - Task
     - Property
     - Kind
   * - ``jobs order``
     - Every record leaves only for a decided job, once, with that job's
       tag, ring, release and deadline, and records leave in decision
       order. A decided job stays in its slot until its record is sent.
     - unbounded, 4-induction
   * - ``jobs deadline``
     - A record carries DEADLINE_MISS exactly when the job ran, has a
       deadline and its wb_time is later than its deadline_time, and the
       miss counter steps exactly in the cycle a flagged record ends
     - unbounded, 4-induction
   * - ``jobs release``
     - Stage 1 starts only in the cycle the timebase equals the job's
       release, once per job and only for a job in the table, and the start
       stamp of every job that ran equals its release
     - unbounded, 4-induction
   * - ``jobs response``
     - Under stated limits on msv_dma, the stages and the release distance,
       every decided job leaves the table with its record answered within
       563 cycles of its decision (``make formal-open``)
     - unbounded, 1-induction
   * - ``calc steps``
     - From every state of the calculator and for every M, K, T and iters
       of the build, each latency step adds exactly its schedule-table
       latency to the schedule
     - unbounded, one cycle from any state
   * - ``calc sched``
     - The schedule leaves the calculator exactly 14 cycles after its
       request, one request at a time, with stage 1 at the release, every
       further stage and the stage 5 finish one schedule-table latency
       after the previous one, and the prefetch and lead limits at
       PREFETCH_ALLOW and PREFETCH_ALLOW + 79 cycles before the release
     - unbounded, 8-induction, with ``calc steps`` assumed
   * - ``gram latency``
     - With the datapath out of the cone of the assertion, msv_gram hands
       its job on exactly ``lat_gram(M, K)`` cycles after its start, never
       earlier and never later, for every M and K of the build
     - unbounded, 1-induction
   * - ``hh latency``
     - With the lanes, the scalar chain, the store and the operators cut
       away, msv_hh hands its job on exactly ``lat_hh(K)`` cycles after its
       start, for every K of the build
     - unbounded, 2-induction
   * - ``dc latency``
     - With the solver, vector unit, operator sets and banks cut away,
       each of the two D&C engines hands its job on exactly
       ``lat_dc(K, iters)`` cycles after its start, for every K and iters
       of the build, and the stage's hand-off then carries a job of that
       engine
     - unbounded, 1-induction
   * - ``back latency``
     - With the sort, the singular values, the row lanes, the lane store
       and the operators cut away, msv_back hands its job on exactly
       ``lat_back(K, T)`` cycles after its start, for every K and T of the
       build
     - unbounded, 2-induction
   * - ``ubuild latency``
     - With the adder tree, the operators and the RAMs cut away, msv_ubuild
       reports a job done exactly ``lat_ub(M, K, T)`` cycles after its
       start, for every M, K and T of the build
     - unbounded, 1-induction
   * - ``chain banks``
     - In the model of the stage chain, every stage starts a job on a
       hand-off bank, T bank and reflector store slot that no other job
       holds
     - unbounded, ``abc pdr``
   * - ``fetch heads``
     - A head register holds exactly the last descriptor taken for its ring
       until its decision, the job slots taken cover every head and every
       job until its record and never exceed eight, and the completion ring
       places cover every record owed
     - unbounded, 2-induction
   * - ``admit admit``
     - Only a head that is there is taken, an admitted job has its
       parameters in range, no stage or D&C engine is given a job before
       the previous one there has finished, the release lies at least
       PREFETCH_ALLOW + 79 cycles after the cycle of the candidate's check
       and PREFETCH_ALLOW + 32 cycles after the decision,
       the calculator gets one request at a time, and a computed candidate
       is decided in the cycle that the specification gives for the higher
       heads it was compared with
     - unbounded, 2-induction
   * - ``admit sched``
     - The admitted schedule starts stage 1 at the release on the internal
       counter and every further stage one table latency of the admitted
       descriptor after the previous one
     - unbounded, 2-induction, with ``calc steps`` assumed

Queue order and no loss or duplication
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The job table proofs follow two decisions, A and B, told apart by their
tags. The solver picks both tags in the reset cycle, and each of them is
decided at most once, so every pair of decisions is covered. The job table
never looks at a tag, so two distinct tags also stand for equal ones.
The harness records where A and B went (slot, ring, release, deadline)
and whether A was decided first, and asserts that a record with tag A is
sent only after A was decided, only once, on A's ring, and that B's record
does not leave before A's when A came first.

These assertions are not inductive alone. The induction step starts from
any state in which the assertions held for k cycles, including states that
reset can never reach, so we add invariants of the queue shape: the slots
held are exactly those between the retire and allocate pointers, the
harness count of jobs without a record equals the pointer difference, a
record in flight is that of the oldest slot, a slot with tag A is A's own
slot and, once A's record is sent, the one whose response is awaited, and
two live decisions sit in the queue in their decision order. The release
task adds that the release pointer lies between the other two, that every
job behind it has started or failed and none ahead of it has started, and
that the registered release equals the table entry it stands for. With
these, 4-induction closes each task within a minute.

The records of one ring leave in the order of its descriptors because
msv_cmd_fetch takes each ring's descriptors in order into its head
register (``fetch heads``), the admission takes only heads (``admit
admit``), and the job table keeps decision order (``jobs order``). All
three proofs are unbounded, but each is about its own unit, and the chain
between them is this argument.

Bounded response of the job table
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``jobs response`` shows that every decided job leaves the job table, its
record written and answered, within a stated number of cycles of its
decision. SymbiYosys here has no liveness engine, so progress is stated as
a bound and proven as a safety property: the harness counts the age of
every slot from its decision and asserts that no slot is held longer than
563 cycles. The bound holds under the following limits on the environment,
each an assumption of the harness.

.. list-table::
   :header-rows: 1

   * - Limit
     - Value
     - Assumption
   * - ``ACCEPT_MAX``
     - 3 cycles
     - msv_dma takes a prefetch, export or record request after at most
       3 cycles of waiting
   * - ``ANSWER_MAX``
     - 12 cycles
     - msv_dma answers every accepted request within 12 cycles, a
       cancelled prefetch and an aborted export included
   * - ``RELEASE_MAX``
     - 200 cycles
     - an admitted job's release lies 8 to 200 timebase cycles after its
       decision and 8 to 200 cycles after the release of every admitted
       job still waiting, as the stage 1 spacing of the reservations gives
   * - ``EXPORT_MAX``
     - 400 cycles
     - every export reservation end of an admitted job lies at most 400
       cycles after its decision
   * - ``HH_MAX``, ``UB_MAX``, ``FINISH_MAX``
     - 20, 40, 60 cycles
     - a started job reaches msv_hh, msv_ubuild and its finish once each,
       in this order, at most 20, 40 and 60 cycles after its stage 1 start

Besides these, the timebase counts up by one in every cycle without a
jump, and no decision comes in a jump cycle (admission aborts on a jump).
A producer pulse lands only on an export bank whose previous job has
ended or reached its reservation end, and never on a request that is
pending behind the presented one. The bank reservations give both, and
``msv_cmd_chk`` asserts them in every simulation. A pulse can therefore
still land on the bank of a request that is presented past its own
reservation end. That request turns stale and stays with the older job,
and the new job's request waits behind it.

The bound is built from two parts. A job is ready on its own, with its
finish and exports done when it ran or its reads answered when it did not,
at most 419 cycles after its decision (``READY_MAX``). The latest case is
an export request that waits for the export channel until its reservation
end at 400 cycles, is then accepted and answered. Once the oldest job is
ready, its record is answered within 18 cycles (``RECORD_MAX``). A job
that finds seven others ahead of it therefore leaves by 419 + 8 × 18 =
563 cycles (``RESPONSE_MAX``). The induction invariants follow this
argument. For every slot they bound the age against the phase it is in
(waiting for the release, reads open, stages running, each export
pending, loaded, stale or answered), they keep older jobs at least as old
as younger ones, and they bound the age of the job at place p of the
queue by 563 − (p + 1) × 18 plus the progress of the record in flight. The
releases of the waiting jobs are kept as small counters of the cycles
left, in release order and at least their distance in the queue apart,
so that the release pointer, which skips one entry a cycle, always
reaches a job before its release.

The limits are far shorter than the latencies of the design, so that the
counters stay narrow. The invariants do not depend on their values, but
the proof was run only with the values above. The task closes by
1-induction with ``smtbmc bitwuzla``. It took 365 s of wall clock and 362
s of CPU alone at a load of about 12 on eight cores, and 1,177 s of wall
clock in an earlier run beside other solvers, too long for the two-core
CI run, so it runs in ``make formal-open`` and not in ``make formal``.

To show that the limits leave the jobs room to run, the cover task was run
once outside CI with them in place (``CHECK_RESPONSE=1``) and two further
cover statements in a scratch copy of the harness. A record of a job that
ran leaves in step 14, a job that needs all three exports has its record
answered in step 16, and in step 17 the same happens with the next job
already started behind it.

Latency
~~~~~~~

A job's finish stamp is the timebase in the cycle msv_ubuild reports it
done, and its start stamp equals its release (``jobs release``). The
finish therefore equals the release plus the table latency when every
stage hands on exactly at its table latency and the next stage starts in
that cycle. The schedule calculator proofs show that the admitted schedule
has exactly these spacings, for every M, K, T and iters of the build, in
two parts. ``calc steps`` starts from an unconstrained state, without
reset, and shows in one cycle that whatever the calculator's step, the
amount its multiply-accumulate adds in a latency step equals that step's
table latency of the descriptor in its register. This is where the
constant table per K is matched against the latency functions, and it
takes seconds. ``calc sched`` assumes that result and proves the rest from
reset by induction: the step follows the age of the request, the
descriptor register equals the harness copy, and every time written so far
equals the one before it plus the latency kept in a harness register in
the cycle of its step. A first version compared the times with latencies
computed again in later cycles, which made the solver match the table
against the latency functions in every cycle, and its induction step was
still open after five minutes.

Each stage harness counts the cycles from the start pulse and asserts
that the hand-off comes exactly at the table latency, never earlier and
never later. A stage takes its next job in the cycle it hands one on at
the earliest, as msv_cmd guarantees, and the harness assumes no more of
msv_cmd than that and parameters that passed the admission check. The
table latency is a constant table over the job parameters, built at
elaboration from the ``msv_sched_pkg`` function, so the solver never
sees the multipliers of the function.

A latency proof is about a sequencer, so the datapath is cut away. The
``.sby`` script names the datapath modules with ``--blackboxed-module``
and ``cutpoint -blackbox`` turns every output of such an instance into a
free input. A proof that holds with free outputs holds for every value
the datapath can produce, so the cut can only make a proof fail, never
pass wrongly. msv_gram keeps its lanes, because its hand-off is already
out of their cone.

Every stage proof is a k-induction with helper invariants, each also an
assertion of the task, which tie the sequencer's state to the harness
count. For msv_hh the prologue counter
equals the count less one, and within step s the step cycle equals the
count less the cycles of the prologue and of steps 0 to s − 1. For each
D&C engine the count equals the first cycle of the current phase plus
the phase's step, where the first cycle is a function of K, iters, the
merge level and the iteration, the tree phases hold their step as tree
level times sub-step length plus sub-step, and the two engines never have
the same cycles left, which msv_cmd's admission guarantees. For msv_back
the schedule registers that the stage forms in its first four cycles
(pass period, first pass, pass span, output start, done cycle) equal
their values for the job's K and T from the cycle after they are written.

msv_gram and msv_ubuild are pipelines, so every register in the cone of
the hand-off is pinned to the count n (1 in the cycle after the start)
and the job. For msv_gram the row issue is busy exactly while
n ≤ (P − 1) × period + M, where P is the number of passes, and then its
pass and slot satisfy pass × period + slot + 1 = n. Stage s of the row
control pipeline holds a row exactly when n − s falls on an issued row,
with the pass's last-row, last-pass and drain-count fields. The drain
counter of pass p runs from the cycle after the pass's last row leaves
the pipeline and equals the entries still to go, and the two output
flags are set exactly at n = lat_gram − 2 and lat_gram − 1. For msv_ubuild the
issue position satisfies (column / C) × R + row + 1 = n, where C is the
number of columns per pass and R is M rounded up to four. The same holds
with n − s in each of the 16 stages of the entry control pipeline. The
pack's read-back of pass p is busy exactly from cycle (p + 1) × R + 17
for its columns times R / 4 cycles, with its column count, beat index and
last-pass flag fixed by the offset into that window. The scale beat, the
three stages behind it and the final write are pinned to n = lat_ub − 5 up
to lat_ub − 1. With these, both proofs close at depth 1 in seconds.

Without such invariants ``abc pdr`` learns the counters a cycle at a
time. On msv_back at K_MAX = 8 with its whole datapath it was still open
after 1,200 s in an earlier run of ``make formal-open``. With the datapath
cut at K_MAX = 4 it had reached frame 46 of the 81 cycles of the longest
job after two minutes, and on msv_hh frame 111 of 226 after one minute,
when we stopped both in favour of the inductions. The D&C proof runs on
bitwuzla at depth 1, because yices at depth 2 took 9.5 minutes for the
induction step and bitwuzla at depth 1 took 2.6 minutes, both on a loaded
machine. Boolector at depth 1 had not finished after 4 minutes. Before
their invariants were written, ``gram latency`` ran on ``abc pdr`` and
needed about 240 to 350 s of solver CPU, the longest task of ``make
formal``, and
``ubuild latency`` on ``abc pdr`` was still open after 1,200 s (frame 32)
in ``make formal-open``.

Hand-off banks
~~~~~~~~~~~~~~

No stage waits on a later one, because the buffer bank a stage writes is
free when it starts there. The banks follow from the admission sequence
number of the job (Job pipeline, section Buffers between stages). A bank
is held from the start of its writer up to the cycle before its reader
hands the job on, except the T bank, which the engine copies in the first
K cycles of its job.

.. list-table::
   :header-rows: 1

   * - Buffer
     - Bank
     - Writer
     - Held until
   * - Gram to Householder
     - ``job_bank``
     - msv_gram
     - the msv_hh hand-off
   * - Tridiagonal T
     - ``job_engine``
     - msv_hh
     - the end of the engine's T copy, K cycles after its start
   * - Reflector store
     - ``job_refl_slot``
     - msv_hh
     - the msv_back hand-off
   * - D&C output
     - ``job_engine`` and ``job_dc_bank``
     - the D&C engine
     - the msv_back hand-off
   * - Back to U builder
     - ``job_bank``
     - msv_back
     - the msv_ubuild hand-off

``chain banks`` proves this on a model of the stage chain
(``formal/stages/msv_chain_formal.sv``) rather than on the five
sequencers, whose exact latencies are the subject of their own proofs.
Each stage holds one job, two for the D&C stage, and hands it on at a
free time. The model assumes what msv_cmd's reservations give: each stage
and engine takes a job only when free or in the cycle it hands one on,
the engines take jobs alternately and hand them on in admission order,
msv_gram holds a job at least the shortest ``lat_gram`` of the build
(11 cycles), and an engine holds its job longer than its T copy. A job
that is admitted but does not run keeps its reservations, so it passes
through the model like the others and holds no bank. The bank functions
are those of ``msv_pkg`` and the shortest Gram latency is taken from
``msv_sched_pkg``, so a change to either reaches the proof. ``abc pdr``
proves the five assertions, one per buffer, in a few seconds. ``chain
cover`` reaches a start of every writer with a job in its reader, the
last in step 45 of its 64.

In the model the T bank is free because a job starts msv_hh at least the
shortest ``lat_gram`` after the job two ahead of it started on the same
engine, and the copy takes K cycles, at most K_MAX. The proof runs at
K_MAX = 4, and the same argument holds at K_MAX = 8 but not for a copy
of up to 32 cycles. Run once outside ``make formal`` with K_MAX = 8 the
proof passed, and with K_MAX = 16 the T bank assertion failed in step 60.
At K_MAX = 16 and 32
the engine's own reservation also keeps the bank free, because the job
cannot start msv_hh earlier than ``lat_dc`` of the job two ahead less its
own ``lat_hh`` after that job's engine start. Worked out from the latency
formulas of the schedule for every pair of K at iters = 1, the larger of
the two bounds exceeds the copy by at least 10 cycles, but this is
arithmetic and not a proof. The model has no latencies,
so it does not contain that argument. The top-level checker below checks
the T bank in every top-level run, K_MAX 16 and 32 included.

The model leaves out what the other proofs cover: that each stage hands
on exactly at its table latency (the latency proofs), that the admission
spaces the stage starts as its reservations say (``admit admit``), and
that a stage passes the job context on unchanged. The
same five properties run at the top level in the bound checker
``rtl/ctrl/msv_handoff_chk.sv`` over the real stage pulses and job
contexts. On the K_MAX 8 build, ``make tb-run BUILD=k8 TEST=random
SEED=11 PLUSARGS="+JOBS=12 +RINGS=1"`` passed with 12 starts of every
writer checked, of which 3 msv_gram, 7 msv_hh, 2 msv_dc and 2 msv_back
starts had a job in a reader. ``random`` seed 1, ``late_input`` and
``mixed_iters`` passed as well, and on the default build (K_MAX 32)
``random`` seed 1 with 12 jobs, ``large_then_small_k32`` and
``mixed_iters`` passed too. The checker counted 21 starts of each writer
in those three runs, of which 3 msv_gram, 8 msv_hh, 3 D&C and 9 msv_back
starts had a job in a reader. In a scratch copy whose msv_cmd_jobs
cleared bit 1 of the sequence number in the job context, the K_MAX 8
seed 11 run stopped on ``a_refl_slot_free`` in cycle 35,294.

Admission and fetch invariants
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The admission and fetch proofs were bounded runs of 37, 19 and 16 cycles
until we gave them helper invariants. Each now closes by 2-induction, so
it holds for a third admission, for a candidate compared with three
higher-priority heads and for a descriptor that waits for a returned job
slot, none of which the bounded runs reached.

The admit harness counts the age of a decision from the cycle its
candidate's schedule is requested. Its invariants tie the calculator to
the state machine through that age: while the candidate is computed the
calculator's step equals the age, and while the n-th higher head is
computed it equals the age less 15n. A higher head is looked at in
the cycle after a calculation (age 15(n + 1)), an admitted candidate is
committed at age 15n + 16 and a rejected one at age 15(n + 1). That is
the decision time of the specification, so ``admit admit`` checks it for
one, two and three compared heads alike. Further invariants keep the
candidate's head valid and untaken, its descriptor in range and equal to
the calculator's copy, and the outcome OK until a rejection. Once the
candidate has passed its check, the kept schedule and the reservation
table still satisfy every comparison of that check, the lead limit is the
release less PREFETCH_ALLOW and 79 cycles, and the time is the check time
plus the age less 14. ``admit sched`` adds that the calculator's
accumulator holds the stage just written and that every stage already
computed lies one table latency of the harness's copy after the previous
one. As before, it takes those latencies from the calculator's descriptor
register in the cycle of each step and assumes ``calc steps``, so the
latency functions are matched against the table only in that task.

The admit harness no longer keeps every time below 2^12, so a run is not
limited to 4,096 cycles. Every comparison is on the wrapping counter, and
only one needed a bound. A release just short of half the counter range
ahead would pass the lead check of the candidate and then, at the
decision up to 47 cycles later, read as past, so the harness assumes that
a computed candidate's release lies at most 2^33 cycles ahead of the
request. msv_cmd_fetch makes a head eligible only before the horizon of
the 32-bit ADMIT_WINDOW, so every candidate meets this.

The fetch harness adds that the response queue holds exactly one entry
for each ring with a read in flight, that a ring has at most one read (as
the pending request or in the queue), that the stale flag of the RTL equals
the harness's, that every head register holds the tag the harness
recorded and that no ring holds more than eight jobs. ``fetch cover``
reaches a fetch granted on a job slot that a record has just returned in
cycle 17.

Reductions
~~~~~~~~~~

* The job table and calculator proofs keep the 64-bit timebase and cycle
  counters. Induction did not need narrower ones, because no invariant
  relates two times except by equality.
* The admit harness assumes that a computed candidate's release lies at
  most 2^33 cycles ahead (section Admission and fetch invariants). The
  fetch harness has no time assumption.
* Tags are assumed distinct for the two followed decisions, which is the
  data independence argument above.
* The stage proofs run at K_MAX = 4, a verification build that is not
  shipped (Interface, section Build parameters). Its schedule table is
  its own, and the top-level runs of the ``k4`` build check it against
  the model. The sequencers have the same structure on every build, and
  only their counter ranges and the constants of the latency functions
  change with K_MAX, but the proofs say nothing about the other builds.
* The datapath modules of each stage harness are cut away, see Latency
  above.
* The control proofs stop at the unit boundary. The environment of each
  harness is given by assumptions, and the composition (fetch, admission,
  calculator, job table) is an argument written here, not a proof.

What is not proven
~~~~~~~~~~~~~~~~~~

* That the hand-off bank a stage writes is free when it starts is proven
  on a model of the stage chain, not on the RTL of the five stages
  (section Hand-off banks). The model assumes the stage spacing that the
  reservations give, which ``admit admit`` proves. It
  runs at K_MAX = 4, and its argument for the T bank would not hold at
  K_MAX = 16 and 32.
* That every decided job retires is proven as a bound on its age
  (``jobs response``), under the limits on the environment listed in
  section Bounded response of the job table and for those values only.
  It runs in ``make formal-open``, not in CI.
* That a stale export request is stopped on its bank in the cycle after
  msv_dma takes it, so that it writes none of the newer job's data, is
  not proven. ``jobs response`` shows only that both jobs retire, and the
  msv_cmd unit cases ``export hand-over`` check the stop in simulation.

Results
~~~~~~~

``make formal`` runs its twenty-four tasks three at a time (``FORMAL_JOBS``
sets another number) and gives each one 600 s, except ``dc latency``,
which gets 840 s because it took 161 s on a loaded machine. Every limit
is twice the one that suited eight cores, because a CI machine may have
two (``FORMAL_TIMEOUT`` sets one limit for all). ``gram latency`` had a
limit of 1,080 s while it ran on ``abc pdr``, and it now has the 600 s of
the others. A time-out, an error, an undecided induction or any status
other than PASS fails the task, and the runner stops the solvers of a
task that times out. It prints the kind, engine, status and time of every
task and a closing count, and ``make cmd-formal`` runs the tasks of
``formal/cmd`` alone. With ``FORMAL_TIMEOUT=20`` five of the then eleven
tasks of ``make cmd-formal`` reported TIMEOUT and the target failed. The
run below was made with ``FORMAL_JOBS=2`` under ``taskset -c 2-7`` on
commit 5726674, on the shared machine at a load of about 15 on eight
cores, and passed its 24 tasks in 275 s of wall clock and 412 s of CPU.
The run before the Gram and U builder invariants, at a load of about 33
with three workers, took 540 s of wall clock, and ``gram latency`` on
``abc pdr`` timed out in it at its limit of 540 s then. After the
admission and fetch inductions, ``make cmd-formal`` was run again with
``FORMAL_JOBS=1`` under ``taskset -c 2-7`` at a load of about 13 and
passed its 12 tasks in 481 s of wall clock and 306 s of CPU. The rows of
``formal/cmd`` below are from that run, the others from the run above.
``jobs response``, the task of ``make formal-open``, passed in 365 s of
wall clock and 362 s of CPU, run alone by ``formal/run_formal.py --open``
with its default limit of 600 s.

The CPU time of each changed task was also measured alone, with
``/usr/bin/time`` under ``taskset -c 2-7`` on the same shared machine,
for the tree before the inductions and after them.

.. list-table::
   :header-rows: 1

   * - Task
     - Before
     - After
   * - ``admit admit``
     - 137 s (``abc bmc3``, depth 37)
     - 41 s (2-induction)
   * - ``admit sched``
     - 21 s (depth 19)
     - 15 s (2-induction)
   * - ``fetch bmc``, now ``fetch heads``
     - 28 s (``abc bmc3``, depth 16)
     - 3 s (2-induction)
   * - ``admit cover``
     - 62 s
     - 59 s
   * - ``fetch cover``
     - 2 s (depth 12)
     - 5 s (depth 20)
   * - ``jobs order``
     - 25 s
     - 26 s (36 s in a first run beside a cover task)
   * - ``jobs cover``
     - 14 s
     - 16 s

.. list-table::
   :header-rows: 1

   * - Task
     - Kind
     - Engine
     - Status
     - Time
   * - ``dc latency``
     - unbounded, k = 1
     - ``smtbmc bitwuzla``
     - PASS
     - 36 s
   * - ``fetch heads``
     - unbounded, k = 2
     - ``smtbmc yices``
     - PASS
     - 4 s
   * - ``admit sched``
     - unbounded, k = 2
     - ``smtbmc yices``
     - PASS
     - 37 s
   * - ``admit admit``
     - unbounded, k = 2
     - ``smtbmc yices``
     - PASS
     - 87 s
   * - ``admit cover``
     - cover, depth 37
     - ``smtbmc yices``
     - PASS
     - 110 s
   * - ``jobs cover``
     - cover, depth 12
     - ``smtbmc yices``
     - PASS
     - 25 s
   * - ``jobs order``
     - unbounded, k = 4
     - ``smtbmc yices``
     - PASS
     - 59 s
   * - ``jobs release``
     - unbounded, k = 4
     - ``smtbmc yices``
     - PASS
     - 18 s
   * - ``jobs deadline``
     - unbounded, k = 4
     - ``smtbmc yices``
     - PASS
     - 11 s
   * - ``calc sched``
     - unbounded, k = 8
     - ``smtbmc yices``
     - PASS
     - 114 s
   * - ``calc steps``
     - unbounded, one cycle from any state
     - ``smtbmc yices``
     - PASS
     - 2 s
   * - ``calc cover``
     - cover, depth 24
     - ``smtbmc yices``
     - PASS
     - 5 s
   * - ``fetch cover``
     - cover, depth 20
     - ``smtbmc yices``
     - PASS
     - 8 s
   * - ``back cover``
     - cover, depth 40
     - ``smtbmc yices``
     - PASS
     - 13 s
   * - ``hh cover``
     - cover, depth 90
     - ``smtbmc yices``
     - PASS
     - 4 s
   * - ``dc cover``
     - cover, depth 40
     - ``smtbmc yices``
     - PASS
     - 4 s
   * - ``ubuild cover``
     - cover, depth 50
     - ``smtbmc yices``
     - PASS
     - 6 s
   * - ``gram cover``
     - cover, depth 60
     - ``smtbmc yices``
     - PASS
     - 4 s
   * - ``back latency``
     - unbounded, k = 2
     - ``smtbmc yices``
     - PASS
     - 1 s
   * - ``hh latency``
     - unbounded, k = 2
     - ``smtbmc yices``
     - PASS
     - 1 s
   * - ``ubuild latency``
     - unbounded, k = 1
     - ``smtbmc yices``
     - PASS
     - 11 s
   * - ``gram latency``
     - unbounded, k = 1
     - ``smtbmc yices``
     - PASS
     - 1 s
   * - ``chain cover``
     - cover, depth 64
     - ``smtbmc yices``
     - PASS
     - 6 s
   * - ``chain banks``
     - unbounded
     - ``abc pdr``
     - PASS
     - 6 s

The cover tasks reach a rejected admission in cycle 3, the first admitted
job in cycle 18 and the second in cycle 36. In the jobs harness stage 1 starts in cycle 5, B's
record leaves after A's in cycle 6, a record of a job that ran and a
record with DEADLINE_MISS leave in cycle 8, and a ninth decision goes into
a reused slot and the record of a second job that ran is answered in
cycle 10. The fetch cover reaches a fetch granted on a job slot that a
record has just returned in cycle 17. The
calculator gives a schedule for M = 8 and K = 4 in cycle 15, and answers a
request that follows a flushed one in cycle 17. msv_gram hands on a job of M = 8 and K = 4 in cycle 28
and takes a new job in the cycle it hands on another. The stage cover
tasks reach a hand-off of K = 2 or more (msv_hh in step 78, msv_back in
step 33, msv_ubuild in step 28) and a new start in a hand-off cycle for
every stage. The msv_dc cover reaches a hand-off of each engine only for
K = 1 (step 14), because the first merge level ends about 200 cycles in.
Outside CI a cover run to depth 240 reached a K = 4 hand-off of msv_hh in
step 227 after 6 minutes, and one to depth 100 reached a K = 4 hand-off of
msv_back in step 79 after 7 minutes. In the chain model a msv_gram start
meets a job in msv_hh in step 12, a msv_hh start meets the other engine
still copying T in step 23, a D&C start meets a job in msv_back in step
24 and a msv_back start a job in msv_ubuild in step 25, and a msv_hh start
meets jobs in both engines and in msv_back in step 45. The cover tasks do
not reach a record sent from a reused slot, which needs about 30 cycles,
but the induction proofs hold in every reachable state, reused slots
included.

We checked that the new proofs can fail, on faults in a scratch copy of
the RTL that is not kept. With the D&C slope of the table entry for K = 3
raised by one in msv_cmd_calc, ``calc steps`` failed in its one cycle, and
with one cycle added to the release that msv_cmd_admit hands to the
calculator, ``admit sched`` failed at step 18. With the
retire pointer skipping a slot after the sixth decision in msv_cmd_jobs,
``jobs order`` ended undecided, because its 4-cycle base case cannot reach
a sixth decision and the queue shape invariant failed in the induction
step, and the runner counts that as a failure.

For the stage proofs we made the harness's latency table one cycle longer
for one K in a scratch copy. ``back latency`` (K = 1) then failed in its
induction step on the invariant of the done cycle, and ``hh latency``
(K = 3) on the hand-off assertion. Both ended undecided, which the runner
counts as a failure.

The msv_gram and msv_ubuild proofs were checked the same way on two
faults each in the RTL of a scratch copy. In msv_gram we added one entry
to the drain count of the last pass for K = 3, and made the hand-off come
a cycle early for M = 5. In msv_ubuild we let the issue end a pass later
when T is a multiple of the columns per pass (``>`` for ``>=`` in the
last-pass test), and gave the pack's read-back one beat more per column.
Each of the four left its latency task undecided on one of the
invariants, which the runner counts as a failure, and a 40 or 45 cycle BMC run of the harness without the
invariants (as it was before) showed the hand-off itself late or early,
at steps 15 to 28.

``chain banks`` was checked on four faults in scratch copies of the
packages, and ``abc pdr`` gave a counterexample for each: the reflector
slot reduced to the low bit of the sequence number (step 45), the D&C
output bank taken from bit 0 instead of bit 1 (step 69), the engine taken
from bit 1 (the T bank, step 23), and every ``lat_gram`` made 8 cycles
shorter, so that the shortest is 3 and a T copy of 4 cycles is still
running (step 10).

The inductions that replaced the bounded admission and fetch runs, and
``jobs response``, were checked the same way, each fault in its own
scratch copy of the RTL:

.. list-table::
   :header-rows: 1

   * - Fault
     - Task
     - Result
   * - The stage 4 comparison left out of the reservation check of
       msv_cmd_admit
     - ``admit admit``
     - undecided, on the invariant that the kept schedule still fits the
       table
   * - A candidate committed without its third compared head (ring 2 after
       rings 0 and 1), which the old run of 37 cycles could not reach
     - ``admit admit``
     - undecided, on the invariants of the decision age
   * - One cycle added to the release that msv_cmd_admit hands to the
       calculator
     - ``admit sched``
     - undecided, on the stage 1 start of the candidate's schedule
   * - A malformed or failed descriptor read no longer returns its job
       slot in msv_cmd_fetch
     - ``fetch heads``
     - undecided, on the count of job slots and completion places
   * - A job that did not run retires only after a prefetch response, so
       one that never issued a read stays in its slot for ever
     - ``jobs response``
     - undecided after 52 s, on the bound of the queue. ``jobs order``
       passes on the same copy, because no record is lost, doubled or
       reordered.
   * - A dropped export no longer counts as done in msv_cmd_exports
     - ``jobs response``
     - undecided, on the invariant that a pulsed export is pending or
       answered
   * - A stale export request taken by msv_dma clears the pending flag of
       its bank, which now holds the newer job's request
     - ``jobs response``
     - undecided after 17 s, on the invariant that a pulsed export is
       pending, answered or presented as stale

The runner counts every one of these as a failure. None of the faults is
kept in the tree.

Assertions in the testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every property of the harnesses is also written as concurrent SVA in a
bound checker, which runs in Verilator with every msv_cmd unit test and
every top-level run. The harnesses state a property for SymbiYosys as one
immediate expression, because Yosys takes no sequences, and the checkers
state it with implications, ``$past`` and ``$stable`` over the whole of
every simulation.

.. list-table::
   :header-rows: 1

   * - Checker
     - Bound to
     - Properties
   * - ``rtl/ctrl/msv_cmd_order_chk.sv``
     - msv_cmd_jobs
     - Every decided job holds a slot until its record ends. A record is
       sent only for the oldest decision, with its tag, ring, release and
       deadline, once, and it stays unchanged until its response. The
       deadline flag is set exactly when the results were late, and the
       miss counter steps exactly when a flagged record ends.
   * - ``rtl/ctrl/msv_cmd_calc_chk.sv``
     - msv_cmd_calc
     - A schedule leaves exactly 14 cycles after its request unless
       flushed, and no request comes while a schedule is being computed.
       Stage 1 starts at the release, every further stage and the finish
       one table latency after the previous one, and the prefetch and lead
       limits lie PREFETCH_ALLOW and PREFETCH_ALLOW + 79 cycles before the
       release.
   * - ``rtl/chan/msv_gram_latency_chk.sv``
     - msv_gram
     - The hand-off comes exactly ``lat_gram`` cycles after the start,
       neither earlier nor later.
   * - ``rtl/hh/msv_hh_chk.sv``
     - msv_hh
     - The hand-off comes exactly ``lat_hh`` cycles after the start
       (``a_done_on_time``, ``a_done_not_late``).
   * - ``rtl/dc/msv_dc_engine_chk.sv``
     - msv_dc_engine
     - Each engine is done exactly ``lat_dc`` cycles after its start and
       never overdue (``a_done_on_time``, ``a_done_in_time``).
   * - ``rtl/back/msv_back_chk.sv``
     - msv_back
     - The hand-off comes exactly ``lat_back`` cycles after the start and
       never without a job (``a_latency``, ``a_no_stray_handoff``).
   * - ``rtl/chan/msv_ubuild_chk.sv``
     - msv_ubuild
     - Done comes exactly ``lat_ub`` cycles after the start
       (``a_done_latency``, ``a_done_not_late``).
   * - ``rtl/ctrl/msv_handoff_chk.sv``
     - msv_top
     - Every stage starts on a hand-off bank, T bank and reflector store
       slot that no other job holds, the five properties of ``chain
       banks`` over the real stage pulses and job contexts. At the end of
       a run it prints how many starts of each writer it checked and how
       many of them had a job in a reader.
   * - ``rtl/ctrl/msv_cmd_chk.sv``
     - msv_cmd
     - The properties of the fetch and admit harnesses, and the rest listed
       below.

The checker ``rtl/ctrl/msv_cmd_chk.sv`` holds:

* every request to msv_dma holds its payload until it is accepted, a new
  export request never lands on one still waiting for its turn, and a
  producer pulse lands only on an export bank whose job has ended or
  reached its reservation end
* stage 1 starts only in the cycle the timebase equals the job's release,
  at most once per job and only for a job in the table
* records leave in decision order over all rings and in the order taken
  within each ring, each decision exactly once
* a record carries DEADLINE_MISS exactly when the job ran, has a deadline
  and its wb_time is later than deadline_time, and a job that ran has its
  start time equal to its release
* a head register holds the last descriptor taken for its ring until its
  decision, and only a head that is there is taken
* every taken descriptor is held once, in a head register or the job
  table, the job slots taken equal the heads plus the jobs without a
  record and never exceed eight, and the completion places of each ring
  equal its heads plus its jobs without a record
* an admitted job has its parameters in range, its stages start one
  schedule-table latency apart from its release on the internal counter,
  each stage and its D&C engine start no earlier than their reservations,
  and its release lies at least PREFETCH_ALLOW + 79 cycles after its
  check and PREFETCH_ALLOW + 32 cycles after its decision, with the
  PREFETCH_ALLOW that the check read
* each compute stage takes a job only when free and hands it on exactly
  at its latency

Two properties of the fetch harness stay in the ``fetch heads`` proof alone:
a stale-read flag is set only while its ring's read is in flight, and a
head is in its reading state exactly while its read is in flight.

Every assertion written for the harness properties was made to fire, by
a fault placed in a scratch copy of the RTL. The faults of the first
eleven rows were selected with a plusarg of the unit testbench. The next
three rows were one scratch copy with three faults and the last row a
second copy, each run with ``+verilator+error+limit`` raised so that every
assertion could report.
None of those faults is kept in the tree. The fault and the msv_cmd unit
test in which the assertion fired are listed below. The last row is a
fault of the D&C merge lane's select, planted in a copy of the tree at
commit 29d35fd and run with the D&C unit-test group named. Like the
others it is a deliberate test bug, and it is not a row of the mutant
table. The assertions
``a_live``, ``a_record_end`` and ``a_record_stable`` of
msv_cmd_order_chk, ``a_one_request`` and ``a_limits`` of msv_cmd_calc_chk
and both assertions of msv_gram_latency_chk have not been made to fire in
simulation.

.. list-table::
   :header-rows: 1

   * - Property
     - Fault in the scratch copy
     - Fired in
   * - Stage 1 once per job, only for a job in the table
     - a stage 1 pulse with no job released (``msv_cmd_jobs``)
     - ``registers``
   * - A job that ran started on its release
     - start time of the record one cycle late
     - ``basic``
   * - A head holds the last descriptor taken
     - tag of a landed head changed (``msv_cmd_fetch``)
     - ``basic``
   * - A head register is there exactly while its descriptor is taken
     - a failed fetch fills the head register (``msv_cmd_fetch``)
     - ``fetch failures``
   * - Completion places equal heads plus jobs without a record
     - a fetch decision counted twice in the ring's places
     - ``basic``
   * - Job slots equal heads plus jobs without a record
     - the first fetch decision counted twice in the job slots
     - ``basic``
   * - Only a head that is there is taken
     - a take with no head (``msv_cmd_admit``)
     - ``registers``
   * - An admitted job has its parameters in range
     - T > K accepted by the parameter check
     - ``param errors``
   * - Stage spacing of an admitted schedule
     - stage 3 start of the candidate one cycle late
     - ``basic``
   * - Reservations of an admitted schedule
     - a stage 1 up to 100 cycles before its reservation accepted
     - ``own boundaries``
   * - Prefetch room of the release
     - the lead left out of the candidate's check
     - ``lead boundary``
   * - Record fields of its decision (``a_record``), and the deadline
       flag (``a_deadline_flag``)
     - deadline_time of the record raised by one for odd tags
       (``msv_cmd_jobs``)
     - ``basic``, and ``two rings`` for the flag
   * - Miss counter on the record end (``a_deadline_count``)
     - a LATE_INPUT record counted as a deadline miss (``msv_cmd_jobs``)
     - ``input errors``
   * - Schedule against the table (``a_schedule``)
     - the U builder's columns per pass of the table entry for K = 9 set to
       four (``msv_cmd_calc``)
     - a sweep of every M, K and T of the default build through
       msv_cmd_calc alone, not kept in the tree
   * - A record sent once (``a_record_once``)
     - a record request taken with its tag ending in binary 11 sent again
       (``msv_cmd_jobs``)
     - ``param errors``
   * - Close-pole pair of a merge lane with its poles and weights
       (``a_pair_pick`` of ``msv_dcvec_select_chk``)
     - the left member picked as the first live lane of the left half
       instead of the last (``msv_dcvec_select``)
     - ``make dc-test-k8-close``, in the first job (pair 0, 2 picked where
       1, 2 was expected), which stopped the run before any word of Λ or
       Q_D was compared

Continuous integration
----------------------

``.ci/run`` installs what it uses, checks that every tool is on the path,
and then runs six make targets side by side. ``make test`` runs in the
foreground. Elab and then lint run in one background job, formal runs in
another, and ``make mutants`` runs in a third, where each row waits until
the regression has run its catching test. ``make coverage`` merges the
coverage data once ``make test`` is done. The number of parallel jobs of
each step follows the cores that the run may use (``nproc``, which counts
``taskset``). Formal runs at normal priority and the other steps at
``nice 10``, because the formal tasks have wall-clock limits (600 s, 840 s
for the D&C proof) that a machine of two cores shared with the other steps
would otherwise exceed. Each step prints its wall-clock and CPU time, the
logs of the background steps follow at the end, and the last line is the
``N passed, M failed`` line of ``make test``. Every target must pass, and
a target that cannot run, a missing rule included, fails the run.

.. list-table::
   :header-rows: 1

   * - Step
     - Command
     - Runs
     - What runs
   * - elab
     - ``make elab``
     - from the start, beside test
     - slang and Yosys on the five shipped builds (section Elaboration)
   * - lint
     - ``make lint``
     - after elab, beside test
     - Verilator ``-Wall`` at ``-O0`` and slang on the five shipped builds
       and K_MAX 4 (section Lint), and ``verible-verilog-format --verify``
       on every file under ``rtl/``
   * - formal
     - ``make formal``
     - from the start, beside test
     - every SymbiYosys task of section Formal proofs, three at a time
       (two on two cores)
   * - test
     - ``make test``
     - from the start
     - every ``ci`` entry of ``dv/regress.list`` and every ``ci`` line of
       ``dv/tb/regression.list``
   * - mutants
     - ``make mutants``
     - from the start, each row after its catching test
     - every row of ``dv/mutants/mutants.tsv`` against its catching test,
       three at a time within 9 GB on eight cores, four within 18 GB once
       test is done
   * - coverage
     - ``make coverage``
     - after test
     - merges the coverage data of ``k8macro`` and the cover points of
       M_MAX 32 and fails under 90% per unit or on a cover point not hit

``.ci/run`` installs ccache, make, g++, util-linux and coreutils with
apt-get where a command of theirs is missing, and NumPy and softfloatpy
with pip. Verilator, slang, Yosys, SymbiYosys with its solvers and
Verible are expected on the machine, and a missing one stops the run.
Nothing is read from HOME.

Scheduling
~~~~~~~~~~

``dv/regress.py`` treats the builds and tests as one set of jobs.
``dv/regress_builds.list`` holds the shared builds (the model library,
the D&C unit-test objects and the D&C unit-test models), one top-level
testbench build is added for each build that a selected run needs, and a
line ``<name> [full] [after <build>]: <command>`` of ``dv/regress.list``
names the build it waits for. Every job waits for the model library. A
test starts as soon as its own build is done, so the top-level runs of
K_MAX 8 start while the default testbench is still compiling.

Among the jobs that are ready, the longest starts first. Its length is
its CPU time in the last run on the same tree
(``build/regress/times.txt``), or else a guess from a short table in
``dv/regress.py``. A build counts as long as itself and its longest test,
and a test that mutant rows wait for counts 300 s per row, so that the
rows can start early. Each job also has a peak memory from a table in the
script (5 GB for the default-build D&C model, 4.5 GB for ``cmd``, 2.5 GB
for the default testbench, 2 GB for the other testbenches, 0.3 GB for a
top-level run), and the running jobs hold at most ``--memory`` GB
together (10 by default, 8 in CI, so that the default testbench can build
beside ``cmd``), with one job always allowed to run. ``--jobs`` sets how many run
at once (the number of cores the process may use by default, so
``taskset`` counts). Each line of the output gives a job's wall-clock and
CPU time, and the closing lines give the CPU time of the builds and of the
tests.

The jobs beside the regression in CI hold at most this much memory:

.. list-table::
   :header-rows: 1

   * - Step
     - Largest process or sum
   * - test
     - 8 GB by the script's table
   * - mutants
     - 9 GB by the runner's table while test runs (4.5 GB for a ``cmd``
       row, 2 GB for a D&C row, 1.5 GB for the others), 18 GB after it
   * - elab, then lint
     - 5.0 GB for the flattened K_MAX 16 elaboration, then 3 GB for the
       Verilator lint of a K_MAX 32 build
   * - formal
     - not measured here (the proofs are of msv_cmd at K_MAX 4)

The sum is about 24 GB if every step peaked at once. In practice the
elaboration peaks in the first minutes, while the mutant rows still wait
for their tests, and the regression holds much less than its limit once
its builds are done, so we expect about 18 GB at most. This was not
measured in a whole run.

Decisions
~~~~~~~~~

A CI machine may have only two cores, and a run past two hours does not
land. So the whole of ``.ci/run`` must fit in 9,000 s of CPU time (user
and system, from ``time``), which two cores finish in 75 minutes, and a
run on two cores must end within 90 minutes. About 600 s of that is kept
for tests still to come. On eight cores the aim stays half an hour in
23 GB. These choices were made to bring the run down, the earlier ones
for its wall-clock time and the later ones for its CPU time:

* Lint no longer runs before everything else. Elab and then lint run
  beside the regression in one background job, one process at a time,
  elab first so that its 5 GB peak falls before the mutant rows start.
  Neither is on the critical path, and a lint failure still fails the
  run.
* The tests start as soon as their own build is done, not after every
  build. Before, the top-level runs waited 1,090 s for the default-build
  D&C model although their own testbenches were built long before.
* The mutant rows run beside the regression, and each row starts once the
  regression has run its catching test (``run_mutants.py
  --after-regression``), so the copy compiles only what its planted line
  changes. For the ``cmd`` rows that needs ``dv/cmd/cmd_build.vlt``,
  which keeps msv_cmd and msv_regs out of the testbench's class. Before
  it, the planted line changed the one 42 MB C++ file of that class, and
  M02 took 547 s of CPU without a cache and 530 s with the cache filled
  by the unmutated build (section Time of a CI run). The runner keeps its
  rows within a memory limit, with 4.5 GB for a ``cmd`` row as measured
  before that change: two ``cmd`` rows beside the regression, four once
  it has ended.
* The msv_cmd unit testbench was made cheaper to build and to run
  (section msv_cmd testbench build). The ``cmd`` entry of ``make test``
  went from 690 s of CPU to 209 s with an empty compiler cache, and the
  ten ``cmd`` mutant rows from 1,018 s to 162 s.
* The default-build D&C groups are in the ``full`` tier, and the K_MAX 8
  groups stay in CI. With the tests started per build, the default D&C
  model (1,090 s to build in an earlier CI run, 4 GB in Verilator) and its
  longest group (``deflate``, 312 s of CPU) made the longest chain of the
  run. The model at two compile jobs and the 1,300 s of CPU of its seven
  groups come to roughly 3,000 s of CPU, more than any other entry. The K_MAX 8 groups run the same RTL through every
  merge level and tree step of a smaller tree, word by word, and the
  default-build top-level runs (``large_k``, ``large_then_small_k32``, the
  random draws) exercise the D&C stage at K = 32 through σ, V and U. What
  CI no longer checks is Λ and Q_D word by word at K = 32 and the stage's
  finish cycle there, which ``make test-full`` still checks. There is no
  K_MAX 16 D&C unit-test build to put in CI instead.
* Fewer ``ci`` runs on the K_MAX 32 builds (section What runs outside CI).
  Their testbenches are the costliest to build (548 to 735 s of CPU) and
  their runs the slowest, and a build is needed for even one run, so each
  keeps the runs that depend on its parameters.
* Every testbench builds with two compile jobs (``TB_CXX_JOBS=2``), so
  that several builds fit beside each other in memory.
* Every mutant row runs the narrowest test that kills it (section Mutant
  runner). The ten ``cmd`` rows name the one case of the testbench
  that fails first on their fault, which runs alone, so a row costs the
  compile of msv_cmd's own classes and a few seconds of simulation. In
  the CI run of commit 51c6408 they took 66 to 85 s of CPU each, and
  218 s (M03) and 215 s (M07), whose faults renamed members of msv_cmd's
  class header, so the testbench's 42 MB file was compiled again. With the
  testbench of section msv_cmd testbench build they took 14 to 21 s each
  in the two-core CI run. With the whole test they had taken 104 to 1,252 s of
  wall-clock time each. M19 runs the smallest U builder
  build only, and M18, which is waived as equivalent, runs ``back-k8``
  only instead of all three back builds.
* The unit testbenches of chan, back and hh are compiled without
  optimization, because each of their runs takes seconds. ``chan-ubuild``
  took 175 s of CPU at ``-O0`` against 376 s at ``-O2``, ``back-k32``
  93 s against 174 s and ``hh-k32`` 110 s against 208 s. The dma
  builds of K_MAX 16 and 32 stay optimized, because a seed of
  ``dma-default`` took 20 s of CPU at ``-O0`` against 4 s.
* The top-level directed tests run in CI on K_MAX 8 rather than on the
  default build (section What runs outside CI).
* The number of parallel jobs follows the cores of the run, and formal
  runs ahead of the other steps (section Continuous integration).
* The K_MAX 8 ``ci`` runs moved from the plain build to ``k8macro``
  (section What runs outside CI), so CI builds one K_MAX 8 testbench
  instead of two. In the CI run of commit 51c6408 the two took 598 s and 611 s of CPU,
  and the macro build has since waited for the plain one, which brought
  it down to 171 s in an earlier run that found the plain build's objects
  in the compiler cache. Built alone with an empty cache, ``k8macro``
  took 617 s here. Its 49 runs took 308 s, against 364 s for the 49 plain
  and four macro runs of the CI run of commit 51c6408.
* Coverage instruments ``k8macro`` whole and records only the cover
  points on M_MAX 32, and K_MAX 16 is no longer instrumented (section
  Coverage). Built with an empty compiler cache, the M_MAX 32 testbench
  took 671 s against 828 s instrumented in the CI run of commit 51c6408 and its runs
  274 s against 470 s, and the K_MAX 16 testbench 476 s against
  677 s and its runs 98 s against 167 s. What the figures no
  longer count is listed in section Coverage.
* Verilator lints at ``-O0`` (section Lint), 242 s of CPU for the six
  builds against 532 s.
* The testbench half of every top-level build is verilated with
  ``--output-groups 8`` (section Testbench build). With an empty compiler
  cache the plain K_MAX 16 testbench took 312 s instead of 476 s and the
  instrumented ``k8macro`` testbench 357 s instead of 617 s.

The top-level regression list has one run a line, ``<tier> <build>
<test> <seed> [+plusargs]``. A run is named ``tb/<build>/<test>/<seed>``,
followed by its plusargs when it has any, and that name is what
``dv/known_failures.txt`` lists.

What runs outside CI
~~~~~~~~~~~~~~~~~~~~

The ``ci`` tier of ``dv/tb/regression.list`` is what CI runs, and the
``full`` tier holds the runs that CI leaves out. Every shipped K_MAX and
M_MAX keeps runs in CI. K_MAX 8 runs there on the RAM macro models only
(``k8macro``), so CI builds one K_MAX 8 testbench and not two.

.. list-table::
   :header-rows: 1

   * - Build
     - ``ci`` runs
     - Kept in CI
   * - default
     - 11
     - the tests that need K = 32 or M = 128 (``large_k``,
       ``large_then_small_k32``, ``m128_stream``) and ``latency``, two
       random draws (seed 1, and seed 12 with resets and one ring), seed 1
       of ``corners``, ``u_int16`` and ``mixed_iters``, and the register
       and parameter error tests
   * - K_MAX 8 with the RAM macro models (``k8macro``)
     - 55
     - four random draws, ``corners``, ``u_int16`` and ``mixed_iters``
       seed 1, every directed test of the default build from ``single`` to
       ``slow_writes`` with the ``s1`` to ``s6`` tests, the register, reset,
       parameter error, busy release and late input tests, ``overrun_u``,
       ``bus_error_rings``, ``error_same_cycle``, the three
       ``buserr_irq`` tests, the drain bound tests
       (``drain_gram_4k`` among them), ``export_padding`` and the twelve
       control-plane tests (``overrun_cascade``, ``write_allow_edges``,
       ``jump_wb_time``, ``inflight_jump``, ``slot_wait``,
       ``request_order``, ``column_first``, ``place_wait``,
       ``place_takeover``, ``place_takeover_data``,
       ``place_takeover_stream``, ``slot_jump_admitted``)
   * - K_MAX 8 (``k8``)
     - none
     - the same 55 runs are ``full`` lines of the plain build
   * - K_MAX 16
     - 9
     - two random draws (seed 1, and seed 12 with resets and one ring),
       ``corners`` and ``u_int16`` seed 1, and the register, reset,
       parameter error, busy release and late input tests
   * - M_MAX 32, M_MAX 64
     - 5 each
     - one random draw (seed 1, 12 jobs), ``corners`` and ``u_int16``
       seed 1, and the register and parameter error tests

The directed tests run in CI on K_MAX 8, where they cost a quarter of
their default-build CPU time even instrumented (``back_to_back`` 5.5 s
against 22 s), and where their data counts for coverage. The default
build keeps the runs that need its K_MAX or M_MAX and the draws over its
own range. These runs left the ``ci`` tier for ``full``:

.. list-table::
   :header-rows: 1

   * - Build
     - Runs moved to ``full``
     - Still in CI
   * - default
     - ``single``, ``back_to_back``, ``out_masks``, ``large_then_small``,
       ``backpressure``, ``degenerate``, ``rings``, ``slot_release``,
       ``timebase_jump``, ``bus_errors``, ``s1_conflict`` to
       ``s6_slot_jump``, ``concurrent_clear`` and ``slow_writes``, seed 1
       each (18 runs, 326 s of CPU in the last measurement)
     - each on K_MAX 8, with K up to 8 only
   * - K_MAX 16
     - ``random`` seed 2 (``+JOBS=8 +RESET=1``) and seed 11 (``+JOBS=12
       +RINGS=1``)
     - the same seeds and plusargs on K_MAX 8
   * - M_MAX 32, M_MAX 64
     - ``random`` seed 12 (``+JOBS=8 +RESET=1 +RINGS=1``)
     - the same draw on the default, K_MAX 8 and K_MAX 16 builds

So CI no longer runs the directed tests with K above 8. The K = 32 paths
stay in CI through ``large_k``, ``large_then_small_k32`` and the draws of
the default build, and resets under traffic stay in CI on three builds.

The RAM wrappers on the macro models that would be taped out
(``MSV_RAM_MACROS``) run as build ``k8macro`` in CI, and every other build
has its macro variant (``defaultmacro``, ``k16macro``, ``m32macro``,
``m64macro``) in the ``full`` tier. A build name ending in ``macro`` is
the shipped build of that name with the define, in its own folder, and
its runs are checked against the model bit for bit like the others.
CI builds ``k8macro`` alone for its K_MAX 8 lines, 55 of them, and the behavioural RAM models stay in
CI through the default, K_MAX 16, M_MAX 32 and M_MAX 64 runs. The plain
``k8`` build keeps all of its lines in the ``full`` tier, and in ``make
test-full`` and ``make tb-regress`` a macro build still starts once its
plain build is done, so that it takes the shared objects from the
compiler cache.

The ``full`` tier also holds the other random seeds (24 jobs each), seeds
2 to 4 of ``corners`` and ``u_int16``, the reset, busy release and late
input tests on the default build, the error, stall and overrun tests on
the default build, and the ``drain_*`` shapes on the K_MAX 16 build. In
``dv/regress.list`` the ``full`` tier holds the seven default-build D&C
groups (section Decisions), the calculator sweep of the msv_cmd unit
test (``cmd-sweep``, every M, K and T of the default build through the
schedule calculator, about 230 s of CPU because the calculator answers one
job every 16 cycles), and the K_MAX 16 unit tests of msv_dma,
msv_hh and msv_back (``dma-k16``, ``hh-k16``, ``back-k16``, 330 s of CPU
together). CI keeps the same three unit tests on K_MAX 8 and 32 (the
default build for msv_dma), and the K_MAX 16 build stays in CI through its
top-level runs.

The ``k4`` build (K_MAX 4, M_MAX 32) runs ``single``, ``random`` with 12
jobs and ``latency`` in the ``full`` tier only, because it is not shipped.
A cold ``make tb-build BUILD=k4`` (empty compiler cache, two compile jobs)
took 380 s of CPU (326 s user, 54 s system), and the three runs 2.2 s,
2.7 s and 3.2 s of CPU, each against the model with every bound checker.
At K_MAX 4 the latency test runs M = 32, K = 4, T = 4, the largest shape
the build holds, at 1,905 cycles.

``make test-full`` runs both tiers of ``dv/regress.list`` and of the
top-level list, which is everything that CI runs and everything that it
leaves out.
``make tb-regress`` runs both tiers of the top-level list alone, and
``make tb-test BUILD=<build>`` those of one build.

Full tier on commit c1a8524
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both tiers of the top-level list, 364 lines on eleven builds, were run on
commit c1a8524 with the command of ``make tb-regress`` limited to three jobs
and 8 GB (``taskset -c 2-5 python3 dv/regress.py --tb-only --tier full
--jobs 3 --memory 8``). The machine was shared with other work at a load
of 12 to 23 on eight cores. The run was stopped once, after 125 lines,
and started again on the lines that had not run (``--only`` with their
names), first every build but M_MAX 64 and then M_MAX 64, so that the RAM
macro builds and the ``k4`` build would run within the time we had. The
four runs that were in flight when it stopped ran again from the start.
The testbenches were up to date by then and were not built again.

.. list-table::
   :header-rows: 1

   * - Build
     - Lines
     - Passed
     - Failed
     - Not run
     - Test CPU
   * - default
     - 70
     - 70
     - 0
     - 0
     - 5,057 s
   * - ``defaultmacro``
     - 3
     - 3
     - 0
     - 0
     - 250 s
   * - K_MAX 8
     - 79
     - 79
     - 0
     - 0
     - 495 s
   * - ``k8macro``
     - 6
     - 6
     - 0
     - 0
     - 40 s
   * - K_MAX 16
     - 70
     - 70
     - 0
     - 0
     - 1,404 s
   * - ``k16macro``
     - 3
     - 3
     - 0
     - 0
     - 57 s
   * - M_MAX 32
     - 62
     - 62
     - 0
     - 0
     - 4,300 s
   * - ``m32macro``
     - 3
     - 3
     - 0
     - 0
     - 229 s
   * - M_MAX 64
     - 62
     - 62
     - 0
     - 0
     - 3,788 s
   * - ``m64macro``
     - 3
     - 3
     - 0
     - 0
     - 246 s
   * - ``k4``
     - 3
     - 3
     - 0
     - 0
     - 8 s

No line failed, so ``dv/known_failures.txt`` stays empty. The three passes
took 4,472 s, 2,199 s and 1,298 s of wall clock (7,969 s in all, the first
with the eleven testbench builds) and 19,094 s of CPU (user and system,
from ``/usr/bin/time``), 3,223 s of it in the builds and 15,874 s in the
runs. The CPU of the four stopped runs is not counted. The builds took most
of their objects from a compiler cache that other trees of the project had
filled, so a cold build costs more (section Testbench build).

The cover-hole list that ``dv/regress.py`` prints from the default build's
logs named ``writes_outstanding_over_32`` and ``export_place_wait``. Only
``place_wait`` hits them, and it runs on K_MAX 8 and 16, where both were
hit.

Full tier on commit aba498d
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both tiers of ``dv/regress.list`` and of the top-level list, 40 unit
entries and 407 top-level lines on eleven builds, were run on commit
aba498d with the command of ``make test-full`` limited to two jobs and
7 GB (``python3 dv/regress.py --tier full --jobs 2 --memory 7``). The
machine was shared with other work. The run was stopped once, after every
build, every unit entry and 218 top-level lines, and started again on the
lines that had not run (``--only`` with their names), first all but 39
lines of the list's M_MAX 64 block and then those 39. The two runs that
were in flight when it stopped ran again from the start. The ``fpu`` entry
failed in the first pass because the Python module ``softfloatpy`` was not
installed, and it passed in the second pass once it was. The first runs
of ``dma-k8`` and ``back-k8`` were built without the RAM checker, so both
ran again in the second pass, and the tables count that run. The
testbenches were up to date in the later passes and were not built again.

.. list-table::
   :header-rows: 1

   * - Build
     - Lines
     - Passed
     - Failed
     - Not run
     - Build CPU
     - Test CPU
   * - default
     - 70
     - 70
     - 0
     - 0
     - 363 s
     - 4,097 s
   * - ``defaultmacro``
     - 3
     - 3
     - 0
     - 0
     - 375 s
     - 261 s
   * - K_MAX 8
     - 79
     - 79
     - 0
     - 0
     - 192 s
     - 426 s
   * - ``k8macro``
     - 49
     - 49
     - 0
     - 0
     - 199 s
     - 172 s
   * - K_MAX 16
     - 70
     - 70
     - 0
     - 0
     - 244 s
     - 1,135 s
   * - ``k16macro``
     - 3
     - 3
     - 0
     - 0
     - 258 s
     - 62 s
   * - M_MAX 32
     - 62
     - 62
     - 0
     - 0
     - 396 s
     - 3,802 s
   * - ``m32macro``
     - 3
     - 3
     - 0
     - 0
     - 363 s
     - 226 s
   * - M_MAX 64
     - 62
     - 62
     - 0
     - 0
     - 390 s
     - 3,468 s
   * - ``m64macro``
     - 3
     - 3
     - 0
     - 0
     - 351 s
     - 244 s
   * - ``k4``
     - 3
     - 3
     - 0
     - 0
     - 172 s
     - 8 s
   * - all
     - 407
     - 407
     - 0
     - 0
     - 3,303 s
     - 13,901 s

.. list-table::
   :header-rows: 1

   * - Unit entries
     - Entries
     - Passed
     - Failed
     - Not run
     - CPU
   * - RAM wrappers and FP operators (``fpu``)
     - 1
     - 1
     - 0
     - 0
     - 45 s
   * - Channel stages (``chan-*``)
     - 3
     - 3
     - 0
     - 0
     - 306 s
   * - msv_dma (``dma-*``)
     - 4
     - 4
     - 0
     - 0
     - 513 s
   * - msv_hh (``hh-*``)
     - 3
     - 3
     - 0
     - 0
     - 197 s
   * - Model and accuracy (``model-*``, ``accuracy``)
     - 9
     - 9
     - 0
     - 0
     - 163 s
   * - msv_cmd (``cmd``, ``cmd-sweep``)
     - 2
     - 2
     - 0
     - 0
     - 344 s
   * - msv_back (``back-*``)
     - 3
     - 3
     - 0
     - 0
     - 148 s
   * - D&C, default build (``dc-default-*``)
     - 7
     - 7
     - 0
     - 0
     - 261 s
   * - D&C, K_MAX 8 (``dc-k8-*``)
     - 7
     - 7
     - 0
     - 0
     - 14 s
   * - D&C reference (``dc-ref``)
     - 1
     - 1
     - 0
     - 0
     - 1 s
   * - all
     - 40
     - 40
     - 0
     - 0
     - 1,992 s

No entry and no line failed, so ``dv/known_failures.txt`` stays empty. No
assertion failed in any simulation log under ``build/`` other than the
intended one of the ``+COLLIDE`` run of ``tb_ram``, so ``a_no_collision``
found no collision on any build, with the flop RAMs or the macro models.
The three passes took 6,929 s, 1,106 s and 1,468 s of wall clock (9,503 s
in all, the first with every build) and 19,857 s of CPU, as
``dv/regress.py`` counts it per entry (user and system time of every
process of the entry). Of that, 3,964 s went to the builds (661 s to the
model library and the D&C unit-test builds), 13,901 s to the top-level
runs and 1,992 s to the unit entries. The CPU of the two stopped runs and
of the first runs of ``fpu``, ``dma-k8`` and ``back-k8`` is not counted.
The builds took most of their objects from the shared compiler cache.
The cover-hole list that the second pass printed from the default
build's logs named ``writes_outstanding_over_32`` and
``export_place_wait``, as on commit c1a8524.

Coverage
~~~~~~~~

Coverage is measured on the runs that CI makes anyway. With
``COVERAGE=1`` each testbench is built in ``build/tb/<build>_cov``: the
design library with ``--coverage-line`` and the testbench with
``--coverage-user``, which records the covergroup of the test plan's cover
points (test plan, section Cover points). Toggle coverage is left off to
keep the overhead small. Every run of such a binary writes its own data
file, ``build/coverage/tb/<build>/<test>_<seed>[_<plusargs>].dat``, named
like its log. ``make coverage`` then checks that every ``ci`` line of
``dv/tb/regression.list`` left a file newer than its binary, merges them
with ``verilator_coverage`` and reports each unit. ``COVERAGE_BUILDS``
(for example ``"k8 k8macro default"``) instruments only the builds it
lists and makes ``make coverage`` expect the files of those builds only,
and ``COVERAGE_TIER=full`` takes both tiers. A build in
``COVERAGE_POINT_BUILDS`` is built in ``build/tb/<build>_points`` with a
plain design library and the testbench's covergroup, so its runs add
cover points but no lines or branches, and ``make coverage`` expects their
files as well.

CI runs ``make test COVERAGE=1 COVERAGE_BUILDS="k8macro m32"`` and then
``make coverage`` with the same list. The K_MAX 8 macro build carries the
directed tests. K_MAX 8 cannot take a K above 8, so the cover points
``k_9_to_16`` and ``k_17_to_32`` come from the M_MAX 32 runs, which also
count the code that only K_MAX 32 elaborates and the behavioural RAM
models that the macro build replaces. With the M_MAX 32 design left plain
(``COVERAGE_POINT_BUILDS=m32``) those points drop out of the figures,
"common and top" for example from 99 lines and 184 branches to 41 and 68,
so CI keeps it instrumented. The other builds are not instrumented.

The binaries of an instrumented build use their own ``main``
(``dv/tb/msv_tb_main.cpp``), which writes the data before the final
processes run. The final process of the library's wrapper deletes the
hierarchical blocks, and the ``main`` that Verilator writes saves the
data after that, from counters that are gone.

``dv/coverage/coverage.py`` reads the merged file. A point is counted once
however many instances it has, and it is hit when any instance hit it.
Lines are Verilator's line points (statement blocks and the arms of if and
case statements). Branches are the arms of every decision: if and case
arms, the implicit else of an if without one, and both sides of a
conditional operator. Points in checker modules (``*_chk.sv``), in the
testbench and in Verilator's own files are not counted. A line or branch
is left out only when it is listed in ``dv/coverage/exclusions.txt`` with
its reason, and an excluded point that was hit, or an exclusion that
matches no point, fails the target. The points not hit go to
``build/coverage/holes.txt``. The target fails on a missing or stale data
file, an unparsed record, a unit below 90 % of its lines or branches, and a
cover point of ``dv/tb/cover_points.list`` that was not hit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Files
   * - msv_cmd
     - ``rtl/ctrl/msv_cmd*.sv``, ``msv_ctrl_pkg.sv``
   * - msv_dma
     - ``rtl/ctrl/msv_dma*.sv``, ``msv_xbuf.sv``
   * - msv_regs
     - ``rtl/ctrl/msv_regs.sv``
   * - msv_chbuf, msv_gram, msv_ubuild
     - ``rtl/chan/`` by name
   * - fpu operators
     - ``rtl/fpu/``
   * - msv_hh
     - ``rtl/hh/``
   * - msv_dcsec, msv_dcvec
     - ``rtl/dc/msv_dcsec*.sv``, ``rtl/dc/msv_dcvec*.sv``
   * - msv_dc
     - the rest of ``rtl/dc/``
   * - msv_back
     - ``rtl/back/``
   * - common and top
     - ``rtl/common/`` and the files in ``rtl/``

The figures below come from the eight-core CI run of commit 77a976d
(section Time of a CI run), over the 49 ``ci`` runs of ``k8macro`` and
the five of ``m32``. All 54 runs passed, and all 73 cover points were hit.
The two-core run of commit 0610281 gave the same figures but for two
branches fewer in msv_ubuild and msv_back, whose write word enables were
not yet reset.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
     - Excluded points
   * - msv_regs
     - 75 of 75
     - 94 of 94
     - 0
   * - msv_cmd
     - 172 of 180 (95.6 %)
     - 339 of 349 (97.1 %)
     - 0
   * - msv_dma
     - 134 of 134
     - 390 of 390
     - 0
   * - msv_chbuf
     - 7 of 7
     - 13 of 13
     - 0
   * - msv_gram
     - 28 of 28
     - 50 of 50
     - 6
   * - msv_ubuild
     - 76 of 77 (98.7 %)
     - 103 of 104 (99.0 %)
     - 8
   * - fpu operators
     - 74 of 74
     - 110 of 110
     - 0
   * - msv_hh
     - 76 of 76
     - 107 of 109 (98.2 %)
     - 0
   * - msv_dcsec
     - 24 of 24
     - 173 of 173
     - 0
   * - msv_dcvec
     - 57 of 57
     - 255 of 255
     - 0
   * - msv_dc
     - 52 of 52
     - 97 of 97
     - 0
   * - msv_back
     - 59 of 59
     - 168 of 171 (98.2 %)
     - 9
   * - common and top
     - 67 of 67
     - 120 of 120
     - 0

A point is counted only where an instrumented build elaborates it, so
code that exists only at K_MAX 16 is outside these figures. The earlier CI
run of commit 51c6408, which instrumented the K_MAX 8, ``k8macro``,
K_MAX 16 and M_MAX 32 builds, counted more points in four units: msv_dma
139 lines and 379 branches, msv_ubuild 84 and 105, msv_back 61 and 177,
and common and top 99 and 184. With ``k8macro`` alone instrumented and
M_MAX 32 recording cover points only, common and top fell to 41 lines
and 68 branches, so CI instruments M_MAX 32 as well. The runs of the plain
builds still check the RTL of the points they reach against the model,
but no figure says which of them they reach.

The only exclusions are functions that compute localparams
(``group_table`` and ``pos_table`` of msv_gram, ``partner`` of
msv_back_sort and ``node_height`` of msv_ubuild_tree). Verilator evaluates
them during elaboration, so their statements never run in simulation. The
21 points still open in that run are lines and branches of the schedule
calculator and of the msv_cmd fetch, admission and job table, three
branches of the sort key of msv_back_sort (NaN, zero and negative inputs),
the small-value flush of msv_hh_lane, one bank address case of
msv_hh_store and the shift clamp of msv_ubuild_pack. No test was added for
them yet. They are listed in ``build/coverage/holes.txt`` by the target.

Fewer instrumented builds cost less. In the CI run of commit 51c6408 the instrumented
K_MAX 16 and M_MAX 32 testbenches took 677 s and 828 s of CPU to build
and their ``ci`` runs 167 s and 470 s. Built here with an empty compiler
cache of their own and two compile jobs, the M_MAX 32 testbench with the
cover points only took 671 s and its five runs 274 s, and the plain K_MAX
16 testbench took 476 s and its nine runs 98 s. The
instrumented ``k8macro`` testbench took 617 s and its 49 runs 308 s.

The overhead was measured on the K_MAX 8 testbench while the machine was
shared (load between 16 and 28 on eight cores), with no compiler cache.
The CPU times are the better guide.

.. list-table::
   :header-rows: 1

   * - K_MAX 8 testbench
     - Plain
     - Instrumented
   * - Build, CPU time (user and system)
     - 456 s (one compile job)
     - 621 s (two compile jobs)
   * - Build, largest process
     - 0.39 GB
     - 1.12 GB (Verilator on the library)
   * - ``random`` seed 1 ``+JOBS=12``, CPU time
     - 7.3 s
     - 12.4 s
   * - ``corners`` seed 1, CPU time
     - 13.8 s
     - 26.6 s
   * - ``u_int16`` seed 1, CPU time
     - 9.5 s
     - 13.7 s

So an instrumented build costs about a third more CPU time, and a run
1.4 to 1.9 times as much, most of it in the counters of the lane blocks.
The default build was not built instrumented here, so its figures are
open.

Compiler cache
~~~~~~~~~~~~~~

Every Verilator build compiles its C++ through ccache. The Makefile sets
``CCACHE_DIR`` to ``build/ccache`` and ``CCACHE_BASEDIR`` to the top of
the tree, so a fresh clone starts with an empty cache, needs nothing from
HOME, and hashes paths relative to the tree. Verilator's makefiles use
precompiled headers, which ccache accepts only with the ``pch_defines``
and ``time_macros`` sloppiness, and we also relax the header time checks,
because Verilator writes its headers moments before they are compiled.
Without ccache on the path the builds compile as before.

In CI the cache pays off in the mutants. Each mutant copy lies under
``build/mutants`` and compiles through the cache of the tree it was copied
from, with paths hashed relative to that tree, so only the generated files
that the planted line changes are compiled again.

Mutant runner
~~~~~~~~~~~~~

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to its own
copy of the tree and runs the row's catching test there, with half as
many rows at a time as the run has cores by default. The catching test is
an entry of ``dv/regress.list``, or a prefix that selects every entry
named ``<prefix>-<group>`` in turn. A row names the one build or group
that kills it wherever one does. The name may be followed by make
variables that narrow the test further, and the runner passes them to
each command of the test. The ``cmd`` rows name the one case of the
testbench that kills them (``cmd CMD_CASE='window boundary'``), which
then runs alone with the same seed and without the extra stream seeds,
and M19 names the smallest of the three U builder builds
(``CHAN_BUILDS=small``). A row is killed when its test exits with an
error or reports a failed check, and the testbench's own cycle watchdog
counts. A build error is no kill, and neither is the runner's wall-clock
time-out (1,800 s).

With ``--after-regression`` (as in CI) each row first waits until
``dv/regress.py``, running beside it, has finished the row's catching
test, or every entry named ``<test>-<group>``, or has ended. The
regression marks each finished entry in ``build/regress/done``. The
rows also stay within ``--memory`` GB together (18 by default), by a
table of peak memory per catching test, and
``--after-regression-limits <jobs>,<GB>`` raises both limits once the
regression has ended. A row that waits holds none of the runner's slots.

A row names its line by number and by its old text. When the line at that
number no longer holds the text, because lines were added or removed above
it, the runner looks for the text elsewhere in the file. Text that occurs
once is taken where it is. Text that occurs more than once (M01, a loop
header that appears six times in ``msv_cmd_fetch.sv``) is followed through
git: the runner takes the file as it was in the commit that last wrote the
row, checks that the recorded line held the text there, and carries the
line through the differences to the current file. Without that history it
takes the occurrence nearest the recorded line, and a tie goes to the later
one. A row whose text is gone from the file fails as ``line gone``, and
only such a row or one that does not build leaves the table. M10, which
planted the drain bound of the Gram bank in the five-stage schedule
calculator, left it when the calculator was rebuilt around one
multiply-accumulate and that line was gone.
``run_mutants.py --where`` prints the line each row would plant and runs
nothing.

The runner prints one line per row as soon as the row ends: ``KILLED``,
``WAIVED`` (proved equivalent, reason in ``dv/mutants/waivers.txt``),
``KNOWN`` (a survivor listed in ``dv/mutants/known_survivors.txt``) or
``FAIL``, then the row, the line it planted, its test, its wall-clock and
CPU time and the outcome. The CPU time is that of every process of the
row's test (``os.wait4``), and the runner prints the sum over all rows. It
closes with one ``failed:`` line for each failing row and
``N passed, M failed: <ids>``, so the end of a log that was cut short still
names the failing rows. The output of each test is in
``build/mutants/<id>.log``.

Lint
~~~~

``make lint`` runs Verilator with ``-Wall`` and slang on the six builds
(default, k8, k16, m32, m64 and k4), each with every bound checker and the
waivers of ``rtl/msv_lint_waivers.vlt``, and the Verible format check on
every file under ``rtl/``. A warning fails the target.

Verilator 5.052 runs the passes of a model build under ``--lint-only``,
inlining, scheduling and the optimizations included (``--stats`` lists
them). On a K_MAX 32 build that took 143 s of CPU, most of it
in the optimizations, so we lint with ``-O0``. The warnings come from the
same passes. Because nothing is removed as dead or folded first, the late
passes (latches, case completeness, combinational loops) see all of the
logic. On a K_MAX 4 copy with a loop in logic that nothing reads, the
optimized lint gave no warning and ``-O0`` gave ``UNOPTFLAT``. Verilator
notes in an ``-Info`` line that ``-O0`` turns off its gate optimization,
which matters for a simulation model only.

.. list-table::
   :header-rows: 1

   * - Build
     - Optimized (CI run of commit 51c6408)
     - ``-O0``
     - Peak memory at ``-O0``
   * - default
     - 143 s
     - 62 s
     - 2.8 GB
   * - m32
     - 142 s
     - 67 s
     - 2.8 GB
   * - m64
     - 143 s
     - 65 s
     - 2.8 GB
   * - k16
     - 61 s
     - 27 s
     - 1.3 GB
   * - k8
     - 28 s
     - 12.5 s
     - 0.7 GB
   * - k4
     - 15 s
     - 8 s
     - 0.4 GB
   * - all six
     - 532 s
     - 242 s
     -

The ``-O0`` figures are user and system CPU time from ``/usr/bin/time``
for ``make lint-verilator-<build>``, measured with the machine shared
(load about 13 on eight cores), and the optimized ones are Verilator's
own figures from the CI run of commit 51c6408 on an idle machine. On the K_MAX 4 build
both were measured side by side, 15.2 s optimized and 8.3 s at ``-O0``.

To check that the cheaper lint still finds what it should, four warnings
were planted in a scratch copy of ``rtl/`` outside the repository: a
signal that nothing reads in ``msv_dcvec_lane`` (a lane module), an 8-bit
value assigned to a 4-bit signal in ``msv_top``, the same inside an ``if
(K_MAX == 32)`` generate block of ``msv_back_sort``, and a latch in an
``always_comb`` of ``msv_top``. On the default build both the optimized
lint and ``-O0`` reported the same eight warnings (the four planted ones
and the unused signals they make) and failed.

Two other ways were tried and not taken. ``--hierarchical`` with the
blocks of ``dv/tb/msv_tb_hier.vlt`` is accepted under ``--lint-only`` but
changes nothing (same time and size on K_MAX 4), and a hierarchical model
build of the default design spends about three minutes in Verilator
itself (section Testbench build). ``--json-only`` stops after
elaboration and took 3.6 s on the default build. It reports width, unused
and driver warnings, but on the planted copy it missed ``LATCH``,
``CASEINCOMPLETE``, ``COMBDLY`` and ``UNOPTFLAT``, which come from later
passes.

Elaboration
~~~~~~~~~~~

Yosys reads a build with ``read_slang``, runs ``proc`` and ``check
-assert``, and fails on any latch cell. ``check`` reports a combinational
loop, a net with more than one driver and a net that is read but never
driven. ``read_slang`` flattens a design into one module by itself, so
whatever it elaborates as one top is checked across module boundaries.
The K_MAX 4, 8 and 16 builds are elaborated whole in this way (2.4 GB at
K_MAX 8 and 5.0 GB at K_MAX 16; K_MAX 4 took 34 s of CPU).

``make elab-reject`` writes file lists for K_MAX 12 with M_MAX 128 and for
K_MAX 8 with M_MAX 48 and runs slang, Verilator (with ``-Wno-fatal``, as
the testbench builds do) and Yosys on each. It passes only when every tool
fails and its log holds the message of msv_top's build check.

A whole K_MAX 32 build needs 12 to 13 GB flattened, because the two D&C
engines each carry 32 copies of three lane modules, and ``read_slang
--keep-hierarchy`` does not help, since it makes one module per instance
(a run of it on the default build had checked 3,766 modules after 11
minutes of CPU, 994 of them copies of ``msv_fp_add``). The default, m32
and m64 builds are therefore checked module by module.
``dv/elab/module_script.py`` reads the build's file list, finds every
module that ``msv_top`` reaches, and writes a Yosys script that elaborates
each module without parameters once, as its own top, bottom up. Its
children appear to it as their own headers marked ``(* blackbox *)``, so
``check`` still sees their port directions, and a child's output meeting
a second driver or a child's input that nothing drives is found in the
parent. A module with parameters (the RAM wrappers, ``msv_dma_fifo``,
``msv_back_lane`` and a few more) is elaborated inside each parent with the
values of that instance. Each build checks 60 modules in about 25 s of CPU
and 0.25 GB.

A loop that runs through a blackbox is not seen this way, because a
blackbox has no paths from its inputs to its outputs. The K_MAX 8 and 16
builds contain exactly the same modules and differ only in the number of
lanes and the widths, so we let their flattened elaboration find loops
across units. A loop between units that exists at K_MAX 32 only would be
missed. The one condition on K_MAX or M_MAX in the RTL (a search for
``if`` on either) shapes the sort network inside ``msv_back_sort``, which
is checked whole at K_MAX 32.

``read_slang`` gives a variable that nothing assigns its initial value, x,
so ``check`` sees a constant there and not an undriven net. Every elab
target therefore first runs slang's own analysis on the whole build with
``-Werror=unassigned-variable``. An undriven ``wire`` is left to
``check``.

.. list-table::
   :header-rows: 1

   * - Make target
     - What runs
   * - ``make elab-k8``, ``make elab-k16``
     - slang analysis, then the whole build in one Yosys process
   * - ``make elab-default``, ``make elab-m32``, ``make elab-m64``
     - slang analysis, then each module once in one Yosys process
   * - ``make elab``
     - all five, one after another

Planted faults
^^^^^^^^^^^^^^

The faults below were planted in six scratch copies of the tree outside
the repository, never committed, one fault a copy, and each copy was run
with the make target named.

.. list-table::
   :header-rows: 1

   * - Copy
     - Fault
     - Target and result
   * - A
     - latch: the ``p_q`` flop of ``msv_hh_lane`` written as
       ``always_latch``
     - ``make elab-default``: the latch select fails in ``msv_hh_lane``
       on 64 latch cells (one lane, checked once)
   * - B
     - loop inside a module: ``engine_start`` of msv_dc ANDed with its
       own inverse
     - ``make elab-default``: ``check`` reports two loops in msv_dc, one
       per engine
   * - C
     - undriven variable: the ``dc_back_start`` output of ``u_dc`` left
       unconnected in ``msv_top``
     - ``make elab-default``: slang stops on ``variable 'dc_back_start'
       is never assigned a value``. Yosys alone passed this copy, which
       is why the slang step was added.
   * - D
     - multiply driven net: ``dc_back_start`` in ``msv_top`` made a
       ``wire`` with a second ``assign`` from ``hh_dc_start``
     - ``make elab-default``: ``check`` reports conflicting drivers, the
       ports of ``u_dc`` and ``u_hh``
   * - E
     - loop across units: msv_dc ORs the T read request
       ``engine_t_valid`` of each engine into that engine's start
     - ``make elab-default`` passes, as expected, because the engine is
       a blackbox there. ``make elab-k8`` fails, and ``check``
       reports two loops in the flattened msv_top, one per engine,
       through ``start`` and ``t_rd_valid`` of the engine
   * - F
     - undriven wire: copy C with ``dc_back_start`` declared a ``wire``
     - ``make elab-default``: ``check`` reports ``Wire
       msv_top.\dc_back_start is used but has no driver``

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
   * - default, the same, compiler cache off
     - 121 MB with the testbench half and headers
     - 5.7 min (2 jobs)
     - 569 s
     - 0.92 GB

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

Most of a K_MAX 8 or 16 build is g++, not Verilator. Of the 617 s of CPU
of a cold instrumented ``k8macro`` build, Verilator took 24 s (16 s for
the design library, the rest for the lane blocks and the testbench), and
of the 476 s of a plain K_MAX 16 build 33 s. The testbench half alone
took 313 s of the ``k8macro`` build, although it is only 2.2 MB of C++,
because Verilator writes its classes as 254 small files and every one of
them is compiled with the whole precompiled header. The testbench is
therefore verilated with ``--output-groups 8`` (``TB_OUTPUT_GROUPS``),
which joins those files into eight. The figures below are user and
system CPU time, two compile jobs, measured on cores 2 to 7 of this
machine while it was shared (load 8 to 13 on eight cores).

.. list-table::
   :header-rows: 1

   * - Build
     - Files compiled
     - Without groups
     - With eight groups
   * - testbench half of ``k8macro`` with coverage, no compiler cache
     - 272, then 43
     - 313 s
     - 78 s
   * - whole plain K_MAX 16 testbench, empty compiler cache
     -
     - 476 s
     - 312 s
   * - whole ``k8macro`` testbench with coverage, empty compiler cache
     -
     - 617 s
     - 357 s

The plain default testbench, grouped, took 489 s with an empty cache
(55 s of it in Verilator), against 597 s ungrouped in the CI run of commit 51c6408,
where the cache was shared with the other builds. It was not built
ungrouped here, and its grouped binary ran ``registers`` and
``param_error`` only.

The grouped files hold the same code, and ``corners`` seed 1 took the
same time on both ``k8macro`` binaries (16.4 to 17.7 s of CPU in three
runs side by side). The compiler cache shares little of the testbench
half between builds in any case, because the classes of the export
ledger and the scoreboard differ between builds and every file includes
them through the precompiled header, so grouping loses no hits there.
The design library is written in fewer, larger files (63 at K_MAX 8 and
108 at M_MAX 32 besides the lane blocks) and is not grouped.

msv_cmd testbench build
~~~~~~~~~~~~~~~~~~~~~~~

The msv_cmd unit testbench (``dv/cmd/tb_cmd.sv``) runs its cases from one
initial block. Verilator inlines every task that a case calls, so the
whole test becomes one coroutine, and two things made it costly. First,
``apb_access`` was inlined into more than a thousand calls, and Verilator
gives each nonblocking assignment in a coroutine an update flag of its
own, which the model tests on every clock edge. The APB signals had
11,579 such flags, and testing them took about three quarters of the run.
Second, a task called several times with other arguments was inlined once
per call, so the coroutine came to 45 MB of C++, which g++ compiled in
128 s and 4.5 GB at ``-O0``.

The calls of ``apb_access`` now only name the next phase of the access,
and one always block of the testbench, started by that, makes the
nonblocking assignments in the same time step. Repeated calls became
loops over their arguments (the own and what-if boundary cases, the
repeated cases of ``run_review`` and ``run_decision``, and the six
register writes of ``ring_setup``), which brought the coroutine down to
19 MB. Every access and every call of ``$urandom`` comes in the same
order as before. To show that, we bound a checker into the old and the
new testbench that hashed the APB signals, every output of msv_cmd, the
timebase and the check counters on every clock edge. The hashes were
equal at every case boundary of the ``cmd`` entry of ``make test``
(1,222,236 cycles) and at the end of each of its six ``random stream``
seeds, and both testbenches passed 4,933 checks in the main run. The
checker was used for that comparison only and is not in the tree.

The build also compiles each generated file on its own
(``--output-groups 0``) and turns Verilator's DFG optimizer off
(``-fno-dfg``). With the files grouped, a planted line in msv_cmd
compiled again a group that held most of the testbench as well. The DFG
optimizer numbers its temporaries across msv_cmd, so the faults of M03 and
M07 renamed members of msv_cmd's class header, which every file includes,
and the whole testbench was compiled again. Without it the planted line of
every ``cmd`` row changes only msv_cmd's own files. The price is a slower
model, 109 s of CPU for the main run against 91 s with the optimizer.

The figures below are CPU time (user and system) from ``/usr/bin/time``
under ``taskset -c 2-7`` on this machine while other builds ran beside
it, with a new empty compiler cache for ``make cmd-test`` as in CI.

.. list-table::
   :header-rows: 1

   * - ``make cmd-test CMD_SKIP='calc sweep'``
     - Before
     - After
   * - Whole target, empty cache
     - 690 s
     - 209 s
   * - Verilation
     - 39 s
     - 8 s
   * - Main run (seed 7)
     - 387 s
     - 109 s
   * - Six ``random stream`` seeds
     - 45 s
     - 12 s
   * - Largest C++ file
     - 45 MB
     - 19 MB
   * - Peak memory of one process
     - 4.5 GB
     - 2.1 GB

The compiler cache then serves the mutant rows. With the cache filled by
the unmutated ``make cmd-test``, as the regression fills it in CI,
``run_mutants.py --tests cmd --jobs 1`` killed all ten ``cmd`` rows by
failing checks of their cases, in 14 to 19 s of CPU each and 162 s
together, and ccache answered 405 of their 420 compiles. In the CI run
of commit 51c6408 before the change the same rows took 1,018 s. Each narrowed case
(``basic``, ``window boundary``, ``what-if lead``, ``registers``,
``random rings``, ``slots`` and ``spacing``) passes alone on the
unmutated RTL.

Time of a CI run
~~~~~~~~~~~~~~~~

The last whole run of ``.ci/run`` was made on a fresh clone of commit
903f2d5 with an empty HOME and a cold compiler cache, on all eight cores
while a full-tier regression of two jobs ran beside it. It passed in 1,256 s
(21 minutes) with 6,447 s of CPU (5,926 s user and 521 s system, from
``time``). ``make test`` ran 114 entries (85 top-level runs, 55 of them on
``k8macro``, and 29 unit and model tests) and all passed, with coverage,
formal and mutants as below. Its steps took formal 170 s and 283 s of CPU,
elab 408 s and 293 s, lint 274 s and 263 s, test 1,196 s and 4,724 s (1,982
s in builds, 2,742 s in tests), coverage 2 s and 2 s, and mutants 1,256 s
and 877 s. It was not repeated on two cores, and its 6,447 s of CPU are
below the 7,441 s of the two-core run that follows.

The last run on two cores was made on a fresh clone of commit
0610281 with an empty HOME and a cold compiler cache, pinned to two cores
(``taskset -c 0,1``) while the other six cores of this machine ran
layout, regression and proof work. It passed in 3,770 s (63 minutes) and
used 7,441 s of CPU (6,876 s user and 565 s system, from
``/usr/bin/time``). ``make test`` ran 108 entries (79 top-level runs and
29 unit and model tests) and all passed, ``make coverage`` passed on every
unit (msv_cmd lowest, 95.6 % of lines and 97.1 % of branches) with all 73
cover points hit, ``make formal`` passed 24 of 24 tasks, and ``make
mutants`` killed 29 of its 30 rows with M18 waived. The largest memory of
one process was 5.1 GB.

.. list-table::
   :header-rows: 1

   * - Step
     - Wall clock
     - CPU time
   * - formal
     - 757 s
     - 610 s
   * - elab (``nice 10``)
     - 1,554 s
     - 384 s
   * - lint (after elab)
     - 538 s
     - 315 s
   * - test
     - 3,671 s
     - 5,298 s (2,391 s in builds, 2,905 s in tests)
   * - coverage (after test)
     - 1 s
     - 1 s
   * - mutants
     - 3,770 s
     - 831 s

The five top-level testbench builds took 321 s (K_MAX 16) to 555 s
(default) of CPU, the D&C unit testbench 262 s, the ``cmd`` unit test
276 s and the ten ``cmd`` mutant rows 14 to 21 s each. The top-level runs
took 500 s on the default build, 405 s on M_MAX 32 with coverage, 277 s
for the 49 runs of ``k8macro``, 248 s on M_MAX 64 and 107 s on K_MAX 16.
The budget for a CI machine of two cores is about 9,000 s of CPU and 90
minutes, so the run is inside both, by 1,559 s and 27 minutes.


A run on all eight cores of a fresh clone of commit 77a976d (empty HOME,
cold compiler cache) passed in 1,088 s (18 minutes) with 6,951 s of CPU
(6,371 s user and 580 s system) and the same results as above. Two of
the cores were still busy with the last parts of a latency count for its
first four minutes. Its steps took formal 164 s and 312 s of CPU, elab
390 s and 336 s, lint 163 s and 258 s, test 1,027 s and 5,074 s,
coverage 2 s and 1 s, and mutants 1,088 s and 967 s.

The CPU came down from 21,456 s (commit b183a18, eight cores, 3,430 s) to
10,660 s (commit 51c6408, eight idle cores, 1,979 s) and then to 7,441 s.
The last step came from the changes of sections msv_cmd testbench build
and Testbench build and from the decisions above: the ``cmd`` test and
its mutant rows (603 s and about 770 s before), the K_MAX 8 ci tier on
the macro build alone (the plain K_MAX 8 build is no longer made in CI),
the testbench C++ in eight files, the K_MAX 16 build left plain, Verilator
lint at ``-O0`` (539 s before) and the Gram and U builder proofs by
induction (about 290 s and an undecided task before).
