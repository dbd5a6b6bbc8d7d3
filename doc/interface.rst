Interface
=========

Massa-SVD is one block, ``msv_top``, with one clock, one reset, an APB4 slave
for its registers, an AXI4 master for all memory traffic, a 64-bit timebase
input with a slot strobe, and one interrupt line. Firmware writes job
descriptors into rings in memory and rings a doorbell. The block fetches the
descriptors, reads each channel H into its channel buffer, runs the job on
its release cycle, writes the requested results back and posts a completion
record into the ring's completion ring.

This page specifies everything that is seen at the ports and registers. The
schedule table is in ``doc/schedule.rst`` and the arithmetic in
``doc/numerics.rst`` and the stage listings.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Description
   * - ``clk``
     - 1
     - in
     - Clock, 333 MHz in the reference flow
   * - ``rst_n``
     - 1
     - in
     - Asynchronous active-low reset, released synchronously inside
   * - ``apb_paddr``
     - 12
     - in
     - APB4 address (byte address, registers are 32-bit aligned)
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - 1
     - in
     - APB4 control
   * - ``apb_pwdata``
     - 32
     - in
     - APB4 write data
   * - ``apb_pstrb``
     - 4
     - in
     - APB4 write strobes, ignored (every write writes all 32 bits)
   * - ``apb_pprot``
     - 3
     - in
     - APB4 protection, ignored
   * - ``apb_prdata``
     - 32
     - out
     - APB4 read data
   * - ``apb_pready``
     - 1
     - out
     - APB4 ready
   * - ``apb_pslverr``
     - 1
     - out
     - APB4 error, for an access to an unmapped address
   * - ``axi_aw*``, ``axi_w*``, ``axi_b*``
     - see below
     - 
     - AXI4 write channels
   * - ``axi_ar*``, ``axi_r*``
     - see below
     - 
     - AXI4 read channels
   * - ``timebase``
     - 64
     - in
     - Timebase, expected to advance by one every cycle
   * - ``slot_strobe``
     - 1
     - in
     - One-cycle pulse at the start of every slot
   * - ``irq``
     - 1
     - out
     - Level interrupt, high while any enabled interrupt status bit is set

The AXI4 master has 4-bit IDs, 64-bit addresses and 256-bit data, with
every signal of AXI4 (``axi_awid``, ``axi_awaddr``, ``axi_awlen``,
``axi_awsize``, ``axi_awburst``, ``axi_awlock``, ``axi_awcache``,
``axi_awprot``, ``axi_awqos``, ``axi_awvalid``, ``axi_awready``,
``axi_wdata``, ``axi_wstrb``, ``axi_wlast``, ``axi_wvalid``,
``axi_wready``, ``axi_bid``, ``axi_bresp``, ``axi_bvalid``, ``axi_bready``
and the same for AR and R).

Build parameters
----------------

Two build parameters size the block. They are set with the defines
``MSV_M_MAX`` and ``MSV_K_MAX``, and the BUILD register reports them
together with the lane count.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Values
     - Meaning
   * - ``M_MAX``
     - 32, 64, 128
     - Largest number of antennas M of a job
   * - ``K_MAX``
     - 4, 8, 16, 32
     - Largest number of layers K of a job, the number of FP lanes
       (LANES) of msv_hh, msv_dc, msv_back and msv_ubuild, and half the
       number of complex MAC lanes of msv_gram (GRAM_LANES = 2 × K_MAX, 64
       on the default build)

msv_top stops elaboration with a ``$fatal`` for any other value, and
slang, Verilator and Yosys all stop there (``make elab-reject`` checks
K_MAX 2, 12 and 64 and M_MAX 16, 48 and 256, and that each tool prints the
message of msv_top). Each tested build has a file list in
``rtl/builds``.

.. list-table::
   :header-rows: 1

   * - Build
     - M_MAX
     - K_MAX
     - Status
   * - ``default``
     - 128
     - 32
     - shipped
   * - ``k16``
     - 128
     - 16
     - shipped
   * - ``k8``
     - 128
     - 8
     - shipped
   * - ``m64``
     - 64
     - 32
     - shipped
   * - ``m32``
     - 32
     - 32
     - shipped
   * - ``k4``
     - 32
     - 4
     - verification build, not shipped

The shipped builds cover K_MAX 8 to 32 and M_MAX 32 to 128, the tested
range of the block. They are linted, elaborated and run in
the ``ci`` tier of the regression. The K_MAX 4 build meets its own schedule
table and is where the stage latency proofs and the first end-to-end runs
are made. It is linted and elaborated in CI like the shipped builds, its
stage latency proofs run in ``make formal``, and its top-level runs are
in the ``full`` tier only. It is neither synthesized nor measured for
coverage. The other combinations of the values above elaborate but are
not tested.

The latency and interval targets of the requirements bind the default
build. Every other build publishes its own table in
``doc/schedule_table.rst`` without a target. Fewer lanes take longer, so
K_MAX 16 gives 6,405 cycles at M = 64, K = 16, T = 16, iters = 10, where
the default build gives 5,843.

Clock and reset
---------------

There is one clock domain. The timebase and the slot strobe are
synchronous to ``clk``. ``rst_n`` resets the whole block, and it is also
the reset of the APB and AXI ports, so the interconnect and the memory
behind the AXI port must be reset together with the block, as AXI requires
of a shared ARESETn. A reset aborts every job and every transfer without a
record.

The reset is released through a two-flop synchronizer, so the block leaves
reset two cycles after ``rst_n`` rises. While the internal reset is
asserted, ``apb_pready`` is low and every AXI VALID and READY output is
low. The ready outputs are registered and rise one cycle after the
internal reset ends. With ``rst_n`` rising in cycle c, ``apb_pready``,
``axi_rready`` and ``axi_bready`` are first high in cycle c + 3. An APB
access that starts in the first cycle after ``rst_n`` rises therefore
waits for ``apb_pready`` and then completes normally. No port accepts a
transfer while the logic behind it is in reset.

After reset every ring is disabled, every register holds the reset value
in the register table, and no job is admitted or in flight.

APB4 slave
----------

Every access completes in its access phase with ``apb_pready`` high (no
wait states), except that an access after reset waits for ``apb_pready``
to rise (section Clock and reset). Reads of reserved bits return zero and
writes to them are ignored. An access to an address outside the map below
completes with ``apb_pslverr`` high, reads zero and changes nothing. A
write to a read-only register is ignored without an error.

AXI4 master
-----------

Every burst is INCR with ``axsize`` 5 (32 bytes a beat), ``axlock`` 0,
``axcache`` 0b0011, ``axprot`` 0b000 and ``axqos`` 0. No burst crosses a
4 KB boundary. All addresses are multiples of 32 bytes.

