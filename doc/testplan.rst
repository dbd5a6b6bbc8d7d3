Test plan
=========

The top-level tests drive ``msv_top`` through its ports only, as firmware and
a memory system would. Each test posts jobs into descriptor rings, lets the
block fetch, run and retire them, and checks every record and every export
against the C reference model. The testbench itself is described in the
Verification page, section "Top-level testbench". This page lists what each
test does, which cover points it is expected to hit, and which finding of
the Design review page it covers.

Every test reads the build's limits (M_MAX, K_MAX, LANES) from ``msv_pkg``,
so one source serves the five shipped builds: K_MAX 8, K_MAX 16, M_MAX 32,
M_MAX 64 and the default build (M_MAX 128, K_MAX 32). A test that names a
size of its own, such as M = 64 in ``late_input``, cuts it to the build's
limit.

Every test runs from random initial state with assertions on, and every job
it posts gets the full scoreboard check. The checks that apply to all tests
are not repeated in the table below:

* the Gram, Σ, V and U exports of every job that ran are bit-exact against
  the model, and no byte outside a requested export or a record slot is
  written (padding between V and U columns included);
* for U in the int16 format, every sample and every column shift is
  bit-exact, and the bytes that the U builder listing fills with zero (the
  shift bytes of columns at or above T, the upper half of the last word of
  a column of odd M) may be left unwritten but must be zero if written;
* every record field is checked, start_time equals the release, and
  finish_time − start_time equals the schedule table;
* every job posts exactly one record with its own tag, in submission order
  within its ring;
* the AXI master obeys the rules of ``doc/interface.rst`` (INCR bursts of
  size 5, fixed cache and protection attributes, no 4 KB crossing, 32-byte
  alignment, IDs, at most 16 reads outstanding, write bursts of at most
  16 beats, stable payloads while VALID waits, nothing valid in reset);
* at the end of a test without a reset, the five ``CNT_*`` counters equal the
  totals of the records.

Unless a test sets its own memory timing, the memory model takes every
transfer at once, returns reads after 2 to 8 cycles and write responses
after 1 to 4, and at every read beat switches to a burst of another ID half
of the time, so descriptor and channel data are interleaved beat by beat as
AXI4 allows.

Tests
-----

The regression list is ``dv/tb/regression.list``, one run a line in the form
``<tier> <build> <test> <seed> [+plusargs]``. Tier ``ci`` is the subset that
CI runs, a few minutes of simulation per build, and tier ``full`` adds the
wider draws: more seeds of ``random``, ``corners`` and ``u_int16``, longer
streams, and the other tests on the reduced builds. Every test below runs on
the default build in tier ``ci``, except the drain bound tests, which run on
the K_MAX 8 and K_MAX 16 builds (section Drain bound tests), and the three
``buserr_irq`` tests, which run in tier ``ci`` on ``k8macro`` and in tier
``full`` on K_MAX 8 and K_MAX 16. The three tests that draw over a build's
whole range, ``random``, ``corners`` and ``u_int16``, run in tier ``ci`` on
every build, and so do ``registers``, ``reset_traffic``, ``param_error``,
``release_busy`` and ``late_input`` (``mixed_iters`` on the K_MAX 8 and
default builds). ``random`` runs in tier ``ci`` twice on four rings and
twice on one ring (``+RINGS=1``) per build, once each with a reset in
mid-traffic. "Every build" here means the shipped ones. The ``k4``
verification build (K_MAX 4, M_MAX 32) runs only ``single``, ``random``
and ``latency``, in tier ``full``.

The ``buserr_irq`` tests set IRQ_ENABLE to BUS_ERROR alone and start with
a lost record (a PARAM_ERROR descriptor whose record write gets SLVERR).
Every failing burst in them is timed against the Bus errors section of
the interface specification: the burst is taken in the cycle after its
failing handshake, and BUSERR_INFO and BUS_ERROR read new from the cycle
after that. ``irq`` is one register later, so it is first sampled high
three cycles after the handshake. A BUSERR_INFO read whose access phase
comes earlier than two cycles after the handshake must still show the
previous burst.

