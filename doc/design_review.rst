Design review
=============

The plan was reviewed twice before the RTL was written, each time by
reviewers who had only the requirements and the plan. The first review
(R1 to R13) worked ordinary traffic, limits and errors, and the budgets. The
second (S1 to S6) worked further cases through the control plane and the
truncation rule. Every finding below holds for the plan as first written,
and the fix is now part of the specification. The last column names the
test or run that covers the finding and says plainly where none exists
yet.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Back-to-back jobs of M=64, K=16 with the Gram export at an interval
       of 1,700 cycles: job n+2 refills job n's Gram export bank long before
       it has been drained, so every job overruns. A large job followed by
       two tiny ones overruns the Σ/V and U banks the same way.
     - high
     - Exports drain as soon as their producer finishes. Export banks are
       admission resources held to the producer's finish plus a stated
       drain bound.
     - Top-level tests ``back_to_back``, ``large_then_small``, ``large_then_small_k32`` and ``s2_drain`` with fast memory (no overrun), and ``slow_writes`` with memory slower than the bound (every overrun flagged, no beat of a newer job). ``slow_writes`` failed with corrupt U words, because the late response of an overrun export released the bank of a newer job in msv_cmd. That is fixed, and the test stays on the known-issues list until it passes again. The msv_dma unit test overruns every export kind with the bank refilled, and the msv_dma checker asserts that every beat read from an export bank is read for the export that holds it.
   * - R2
     - A job without U never reaches stage 5, so it never retires, and
       every later record and ring stalls behind it.
     - high
     - Every job runs all five stages. The output mask only selects the
       exports.
     - Top-level test ``out_masks``: all sixteen output masks, GRAM only and none included, retire in order. Unit tests of msv_gram and msv_ubuild check that an unrequested export buffer is never written.
   * - R3
     - A stream of M=128 jobs every 1,700 cycles: the third job's granules
       free 3,100 cycles after its release, so it is late with any memory.
     - high
     - Admission checks that the granules are free by the release minus the
       prefetch allowance.
     - Top-level test ``m128_stream``: M = M_MAX jobs and a mixed M_MAX, M_MAX/2 stream at the earliest releases, no LATE_INPUT.
   * - R4
     - A K=32 job on D&C engine 0, then a K=16 job on engine 1 released
       3,200 cycles later, reaches msv_back first, and both are in stage 4
       at once.
     - high
     - Every stage of a new job starts no earlier than the previous job's
       finish there, so jobs never overtake. A checker asserts one job per
       stage.
     - Top-level tests ``large_then_small`` and ``large_then_small_k32``. Checker assertions of one job per stage in msv_cmd_chk and every stage checker. Bounded proof of the admit harness in ``make cmd-formal`` (task ``admit``, depth 20, which reaches a second admission) that no stage or engine overlaps an earlier job.
   * - R5
     - Ring 1 with release slot+1,200 and ring 0 with release slot+3,700:
       strict-priority fetch admits ring 0 first and rejects ring 1 though
       both fit.
     - high
     - Heads of all rings are held, and the eligible head with the
       earliest release is taken. Priority decides only real conflicts.
     - Top-level tests ``rings`` and ``s1_conflict``. The ``rings`` test fails at present and is on the known-issues list.
   * - R6
     - A forward timebase step of 1,000 cycles starts an admitted job early,
       on top of the previous one. A backward step stalls the release
       queue.
     - high
     - Reservations run on an internal cycle counter. A discontinuity
       retires unstarted jobs with TIMEBASE_JUMP and flags jobs in flight.
     - Top-level test ``timebase_jump`` (forward and backward steps with jobs admitted and in flight), msv_cmd unit test.
   * - R7
     - Slot-relative releases bind to whichever strobe came before
       admission, so a job posted late in a slot runs a slot early or late.
     - medium
     - A slot-relative descriptor names its slot by the low bits of the
       slot count.
     - Top-level test ``slot_release``: current, next and past slot posted across a strobe.
   * - R8
     - A D&C engine kept its only output bank until msv_back finished, so
       stage 3 waited on stage 4.
     - medium
     - Double-buffered output banks per engine and a reflector store of
       four slots.
     - Top-level test ``back_to_back`` at the earliest admissible releases with no RELEASE_CONFLICT. Stage checkers assert that a stage receives a job only when free.
   * - R9
     - A sequential close-pole scan has to reserve about 650 cycles at
       K=16, which takes the job past the 6,000-cycle cap.
     - high
     - Deflation has bounded, data-independent depth, and its cost is in
       the D&C schedule.
     - Top-level tests ``degenerate`` and ``latency`` (zero spread). The schedule at M=64, K=16, T=16 still misses the 6,000-cycle cap, see the known issues.
   * - R10
     - A working matrix in one 1R1W macro gives one word a cycle, so each
       reflector costs about i(i+1) cycles.
     - medium
     - The working matrix and its input buffer are banked by lane.
     - msv_hh unit test measures 84 + i cycles per reflector against the budget of about 90 + i. Synthesis of msv_hh_store and of the Householder lane tree (now msv_fp_lane_tree) alone, not of the whole msv_hh.
   * - R11
     - A reflector slot of 528 words cannot hold the vectors, scales and
       phases at K=32.
     - medium
     - A slot holds K_MAX(K_MAX+3)/2 words (560 at K_MAX=32), laid out in
       the stage 2 listing.
     - msv_hh and msv_back unit tests at K = 32 with complex phases on every column, bit for bit against the reference model. Top-level tests ``large_then_small_k32`` and ``large_k``.
   * - R12
     - The reduced builds miss the default build's latency and interval
       targets.
     - medium
     - No hardware change. The targets bind the default build, and the
       schedule table of every tested build is published.
     - ``make schedule`` generates the table of every tested build (``doc/schedule_table.rst``). The unit tests run the reduced builds. The top-level testbench has not been run on the reduced builds.
   * - R13
     - A block-only reset leaves AXI bursts half done, and a doorbell in
       the first cycle after reset is lost.
     - medium
     - rst_n is shared with the AXI and APB ports. PREADY and every VALID
       and READY output are low during the internal reset.
     - Top-level test ``reset_traffic``: reset in mid-traffic with the memory model reset, then an APB access in the first cycle after reset waits with PREADY low and completes. Unit tests of every stage reset in mid-job.
   * - S1
     - Ring 3 job B (release 20,000) and ring 0 job A (release 20,100),
       ADMIT_WINDOW 8,000: only B is eligible at 12,000, so B is admitted
       and A is later rejected.
     - high
     - The candidate is checked against every higher-priority head whose
       release is known, inside the window or not, and no ring is
       selected while any ring refills its head register.
     - Top-level test ``s1_conflict``.
   * - S2
     - Job A's 1,024-beat U export becomes ready one cycle before job C's
       34-beat Gram export. Drained in readiness order, C waits behind all
       of A and overruns with ideal memory.
     - high
     - The write port serves ready exports round-robin one burst at a time,
       and the drain bound is 112 cycles per 16-beat burst plus
       WRITE_ALLOW.
     - Top-level test ``s2_drain``.
   * - S3
     - Job A is not started with 16 row reads outstanding and retires at
       once. Job B takes its slot, and A's late rows are counted as B's.
     - high
     - A job that does not start has its unissued rows cancelled and
       retires only after every issued read has returned. Prefetch
       responses are per prefetch.
     - Top-level test ``s3_late_rows``, and the msv_dma unit test of cancel semantics.
   * - S4
     - A full completion ring with a running job, then a descriptor with
       M<K: its PARAM_ERROR record either overwrites an unread record or is
       dropped.
     - high
     - A descriptor is taken only with a reserved job slot and completion
       place. A ring without them waits without blocking the others.
     - Top-level test ``s4_cring_full``.
   * - S5
     - TRUNC_FRAC = 0 and an all-zero second column: σ_2 = 0 is not below
       0 × σ_max, so 1/σ_2 is infinity and U's second column is NaN.
     - high
     - A zero σ is always truncated, with 1/σ = 0.
     - Top-level test ``s5_zero_sigma``, and the msv_back unit test with TRUNC_FRAC 0 and a zero eigenvalue.
   * - S6
     - A +5,000 timebase correction 500 cycles after a strobe: a
       slot-relative head not yet admitted starts 5,000 cycles early with
       no flag.
     - medium
     - The size of every jump is added to SLOT_TIME.
     - Top-level test ``s6_slot_jump``.