.. list-table::
   :header-rows: 1

   * - Traffic
     - ID
     - Bursts
   * - Descriptor fetch
     - AR ID 0
     - One 2-beat burst at ``DRING_BASE + 64 × head``
   * - Channel read (prefetch)
     - AR ID 1
     - One burst of ⌈K/8⌉ beats per row, at ``in_addr + m × in_stride``,
       split in two where the row crosses a 4 KB boundary
   * - Exports and records
     - AW ID 0
     - Bursts of at most 16 beats

At most 16 read bursts and 42 write bursts are outstanding, the write
bursts in fixed shares per export bank and bursts of stopped exports
(section Exports). Responses of
one ID return in order as AXI requires, and the block relies on it. Read data of the two IDs
may interleave beat by beat. The block always accepts read data and write
responses (``axi_rready`` and ``axi_bready`` are high outside reset). Write data of a burst follows its address in
order, with no interleaving. WSTRB is low for bytes of a beat that lie
beyond the end of a segment of an export (section Exports), so the
padding after a column is never written. A response other
than OKAY is a bus error.

Registers
---------

The register map has a global block at 0x000 and four ring blocks at
0x100, 0x140, 0x180 and 0x1C0 (ring r at ``0x100 + 0x40 × r``). The C
header ``sw/msv_regs.h`` gives the same map. The access codes are RO
(read-only), RW (read and write), W1C (writing 1 clears the bit) and WC
(a write of any value clears the register, and a read leaves it as it
is).

.. list-table:: Global registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - RO
     - 0x4D535644
     - Block identifier
   * - 0x004
     - BUILD
     - RO
     - build
     - K_MAX in bits 7:0, M_MAX in 15:8, LANES in 23:16, version 1 in 31:24
   * - 0x008
     - STATUS
     - RO
     - 0x1
     - Bit 0 IDLE (no job taken, admitted or in flight), bits 7:4 HALTED
       of rings 0 to 3
   * - 0x010
     - ADMIT_WINDOW
     - RW
     - 8192
     - A head becomes eligible when its release is at most this many
       cycles ahead, bits 31:0. Every value is legal and reads back as
       written. The window end is formed with 64 bits on the timebase, so
       it never wraps. No head is admitted while it is less than
       PREFETCH_ALLOW + 95 (section Admission)
   * - 0x014
     - PREFETCH_ALLOW
     - RW
     - 1024
     - Cycles reserved for the channel prefetch before the release, bits
       31:0, read by each job when its admission check begins. Every value
       is legal and reads back as written. It is subtracted from the
       64-bit release together with the lead margin of section Admission,
       so the sum never wraps (0xFFFF_FFF0 + 79 is 0x1_0000_003F cycles)
   * - 0x018
     - WRITE_ALLOW
     - RW
     - 256
     - Write-latency allowance of every export drain bound (section
       Admission), bits 31:0, read by each job when its admission check
       begins. Every value is legal and reads back as written. The bound
       is formed with 40 bits and added to the 64-bit internal cycle
       counter, so it never wraps
   * - 0x01C
     - TRUNC_FRAC
     - RW
     - 0
     - FP32 truncation fraction of σ_max, read by each job with
       PREFETCH_ALLOW and WRITE_ALLOW in the cycle after its selection
       (section Admission)
   * - 0x020
     - IRQ_STATUS
     - W1C
     - 0
     - Interrupt status, see below
   * - 0x024
     - IRQ_ENABLE
     - RW
     - 0
     - Interrupt enables, same bits
   * - 0x028
     - TIMEBASE_LO
     - RO
     - 
     - Timebase bits 31:0 in the access phase of the read. The read
       latches bits 63:32 of the same cycle for TIMEBASE_HI
   * - 0x02C
     - TIMEBASE_HI
     - RO
     - 0
     - Timebase bits 63:32 latched by the last TIMEBASE_LO read
   * - 0x030
     - SLOT_COUNT
     - RO
     - 0
     - Number of slot strobes since reset
   * - 0x038, 0x03C
     - SLOT_TIME_LO, HI
     - RO
     - 0
     - Timebase at the latest slot strobe, corrected by every later jump
   * - 0x040, 0x044
     - TBJUMP_OLD_LO, HI
     - RO
     - 0
     - Expected timebase value at the latest discontinuity
   * - 0x048, 0x04C
     - TBJUMP_NEW_LO, HI
     - RO
     - 0
     - Timebase value seen at the latest discontinuity
   * - 0x050, 0x054
     - BUSERR_ADDR_LO, HI
     - RO
     - 0
     - Burst address of the latest bus error
   * - 0x058
     - BUSERR_INFO
     - RO
     - 0
     - Latest bus error: source in bits 1:0 (0 descriptor read, 1 channel
       read, 2 export write, 3 record write), ring in 3:2, response in
       5:4, bit 31 set once any error was captured. The ring is that of
       the descriptor, or of the job whose channel, export or record the
       burst carried. A burst is captured once, at its first beat or
       response that is not OKAY. See "Bus errors" for two errors in one
       cycle.
   * - 0x060
     - CNT_JOBS
     - WC
     - 0
     - Jobs that started and retired
   * - 0x064
     - CNT_DEADLINE_MISS
     - WC
     - 0
     - Records with DEADLINE_MISS
   * - 0x068
     - CNT_RELEASE_CONFLICT
     - WC
     - 0
     - Records with RELEASE_CONFLICT or LATE_INPUT
   * - 0x06C
     - CNT_DEFLATIONS
     - WC
     - 0
     - Sum of the deflation counts of the jobs that ran
   * - 0x070
     - CNT_TRUNCATIONS
     - WC
     - 0
     - Sum over the jobs that ran of T minus the kept rank

The counters are 32 bits and wrap at 2^32. An event in the same cycle as
the clearing write is counted after the clear, so no event is lost.

.. list-table:: Ring registers (offset from the ring block)
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x00, 0x04
     - DRING_BASE_LO, HI
     - RW
     - 0
     - Descriptor ring base, 64-byte aligned (bits 5:0 read zero)
   * - 0x08
     - DRING_SIZE
     - RW
     - 0
     - Entries in the descriptor ring, 2 to 65535
   * - 0x0C
     - DRING_HEAD
     - RW
     - 0
     - Index of the next descriptor the block takes
   * - 0x10
     - DRING_TAIL
     - RW
     - 0
     - Doorbell. Index one past the last descriptor written by software
   * - 0x14, 0x18
     - CRING_BASE_LO, HI
     - RW
     - 0
     - Completion ring base, 64-byte aligned (bits 5:0 read zero)
   * - 0x1C
     - CRING_SIZE
     - RW
     - 0
     - Entries in the completion ring, 2 to 65535
   * - 0x20
     - CRING_HEAD
     - RW
     - 0
     - Index of the next record the block writes
   * - 0x24
     - CRING_TAIL
     - RW
     - 0
     - Index of the next record software will read
   * - 0x28
     - RING_CTRL
     - RW
     - 0
     - Bit 0 ENABLE
   * - 0x2C
     - RING_STATUS
     - RO
     - 0
     - Bit 0 HALTED, bits 7:4 error (1 descriptor bus error, 2 malformed
       descriptor), bit 8 PHASE (phase of the next record)