.. list-table::
   :header-rows: 1
   :widths: 18 47 20 15

   * - Test
     - Stimulus and expected result
     - Cover points
     - Findings
   * - ``single``
     - Eight jobs of K up to 4, one at a time, with random M from K to
       M_MAX, T, iters from 1 to 31, output mask and deadline. The first has
       M = K and every output. All must run.
     - ``outcome_ok``, ``k_1`` to ``k_4``, ``m_equal_k``, ``flag_deadline_miss``
     - 
   * - ``back_to_back``
     - Ten random jobs of K up to 4, every output, at the earliest releases
       that the admission rules allow. Memory is fast, so no job may
       overrun or be rejected.
     - ``outcome_ok``, ``out_mask_15``
     - R1, R8
   * - ``out_masks``
     - Sixteen jobs, one for each output mask including GRAM only and none,
       at the earliest releases. All must run and retire in order.
     - ``out_mask_0`` to ``out_mask_15``
     - R2
   * - ``large_then_small``
     - A job of M = M_MAX, K = 4, 31 iterations, then six tiny jobs at the
       earliest releases. No overtaking, no overrun.
     - ``m_max``, ``iters_31``, ``k_1``
     - R1, R4
   * - ``large_then_small_k32``
     - As above with the large job at K = K_MAX.
     - ``k_17_to_32``
     - R1, R4, R11
   * - ``m128_stream``
     - Five jobs of M = M_MAX, then M_MAX and M_MAX/2 alternating, at the
       earliest releases. No LATE_INPUT and no rejection.
     - ``m_max``
     - R3
   * - ``backpressure``
     - Eight random jobs with every AXI channel ready or valid half of the
       time, read latencies up to 30 cycles, write responses up to 20 and
       read data of different IDs interleaved.
     - ``write_partial_strobe``, ``write_burst_16_beats``
     - 
   * - ``slow_writes``
     - Eight M = M_MAX jobs with the write channels far slower than the
       drain bound and WRITE_ALLOW 0. WRITE_OVERRUN is allowed and must
       occur at least once. Every written export word must still be exact.
     - ``flag_write_overrun``
     - R1
   * - ``reset_traffic``
     - Six jobs posted, and a reset after the first record while the others
       are in flight or admitted. An ID read starts in the first cycle
       after rst_n rises, then a register write after a second reset. Both
       must wait and complete. Three new jobs then run normally.
     - 
     - R13
   * - ``degenerate``
     - All-zero, rank-deficient, −32768, saturated, small-valued,
       equal-norm orthogonal (Walsh columns) and zero-last-column channels
       for K from 1 to 4. Exact against the model, no NaN or infinity.
     - ``channel_*``, ``rank_below_t``, ``deflation``
     - R9
   * - ``param_error``
     - M < K (twice), T = 0, T > K, iters = 0, K = 0, M over
       M_MAX, K over K_MAX, a misaligned input address, stride, Σ/V address
       and a U stride below the column size, each giving PARAM_ERROR with
       release_time 0, in order with two valid jobs. A misaligned address
       of an export that is not requested is no error.
     - ``outcome_param_error``
     - 
   * - ``release_busy``
     - A second job released while stage 1 still holds the first gets
       RELEASE_CONFLICT. A third at its earliest release runs.
     - ``outcome_release_conflict``
     - 
   * - ``late_input``
     - The channel rows of a job return 3,000 cycles late, so its release
       comes first. LATE_INPUT, then a normal job runs.
     - ``outcome_late_input``
     - 
   * - ``rings``
     - Twelve jobs spread over the four rings, releases interleaved at the
       earliest admissible spacing and placed by the priority rule below.
       All must run.
     - ``ring_0`` to ``ring_3``
     - R5
   * - ``s1_conflict``
     - Ring 3 job at release 20,000 and ring 0 job at 20,100, both M = 64,
       K = 16, ADMIT_WINDOW 8,000, both heads present from the start. The
       ring 3 job gets RELEASE_CONFLICT and the ring 0 job runs.
     - ``outcome_release_conflict``
     - R5, S1
   * - ``s2_drain``
     - Job A (M = 128, K = 32, T = 32, U) and job C (M = 64, K = 16, GRAM)
       whose stage 1 finishes one cycle after A's stage 5, with memory
       taking a beat every cycle. No WRITE_OVERRUN and C's Gram exact.
     - ``k_17_to_32``
     - R1, S2
   * - ``s3_late_rows``
     - Job A (M = 64) gets LATE_INPUT with its last 16 rows outstanding.
       Ten jobs follow at the earliest releases, so every job slot and
       granule is reused. Each either runs with exact results or gets
       LATE_INPUT.
     - ``outcome_late_input``
     - S3
   * - ``s4_cring_full``
     - A completion ring of 8 entries, software reading nothing: six
       records written, a seventh job running, then a descriptor with
       M < K. CRING_HEAD stays at 7 and DRING_HEAD does not pass the bad
       descriptor until software frees places. Its PARAM_ERROR record
       then follows in order.
     - ``outcome_param_error``
     - S4
   * - ``s5_zero_sigma``
     - TRUNC_FRAC 0, K = 2, T = 2, first column non-zero and second zero.
       σ_2 and 1/σ_2 are zero and U column 2 is exactly +0, checked
       directly as well as against the model.
     - ``rank_below_t``
     - S5
   * - ``s6_slot_jump``
     - A strobe at timebase 100,000, a +5,000 jump 500 cycles later, and a
       descriptor for that slot with release offset 8,000 still waiting in
       its head register. SLOT_TIME reads 105,000 and the job starts at
       113,000, which is 8,000 cycles after the strobe.
     - 
     - S6, R7
   * - ``slot_release``
     - Slot-relative descriptors for the current, the next and a past slot,
       posted 4,000 cycles before a strobe, and two more after it. The past
       slots get RELEASE_CONFLICT, the others start at their slot time plus
       offset.
     - ``outcome_release_conflict``
     - R7
   * - ``timebase_jump``
     - A forward jump of 5,000 and a backward jump of 3,000, each while one
       job is in stage 2 and another is admitted. The admitted job retires
       with TIMEBASE_JUMP, the job in flight carries the flag and exact
       results, and a third job posted beyond the window runs normally.
       TBJUMP_OLD, TBJUMP_NEW and the interrupt status are checked.
     - ``outcome_timebase_jump``, ``flag_timebase_jump``
     - R6
   * - ``bus_errors``
     - A SLVERR on one H row (INPUT_BUS_ERROR), a DECERR on the first U
       beat (WRITE_BUS_ERROR, other exports exact), a SLVERR on a record
       slot (record lost, CRING_HEAD still advances) and a SLVERR on ring
       1's descriptors (ring 1 halts with error 1, ring 0 goes on,
       BUSERR_INFO and the interrupts checked). Re-enabling ring 1 runs the
       descriptor.
     - ``read_error_response``, ``write_error_response``,
       ``outcome_input_bus_error``, ``flag_write_bus_error``
     - 
   * - ``overrun_gram``, ``overrun_sigma_v``, ``overrun_u``, ``overrun_u_int16``
     - Six jobs that request one export kind only (Gram and Σ with V at
       M = M_MAX/4, K = T = K_MAX, U in FP32 or int16 at M = M_MAX/4,
       K = T = 4), at the earliest releases. WRITE_ALLOW is set to the
       smallest value at which the export bank, not a stage, decides the
       release of the job two places later, so that job's producer starts
       writing the bank in the cycle the older reservation ends. WREADY then
       stays low after every beat long enough for a drain to take twice the
       drain bound. At least one such hand-over must overrun. Markers
       checked (see below).
     - ``flag_write_overrun``
     - R1
   * - ``drain_sv_t7``
     - A writer job of M = M_MAX with U only, 4 KB-aligned columns of
       16-beat bursts, and a victim with Σ and V at K = 8, T = 7 (16 beats
       in 8 bursts) whose stage 4 finishes in the cycle the writer's stage 5
       does. A K = 16 Gram export (K_MAX on K_MAX 8) becomes ready in the
       same cycle where admission allows. WRITE_ALLOW is 64 and every write
       response comes 4 to 10 cycles inside it, with one beat a cycle on W.
       Every export must complete without WRITE_OVERRUN and match the model.
       The writer's waiting bursts go out between the victim's, so the
       victim's last response must come after the end that the old bound
       112 × ⌈B/16⌉ + WRITE_ALLOW gives (see below).
     - 
     - R2-2
   * - ``drain_sv_t3``, ``drain_gram_4k``, ``drain_u_m36``
     - The same traffic for Σ and V at K = 16, T = 3 (K = 8 on K_MAX 8), a
       Gram export at K = 10 (K = 8 on K_MAX 8) that starts 0xF00 into a
       4 KB page, and U FP32 at M = 36, T = 16 with ``u_stride`` 320
       (K_MAX 16 or larger). The writer shape is searched for the most
       bursts waiting at the victim's producer finish. The expected result
       is that of ``drain_sv_t7``, and the test reports the victim's last
       response against both bounds. ``drain_u_m36`` and ``drain_gram_4k``
       run at WRITE_ALLOW 1,000 with a writer of up to 32 bursts (see
       below).
     - 
     - R2-2, R2-3
   * - ``drain_jump``
     - A Gram-only job (K = 4) with WREADY held low from its release until
       150 cycles after its bank reservation ends, and a timebase jump of
       +5,000 and then, with a second job, −3,000 halfway through the
       drain. The record must carry WRITE_OVERRUN and TIMEBASE_JUMP, wb_time
       must equal the timebase sampled at the export's last write response
       (at the reservation end if no burst was issued), and finish_time
       the release plus the table latency plus the jump.
     - ``flag_write_overrun``, ``flag_timebase_jump``
     - R2-4
   * - ``overrun_deadline``
     - WRITE_ALLOW 2,000. A Gram-only job with WREADY held low from its
       release until 150 cycles after its reservation ends, a job without
       exports, and a Gram-only job that takes the first job's bank at
       that end. With a deadline 1,500 cycles after the reservation end
       the record must carry WRITE_OVERRUN without DEADLINE_MISS, and with
       one 50 cycles after it DEADLINE_MISS follows the export end. wb_time
       must equal the end, and the newer job must run.
     - ``flag_write_overrun``, ``flag_deadline_miss``
     - R2-6
   * - ``write_allow_change``
     - Five Gram-only jobs (K = 4), ADMIT_WINDOW 2,000 and WRITE_ALLOW
       3,000. WRITE_ALLOW is set to 5,000 while the first job runs and
       before the second job's check. The third job takes the first job's
       bank at the end of its 3,000 reservation and must run, the fourth
       asks for the second job's bank one cycle before the end of its 5,000
       reservation and must get RELEASE_CONFLICT, and the fifth takes it at
       that end and must run.
     - ``outcome_release_conflict``
     - R2-5
   * - ``stall_aw``, ``stall_w``, ``stall_b``
     - Eight random jobs of K up to 8 with random masks, half with int16 U,
       at the earliest releases with WRITE_ALLOW 0. Only one write channel
       is slow: AWREADY or WREADY high 3% of the time, or every write
       response 1,500 to 3,000 cycles late. The AW and W variants must
       overrun at least once. Markers checked.
     - ``flag_write_overrun``
     - R1
   * - ``bus_error_rings``
     - On each ring in turn, a job whose channel read fails on one row
       (INPUT_BUS_ERROR) and a job whose export write fails on one burst
       (Gram, V, FP32 U and int16 U on rings 0 to 3), with SLVERR and
       DECERR alternating. After each record, BUSERR_INFO must give the
       source, the job's own ring and the response, BUSERR_ADDR the failed
       burst's address, and IRQ_STATUS the BUS_ERROR bit. Markers checked.
     - ``read_error_response``, ``write_error_response``,
       ``outcome_input_bus_error``, ``flag_write_bus_error``
     - 
   * - ``error_same_cycle``
     - The memory holds the first error beat of a channel read until an
       export write response with an error is due, and returns both in one
       cycle. Twice, with the writer and reader on rings 1 and 2 (Gram
       export) and then on rings 0 and 3 (U export). The writer must run
       with WRITE_BUS_ERROR, the reader gets INPUT_BUS_ERROR, and the
       capture registers must hold the write. Markers checked.
     - ``outcome_input_bus_error``, ``flag_write_bus_error``
     - 
   * - ``buserr_irq_pair``
     - The example of the Bus errors section. A Gram-only job on ring 0
       (M = 8, K = T = 4) and a job on ring 2 (M = 8, K = T = 4, every
       export) released 3,000 cycles later. The memory answers the ring 2
       job's first channel row with SLVERR and the Gram burst with DECERR
       in one cycle X, holds the ring 2 job's last row until X + 300, and
       firmware clears BUS_ERROR at X + 10 (or at the first free APB cycle
       after it). ``irq`` must rise once, three cycles after X, and stay
       low from the clear to the end. The ring 2 job gets INPUT_BUS_ERROR,
       the ring 0 job WRITE_BUS_ERROR, and BUSERR_INFO holds source 2,
       ring 0 and response 3. Markers checked.
     - ``read_error_response``, ``write_error_response``,
       ``outcome_input_bus_error``, ``flag_write_bus_error``
     - 
   * - ``buserr_irq_read``
     - The ring 2 job of ``buserr_irq_pair`` alone, so its SLVERR on the
       first row is the only error and comes as soon as the prefetch reads
       it. The same checks, with BUSERR_INFO holding source 1, ring 2 and
       response 2.
     - ``read_error_response``, ``outcome_input_bus_error``
     - 
   * - ``buserr_irq_export``
     - WRITE_ALLOW 2,000 and one job (M = 64, K = T = 4) with U only in
       FP32 at a 4 KB-aligned ``u_addr`` with ``u_stride`` 512, so four
       16-beat bursts. Burst 1 is answered with SLVERR 5 cycles after its
       last beat and the others 300 cycles after theirs. ``irq`` must rise
       three cycles after burst 1's response, and after a clear 10 cycles
       later it must not rise again at the export's end. The record
       carries WRITE_BUS_ERROR and no WRITE_OVERRUN, and bursts 2 to 4 are
       exact.
     - ``write_error_response``, ``flag_write_bus_error``
     - 
   * - ``read_interleave``
     - 24 jobs on one ring at the earliest releases, with K in the upper
       half of the build's range and M from M_MAX/4 to M_MAX/2 (at least
       K), so each holds one or two channel granules. RVALID is high 35%
       of the time, a switch of ID is allowed at every read beat, and in
       the middle of a burst a ready burst of the other ID takes the next
       beat 90% of the time. Rows return after 4 to 40 cycles and
       descriptors after 16 cycles up to 60 cycles more than the time that
       the R channel takes for M_MAX/4 rows at K_MAX/2. PREFETCH_ALLOW is
       200 cycles more than twice that time for M_MAX/2 rows at K_MAX (at
       least 1,024) and ADMIT_WINDOW is PREFETCH_ALLOW + 107, so the next
       descriptor is read
       while the rows of the job just taken are. The test reports the
       number of read beats that came between two beats of another burst,
       at least 8 are required, and every job must run and match the
       model. It runs in tier ``full`` on every build.
     - ``read_interleave``
     - 
   * - ``export_padding``
     - Seven jobs whose exports all have padding: M odd or off a multiple
       of 4 or 8, K and T off a multiple of 4, FP32 and int16 U, and masks
       that leave some exports out. Every export area lies in pages of its
       own, filled with a canary pattern from 128 bytes before its first
       segment to 128 bytes after its last. ``u_stride`` is one to three
       beats longer than a column, and one U column, one V column (or Σ)
       and the Gram matrix of each job start a random number of beats
       before a 4 KB boundary, so each of them that has more than one beat
       crosses it. After the records, every byte
       of the address table of the Exports section must have been written
       and no other byte of an area, and each of those must still hold its
       canary. This holds the int16 padding (shift bytes of columns at or
       above T, the upper half of the last word of a column of odd M) to
       that rule too. It runs in tier ``ci`` on K_MAX 8 and in tier
       ``full`` on the other builds.
     - ``write_partial_strobe``, ``write_burst_ends_at_4k``
     - R3-5
   * - ``overrun_jump``
     - WRITE_ALLOW 64 and WREADY low from the first release of a round
       until 100 cycles after its second jump, so the first burst granted
       stays on its way to W and no later burst is granted. In each of two
       rounds the victim export therefore has no burst granted before its
       reservation end F, and an export of another bank is stopped in the
       same cycle F: a SIGMA and V victim (T = 1) beside a U export, then
       a U victim beside a Gram export, each behind two jobs with every
       export. A jump of +7,000 follows F by one cycle and one of −2,500
       comes 200 cycles later. The record of every job must give
       WRITE_OVERRUN and TIMEBASE_JUMP, finish_time the timebase of the
       finish cycle, and wb_time the timebase sampled in the cycle of its
       latest export end, which for the victims is F. The ends are worked
       out from the cycles of F and of the write responses and the
       timebase of each cycle. At most two bursts may wait for W. It runs
       in tier ``full`` on K_MAX 8 and K_MAX 16.
     - ``flag_write_overrun``, ``flag_timebase_jump``
     - X12
   * - ``registers``
     - Reset values of every register, RW and RO behaviour, PSLVERR and
       zero data on unmapped addresses, ring registers ignored while the
       ring is enabled, DRING_BASE bits 5:0, PHASE after enable, the
       TIMEBASE capture, SLOT_COUNT and SLOT_TIME.
     - 
     - 
   * - ``concurrent_clear``
     - The cycle in which TIMEBASE_JUMP sets is found from the rise of
       ``irq``, then a write of 1 to clear is placed two cycles before, in
       and one and two cycles after it. The bit must survive every clear
       up to the event cycle and be cleared after it.
     - 
     - 
   * - ``large_k``
     - Random jobs of K = 8, 16 and K_MAX, then two tiny jobs, at the
       earliest releases.
     - ``k_5_to_8``, ``k_9_to_16``, ``k_17_to_32``
     - R11
   * - ``random``
     - Random jobs over the build's whole range: K from 1 to K_MAX (one in
       ten at 1, one in five at K_MAX), M from K to M_MAX (one in ten at K,
       one in ten at M_MAX, so most values are not multiples of 4 or 8), T
       from 1 to K, iters from 1 to 31, every output mask, either U format
       (``+INT16=<percent>``, 50 by default), random deadlines, and all four
       rings. Ready and valid of every AXI channel, the read and write
       latencies and the read interleaving are drawn once per run.
       PREFETCH_ALLOW is 4,096 and WRITE_ALLOW 2,048, so slow memory delays
       no job. Releases are the earliest admissible ones or a random gap
       later, placed by the priority rule below, so every job must run.
       ``+JOBS=<n>`` sets the count. With ``+RESET=1`` four jobs are posted
       first, and the block is reset in mid-traffic and read in the first
       cycle after reset (BUILD must read back at once, without a lost
       access) before the stream.
     - ``k_max``, ``m_odd``, ``m_not_multiple_of_4``, ``out_mask_*``,
       ``ring_*``, ``u_int16``
     - R5, R13
   * - ``corners``
     - The requirements' corner cases at K = 1, 2, 3, K_MAX and one random
       K, either U format: equal-norm orthogonal (Walsh) columns with M a
       multiple of the next power of two of K, so whole merges deflate; a
       zero last column and a rank-deficient channel with T = K, and an
       all-zero channel, so zero singular values are truncated before
       Σ^-1; columns of −32768; full-scale samples. Then two descriptors
       with M < K (at K = K_MAX and at a random K) get PARAM_ERROR in order
       with a valid job of K = K_MAX.
     - ``channel_*``, ``deflation``, ``rank_below_t``,
       ``outcome_param_error``
     - R9
   * - ``u_int16``
     - U in the int16 format only: random channels at M = M_MAX with K = T =
       K_MAX, at M = K = T = 1 and at odd M; an all-zero channel and a zero
       last column kept in T (shift 0); one dominant sample per column just
       below full scale, so that a column's largest part rounds up to 2^15
       and saturates at 32767 (at K = 1 and K = K_MAX); columns of −32768
       and small samples. The test fails if no sample saturated or no
       all-zero column was exported.
     - ``u_int16_zero_column``, ``u_int16_positive_full_scale``,
       ``u_int16_negative_full_scale``, ``m_odd``
     - 
   * - ``mixed_iters``
     - A job of M = 64, K = 16, T = 16 with 31 iterations, then one of 1
       iteration 2,500 cycles later on the other D&C engine, then another
       of 1 iteration at its earliest admissible release (sizes cut to the
       build). The second is rejected with RELEASE_CONFLICT unless the
       admission rules allow it, and the third must reach the back stage
       only after the long job has left it. Both others run exactly, and
       the records follow submission order.
     - ``outcome_release_conflict``, ``iters_1``, ``iters_31``
     - 
   * - ``latency``
     - A steady stream of M = 64, K = 16, T = 16, 10-iteration jobs at the
       earliest releases, random and then degenerate channels (20 and 4 in
       the regression). Every latency must equal the table, the spread
       must be zero and the table value must be within the 6,000-cycle
       cap. With ``+SQUARE=1`` the shape is M = K = T = 32 and the cap
       12,000.
     - ``channel_*``
     - R9