Review of the D&C schedule change
---------------------------------

The shorter D&C schedule (the close-pole step, the weight sum beside the
tree and the overlapped iterations of Stage 3 operations, section Latency)
changed the stage's operation order, so its listing was reviewed again
before the RTL followed it. The reviewer had only the requirements and the
changed specification and worked the latency formula, the operator timing
of every overlapped phase, deflation at every level, K from 1 to 32 with
short and pass-through blocks, iters = 1 and 31, and both engines with one
shape. The findings below are fixed in the specification.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - The job total at M=64, K=16, T=16, iters=10 was not given next to
       lat_dc(16, 10) = 3,213, so the change could not be checked against
       the 6,000-cycle cap from the specification alone.
     - high
     - The Latency section of the D&C listing gives the totals from the
       schedule table (5,843 and 10,810 cycles).
     - ``make schedule``, and the top-level test ``latency``.
   * - D2
     - K=2, d=(0, 0), e_0=−1: rho is negative, the last root's bracket is
       inverted (lo = −1, hi = −2), every iteration bisects and λ_1 ends
       at −0.99951 instead of −1.
     - medium
     - The listing requires e_n ≥ 0, which the Householder stage
       guarantees, and the D&C checker asserts it on every off-diagonal
       write of the T buffer.
     - Assertion ``a_offdiag_sign`` in the D&C checker, active in
       ``make dc-test`` and every top-level test.
   * - D3
     - K=16 with iters=31 on one engine, then K=16 with iters=1 on the
       other 2,500 cycles later: the second job leaves the D&C stage 4,160
       cycles before the first and would overtake it in msv_back.
     - medium
     - The Schedule page states that admission rejects such a job, by the
       rule that every stage starts no earlier than the previous job's
       finish there.
     - The admission rule is in msv_cmd. No test mixes iters = 31 and
       iters = 1 on one queue yet.
   * - D4
     - B=8 with poles (0, 1, 2, 5, 5, 8, 9, 10): the equal pair at
       positions 3 and 4 pairs only at tree step 2, not in ceil(log2 2) =
       1 step as the listing claimed.
     - medium
     - The sentence now says that a run collapses by the tree step whose
       groups first contain it, and always within the l steps of the tree.
       Data and latency were not affected.
     - ``make model-test`` (listing rendering) and ``make dc-test``
       equal-pole cases. No test places an unaligned run on purpose.

Review of the job-slot, export-end and shared-operator rules
------------------------------------------------------------