While a ring is enabled, only writes to DRING_TAIL, CRING_TAIL and
RING_CTRL take effect, and writes to its other registers are ignored. While
it is disabled, every RW register of the ring can be written. Clearing
ENABLE stops the ring from taking new descriptors. Jobs already taken still
run and post their records. Setting ENABLE clears HALTED and the error,
sets the phase to 1 and starts fetching at DRING_HEAD.

A descriptor read is dropped if ENABLE of its ring is clear in any cycle
from the cycle after its fetch decision to the cycle after its last read
beat, even if ENABLE has been set again by then. A dropped read is not
taken, produces no record and leaves DRING_HEAD as it is, and the ring
does not halt even if the read failed (the bus error is still captured in
BUSERR_ADDR and BUSERR_INFO). Because DRING_HEAD can only be written while
ENABLE is clear, a read issued before a write of DRING_HEAD is always
dropped. For example, firmware that clears ENABLE while the descriptor at
index 0 is being read, writes 1 to DRING_HEAD and sets ENABLE again gets
no record for index 0, and the ring fetches index 1 next. A ring with a
read to be dropped fetches again at DRING_HEAD once the read has landed.

Interrupts
----------

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - JOB_DONE
     - A record has been written (its write response arrived)
   * - 1
     - DEADLINE_MISS
     - A record carries DEADLINE_MISS
   * - 2
     - RELEASE_CONFLICT
     - A record carries RELEASE_CONFLICT or LATE_INPUT
   * - 3
     - PARAM_ERROR
     - A record carries PARAM_ERROR
   * - 4
     - RING_HALT
     - A ring halted
   * - 5
     - BUS_ERROR
     - BUSERR_ADDR and BUSERR_INFO take a failing burst (section Bus
       errors). Two bursts taken in one cycle set it once
   * - 6
     - RECORD_LOST
     - A record write failed
   * - 7
     - TIMEBASE_JUMP
     - The timebase did not advance by exactly one

``irq`` is registered and is high while ``IRQ_STATUS & IRQ_ENABLE`` is
non-zero. An event that sets a bit in the same cycle as a write of 1 that
clears it leaves the bit set.

Rings
-----

Each ring r has a descriptor ring and a completion ring in memory. Ring 0
has the highest priority. Software writes descriptors at DRING_TAIL and
then advances DRING_TAIL, modulo DRING_SIZE. The ring is empty when
DRING_HEAD equals DRING_TAIL. The block writes records at CRING_HEAD, and
software reads them and advances CRING_TAIL. The completion ring holds at
most CRING_SIZE − 1 records.

The block holds the next descriptor of every enabled, non-empty ring in a
head register. It fetches a descriptor only when it can also reserve a job
slot (eight in all) and a place in the ring's completion ring, counting
unread records and records of jobs already taken. A ring that cannot
reserve them waits without blocking the other rings. A job slot is held
from the descriptor fetch until the write response of the job's record. A
fetch that is not taken (a read error, a malformed descriptor or a dropped
read) gives back its job slot and its completion place, and both can be
reserved again from the second cycle after its last read beat.
DRING_HEAD advances when the descriptor is taken into the head register,
so every descriptor that the block takes produces exactly one record, in
the order taken.

A head register is refilled in ring priority order. A doorbell write that
meets a refill of the same ring is seen by the next fetch decision, so the
order of the two is free and no descriptor is lost or read twice.

Descriptor
----------

A descriptor is 64 bytes, eight little-endian 64-bit words.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Description
   * - 0
     - 31:0
     - tag
     - Copied into the record
   * - 0
     - 39:32
     - m
     - Antennas M
   * - 0
     - 47:40
     - k
     - Layers K
   * - 0
     - 55:48
     - t
     - Rank T of the results
   * - 0
     - 60:56
     - iters
     - Secular iterations per merge level
   * - 1
     - 3:0
     - out_mask
     - Bit 0 SIGMA, bit 1 V, bit 2 U, bit 3 GRAM
   * - 1
     - 4
     - u_int16
     - U export as block-scaled int16 instead of FP32
   * - 1
     - 5
     - slot_rel
     - Release is an offset from the start of slot ``slot_id``
   * - 1
     - 15:8
     - slot_id
     - Low 8 bits of the slot number, when slot_rel is set
   * - 1
     - 63:32
     - deadline
     - Deadline in cycles after the release, 0 for none
   * - 2
     - 63:0
     - release
     - Release timebase value, or offset from the slot time
   * - 3
     - 63:0
     - in_addr
     - Address of row 0 of H
   * - 4
     - 31:0
     - in_stride
     - Bytes from one row of H to the next
   * - 4
     - 63:32
     - u_stride
     - Bytes from one U column to the next
   * - 5
     - 63:0
     - sv_addr
     - Σ and V export address
   * - 6
     - 63:0
     - u_addr
     - U export address
   * - 7
     - 63:0
     - gram_addr
     - Gram export address

Every other bit is reserved and must be zero. A descriptor with a
reserved bit set is malformed. H is M rows of K complex int16 samples,
each sample the real part in its low 16 bits and the imaginary part in its
high 16 bits.

A job is valid when 1 ≤ K ≤ K_MAX, K ≤ M ≤ M_MAX, 1 ≤ T ≤ K,
1 ≤ iters ≤ 31, ``in_addr``, ``in_stride`` and every address of a
requested export are multiples of 32, and ``u_stride`` is a multiple of 32
that is at least the U column size when U is requested. Anything else is a
parameter error.

Job life cycle
--------------

A job is fetched, selected, admitted, prefetched, released and retired.