A candidate is rejected when a head of a higher-priority ring would not be
admissible right after it, even if that head would fit once the jobs
released before it are admitted. ``random`` and ``rings`` therefore place
each job where it is admissible both in order and right after every
lower-priority job admitted while it is a head, and post the jobs in order
within the eight job slots (Verification, section "Top-level testbench"),
so that no rejection is expected.

Requirement corner cases
------------------------

.. list-table::
   :header-rows: 1

   * - Corner case
     - Tests
     - Builds (tier ``ci``)
   * - Equal-norm orthogonal columns, so whole merges deflate
     - ``corners`` (K up to K_MAX), ``degenerate`` (K up to 4)
     - all five
   * - Zero singular values, truncated before Σ^-1
     - ``corners``, ``u_int16``, ``s5_zero_sigma``, ``degenerate``
     - all five
   * - Columns of −32768
     - ``corners``, ``u_int16``, ``degenerate``
     - all five
   * - A release while the entry stage is busy
     - ``release_busy``
     - all five
   * - A release before the input has landed
     - ``late_input``, ``s3_late_rows``
     - all five (``s3_late_rows`` on the default build)
   * - M < K, rejected
     - ``corners``, ``param_error``, ``s4_cring_full``
     - all five
   * - Reset under traffic, first access after reset
     - ``random +RESET=1``, ``reset_traffic``
     - all five
   * - int16 U, all-zero columns and saturating scales
     - ``u_int16``, ``random``, ``corners``
     - all five