The interface and D&C listing changes for job slots, the end of an export
under WRITE_OVERRUN, the Σ/V drain bound and the shared lane operators
were reviewed from the requirements and the specification alone, by
working cases through the text. Each finding was then checked against the
RTL (msv_cmd, msv_dma, msv_regs and the D&C sequencer and lane operator
set). Where the RTL already did one consistent thing, that behaviour is
now written into the Interface page or the D&C listing. Where the RTL is
at fault, it is unchanged for now and the fault is on the Known issues
page.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2-1
     - A descriptor fetch that returns SLVERR, or a malformed descriptor,
       is not taken and produces no record, so by the text its job slot
       is never freed. Eight such fetches would hold every slot and hang
       the block.
     - high
     - The RTL gives the slot and the completion place back when the
       failed read's response arrives (msv_cmd_fetch), usable again from
       the second cycle after the last read beat. The Rings section and
       the further rules now say so.
     - msv_cmd unit test ``fetch failures``: 22 failed fetches on two
       rings, then STATUS.IDLE, and a job of a third ring runs.
   * - R2-2
     - K = 16, T = 3, SIGMA and V: 13 beats book one write-port turn
       (D = 368 at WRITE_ALLOW 256), but the port sends Σ and each V
       column as separate bursts, four in all. With three other exports
       holding 16-beat bursts ready, the last burst leaves up to about
       4 × 52 = 208 cycles after stage 4 finished, and a write response
       within WRITE_ALLOW of it comes after the reservation end.
     - medium
     - The drain bound counts the bursts that the port forms,
       D = 112 × N + WRITE_ALLOW, from the export's segments and
       addresses (msv_cmd_calc, the Exports section).
     - Top-level tests ``drain_sv_t7`` (K_MAX 8 and 16) and
       ``drain_sv_t3`` (K_MAX 16) overran on the old RTL with memory
       inside WRITE_ALLOW and pass on the new one. msv_cmd unit test
       burst-count cases.
   * - R2-3
     - U at M = 36, T = 16 with ``u_stride`` 320 goes out as 16 bursts of
       9 beats against 9 booked turns. A K = 10 Gram export at 0x0F00
       crosses 0x1000 and takes two bursts against one turn.
     - medium
     - As R2-2.
     - msv_cmd unit test burst-count cases (every example of the Exports
       table). Top-level tests ``drain_u_m36`` and ``drain_gram_4k`` at
       WRITE_ALLOW 1,000 beside a writer of 32 U bursts (K_MAX 16) pass
       on this RTL, and on the RTL before the fix (commit c07e00c) both
       victims carry WRITE_OVERRUN, their last responses 2,665 and 1,752
       cycles after the producer's finish against old bounds of 2,008 and
       1,112.
   * - R2-4
     - A timebase jump between a producer's finish and a stopped export's
       reservation end: wb_time could be read as the finish plus D or as
       the timebase at the end.
     - medium
     - wb_time is the timebase sampled in the cycle the export ends. A
       remaining fault is listed: the ends of two exports are compared by
       timebase value, so a backward jump between them could name the
       earlier end. The later end is now chosen on the internal counter
       (msv_cmd_exports).
     - msv_cmd unit test ``wb jump`` (fails on the old RTL), top-level
       test ``drain_jump`` (forward and backward jumps inside a stopped
       Gram drain).
   * - R2-5
     - WRITE_ALLOW written while a job is in flight: its export end could
       be read with either value.
     - medium
     - WRITE_ALLOW and PREFETCH_ALLOW are read by each job when its
       admission check begins, in the cycle after its selection, and the
       reservation keeps that end.
     - msv_cmd unit test ``write allow in flight``, top-level test
       ``write_allow_change``. msv_cmd unit test ``write allow at
       check`` writes it in every cycle of one check.
   * - R2-6
     - A stopped export that ends before the deadline: DEADLINE_MISS could
       be read as set, because the results were never all written.
     - medium
     - DEADLINE_MISS is set when the job ran and wb_time is later than
       deadline_time. A stopped export reports WRITE_OVERRUN alone.
     - msv_cmd unit tests ``wb deadline`` (wb_time equal to and one after
       deadline_time) and ``stop deadline``, top-level test
       ``overrun_deadline`` (the stopped case).
   * - R2-7
     - The last write response arrives exactly at the reservation end F.
     - medium
     - The export is complete when its last response arrives in cycle
       F − 3 or earlier, because the response takes three cycles to reach
       the reservation. A later one sets WRITE_OVERRUN.
     - msv_cmd unit test ``response boundary`` (last response at F − 3
       complete, at F − 2 WRITE_OVERRUN with wb_time F).
   * - R2-8
     - Ring 0 has no free completion place, so its job B is not a head,
       and a later-released job C of ring 1 is admitted first. B is then
       rejected although firmware kept fewer than eight jobs without a
       record.
     - medium
     - The firmware rule also keeps every ring at CRING_SIZE − 1 unread
       records and jobs without a record or fewer.
     - msv_cmd unit tests ``cring full`` and ``place boundary`` for the
       place reservation. The cross-ring order is not tested.
   * - R2-9
     - A higher-priority head becomes known while another ring's
       candidate is checked: re-check of the old candidate or a new
       selection.
     - medium
     - The check is cancelled and selection starts again after the
       one-cycle wait, so the new head can be the candidate.
     - msv_cmd unit test ``higher known`` (the higher head becomes known
       1, 3 and 5 cycles into the check).
   * - R2-10
     - A record response or a CRING_TAIL write frees a ring's slot or
       place in the cycle of a selection.
     - medium
     - A row of the concurrent-events table: the selection goes ahead and
       the ring counts as refilling from the next cycle. A head that
       enters the window is selected in the next cycle.
     - msv_cmd unit test ``refill at selection`` (a CRING_TAIL write and a
       record response swept across the selection cycle).
   * - R2-11
     - ENABLE is cleared while a descriptor read is in flight: the
       descriptor could be taken or dropped.
     - medium
     - It is dropped if ENABLE is clear in any cycle from its fetch
       decision to the cycle after its last beat, even if ENABLE has been
       set again, with no record, no halt and its slot given back. The
       ring then fetches again at DRING_HEAD. The RTL as first written
       looked at ENABLE only when the read landed, so firmware that
       cleared ENABLE, rewrote DRING_HEAD and set ENABLE before the read
       landed got the old descriptor taken and the descriptor at the new
       head skipped without a record (high). msv_cmd_fetch now marks a
       read in flight as stale when ENABLE is low or DRING_HEAD is
       written, and drops it when it lands.
     - msv_cmd unit test ``fetch failures``: the dropped read, DRING_HEAD
       rewritten from 0 to 1 under the read of index 0 (index 1 is the
       only record and DRING_HEAD ends at 2), and ENABLE cleared and set
       under a read (the descriptor is read twice and runs once). The
       msv_cmd_fetch proof of ``make cmd-formal`` checks every head
       register against the same rule.
   * - R2-12
     - A head that lands inside the window: its check cycle was not given,
       so the outcome near the lead limit was unpredictable.
     - medium
     - It is checked 18 cycles after its last read beat, and both figures
       of 18 include the one-cycle wait.
     - msv_cmd unit tests ``landed lead`` (R at PREFETCH_ALLOW + 49, 50
       and 51 after the last read beat), ``lead boundary`` and ``window
       boundary``.
   * - R2-13
     - A slot-relative release fixed at strobe n that lies beyond strobe
       n + 1 could be rejected as a past slot.
     - medium
     - d is evaluated only until the release is known, and a fixed
       release stands.
     - msv_cmd unit test ``fixed release``.
   * - R2-14
     - Whether a rejected head takes an admission sequence number, which
       decides the bank and engine of the next job.
     - medium
     - Only an admitted job takes a sequence number.
     - msv_cmd unit test ``spacing`` (admissions around rejected jobs,
       against a reference model that numbers only admitted jobs).
   * - R2-15
     - A timebase jump in the cycle a candidate passes its check.
     - medium
     - A row of the concurrent-events table: the check is cancelled and
       the head is checked again against the corrected time.
     - msv_cmd unit test ``jump at check`` (backward and forward jumps).
   * - R2-16
     - The owner of the shared operators in the two cycles where an
       iteration's tau lands after the next phase has started.
     - medium
     - The D&C listing states ownership by the phase cycles of the latency
       table, that the solver issues nothing shared after cycle B + 47,
       and that msv_dcvec forms λ_p in cycle 0 of the eigenvector phase.
     - Owner assertions of the msv_dc_lane_ops checker in ``make
       dc-test``, and its lat_dc check of every job.
   * - R2-17
     - The example of an 18-beat Gram export, which no K gives.
     - low
     - The example is a K = 12 export of 20 beats.
     - Not applicable.
   * - R2-18
     - "The lead" in the higher-priority rejection rule was not defined.
     - low
     - The text names the first admission check, which is left out of
       both sides of the comparison.
     - msv_cmd unit test ``what-if lead``.
   * - R2-19
     - "The shortest tree is longer than that at every level" is false at
       l = 3.
     - low
     - The tree of level l (17 l cycles) is longer than B + 10 at every
       level up to K_MAX = 32.
     - Not applicable.

Review of the burst-count drain bound
-------------------------------------