Selection
  A head is eligible once its release is known and lies at most
  ADMIT_WINDOW cycles ahead of the timebase. An absolute release is known
  when its head lands, in the second cycle after the last read beat of
  the descriptor. A slot-relative release is known when the slot it names
  has begun: with ``d = (slot_id − SLOT_COUNT) mod 256``, the slot is the
  current one when d = 0 (release = SLOT_TIME + offset), a future one when
  1 ≤ d ≤ 127 (the head waits), and a past one when d ≥ 128 (the job is
  rejected with RELEASE_CONFLICT). d is evaluated only until the release
  is known. Once fixed, the release stands even when it lies beyond the
  next strobe. A head that waits for its slot has its release known in
  the second cycle after the strobe of that slot, and a head that lands in
  its current slot in the cycle after it lands. Among the eligible heads
  the one with the earliest release is the candidate, ties going to the
  lower ring number. The candidate is rejected with RELEASE_CONFLICT if a
  higher-priority head whose release is known, eligible or not, passes the
  admission checks below against the reservations as they stand but would
  fail them as the next job admitted after the candidate. The first
  admission check (R at least PREFETCH_ALLOW + 79 cycles ahead) is left
  out of both sides of this comparison, and a higher-priority head with a
  parameter error is not compared.

  No head is selected while any ring refills its head register, because
  the new head may have the earliest release. A ring refills while its
  descriptor read is in flight, and while its head register is empty and
  it could fetch (enabled, not halted, DRING_HEAD different from
  DRING_TAIL, and a job slot and a completion place free). Selection also
  waits in the first cycle of a head that has just arrived or whose
  release has just become known. A ring that cannot reserve a job slot or
  a place does not hold up selection. Its next descriptor is not a head,
  so a job of another ring with a later release can be admitted first,
  and the waiting job is then checked against it. Firmware that relies on
  release order across rings keeps at most eight jobs without a record,
  and in every ring at most CRING_SIZE − 1 unread records and jobs
  without a record together. A head of higher priority than the candidate,
  without a parameter error, whose release becomes known in any cycle
  from the second cycle after the selection up to and including the
  decision cycle cancels the check. A head known in the cycle after the
  selection is compared instead. For example, an admitted candidate with
  no compared head is decided in the 17th cycle after its selection. A
  higher-priority head that waits for its slot therefore cancels that
  check when the strobe comes in the selection cycle or in one of the 15
  cycles after it, and not when the strobe comes in the 16th. Selection
  then starts again after the one-cycle wait, so the new head can become
  the candidate. Any other head that arrives then waits for the next
  selection.

Admission
  The parameters are checked first (PARAM_ERROR). The schedule table then
  gives the start of every stage: stage 1 starts at the release R, and
  stage s+1 starts when stage s finishes. The job is admitted only if all
  of these hold, and is otherwise rejected with RELEASE_CONFLICT:

  * R is at least PREFETCH_ALLOW + 79 cycles ahead of the cycle in which
    the check is made. The decision can come up to 47 cycles after the
    check (see below), so the margin of 79 leaves every admitted job at
    least PREFETCH_ALLOW + 32 cycles between its decision and its release.
    The sum is formed with 64 bits and never wraps. When admission is idle
    and no ring refills, a head that was known before it entered the
    window is selected in the cycle in which the timebase equals
    R − ADMIT_WINDOW + 1 and checked when it equals R − ADMIT_WINDOW + 16,
    and a head of a slot that begins with a strobe is checked when the
    timebase equals SLOT_TIME + 18. A head that is eligible when it lands
    is selected 3 cycles and checked 18 cycles after the last read beat of
    its descriptor. The figures of 18 include the one-cycle wait for a new
    head or a newly known release. The smallest ADMIT_WINDOW that admits a
    head known before it entered the window is therefore
    PREFETCH_ALLOW + 95, and no head at all is admitted with a smaller
    window. The smallest offset of a current-slot head is
    PREFETCH_ALLOW + 97, and a head that lands with R less than
    PREFETCH_ALLOW + 97 cycles after its last read beat is rejected. For
    example, with PREFETCH_ALLOW 10 a head that lands behind three
    compared higher-priority heads needs R ≥ b + 107 (b its last read
    beat). It is checked at b + 18 and decided at b + 65, 42 cycles before
    its release.
  * Every stage starts no earlier than the finish of the previous admitted
    job in that stage. For stage 3 this is the previous job on the same
    D&C engine. Engines alternate in admission order.
  * The job's channel granules are all free by R − PREFETCH_ALLOW. A job
    takes the next ⌈M / (M_MAX/4)⌉ granules of the ring of eight, in
    admission order, and frees them at its scheduled stage 5 finish.
  * Every export bank the job needs is free at the start of its producer
    (stage 1 for GRAM, stage 4 for SIGMA and V, stage 5 for U). The bank is
    the low bit of the admission sequence number. Only an admitted job
    takes a sequence number, so a rejected head changes neither the bank
    nor the engine of the next job.

  The check begins in the cycle after the selection, and the candidate
  reads PREFETCH_ALLOW, WRITE_ALLOW and TRUNC_FRAC in that cycle. A head
  that never reaches the schedule reads TRUNC_FRAC in the same cycle, and
  the job keeps the value it read. A register write
  whose access phase is in the selection cycle or earlier is therefore
  used by the candidate, and a later one is not. For a head selected when
  the timebase equals R − ADMIT_WINDOW + 1, the last write it uses is the
  one in that cycle. Each higher-priority head of the comparison is
  computed after the candidate, one head at a time in ring order, with the
  values that the candidate read, so a register write during the check
  changes no part of it. A check that is cancelled and started again reads
  all three registers again.

  The schedule of one head takes 14 cycles, so the check of the candidate
  is made in the 15th cycle after its selection. Each higher-priority head
  of the comparison then takes 15 cycles, one to start it and 14 for its
  schedule. With h such heads, an admitted candidate is decided
  2 + 15 × h cycles after its check, which is 2 cycles when there is none
  and 47 cycles with all three. A rejected candidate is decided in the
  cycle after the schedule that rejects it, which is 1 cycle after its
  check when its own schedule fails and 1 + 15 × j cycles after its check
  when the j-th compared head rejects it. A head that never reaches the
  schedule is decided in the second cycle after its selection. These are
  a head with a parameter error (PARAM_ERROR), which is selected like any
  other head, and a head of a past slot (RELEASE_CONFLICT), which is
  selected ahead of any release order. When admission is idle and no
  ring refills, a head that is eligible when it lands and is admitted is
  therefore decided 20 + 15 × h cycles after the last read beat of its
  descriptor, 65 cycles after it with all three higher-priority heads
  compared. This is the longest decision of a head that is not cancelled.
  A head that lands with a parameter error while it is eligible is
  decided 5 cycles after its last read beat.
  The decision takes the head out of its head register, and a ring that
  can fetch then requests its next descriptor in the second cycle after
  the decision, unless another ring fetches first. When no other read
  waits for the read address channel and fewer than 16 reads are
  outstanding, its ``axi_arvalid`` rises in the fourth cycle after the
  decision. For a head that is eligible when it lands and is admitted,
  that is 24 + 15 × h cycles after the last read beat of the decided
  head, and 9 cycles after it for a parameter error.

  Every bound is inclusive. A stage, engine or export bank reserved up to
  cycle F can start its next job in cycle F, and a granule freed in cycle
  F can be prefetched into by a job with R − PREFETCH_ALLOW = F.

  An admitted job reserves every stage and engine up to its scheduled
  finish there, its granules, and each export bank it requests from the
  producer's start to the producer's finish plus the drain bound

  ``D = 112 × N + WRITE_ALLOW + ⌊(N − 1)/5⌋ × max(0, WRITE_ALLOW − 448)``

  where N is the number of write bursts that the write port forms for the
  export (section Exports). The 112 cycles a burst cover both waits of the
  write port. A burst ends at most 98 cycles after the burst before it, or
  102 cycles after its bank joins the round. A bank that holds all five of
  its write tracker entries waits for the response of the oldest, and
  rejoins two cycles after it. With responses that come within 448 cycles,
  five consecutive bursts of an export therefore take at most 552 of the
  560 cycles booked for them. A WRITE_ALLOW above 448 allows slower
  responses, and every full share of five bursts then waits up to
  WRITE_ALLOW − 448 cycles longer, which the last term books for every
  burst after the first five, once per five bursts. For example, N = 11
  with WRITE_ALLOW 1,000 gives D = 1,232 + 1,000 + 2 × 552 = 3,336. SIGMA
  and V share one bank, so its N counts the bursts of both that the job
  requests (T = 13 and K = 16 with a 4 KB-aligned ``sv_addr`` give one Σ
  burst and 13 V bursts, N = 14 and D = 1,568 + WRITE_ALLOW at a
  WRITE_ALLOW of 448 or less).
  Reservations are kept on an internal cycle counter, not on the
  timebase.