Export markers
--------------

The error and slow-memory tests above check exports more strictly than the
scoreboard. Before the doorbell, every export word of a job is filled with a
marker pattern, and the expected words are taken from the reference model
(the int16 U with its shifts included). After the record, every 64-bit
export word, int16 sample and shift byte must hold either the model's value
or its untouched marker, never a mix of the two or another job's data. A
missing word is allowed only inside a burst that the memory failed, or in a
job whose record carries WRITE_OVERRUN. Because an export counts as being
written until its last write response, WRITE_OVERRUN must be set when words
outside the failed bursts are missing or when an export's last response came
after its bank reservation ended, and must be clear when every export of the
job had all its words and responses two or more cycles before its
reservation ended. A response within two cycles of the end may go either
way. A job that did not run must leave every marker in place.

Drain bound tests
-----------------

The ``drain_*`` tests check the drain bound D = 112 × N + WRITE_ALLOW of
the interface specification (section Admission), where N counts the write
bursts of an export at its own addresses. The testbench schedule counts N
the same way, from the segments and 4 KB boundaries of the Exports section,
and every test places its releases with it.

Memory in these tests takes one write beat a cycle and answers every burst
within WRITE_ALLOW, so no export may overrun. The writer's U export is ready
no later than the victim's producer finish Tv, and the port serves ready
exports round-robin, so every writer burst still waiting at Tv goes out
between two victim bursts until the victim's N bursts have left. The last
victim beat is then no earlier than Tv + W − 1, where W is the victim's
beats plus those writer bursts (and those of the Gram export when it is
ready at Tv), and its response no earlier than Tv + W + WRITE_ALLOW − 11.
The earlier bound 112 × ⌈B/16⌉ + WRITE_ALLOW, with B the export's beats,
flags any response after its end minus three cycles, so it overruns
whenever W > 112 × ⌈B/16⌉ + 8. ``drain_sv_t7`` is built for this case: the
victim has B = 16 in one old turn, and the writer's bursts alone give
W = 16 + 7 × 16 = 128. The test checks W before it posts and the victim's
response afterwards.