The drain bound of an export bank was changed from 112 cycles per 16 beats
to 112 cycles per write burst, counted from the export's segments and
addresses. The change was reviewed from the requirements and the interface
specification alone. Every burst count that the text gives was recomputed,
and the 112 cycles per burst were checked against the rest of the write
port's description. The text was then corrected where the findings
showed a fault or two readings.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R3-1
     - Gram at K = 1 whose last write response arrives in cycle F − 1.
       One paragraph calls the export complete because its last response
       came before F, another sets WRITE_OVERRUN because it came after
       F − 3, and wb_time is F − 1 or F depending on which is read.
       With deadline_time F − 1 the two readings also differ on
       DEADLINE_MISS.
     - medium
     - The F − 3 rule is the only test for WRITE_OVERRUN, and a flagged
       export ends at the response of the last burst it issued or at F,
       whichever is later.
     - msv_cmd unit test ``response boundary``.
   * - R3-2
     - The example of a K = 12 Gram export that ends 480 cycles after
       stage 1 gave no address. At ``gram_addr`` 0x0FE0 the export
       leaves as three bursts and ends 592 cycles after.
     - low
     - The example names a 4 KB-aligned ``gram_addr``.
     - Not applicable.
   * - R3-3
     - The write port's requesters were not named, so the 112 cycles could
       be read as one requester per export (SIGMA and V apart) or one per
       ready record, which needs more than 112 cycles a round.
     - medium
     - One requester per export bank, SIGMA and V together, and one for
       the records. The order in the round is free. The write queue of
       msv_dma_wr let grants run four bursts ahead of W, so a burst could
       wait behind two bursts of one other bank (124 cycles measured); the
       next burst is now granted on the last beat of the one ahead.
     - msv_dma unit test, share case (six banks and a record kept busy,
       write responses after 10 and 100 cycles, every burst within 112
       cycles, longest 82).
   * - R3-4
     - No limit on outstanding write bursts was given, so the port could
       be read as waiting for each response before the next burst.
       With 16 bursts outstanding and write responses slower than about
       240 cycles, the round of short bursts takes longer than 112 cycles
       (seven 1-beat bursts and a 256-cycle response give about 114).
     - medium
     - The limit is stated and raised from 16 to 32 outstanding write
       bursts, later split into fixed shares per export bank (review of
       the write tracker shares, below).
     - ``make dma-share`` (sweep of the response latency) and the unit
       entry ``dma-share-slow``.
   * - R3-5
     - Which bytes are left unwritten with WSTRB low: only the tail of an
       export's last beat, or the padding after every column.
     - low
     - The padding after every segment is never written.
     - Top-level test ``export_padding`` (canary around and between
       every segment, ci tier on K_MAX 8).
   * - R3-6
     - A segment that starts exactly on a 4 KB boundary has c = 0 under
       "starts c beats before a 4 KB boundary".
     - low
     - c counts to the next boundary after the segment's start.
     - msv_cmd unit test burst-count cases.
   * - R3-7
     - Retire waited for "all write responses" of a stopped export, which
       never come for bursts it did not issue.
     - low
     - A job retires when every requested export has ended.
     - Top-level overrun tests (``overrun_gram`` and the other
       overrun and stall tests): a job with a stopped export retires and
       writes its record.
   * - R3-8
     - WRITE_ALLOW 0xFFFF_FF00 with N = 3 gives D above 2^32, which a
       32-bit sum would wrap to 80 cycles.
     - low
     - The bound is formed at full width and never wraps.
     - msv_cmd unit test ``huge allow``.
   * - R3-9
     - The interval target of 2,500 cycles at M = 64, K = 16, T = 16 with
       export addresses chosen so that every U column crosses a 4 KB
       boundary (33 bursts for int16 U).
     - low
     - The export bank bound is 2,262 cycles in that worst case, below the
       target. The Schedule page gives it.
     - Worked from the schedule table, not run.

Review of the write tracker shares
----------------------------------