Prefetch
  Channel reads are requested in admission order. The first row of a job
  follows the last row of the job admitted before it, once the job's
  granules are free. Rows are read in order, at most 16 bursts
  outstanding over all reads.

Release
  The job starts stage 1 in the cycle in which the timebase equals R,
  unless H has not fully landed (LATE_INPUT) or a read of H returned an
  error (INPUT_BUS_ERROR). H has landed when its last read beat is taken
  no later than the cycle in which the timebase equals R − 4. A job whose
  H has not landed then gets LATE_INPUT, also when a read of H has failed,
  and a job whose H has landed with a failed read gets INPUT_BUS_ERROR.
  For example, with K = 4 (one beat a row) and rows returned in order one
  a cycle, a job with M = 8 whose row 0 fails at R − 10 takes its last
  beat at R − 3 and gets LATE_INPUT, and the same job with M = 4 takes it
  at R − 7 and gets INPUT_BUS_ERROR. A job that does not start has its
  unissued rows cancelled, and it retires only after every issued read
  has returned.

Retire
  A job that ran retires when stage 5 has finished it and every requested
  export has ended (section Exports). Records are written in admission
  order over all rings, each to its own ring's completion ring, and
  CRING_HEAD advances when the record's write response arrives. Software
  that sees the head advance therefore sees the record and the exports.

Exports
-------

An export is written as soon as its producing stage finishes: the Gram
matrix after stage 1, Σ and V after stage 4, U after stage 5. The write
port has one requester per export bank (SIGMA and V together are one) and
one for the records, and serves the ready ones round-robin, one burst of
at most 16 beats at a time, so a small export never waits for the whole of
a large one. The data of a burst follows its address one beat a cycle
while ``axi_wready`` is high. The next burst is granted in the cycle in
which the last beat of the burst ahead of it is read from the export
buffer, so W has no idle cycle between bursts. Once a requester has joined
the round, no other requester gets a second burst before it gets one.

A requester joins the round in the cycle in which it has a burst to send
and a free entry of its write tracker share. The write port holds up to
eight exports, one in each of its places, and exports are requested from
it one at a time. The export is requested two cycles after the producer's
finish. When a place is free the write port takes the request in that
cycle, and the export joins the round in the next cycle, whatever its
first segment (the Gram matrix, Σ, the int16 shifts or a column of U or
V), because the write port sets up the first segment in the cycle in
which it takes the request. Requests are presented one a cycle, the
pending one of the lowest kind first (GRAM, then SIGMA and V, then U, and
bank 0 before bank 1 within a kind). A taken request still counts as
pending in the cycle in which it is taken, so the next request is
presented in the following cycle only when it comes before the taken one
in that order, and one cycle later otherwise. A presented request stays presented until
the write port takes it, so a request that waits for a place holds back
every later request, whatever its kind. Producers of several kinds that
finish in one cycle are requested two cycles apart. For finishes one cycle
apart, the later one is requested two cycles after its own finish when it
is of a lower kind (U at t, GRAM at t + 1, requests in t + 2 and t + 3),
and one cycle later otherwise (GRAM at t, U at t + 1, requests in t + 2
and t + 4). When every request finds a free place, an export joins the
round at most seven cycles after its producer's finish. On an idle port
with ``axi_awready`` high, the first ``axi_awvalid`` of a lone export
rises four cycles after its producer's finish, whatever its kind, so a
lone U export in FP32 and a lone Gram export send their first address
equally late (top-level tests ``request_order`` and ``column_first``).

With ``axi_awready`` and ``axi_wready`` high, a requester's burst sends
its last beat at most 98 cycles after the last beat of its previous
burst while the requester stays in the round. These are five 16-beat
bursts of the other export banks, a two-beat record and its own 16 beats,
with no idle cycle on W. From a join the turn is at most 102 cycles. An
idle port needs 100 of them (the grant, two cycles through the data path
for the buffer read and the output queue, and 98 beats). A busy port can
still hold 21 beats granted before the join (the last beat of one burst,
four beats in the output queue and a whole burst granted behind them),
and that whole burst is one of the five, so the last beat is beat 103 on
W counted from the join.

The figures of 98 and 102 take every burst of another bank at 16 beats,
and the drain bound below is built on them. A burst of the SIGMA and V
banks has at most 8 beats, because Σ takes ⌈T/4⌉ beats and a V column
⌈K/4⌉. The turns are therefore at most 82 cycles after a burst (three
16-beat bursts of the Gram and U banks, two 8-beat bursts of the SIGMA and
V banks, the record and its own 16 beats) and at most 86 cycles from a
join (the same with the five beats of the burst ahead still on their
way). With ``axi_wready`` high the output queue does not fill, so fewer
beats of the burst ahead are left at a join. ``make dma-share`` joins an
export behind the longest backlog that the port then builds, and its
first burst ends 84 cycles after the join.