The other shapes do not reach that margin from the specification alone.
A stage holds one job at a time, so when the victim's producer finishes,
only the job just ahead of it can still hold a long U export (the one
before that drained its own while the job ahead ran stage 5), and a Gram
export has at most 34 beats at K = 16. With one writer and one Gram export,
Σ and V at K = 16, T = 3 get W = 13 + 48 + 34 = 95, short of the 120 that
the old bound needs, and a two-burst Gram export gets at most one turn of
each other bank between its bursts (W ≤ 14 + 82). These tests check the new
bound, and report how late the victim's last response came against the old
one, which also counts the cycles the port spends between bursts.

``drain_u_m36`` reaches the old bound through the write tracker instead. It
runs at WRITE_ALLOW 1,000 with a writer of 32 U bursts (M = M_MAX, K = T =
16), and every response comes 990 to 996 cycles after its burst's last
beat. The victim's bank has five tracker entries, so burst j + 5 waits for
the response of burst j, and the last of its 17 bursts is answered no
earlier than Tv + 4 × 990 = Tv + 3,960. That is past the old end Tv + 1,008
+ 1,000 less three cycles and inside the new one, Tv + 17 × 112 + 1,000 +
3 × 552 less three. The test checks this chain before it posts and the
victim's last response afterwards.