The single write tracker of 32 bursts let short bursts of a few banks, or
records, fill it, so that every bank waited for the oldest response and an
export could miss its drain bound with memory inside WRITE_ALLOW. The 32
entries were split into fixed shares, five per export bank and two for
the records, and the Exports section now states the condition under which
the drain bound holds. The first draft of that text was reviewed from the
requirements and the interface specification alone, and the findings
below were fixed in the text, the RTL or the tests.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - The lateness formula ⌊(N − 1)/5⌋ × (R − 448) for slow responses
       contradicted the stop at F and was wrong both ways (U export of
       64 bursts at 560 cycles, five bursts at 560 cycles, one burst at
       400 cycles with WRITE_ALLOW 256).
     - high
     - Formula dropped. An export that misses the condition is stopped
       at F and ends at its last issued burst's response or F, whichever
       is later, by F + 20 + L (at most 21 beats left at F). The U
       export of 64 bursts is the example (ends by F + 580).
     - ``make dma-share`` beyond the limit (responses after 449 to 601
       cycles with WRITE_ALLOW 256, and 449, 560, 600 with WRITE_ALLOW
       449 and 1,000): every export open at its reservation end is
       aborted there by the testbench and must end at the later of F
       and its last response, answered three cycles after that
       response, and by F + 20 + L. Also in ``make dma-test``
       (share limit case at 560 cycles).
   * - W2
     - Every write carries AW ID 0 and responses return in issue order,
       so "a bank waits only for its own responses" was false and the
       scope of "every write response" was open.
     - high
     - One AW ID kept. The condition is on every write response on the
       port, with L measured at the port including the wait behind older
       responses. The text now says that a bank never waits for a
       tracker entry another bank holds.
     - Wording. The unit share test measures L at the port.
   * - W3
     - The condition for the drain bound left out AW and W
       backpressure (Gram at K = 12 with WREADY low for 500 cycles, or a
       10-cycle WREADY stall at WRITE_ALLOW 256).
     - medium
     - The condition, and the sentence on the reset WRITE_ALLOW, require
       ``axi_awready`` and ``axi_wready`` high from the export's request
       to its last response.
     - Wording. Stalled channels that overrun: msv_dma unit test overrun
       cases (AW, W and B stalls).
   * - W4
     - A stopped export's outstanding bursts meet the next export of the
       bank; the text allowed neither their counting against the share
       nor a second share.
     - medium
     - The share belongs to the bank and the old bursts count against
       it. The next export waits for them and can carry WRITE_OVERRUN
       itself. Row added to Concurrent events. The bound's condition
       excludes stopped exports still outstanding at the request.
     - RTL behaviour unchanged: checker assertion a_bank_entries (bank
       count equals the sum over its entries, old and new) and the
       msv_dma unit overrun cases with handover (next export requested
       while the aborted one has bursts in flight). The overrun of the
       next export itself is not provoked by a test.
   * - W5
     - The proof ended at "112 × N + WRITE_ALLOW after the request"
       without the request cycle, while completion needs F − 3.
     - low
     - Request two cycles after the producer's finish, joining the round
       one cycle later (seven at most when three producers finish
       together, since msv_cmd presents requests two cycles apart).
       With E(j) ≤ 112 × j − 12 the last response comes at least two
       cycles ahead of F − 3.
     - The unit share test sets F two cycles before the request is
       taken plus 112 × N (N from the segment rules) plus WRITE_ALLOW and
       requires every export to answer by F up to the limit
       (``make dma-share``, ``make dma-share-slow``, ``make dma-test``).
   * - W6
     - Admission still explained 112 as seven bursts of 16 beats, and
       "turn" meant both 100 and 112 cycles.
     - low
     - Admission gives the reason for 112 once (one turn of 100 and a
       share wait of 450 within five bursts' 560). A turn is 100 cycles
       everywhere.
     - Wording.
   * - W7
     - The share limit could not be checked from the port: it counted
       from "address issued", so a granted burst waiting on AWREADY was
       undefined.
     - low
     - An entry is held from the cycle after the grant through the cycle
       after the response handshake. RTL (msv_dma_wsched) and checker
       (a_bank_share, a_bank_entries, a_share_sum) count from the grant.
       AWID stays 0 (W2), so the testbench tells banks apart by address
       region and counts from the AW handshake, which never exceeds the
       count from the grant.
     - Checker assertions in every msv_dma unit run (``make dma-test``).
   * - W8
     - ``make dma-share`` covered 11 to 401 cycles only, neither the
       limit nor beyond it nor WRITE_ALLOW above 448.
     - low
     - Range 11 to 601 cycles plus 448 and 449, and three latencies
       beyond the limit with WRITE_ALLOW 449 and 1,000. Beyond the limit
       the test checks the end rule and bound of W1.
     - ``make dma-share``.
   * - W9
     - R meant both the release and the response latency.
     - low
     - The response latency is L.
     - Wording.
   * - W10
     - The cycle of the export's request and of joining the round, and
       the event from which the two data-path cycles count, were not
       given.
     - low
     - Given in Exports (request at finish + 2, join at + 3, at most + 7;
       the two cycles follow the grant).
     - As W5.
   * - W11
     - Open wording: which responses the condition covers, the end for
       WRITE_ALLOW < L ≤ 448, and how many beats are in flight at F.
     - low
     - All responses on the port (W2). Any miss of the condition leads
       to the stop rule (W1). At most 21 beats are left at F.
     - As W1.

A second review of the corrected text, again from the requirements and the
interface specification alone, checked the answers to W1 to W11 and worked
the stop at F, the turn and the register reads of a check through cycle by
cycle. Its findings were fixed in the text, in msv_cmd_admit (V5) and in
the write port unit tests.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - SV1 gets its second burst in J − 1 while its burst ahead is still
       in the data path, U0 joins at J, and four more banks and the
       records rejoin at J to J + 4. U0's first burst ends 102 cycles
       after its join, beyond the stated turn of 100, and E(1) ≤ 100
       fails.
     - medium
     - The turn is taken from the RTL pipeline: at most 98 cycles from
       the previous burst's last beat while the requester stays in the
       round, and 102 from a join (an idle port needs 100, a busy one
       can hold 21 beats granted before the join, the whole burst among
       them counting as one of the five). E(1) = 102, E(j) = max(E(j −
       1) + 98, E(j − 5) + 552), E(5k + r) = 98r + 4 + 552k ≤ 112j − 10,
       so the last response comes by F − 3 with no further margin. The
       Admission text says 552 of the 560 cycles.
     - ``make dma-share`` now checks every burst against 102 cycles from
       a join (103 from the request), 98 from the previous last beat,
       burst j against E(j) and each export end against E(N) + L + 3.
   * - V2
     - A burst granted in F − 1 has its address handshake in F or later.
       Whether it is issued, which strobes its beats carry and how late
       the export ends with AWREADY low were not stated, and
       "outstanding" was no longer defined.
     - medium
     - Stated from the RTL: every burst granted before F is issued
       (AWVALID is never withdrawn), every beat of the export read from
       the export buffer in F or later has WSTRB low, so a burst granted
       in F − 1 is written whole with WSTRB low, and the end is F + 20 +
       L with AWREADY and WREADY high from F on, later by any stall
       after F. A burst is outstanding from its grant to its response
       handshake. No data fault found: the stop is taken per export
       place at the buffer read, and a place is freed only after all
       write responses of its bursts.
     - Unit test ``abort_after_grant`` (``make dma-test``): a U export
       stopped in the cycle after the grant of its third burst, with
       AWREADY high and held low for 40 cycles, checks that the burst is
       issued, that all its beats carry WSTRB low, that none of its
       bytes is written and that no buffer read follows the stop. The
       ``overrun`` cases cover the other stop points.
   * - V3
     - A stopped export after a backward timebase jump: "whichever is
       later" could be read on the timebase, and a jump in F itself was
       not covered.
     - medium
     - The end is the later in cycles, wb_time is the timebase of the
       end cycle and can be below finish_time, and a jump from the cycle
       after the finish up to the end cycle, F included, counts.
     - Text only. Not run.
   * - V4
     - TIMEBASE_JUMP for a job whose exports have ended but whose record
       waits, and a slot-relative release after admission across a jump,
       were undefined.
     - medium
     - Stated from msv_cmd_jobs and msv_cmd_fetch: in flight
       from the cycle after the stage 1 start to the cycle before the
       record is formed, a jump in the release cycle gives outcome
       TIMEBASE_JUMP, and the jump correction applies to slot-relative
       releases only until admission, after which release_time and
       deadline_time stay as admitted.
     - Top-level test ``inflight_jump``: a jump onto the release cycle,
       one in the cycle after a start, and one after a job without
       exports finished behind an older job's draining export. Top-level
       test ``slot_jump_admitted``: slot-relative jobs admitted before a
       jump, one not started (TIMEBASE_JUMP, release as admitted) and one
       in flight (DEADLINE_MISS against its deadline_time as admitted).
   * - V5
     - The higher-priority comparison reads PREFETCH_ALLOW and
       WRITE_ALLOW in a later cycle than the candidate, so a register
       write during the check can reject a candidate that the values of
       S + 1 would admit.
     - medium
     - msv_cmd_admit holds the values that the candidate reads in S + 1,
       and every higher head of the same check is computed with them. A
       restarted check reads the registers again.
     - ``make cmd-test`` and ``make cmd-formal`` on the change. No case
       writes a register between the candidate's and a higher head's
       computation.
   * - V6
     - A stop at F before deadline_time with a late last response read
       as no DEADLINE_MISS.
     - low
     - Further rules: a stopped export counts with its end, the later of
       F and its last granted burst's response.
     - Text only.
   * - V7
     - The Concurrent events row missed exports whose last response came
       in F − 2 or F − 1.
     - low
     - "Every export not complete by F − 3 is stopped in that cycle".
     - Text only.
   * - V8
     - The request cycle for finishes one cycle apart was not given.
     - low
     - Stated from msv_cmd_exports: the lowest pending kind
       is presented first, never twice in the cycle it is presented, so
       U at t and GRAM at t + 1 are requested in t + 2 and t + 3, GRAM
       at t and U at t + 1 in t + 2 and t + 4.
     - Top-level test ``request_order``, against the first AW of each
       kind alone. With U at t and GRAM at t + 1 both join in t + 4, so
       only the first of their AWs is checked there. ``column_first``
       checks every handshake of that pair against the join of the X11
       fix.
   * - W7 (again)
     - The bank of a burst is not visible at the port, so overlapping
       export areas of concurrent jobs cannot be told apart.
     - low
     - Order not fixed. The text says why (the round follows the eight
       export places), that every bound holds for any order, and what a
       testbench may rely on (segment order within an export, grant
       order on AW, W and B in AW order, at most one burst of any other
       requester between two bursts of one that stays in the round).
     - Text only.
   * - W8 (again)
     - ``make dma-share`` left out WRITE_ALLOW above 448 and AW and W
       stalls.
     - low
     - WRITE_ALLOW 449 and 1,000 were already in the target. AW and W
       ready in half of the cycles now run at responses of 100 and 448
       cycles for all three burst modes, checking answers, shares and
       export ends (turns and the drain bound do not apply there, and
       the share test checks no data).
     - ``make dma-share``.

Review of the exact drain bound and the stopped export's share
--------------------------------------------------------------

The drain bound only held while every write response came within 448
cycles, so a WRITE_ALLOW above 448 bought less than its value, and the
bursts of a stopped export kept its bank's write share, so the next
export of the bank could overrun for its predecessor's late writes. The
bound now books the allowance above 448 again for every full share of five
bursts behind the first five, and a stopped export gives its share back at
the stop. The changed Admission and Exports sections were reviewed from
the requirements and the interface and pipeline specifications alone
(X1 to X10). The first rows are the faults that the change fixes.

Once the schedule calculator took 14 cycles a head, the Admission section
with its new check and decision cycles was reviewed again from the
requirements and the specification alone. Its findings are the rows from
Y1 on.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - WRITE_ALLOW 1,000 and every response after 999 cycles: a U export
       of 64 bursts waits about 550 cycles more per share of five bursts
       than the 112 cycles a burst books, and overruns with memory inside
       its allowance.
     - medium
     - D = 112 × N + WRITE_ALLOW + ⌊(N − 1)/5⌋ × max(0, WRITE_ALLOW −
       448) (msv_cmd_calc). Every 32-bit value of WRITE_ALLOW is legal.
     - msv_cmd unit test ``calc bursts`` (D at WRITE_ALLOW 0, 448, 449
       and 0xFFFF_FFFF for 5, 6, 14 and 64 bursts, values worked by hand)
       and ``calc sweep`` (one job in eight with a full 32-bit
       allowance). ``make dma-share`` with WRITE_ALLOW 448, 449 and 1,000
       and responses after 449, 560, 600 and 1,000 cycles: no export
       stops while its responses come within WRITE_ALLOW.
   * - F2
     - A stopped export with five bursts outstanding, responses 700
       cycles late: the next export of its bank cannot issue a burst
       until they return, and can carry WRITE_OVERRUN although its own
       memory answers in 10 cycles.
     - medium
     - The stopped export gives its bank's share back in the cycle of the
       stop, and its bursts are tracked outside the shares
       (msv_dma_wsched). The write tracker holds 42 bursts, five for
       each of the eight export places and two for the records. What
       remains is specified: the response order and the place that the
       stopped export holds.
     - msv_dma unit test ``stopped share`` (U and SIGMA and V): five
       bursts of the new export issued while the stopped export holds
       five, ten outstanding on the bank, the new export complete by its
       reservation end. It fails on the old RTL. Checker assertions
       a_bank_entries and a_share_sum count the stopped bursts apart.
   * - F3
     - A backward timebase jump between the ends of two exports of one
       job could name the earlier end.
     - medium
     - Already fixed by the choice on the internal counter
       (msv_cmd_exports), which R2-4 describes. The Exports section now
       says that the export ending last in cycles gives wb_time.
     - msv_cmd unit test ``wb jump``, with two new cases: both exports
       end on a write response with the jump between them, and the jump
       falls in the cycle after the last B handshake, while the response
       is still on its way.
   * - F4
     - PREFETCH_ALLOW written between the candidate's computation and a
       higher-priority head's (V5) had no test.
     - low
     - None needed.
     - msv_cmd unit test ``allowance between heads``: writes at e + 1
       (read by the candidate, which is then a conflict) and at e + 2,
       e + 5 and e + 7 (no effect, the candidate runs).
   * - F5
     - The turn bounds of 102 and 98 cycles were never reached by
       ``make dma-share`` (longest turn 82).
     - low
     - They cannot be reached. A SIGMA or V burst has at most 8 beats,
       so the longest turns are 86 cycles from a join and 82 after a
       burst. The Exports section says so and keeps 102 and 98 for the
       drain bound.
     - ``make dma-share`` and ``make dma-test`` check every turn against
       86 and 82 cycles. The longest turn after a burst in the share runs
       is 82 cycles, and the join run behind the longest backlog that W
       at full rate leaves (two queued beats) measures 84.
   * - F6
     - The matrix-vector reads of the Householder store enabled every
       lane bank, also lanes at or below the step and at or above K.
     - low
     - A matrix-vector row reads only the lanes of the trailing block,
       the ones the lane tree takes (msv_hh).
     - ``make hh-test-k8``, ``hh-test-k16`` and ``hh-test-k32`` with
       dumps byte-identical to the old RTL.
   * - X1
     - The three-stopped-exports row let a request wait with only three
       of eight places held.
     - medium
     - A request waits only while all eight places are held, the requests
       behind it wait too, and the request and join cycles hold only with
       a free place.
     - Top-level test ``place_wait``: eight stopped exports hold every
       place with 40 bursts outstanding, and the requests of a ninth job
       send nothing until a place frees.
   * - X2
     - Two rows disagreed on whether a stopped predecessor can make the
       next export overrun through the place it holds.
     - medium
     - The row names the whole condition (a place, the ready signals, its
       own L), and Exports names both ways a stopped export delays the
       next.
     - Text.
   * - X3
     - No cycle was given in which a stopped export without a granted
       burst, or a request still waiting at its F, gives up its place.
     - medium
     - Stated from msv_cmd_exports and msv_dma_wsched: F + 2 for an
       export without a granted burst. A waiting request is flagged and
       ends at F, takes the next place, is stopped in the next cycle and
       frees the place two cycles later.
     - Top-level test ``place_wait`` (second round) for a request still
       waiting at its F: no burst, WRITE_OVERRUN, and the next request's
       first AW three cycles later than the place that freed. An export
       without a granted burst stopped at F with no request waiting (F +
       2) is reached by ``overrun_jump``, whose victims end at F, but the
       cycle of that place is not measured.
   * - X4
     - The cycle in which a place frees was given as a lower bound only.
     - medium
     - The third cycle after the last response, and a request presented
       then takes it. Exports that end without a response after F go
       after those that answer in the same cycle.
     - Top-level test ``place_wait``: a waiting request takes the place
       in the third cycle after the last response of the holder, measured
       through its first AW against a lone export of its kind. The order
       of exports that answer in one cycle is not simulated.
   * - X5
     - The order of requests once the presented one waits for a place was
       open.
     - medium
     - A presented request stays presented until taken, so it goes before
       any later one. The drain bound needs no place wait from the
       producer's finish to the request.
     - Text, from msv_cmd_exports.
   * - X6
     - The condition named the WRITE_ALLOW register, not the value the
       job read at its check.
     - medium
     - The job's own value, and both claims need every job admitted with
       it.
     - Text. msv_cmd unit test ``write allow in flight`` covers the value
       a job keeps.
   * - X7
     - Width of WRITE_ALLOW, of D and of the counter were not given.
     - medium
     - WRITE_ALLOW bits 31:0, D formed with 40 bits, a 64-bit internal
       counter.
     - msv_cmd unit test ``calc bursts`` at 0xFFFF_FFFF.
   * - X8
     - wb_time was given as finish plus D also for a stopped export that
       ends on a later response.
     - medium
     - The timebase of the last response's cycle for an end after F.
     - msv_cmd unit test ``response boundary`` and the overrun tests.
   * - X9
     - The read window of a stopped export (up to F + 20) seemed to
       overlap the next producer's writes from F.
     - medium
     - No fault. msv_dma reads a bank only up to F − 1 and sends later
       beats of a stopped export with zero data and WSTRB low. Pipeline,
       section Buffers between stages, says so.
     - msv_dma checker (every beat read from a bank is read for its
       owner, none after its abort) and unit test ``abort_after_grant``.
   * - X10
     - ``make dma-share`` did not cover the new rules.
     - medium
     - Runs added as in F1, F2 and F5.
     - ``make dma-share``, ``make dma-test``. Place waits and more than
       32 write bursts outstanding at the port are provoked by the
       top-level test ``place_wait`` only.
   * - X11
     - A lone U export in FP32 is issued one cycle later after its
       producer's finish than a lone Gram export, which the text did not
       give.
     - low
     - Fixed in msv_dma_wsched. An export without a head segment (U in
       FP32, V without Σ) now sets up its first column in the cycle in
       which the request is taken, so every export joins the round in
       the next cycle and at most seven cycles after its finish. The
       text lost its eight-cycle case and the one-cycle miss at N = 1.
       That miss was against the bound's turn of 102 cycles only. The
       port reaches at most 86 from a join, so the old RTL still had 15
       cycles in hand and no export was stopped by it.
     - Checker assertion ``a_entry_has_burst`` (an open export entry
       always has a burst to send) and the unit run ``first_segment``
       (``make dma-test``, ``make dma-share``). Both fail on the old RTL,
       on the join of U FP32 and V without Σ one cycle late and on their
       address one cycle behind Gram and Σ alone. The runs behind a
       backlog with responses after exactly WRITE_ALLOW and WRITE_ALLOW
       + 1 cycles complete on both RTLs. Top-level ``column_first``
       (written from the text of the fix) fails on the old RTL and
       passes on the new, and ``request_order`` now expects a lone U
       export and a lone Gram export to send their first address
       equally late.
   * - X12
     - Top-level test ``overrun_jump`` keeps its victim from any grant
       before F through the predecessor's bursts in the bank's share,
       which the new rule no longer allows, and fails with "the victim's
       export issued a burst".
     - low
     - The test premise, not the RTL, is at fault. The victim can be held
       back by its own share (hold the responses of its own first five
       bursts) or by AWREADY.
     - ``overrun_jump`` now holds WREADY low from the first release of a
       round until after both jumps, so the first granted burst blocks
       every later grant. It passes on K_MAX 8 and 16.
   * - G1
     - The gate-level check of the msv_dma netlist from X (K_MAX 8) left
       ``axi_arid``, ``axi_araddr``, ``axi_arlen``, ``axi_awaddr``,
       ``axi_awlen``, ``axi_wdata``, ``axi_wstrb`` and ``axi_wlast`` X
       until their first burst.
     - medium
     - The AR payload flops are reset, and the AW and W payloads are held
       at zero while their queue is empty (msv_dma_rd, msv_dma_wr).
     - ``make dma-test`` (K_MAX 8) and ``make dma-share`` on the change.
       The gate-level reset check of the K_MAX 8 netlist was run again
       afterwards on commit bd0472a and passes (``make gate-unit
       UNIT=msv_dma``, synthesis README, section Gate-level simulation).

Review of the column-first join, the multi-cycle calculator and K_MAX 4
-----------------------------------------------------------------------

Three changes were reviewed together from the requirements and the
interface, schedule, pipeline and back-transformation specifications
alone: every export joins the write port one cycle after its request is
taken, the schedule calculator takes 14 cycles a head, and the K_MAX 4
build with its table values and the rejection of unsupported builds.
The reviewer recomputed the drain bound margins, the decision times and
the table values and found the figures consistent with each other, and
reported the faults below.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Y1
     - PREFETCH_ALLOW 10, rings 0 to 2 each holding a head about 5,000
       cycles ahead that passes both sides of the comparison, and a ring 3
       head that lands with R = b + 60 (b its last read beat), the smallest
       lead the text allowed. It is checked at b + 18 with
       PREFETCH_ALLOW + 32 cycles to go, so it passes, but it is decided at
       b + 65, five cycles after its release, for which no outcome is
       given. Any PREFETCH_ALLOW from 0 to 14 does this, and a larger one
       loses up to 15 cycles of its prefetch.
     - high
     - The first check asks for PREFETCH_ALLOW + 79 cycles of lead
       (msv_cmd_calc). The decision comes at most 47 cycles after the
       check, so PREFETCH_ALLOW + 32 cycles are left at the decision. We
       took one fixed margin rather than one that grows with the compared
       heads, so the calculator needs no head count and each derived limit
       stays one figure. The smallest ADMIT_WINDOW is now
       PREFETCH_ALLOW + 95, and the smallest current-slot offset and
       landing lead PREFETCH_ALLOW + 97.
     - Checker assertion in msv_cmd_chk and the ``admit admit`` proof: an
       admitted job's release lies at least PREFETCH_ALLOW + 32 cycles
       after its decision. msv_cmd unit test ``landed lead behind three
       heads``, PREFETCH_ALLOW 0 to 15 with R at b + PREFETCH_ALLOW + 50
       and + 96 (rejected) and + 97 (admitted). The lead, window, landed
       lead and random stream tests take the new figure. The top-level
       test ``read_interleave`` had ADMIT_WINDOW = PREFETCH_ALLOW + 60 and
       now uses + 107, and the top-level testbench places its earliest
       releases PREFETCH_ALLOW + 79 + 600 cycles ahead. On the old RTL the
       new case fails: a lead of PREFETCH_ALLOW + 50 is admitted and its
       record never comes, and + 96 is admitted. With the new checkers the
       old RTL stops at the first admission with less than
       PREFETCH_ALLOW + 79 cycles at its check. A copy of the new RTL with
       the old margin of 32 fails the decision assertion of ``admit
       admit`` alone, at step 18. On the new RTL ``make cmd-test``,
       ``make cmd-formal`` and the K_MAX 8 top-level runs ``single``,
       ``rings``, ``slot_release``, ``s1_conflict``, ``release_busy``,
       ``late_input``, ``random`` and ``read_interleave`` pass.
   * - Y2
     - TRUNC_FRAC was captured "at admission", which names no cycle of the
       62 between selection and decision. The RTL took the value of the
       decision cycle.
     - medium
     - TRUNC_FRAC is read with PREFETCH_ALLOW and WRITE_ALLOW in the cycle
       after the selection, again by a cancelled check, and in the same
       cycle by a head that never reaches the schedule (msv_cmd_admit).
     - msv_cmd unit test ``trunc frac at selection``: a window head
       selected at e + 1 and a TRUNC_FRAC write at e, e + 1, e + 2, e + 3,
       e + 17 and e + 18, checked at the start of stage 1. The old RTL
       takes the writes at e + 2, e + 3 and e + 17. A cancelled check and
       the heads without a schedule are not simulated.
   * - Y3
     - The decision cycle was not given for a head with a parameter error
       or of a past slot, "two cycles after the last of them" had no
       referent without compared heads, and the 65 cycles had no
       reference cycle.
     - medium
     - Text, matching msv_cmd_admit. An admitted candidate is decided
       2 + 15 × h cycles after its check, a rejected one 1 or 1 + 15 × j
       cycles after it, and a head that never reaches the schedule in the
       second cycle after its selection. The 65 cycles count from the
       last read beat.
     - msv_cmd unit test ``decision time, parameter error``: a head with
       K = 0 that lands while eligible behind three compared heads is
       decided at b + 5, and its ring asks for the next descriptor at
       b + 7. It passes on the old RTL too, because the text now
       describes what msv_cmd_admit did. The decision of a past-slot head
       is not measured.
   * - Y4
     - The K_MAX 16 build gives 6,405 cycles at M = 64, K = 16, T = 16,
       iters = 10, above the requirements' cap of 6,000, and an int16 U
       export whose columns all cross a 4 KB boundary holds its bank
       longer than 2,500 cycles there. The text called the build shipped
       without saying which build the targets bind.
     - high
     - The interface specification (Build parameters) now states that the
       latency and interval targets bind the default build and that the
       other builds publish their tables without a target, as the
       architecture planned (R12).
     - ``make schedule`` (every build's table).
   * - Y5
     - Gram latencies differ between builds that differ only in K_MAX,
       but the build table gave K_MAX as the lane count of msv_hh,
       msv_back and msv_ubuild only, and GRAM_LANES was not defined.
     - medium
     - The build table gives GRAM_LANES = 2 × K_MAX (64 on the default
       build) and LANES for msv_dc too.
     - ``make schedule``, ``make chan-test-gram``.
   * - Y6
     - The msv_cmd unit test sweeps every M, K and T of the default build
       through the calculator, and its proof runs at K_MAX 4. A wrong
       table entry of another build would change only the reservations.
     - medium
     - Not changed. A one-off sweep of every M, K and T through the
       calculator on the K_MAX 8, 16 and M_MAX 32, 64 builds found no
       difference, and the table is built from the same functions at
       elaboration for every build. The sweep is not in the suite, and
       iters is not swept (known issues).
     - The top-level scoreboard checks every finish against the table on
       every build it runs.
   * - Y7
     - The K_MAX 4 value of ``lat_back`` at K = 1 (27 cycles, sort depth
       S = 2) is exercised by no listed test, and the back-transformation
       listing still said "all three K_MAX builds".
     - low
     - The listing names the builds of ``make back-test`` and the stage
       proof at K_MAX 4.
     - ``back latency`` (``make formal``, unbounded, every K and T of
       K_MAX 4).
   * - Y8
     - The join of an export cannot be seen at the ports, and the text
       gave no cycle of a lone export's first address. A design that
       joins a column-first export one cycle late still completes every
       export of the new unit run on time.
     - medium
     - The Exports section gives the first ``axi_awvalid`` of a lone
       export on an idle port four cycles after its producer's finish,
       whatever its kind.
     - Top-level ``column_first`` and ``request_order`` compare the first
       address of lone exports of each kind. An int16 U export has two
       bursts or more and was not added.
   * - Y9
     - The first-segment list named "a row of the Gram matrix" while the
       segment list makes the Gram matrix one segment.
     - low
     - Reworded to "the Gram matrix".
     - Text only.
   * - Y10
     - "A request is not repeated in the cycle in which it is presented"
       does not say which cycle stays empty, and the examples show the
       gap after the taken request.
     - low
     - The Exports section now says that a taken request still counts as
       pending in the cycle in which it is taken, so the next request
       follows at once only when it comes before the taken one in the
       order of kinds and banks.
     - Top-level ``request_order``.
   * - Y11
     - The widths of ADMIT_WINDOW and PREFETCH_ALLOW and of their sums
       were not given, so PREFETCH_ALLOW 0xFFFF_FFF0 plus 32 could be
       read as wrapping to 16.
     - medium
     - Both are bits 31:0, every value is legal, and the window end and
       the lead limits are formed with 64 bits, as msv_cmd_fetch and
       msv_cmd_calc already did. No head is admitted while ADMIT_WINDOW is
       less than PREFETCH_ALLOW + 95.
     - msv_cmd unit test ``top allowance``, ADMIT_WINDOW 0xFFFF_FFFF: a
       window head is admitted with PREFETCH_ALLOW 0xFFFF_FFA0 (seen by
       its prefetch) and rejected with 0xFFFF_FFA1 and 0xFFFF_FFF0. The
       old RTL admits 0xFFFF_FFA1, because of its margin of 32, and
       rejects 0xFFFF_FFF0, because it already formed the sum with 64
       bits.
   * - Y12
     - ``make elab-reject`` tried K_MAX 12 and M_MAX 48 only, which a
       check for powers of two would also reject.
     - low
     - It now tries K_MAX 2, 12 and 64 and M_MAX 16, 48 and 256, and
       each tool must exit with an error and print msv_top's message.
     - ``make elab``.
   * - Y13
     - It was not said which CI targets use the K_MAX 4 build.
     - low
     - The Build parameters section says that K_MAX 4 is linted and
       elaborated in CI and its stage proofs run in ``make formal``.
     - ``make lint``, ``make elab``, ``make formal``.
   * - Y14
     - "The smallest ADMIT_WINDOW that admits such a head" followed the
       sentence on heads that are eligible when they land, but meant heads
       known before they enter the window.
     - low
     - The sentence names the head known before it entered the window.
     - Text.

Review of the export request hand-over and the bus error interrupt
------------------------------------------------------------------

Two faults of msv_cmd were fixed in the interface first. A request that
waits for a place of the write port past its reservation end keeps its
own job while the next job of the bank finishes its producer, and
BUS_ERROR is set at the capture of each failing burst for every source.
The changed text of the Exports, Interrupts, Bus errors and Concurrent
events sections was reviewed from the requirements and the interface
alone, with jobs of M = K = 4 and T = 1 at 4 KB-aligned addresses on the
default build, and the cases below are the reviewer's. The reviewer
found the order of the waiting request and the new one, the stop of the
old one with no burst, WRITE_OVERRUN, wb_time, the record order and the
capture counts of several failing beats or bursts sound, and checked
neither the RTL nor the schedule figures.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Z1
     - BUS_ERROR is already set and enabled, an export burst gets DECERR
       on B in cycle c, and firmware writes 0x20 to IRQ_STATUS in
       c + 1. Whether the bit stays set depends on the cycle of the
       capture, which the text did not give.
     - medium
     - Bus errors gives the cycle: a burst is taken in the cycle after
       the handshake of its first failing R beat or its failing B
       response, for reads and writes alike. That cycle sets BUS_ERROR,
       the registers read the new values one cycle later, and a write of
       1 in that cycle leaves the bit set.
     - Top-level tests ``buserr_irq_pair``, ``buserr_irq_read`` and
       ``buserr_irq_export``, msv_cmd unit test ``bus error strobes``.
   * - Z2
     - Memory never answers. Job 2's U request waits past its F on bank
       U0, job 4's request is held behind it, and job 6 finishes stage 5
       on the same bank after job 4's F. The text spoke of two requests
       and did not say what happens to job 4's request, which was never
       presented, at its F, so three requests could seem pending.
     - medium
     - A request still held back, never presented, at its own F is
       flagged, ends at F and is not presented. The next producer of
       the bank finishes only after that F, so a bank has at most one
       waiting request past its F and one of the next job behind it.
     - msv_cmd unit test ``export hand-over``, whose dropped mode holds
       the new request behind the waiting one past its own F. The later
       producer on the bank is not run.
   * - Z3
     - The Concurrent events row said the new request is presented after
       the waiting one, not after the waiting one has been taken.
     - low
     - The row says after it has been taken.
     - Text.
   * - Z4
     - "Once per failing burst" read as a count, while Bus errors gives
       one interrupt for a read and a write that fail in one cycle.
     - low
     - The Interrupts row says that two bursts taken in one cycle set
       the bit once.
     - Top-level test ``buserr_irq_pair``, msv_cmd unit test ``bus
       error strobes``.