The order of the requesters in the round follows the write port's eight
export places, which exports take as they are requested, so it is not
visible at the port and the bank of a burst is known only from its
address. Every bound in this section holds for any order. A testbench can
rely on these: the bursts of one export are issued in segment order, the
addresses leave in grant order, write data and write responses follow the
order of the addresses, and between two bursts of a requester that stays
in the round every other requester has at most one burst. Exports of
concurrent jobs whose areas overlap therefore cannot be told apart at the
port, and the end of each is then known only within the bounds above.

A burst is outstanding from its grant to the handshake of its write
response. The write tracker has fixed shares: each export bank may hold
five outstanding bursts and the records two. A burst holds an entry of its
requester's share from the cycle after its grant, which comes before its
address handshake, through the cycle after the handshake of its response.
A requester whose whole share is in use therefore leaves the round and
joins it again two cycles after the response of its oldest burst. A bank
never waits for a tracker entry that another bank holds. Every write
carries AW ID 0, however, so responses return in issue order over all
banks, and a slow response also delays the responses of every burst
issued after it. We take the response latency L of a burst from the
handshake of its last beat to the handshake of its response at the port,
including any wait behind older responses.

An export that is stopped at its reservation end (see below) gives its
bank's share back in the cycle of the stop. Its bursts still outstanding
are then tracked outside the shares until their responses arrive, so the
next export of that bank has all five entries from its request. Each of
the write port's eight export places holds at most five outstanding
bursts, so at most 40 export bursts and 42 write bursts in all are
outstanding. A stopped export delays the next export of its bank in two
ways only. A response of the new export that waits behind an older one
counts that wait in its L, like a wait behind any other bank, and the
stopped export holds a place until its responses have arrived.

The place of an export is free in the third cycle after the write
response of its last granted burst, and a request presented in that cycle
takes it. An export stopped at F that never had a burst granted frees its
place in F + 2, and one stopped with bursts still to grant frees it no
earlier than F + 2. The write port answers one export a cycle, and an
export whose end is a write response goes first, so an export that frees
its place without a response after F takes one cycle longer for each
other export that answers in the same cycle. A bank has at most one export
that has not been stopped, so a request waits for a place only while all
eight places are held, which needs three or more stopped exports that
still hold theirs. A request that is still waiting at its own reservation
end F is flagged and ends at F as described below. It stays presented,
takes the next place that frees, and its export is stopped in the next
cycle with no burst granted, so that place is free again two cycles after
the stop. The next job of the same bank can finish its producer while
that request still waits. Its own request is then presented after the
waiting one has been taken, in the order above, and has its own
reservation end, so each of the two exports ends once and with its own
job's data. A request that is still held back, never presented, at its
own F is flagged, ends at F and is not presented at all. The next job of
the bank can finish its producer only after that F, so a bank never has
more than one waiting request past its F and one request of the next job
behind it.

The drain bound holds for an export when no request waits for a place
from its producer's finish until the write port takes its request, and,
from its request until its last response, ``axi_awready`` and
``axi_wready`` are high and the write response of each of its own bursts
arrives with L no larger than the WRITE_ALLOW that its job read at its
admission check. Responses of other exports, stopped ones included, do not
enter the condition except through the wait they add to its own L. Note
that L is at least one cycle, so at WRITE_ALLOW 0 no export has this
guarantee.
Counted from the cycle in which the export joins the round, burst j then
sends its last beat no later than E(j), where E(1) = 102,
E(j) = E(j − 1) + 98 for 2 ≤ j ≤ 5, and
E(j) = max(E(j − 1) + 98, E(j − 5) + 104 + max(L, 448)) for j > 5,
with L the largest latency of its responses, since burst j waits for the
response of burst j − 5 and two cycles more for its entry and then
rejoins with a turn of 102. The largest latency of 448 or less gives
E(5k + r) = 98 × r + 4 + 552 × k for 1 ≤ r ≤ 5, which is at most
112 × j − 10. A larger one gives
E(5k + r) = 98 × r + 4 + (L + 104) × k. The export joins the round at
most seven cycles after the producer's finish, so its last response
arrives by the finish plus 7 + E(N) + L, which is no later than F − 3,
the latest response that still completes the export (see below). For
N = 1 with L equal to WRITE_ALLOW there is no further margin in the bound.
For N of 2 or more it holds with at least 8 cycles to spare, the least
at N = 6. The turns of 86 and 82 cycles that the port can actually reach
leave more, so an export of one burst whose response comes after exactly
WRITE_ALLOW cycles ends by F − 19. When every job was admitted with the reset value of 256, memory
that answers every write within 256 cycles with ``axi_awready`` and
``axi_wready`` high never causes WRITE_OVERRUN, because no export is then
stopped and no request waits for a place. The same holds for WRITE_ALLOW
1,000 and memory that answers within 1,000 cycles.

``make dma-share`` checks every turn against 86 and 82 cycles, burst j
against E(j) and every export end against E(N) plus the response latency
and three cycles, for responses after 11 to 601 cycles, including 448 and
449, and after 1,000 cycles, with WRITE_ALLOW 256, 448, 449 and 1,000,
and checks that no export overruns while its responses come within
WRITE_ALLOW. Every run checks the bytes written, and its runs with
``axi_awready`` or ``axi_wready`` high in half of the cycles check the
shares and the export ends as well. Its last run takes one-burst exports
of every first segment (U in FP32, V without Σ, GRAM, SIGMA without V),
places F as if the producer had finished six cycles before the request
was taken, and checks that each export joins in the cycle after its
request is taken and completes behind five busy banks with responses
after exactly WRITE_ALLOW and WRITE_ALLOW + 1 cycles.

An export that misses this condition can still be open at its
reservation end F, and it is then stopped there as described below. No
burst of it is granted from F on. Every burst granted before F is issued,
also a burst granted in F − 1, whose address handshake comes in F or
later, because a raised ``axi_awvalid`` is never withdrawn. A beat of
the export that would be read from the export buffer in F or later is not
read and is sent with zero data and WSTRB low, and only beats read up to
F − 1, which hold the job's own data, are written. A burst granted in F − 1 is therefore written whole
with WSTRB low. At F at most 21 beats of the write port are still to be
sent: the last beat of the burst on its way to W, one whole burst
granted behind it and up to four beats in the output queue. With
``axi_awready`` and ``axi_wready`` high from F on, the last beat of the
export's last granted burst therefore leaves by F + 20, and the export
ends by F + 20 + L, with L the latency of that burst's response. A stall
of either channel after F moves this end out by the stall.

For example, a U export in FP32 with M = 128, T = 32, ``u_stride`` 1024
and a 4 KB-aligned ``u_addr`` has N = 64 and, with WRITE_ALLOW 256,
D = 7,424. When every response comes 560 cycles after its last beat and
all requesters are busy, burst 5k + r ends up to 98 × r + 4 + 664 × k
cycles after the export joined the round. Burst 56 ends by cycle 7,406 of
that count, and burst 57 rejoins the round by cycle 7,402, shortly before
F, so the export is stopped at F with at most 57 bursts granted. It
carries WRITE_OVERRUN, its other bursts are never written, and it ends by
F + 580.