``drain_gram_4k`` runs at WRITE_ALLOW 1,000 as well, beside the same
writer (16 bursts on K_MAX 8), with the victim's stage 1 finishing 300
cycles after the writer's stage 5, so that every writer burst that its
share allows has been granted and none answered when the victim asks. The
victim's bank has its own share, and its responses come after the
writer's, so it must complete within WRITE_ALLOW of its last beat, inside
both bounds. A write port whose tracker entries are shared by all banks
holds the victim's bursts back until the writer's responses arrive, and
the victim then ends past the old bound.

The tests run in tier ``ci`` on the K_MAX 8 build (Σ and V and the Gram
export at K = 8) and in tier ``full`` on the K_MAX 16 build, which alone
takes Σ and V at K = 16, the Gram export at K = 10 and the U export at
M = 36.

Control-plane tests
-------------------

These tests take the rules of msv_cmd and msv_dma that depend on retire
times, write responses and timebase jumps, and work every expected value
out from the interface specification and the schedule. They run in tier
``ci`` on the K_MAX 8 build and in tier ``full`` on the other four builds.
Of those, ``column_first``, ``place_wait``, the three ``place_takeover``
tests and ``slot_jump_admitted`` run on K_MAX 16 only.

.. list-table::
   :header-rows: 1
   :widths: 18 62 20

   * - Test
     - Stimulus and expected result
     - Findings
   * - ``overrun_cascade``
     - A SIGMA and V export of nine bursts whose responses are held, so it
       is stopped at its reservation end F with its bank's five bursts
       outstanding, and two admissions later a one-burst SIGMA export of
       the same bank whose producer starts at F. The old bursts answer
       150 cycles after the new producer's finish, and the new burst's own
       answer comes 5 to 10 cycles inside WRITE_ALLOW. The stopped export
       must carry WRITE_OVERRUN with wb_time at its last response, and the
       new one must complete with no flag (Exports, stopped exports give
       their share back at the stop).
     - cascading overrun
   * - ``write_allow_edges``
     - WRITE_ALLOW 448, 449, 1,000 and 0xFFFFFFFF, each with a U export
       of 16 bursts answered 0 to 5 cycles inside the allowance (at once
       for the largest value). The export must complete. A same-bank job
       one cycle before the reservation end F of the drain bound with its
       term above 448 must be rejected and one at F admitted. At the
       largest value a same-bank job 2,000 cycles after the producer's
       finish must be rejected, which a bound wrapped at 32 bits would
       admit.
     - drain bound above 448
   * - ``jump_wb_time``
     - A job with SIGMA and V and U exports and slow write responses, and
       a backward jump of 5,000 while U drains, 40 cycles after the
       finish or five cycles after the last SIGMA and V response,
       whichever is later. The record must carry TIMEBASE_JUMP alone
       and wb_time the timebase of the U export's last response, below
       finish_time and below the timebase at which SIGMA and V ended. A
       deadline 100 cycles after the finish is met on the timebase.
     - V3
   * - ``inflight_jump``
     - A forward jump that lands on a job's release cycle (outcome
       TIMEBASE_JUMP), a jump in the cycle after a start (flag, finish_time
       moved by the jump), and a jump after a job without exports has
       finished while an older job's U export drains (both flagged, and an
       older job whose record was formed before the jump is not).
     - V4
   * - ``slot_wait``
     - Seven jobs on ring 3 and one (H) on ring 1 fill the eight job slots.
       A job W on ring 0 with its release 10 cycles before H, and a job Z
       on ring 2, then wait for slots. W must be read only after the first
       ring 3 record and be rejected against H, Z only after the second
       ring 3 record and be admitted, and the records must come in the
       order H, W, Z.
     - job slots over rings
   * - ``request_order``
     - One-burst U and Gram exports whose producers finish one cycle apart
       in either order and in the same cycle, against the first AW of each
       kind alone on an idle port, where U (a column first) must come as
       late as Gram. With Gram at t or t − 1 and U at t, Gram must go
       first at its lone delay and U two or one cycles later than alone.
       With U at t and Gram at t + 1 they join in t + 3 and t + 4, and
       the first of their AWs is checked against its lone delay.
     - V8
   * - ``column_first``
     - One-burst exports alone on an idle port with every write response
       after exactly WRITE_ALLOW (256) cycles and then after 257: a Gram
       export, V without Σ and U in FP32. Every export must send its first
       AW as many cycles after its producer's finish as the Gram export at
       256, complete without a flag, and have its response by F − 19 (F −
       18 at 257), which the longest turn of 86 cycles from a join gives.
       Then a U export at t and a Gram export at t + 1, one burst each,
       with every handshake checked: the U AW at the lone delay, the U
       beats on consecutive cycles, the Gram beat in the cycle after the
       last U beat, the Gram AW after the U AW and no later than its beat,
       and the responses in that order. The checks follow the
       specification with the column-first export joining one cycle after
       its request is taken, so the test fails on the RTL that joins it a
       cycle later.
     - X11
   * - ``place_wait``
     - WRITE_ALLOW 64. Four jobs with SIGMA and V (9 bursts) and U in FP32
       (8 bursts) run with every write response held, so each of their
       eight exports sends its five bursts, is stopped at F and keeps its
       place. A fifth job with SIGMA and V and int16 U finishes stage 4 100
       cycles after the last of those F. Before any response, every place
       must hold a stopped export with five bursts, 33 to 42 write bursts
       must have been outstanding, and the fifth job must have sent no
       address. The responses of the first holder export answered in
       full, at r, are then let go, the rest 600 cycles later. Before the
       waiting request's F, its first AW must come at r + 1 plus the
       delay of a lone export of its kind (the place frees in r + 3), and
       the U request takes the next place that frees the same way. In a
       second round they go after the waiting request's F: that export
       must send no burst and the job carry WRITE_OVERRUN, and the U
       request's first AW must come at r + 4 plus the lone delay (taken in
       r + 3, stopped in r + 4, the place free again in r + 6). Every
       holder must carry WRITE_OVERRUN with wb_time at its last response,
       and every record and written word is checked as usual.
     - X1, X3, X4, X10
   * - ``place_takeover``
     - Six jobs with M = 4, K = 1, T = 1 and every export, released at
       the earliest admissible cycles on one ring with PREFETCH_ALLOW 200
       and WRITE_ALLOW 256. Every export write is answered 3,000 cycles
       after its last beat and every record write 5 cycles after it, so
       each export is stopped at its F and keeps its place, all eight
       places fill and a request of an older job waits at its F while the
       next job of its bank finishes. Every job must get one record with
       its own tag, every export must send its last beat by F + 20,
       WRITE_OVERRUN must be set exactly on the jobs with an export that
       sent no burst or had a response after F − 3, every written byte of
       an export must hold its own job's result, and STATUS.IDLE must be
       set with no AXI transfer open by the latest F plus 20 cycles, the
       response, 42 queued responses and 120 cycles a record. The test
       also requires at least one export that sent no burst, which shows
       that a request waited to its F.
     - waiting request at F
   * - ``place_takeover_data``
     - As ``place_takeover`` with eight jobs, WRITE_ALLOW 2,000 and every
       export write answered 6,000 cycles late, so the bank of a waiting
       request is taken over by the next job of that bank before a place
       frees. The Σ values of the jobs all differ, so a burst of an older
       job's export with the newer job's data fails the byte check (V of
       K = 1 is the same in every job).
     - waiting request at F
   * - ``place_takeover_stream``
     - Twelve jobs with SIGMA, V and U (no Gram), WRITE_ALLOW 0 and every
       export write answered 800 cycles late, with the same checks. There
       are more jobs than job slots, so the releases leave room for the
       record eight jobs earlier.
     - waiting request at F
   * - ``slot_jump_admitted``
     - Two slot-relative jobs of the slot of a strobe at 100,000,
       ADMIT_WINDOW 2,000, and a jump of +5,000 after 102,000. B (offset
       1,500) is admitted and started before the jump, A (the first
       admissible offset from 3,000) is admitted but has not started. A
       must retire with TIMEBASE_JUMP and the release and deadline_time it
       was admitted with. B must carry TIMEBASE_JUMP and its own release,
       and DEADLINE_MISS against a deadline of its latency plus 2,000
       counted from that release.
     - V4