The reservation end F is the cycle in which the next job's producer may
start on the bank, D cycles after the producer's finish on the internal
counter. The block takes three cycles to pass a write response on to the
reservation, so an export whose last write response arrives in cycle
F − 3 or earlier is complete and ends in the cycle of that response.
Every other export carries WRITE_OVERRUN in its record, whether or not
its words all reached memory. It is stopped in cycle F, also when other
banks reach their reservation ends in the same cycle, and no beat of it
carries data of a newer job. Its end is the later, in cycles, of F and
the cycle of the write response of its last granted burst. An export
that was stopped before any burst of it was granted therefore ends
exactly at F. wb_time takes the timebase of the end cycle. For an export
that ends at F that is the producer's finish plus D on the timebase, and
for one that ends later it is the timebase of the cycle of its last
write response, unless a timebase jump is seen in a cycle after the
finish up to and including the end cycle (F included). Of the exports of
a job, the one that ends last in cycles gives wb_time, even when a
backward jump between two ends gives it the lower timebase. After a
backward jump wb_time can therefore be below finish_time. For example, a Gram export at K = 12 (20 beats) at a 4
KB-aligned ``gram_addr`` with WRITE_ALLOW 256 ends 480 cycles after stage
1 finished if the write port never served it.

The write port cuts every export into segments and a burst never runs
past the end of a segment, past a 4 KB boundary or beyond 16 beats. The
Gram matrix is one segment. SIGMA is one segment and every V column is
another. For U every column is a segment, and the int16 shifts are one
more ahead of the columns. The shifts are a segment of T bytes, so bytes
T to 31 of their beat are not written. The segments of an export are
written in that order. Each burst takes as many beats as it can, so a segment of n beats
that starts c beats before the next 4 KB boundary after its start, with
c < n, leaves as ⌈c/16⌉ bursts up to the boundary and the rest of it is
cut the same way from there. A segment that crosses no boundary leaves
as ⌈n/16⌉ bursts. N in the drain bound is the sum over the segments of
the export, so it depends on the export's addresses as well as on
M, K and T. For example:

.. list-table::
   :header-rows: 1

   * - Export
     - Segments
     - N
   * - GRAM, K = 10, ``gram_addr`` 0x0F00
     - 14 beats, 8 before 0x1000
     - 2
   * - SIGMA and V, K = 16, T = 3, ``sv_addr`` 0
     - Σ of 1 beat, three V columns of 4 beats
     - 4
   * - U FP32, M = 36, T = 16, ``u_addr`` 0, ``u_stride`` 320
     - 16 columns of 9 beats, column 12 starts 8 beats before 0x1000
     - 17
   * - U int16, M = 64, T = 4, ``u_addr`` 0, ``u_stride`` 256
     - shifts of 1 beat, four columns of 8 beats
     - 5

.. list-table::
   :header-rows: 1

   * - Export
     - Address of entry
     - Beats
   * - GRAM
     - ``gram_addr + 8 × (r·K − r(r−1)/2 + c − r)`` for B[r][c], r ≤ c
     - ⌈K(K+1)/8⌉
   * - SIGMA
     - ``sv_addr + 8 × t``: σ_t, then 1/σ_t at +4
     - ⌈T/4⌉
   * - V
     - ``sv_addr + 256 + 32·⌈K/4⌉·t + 8 × k`` for V[k][t]
     - T × ⌈K/4⌉
   * - U, FP32
     - ``u_addr + u_stride × t + 8 × m`` for U[m][t]
     - T × ⌈M/4⌉
   * - U, int16
     - ``u_addr + 32 + u_stride × t + 4 × m``, and the shift s_t as a
       signed byte at ``u_addr + t`` for t < T
     - 1 + T × ⌈M/8⌉

Complex FP32 entries are the real part then the imaginary part. An int16
U entry is the complex sample ``round(U[m][t] × 2^s_t)``. The columns of
U and V are the singular vectors in descending order of σ. A truncated
singular value is written as zero with 1/σ zero, its V column is kept and
its U column is zero.

Completion record
-----------------

A record is 64 bytes, eight little-endian 64-bit words, at
``CRING_BASE + 64 × CRING_HEAD``.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Description
   * - 0
     - 31:0
     - tag
     - From the descriptor
   * - 0
     - 33:32
     - ring
     - Ring of the descriptor
   * - 0
     - 43:40
     - outcome
     - See the outcome table
   * - 0
     - 51:48
     - flags
     - Bit 0 DEADLINE_MISS, 1 WRITE_BUS_ERROR, 2 WRITE_OVERRUN,
       3 TIMEBASE_JUMP
   * - 0
     - 63
     - phase
     - Completion ring phase, 1 on the first pass after enable, toggled at
       every wrap
   * - 1
     - 63:0
     - start_time
     - Timebase in the cycle stage 1 started, 0 if the job did not run
   * - 2
     - 63:0
     - finish_time
     - Timebase in the cycle stage 5 finished, 0 if the job did not run
   * - 3
     - 63:0
     - wb_time
     - Timebase in the cycle the last requested export ended (see
       Exports), equal to finish_time when no export was requested, 0 if
       the job did not run
   * - 4
     - 7:0
     - rank
     - Singular values kept among the T, 0 if the job did not run
   * - 4
     - 31:16
     - ndefl
     - Deflations in the D&C stage, 0 if the job did not run
   * - 5
     - 63:0
     - release_time
     - Resolved release R, 0 for PARAM_ERROR
   * - 6
     - 63:0
     - deadline_time
     - R plus the deadline, 0 when there is no deadline and for
       PARAM_ERROR

Every other bit is zero. finish_time − start_time equals the latency of the
schedule table for (M, K, T, iters), unless the record carries
TIMEBASE_JUMP.

Outcomes and errors
-------------------

No error stalls the compute pipeline or changes a job's latency.

.. list-table::
   :header-rows: 1

   * - Condition
     - Detected
     - Outcome
   * - Parameters out of range or misaligned
     - admission
     - Not run, outcome PARAM_ERROR (1)
   * - Release passed or too close, a stage, engine, granule or export
       bank not free in time, a past slot, or a conflict with a
       higher-priority head
     - selection, admission
     - Not run, outcome RELEASE_CONFLICT (2), counted
   * - H not landed in time for the release (see Release)
     - release
     - Not run, outcome LATE_INPUT (3), counted as a release conflict
   * - Read error on H, H landed in time (see Release)
     - prefetch
     - Not run, outcome INPUT_BUS_ERROR (4)
   * - Timebase discontinuity before the job started
     - every cycle
     - Not run, outcome TIMEBASE_JUMP (5)
   * - Write error on an export
     - write-back
     - Runs to the end, flag WRITE_BUS_ERROR
   * - Export still draining when its bank reservation ends
     - write-back
     - Flag WRITE_OVERRUN, the export stops
   * - Job with a deadline ran, and its wb_time is later than
       deadline_time
     - retire
     - Flag DEADLINE_MISS, counted
   * - Timebase discontinuity while the job was in flight
     - every cycle
     - Flag TIMEBASE_JUMP, the job finishes on the internal counter
   * - Read error on a descriptor, or a malformed descriptor
     - fetch
     - The ring halts with its error, RING_HALT interrupt. Other rings go on
   * - Write error on a record
     - posting
     - RECORD_LOST interrupt and bus error capture. The record is lost, and
       CRING_HEAD still advances

A job that does not run keeps its place in the record order, and the stage
reservations it made stay empty. Outcome 0 is OK.

Bus errors
~~~~~~~~~~

Every failing burst is handled twice. Its own request gets the error (the
job's outcome or flag in the table above, the ring's halt status or the
lost record), and the burst is captured in BUSERR_ADDR and BUSERR_INFO,
which always hold the latest one. A burst is taken for the capture in the
cycle after the handshake of its first R beat or its B response that is
not OKAY, for reads and writes alike. That cycle sets BUS_ERROR, so
BUSERR_ADDR, BUSERR_INFO and the bit read the new values from the cycle
after it, and a write of 1 to the bit in that cycle leaves it set. A read
burst with several failing beats is taken once. Reads and writes are reported on
separate paths, so a read beat and a write response can fail in the same
cycle. Both errors are then taken in that cycle, the read first and the
write second, so the registers end up holding the write. For example, a
SLVERR on a channel row of a ring 2 job and a DECERR on an export burst of
a ring 0 job, seen in one cycle, give the job of ring 2 INPUT_BUS_ERROR,
the job of ring 0 WRITE_BUS_ERROR, one BUS_ERROR interrupt, and
BUSERR_INFO with source 2, ring 0 and response 3.

Time
----

The block checks every cycle that the timebase advanced by exactly one
since the previous cycle (the first cycle after reset is not checked). On a
discontinuity it captures the expected and the seen values, raises
TIMEBASE_JUMP, retires every admitted job that has not started with
outcome TIMEBASE_JUMP in order, flags the jobs in flight, and adds the size
of the jump to SLOT_TIME, so later slot-relative releases keep their
distance from the strobe. Heads not yet admitted keep their descriptors,
and their releases are resolved against the corrected values. A job is in
flight from the cycle after its stage 1 start to the cycle before its
record is formed. The record is formed when the job is the oldest without a record, stage 5
has finished it, its exports have ended and the write response of the
previous record has arrived, so a job whose exports have ended but whose
record waits behind an older one is still flagged. A jump in the release
cycle itself stops the start, and the job retires with outcome
TIMEBASE_JUMP.

A slot strobe increments SLOT_COUNT and captures the timebase of that cycle
in SLOT_TIME.

Further rules
-------------

* A descriptor whose fetch returns a bus error, or that has a reserved bit
  set, is not taken. It produces no record, DRING_HEAD does not advance,
  the ring halts, and its job slot and completion place are given back.
* A ring whose DRING_SIZE or CRING_SIZE is below 2 never fetches. Each ring
  has at most one descriptor fetch in flight.
* An APB address with bits 1:0 not zero is unmapped and completes with
  PSLVERR.
* When U is requested, ``u_stride`` must be at least 8 × M bytes for FP32
  and 4 × M bytes for int16.
* The RELEASE_CONFLICT, DEADLINE_MISS and PARAM_ERROR interrupts and the
  counters are updated at the write response of the record, even if that
  write failed. JOB_DONE is raised only for a successful record write and
  RECORD_LOST only for a failed one. CNT_JOBS counts jobs that started.
* A slot-relative release is fixed when its slot's strobe arrives, and a
  later timebase jump adds its size to it, as it does to SLOT_TIME, until
  the job is admitted. An admitted job keeps its release and
  deadline_time. If it has not started, a jump retires it with outcome
  TIMEBASE_JUMP, and if it has, its record carries the release and
  deadline_time as admitted, and DEADLINE_MISS compares wb_time with that
  deadline_time.
* A head whose slot has passed is rejected with RELEASE_CONFLICT ahead of
  any release order, and its record has release_time and deadline_time 0.
* A job that did not run never carries DEADLINE_MISS. A job that ran is
  on time when its wb_time equals deadline_time. An export stopped at F
  counts with its end, the later of F and the write response of its last
  granted burst, so a stop at or before deadline_time avoids
  DEADLINE_MISS only when that response is also in time.

Concurrent events
-----------------

.. list-table::
   :header-rows: 1

   * - Events in one cycle
     - Outcome
   * - Interrupt event and a write of 1 to clear the same bit
     - The bit stays set
   * - Counter event and a write that clears the counter
     - The counter holds the events of that cycle
   * - Doorbell write and a refill of the same ring's head register
     - Order free, the new tail is used by the next fetch decision
   * - Record write response and a read of CRING_HEAD
     - Order free, the head never passes a record whose response has not
       arrived
   * - Slot strobe and a timebase discontinuity
     - The strobe captures the new timebase, and no correction is added
       to that capture
   * - Two rings with heads of equal release
     - The lower ring number is the candidate
   * - Record write response, CRING_TAIL or DRING_TAIL write, or setting
       ENABLE, that lets a ring fetch, and a selection
     - The selection goes ahead. The ring counts as refilling from the
       next cycle
   * - Timebase discontinuity and an admission check in progress
     - The check is cancelled, up to and including its decision cycle, and
       the head is selected and checked again against the corrected time
   * - Reservation ends of several export banks
     - Every export not complete by F − 3 is stopped in that cycle and
       ends at the later of F and the write response of its last granted
       burst
   * - Export request on a bank whose stopped export still has write
       bursts outstanding
     - The new export has the whole share of the bank. Its responses
       follow the old ones in issue order, and it carries WRITE_OVERRUN
       only when it misses the drain bound's condition (a place for its
       request, the ready signals, or its own L)
   * - Export request while all eight places of the write port are held
       (three or more of them by stopped exports)
     - The request waits for a place, and so do the requests behind it.
       The drain bound does not hold for any of them, and each can carry
       WRITE_OVERRUN. A producer finish of the next job on the bank of a
       request still waiting past its reservation end gives a request of
       its own, presented after the waiting one has been taken