D&C unit test
-------------

The D&C stage also has a unit testbench, described in the verification
page (section "D&C unit testbench"). Every job in it is checked bit for bit
against the reference model, its finish against ``lat_dc`` to the cycle,
and its ``ndefl`` against the model. Each group below is one simulation,
run on the default build and on the K_MAX = 8 build with
``make dc-test-<build>-<group>``. On the small build, sizes above K_MAX
are left out, and the K = 9 cases run at K = 8. All jobs use 10 iterations
unless the table says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Group
     - Stimulus and expected result
   * - ``sizes``
     - Random T at K = 1 to 4 back to back, then K = 4, 16 and K_MAX one at
       a time with the cycles of every level printed. Random T at K = 1, 2,
       3, 5, 6, 7, 8, 13, 27 and K_MAX. The degenerate kinds (zero,
       diagonal, equal diagonal, equal 2 × 2 blocks, identity, clustered
       and graded) at K = 9 and K_MAX.
   * - ``every-size``
     - Random T at every K from 1 to K_MAX, both engines overlapped.
   * - ``iters``
     - iters = 1 and 31 at K = 2, 5, 8 and K_MAX, the close-pole graded
       path at K_MAX with 1 and 31 iterations, and K = 8 at iters = 1, 6,
       11 … 31.
   * - ``close``
     - The graded path with level spacings of 2^21 and 2^22 at K = 2, 3,
       5, 13, 27 and K_MAX, at every power of two from 4 to K_MAX/2 and at
       K = 6, 15 and 24. The model must show rotations at every level of
       every such job, and over the group at every tree step of every
       level. Equal diagonal, equal blocks and clustered T at K_MAX.
   * - ``deflate``
     - Zero and random diagonal T (off-diagonals zero, as from equal-norm
       orthogonal columns) at K = 2, 3, 4, 5, 8, 13, 16, 27 and K_MAX,
       the identity, 2^20 I at K_MAX and 2^-20 I at K_MAX − 1 with 31
       iterations. The model must deflate every lane of every merged block
       at every level. Random T whose couplings at one level are zero, for
       every level at K_MAX and K_MAX − 5, where that level must deflate
       completely.
   * - ``back-to-back``
     - Eight jobs on alternating engines (K = K_MAX, 2, K_MAX, K_MAX − 5,
       3, 2, K_MAX, 3, random and graded path, the sixth at 31
       iterations), each started in the earliest cycle the schedule
       allows: ``lat_hh(k)`` after the previous start, and from the third
       job on in the cycle in which its engine finishes its previous job.
   * - ``short-after-long``
     - A K = 1 job ``lat_hh(1)`` = 4 cycles after a K = K_MAX job on the
       other engine, then two K = 1 jobs 4 cycles apart (1 and 31
       iterations). Both engines are loading T at once.

Requirement targets
-------------------

``make tb-latency`` runs the latency test at the requirements' counts,
2,000 random and 200 degenerate channels, once at M = 64, K = 16, T = 16
with 10 iterations (cap 6,000 cycles) and once at M = K = T = 32 (cap
12,000 cycles). It prints the smallest and largest latency seen, the
spread and the table value. ``make tb-test`` runs the same test with 20
random and 4 degenerate channels. The initiation interval target is not
measured here, because the tests place releases by the admission rules
rather than search for the smallest admitted spacing.

Cover points
------------

The scoreboard and the memory model count the cover points below, and
every test prints its counts. Each point is also a bin of the covergroup
``msv_tb_plan_cover``, so an instrumented run (``COVERAGE=1``) writes the
hits to its coverage data, and ``make coverage`` fails when a point was
not hit in the runs of the ``ci`` tier. An unknown point name fails the
test. ``make tb-test`` lists the points that no test of its own runs hit.
The list is ``dv/tb/cover_points.list``, and the bins of the covergroup
follow it in order.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Hit when
   * - ``outcome_<name>``
     - A record carries that outcome (six points)
   * - ``flag_<name>``
     - A record carries that flag (four points)
   * - ``ring_0`` to ``ring_3``
     - A record arrives on that ring
   * - ``record_phase_0``
     - A record is written on the second pass of its completion ring
   * - ``out_mask_0`` to ``out_mask_15``
     - A job with that output mask ran
   * - ``k_1`` to ``k_4``, ``k_5_to_8``, ``k_9_to_16``, ``k_17_to_32``
     - A job of that K ran
   * - ``m_equal_k``, ``m_max``, ``t_1``, ``t_equal_k``, ``iters_1``,
       ``iters_31``
     - A job at that limit ran
   * - ``k_max``, ``m_odd``, ``m_not_multiple_of_4``,
       ``m_multiple_of_4_not_8``
     - A job ran with K = K_MAX of the build, or with M of that kind
   * - ``channel_<kind>``
     - A job with that kind of channel ran (nine kinds)
   * - ``u_int16``, ``u_int16_zero_column``
     - A job ran with U in the int16 format, or with an int16 column of
       shift 0
   * - ``u_int16_positive_full_scale``, ``u_int16_negative_full_scale``
     - The model expects an int16 part of 32767 (the saturated value) or
       −32768
   * - ``rank_below_t``, ``deflation``
     - A job ran with a truncated singular value, or with at least one
       deflation
   * - ``read_burst_ends_at_4k``, ``write_burst_ends_at_4k``
     - A burst ends exactly at a 4 KB boundary
   * - ``read_error_response``, ``write_error_response``
     - The memory model answered a burst with an error
   * - ``write_burst_16_beats``, ``write_partial_strobe``
     - A write burst of the largest length, or a beat with some strobes low
   * - ``reads_outstanding_16``
     - Sixteen read bursts were outstanding at once
   * - ``read_interleave``
     - A read beat of one burst came between two beats of another
   * - ``writes_outstanding_over_32``
     - More than 32 write bursts were outstanding at once
   * - ``export_place_wait``
     - ``place_wait`` saw every export place held by a stopped export with
       five bursts outstanding while a request waited

Not covered here
----------------

The following are not covered by the top-level tests. R10 (cycles per
reflector) belongs to the Householder unit test. The schedule tables of the
reduced builds are checked only as far as every job's latency equals
``msv_sched_pkg`` and the model on that build, and the latency targets bind
the default build only. The shift clamp at 127 of the int16 format needs a
column whose largest part is below 2^-113, which no int16 channel gives, so
it is left to the U builder unit test. The rule that a counter event in the
cycle of its clear is kept has no test, because the cycle of a counter
event cannot be seen at the ports.
