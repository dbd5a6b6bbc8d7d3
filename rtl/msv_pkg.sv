// Massa-SVD shared parameters, types and formats
package msv_pkg;

  // Build parameters
`ifndef MSV_M_MAX
  `define MSV_M_MAX 128
`endif
`ifndef MSV_K_MAX
  `define MSV_K_MAX 32
`endif

  localparam int unsigned M_MAX = `MSV_M_MAX;
  localparam int unsigned K_MAX = `MSV_K_MAX;
  localparam int unsigned LANES = K_MAX;
  localparam int unsigned GRAM_LANES = 2 * K_MAX;

  // Field widths
  localparam int unsigned M_W = $clog2(M_MAX + 1);
  localparam int unsigned K_W = $clog2(K_MAX + 1);
  localparam int unsigned KIDX_W = (K_MAX > 1) ? $clog2(K_MAX) : 1;
  localparam int unsigned MIDX_W = $clog2(M_MAX);
  localparam int unsigned ITERS_W = 5;
  localparam int unsigned ITERS_MAX = 31;
  localparam int unsigned TAG_W = 32;
  localparam int unsigned CYCLE_W = 64;
  localparam int unsigned ADDR_W = 64;
  localparam int unsigned NDEFL_W = 16;

  // AXI4 master
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned AXI_MAX_READS = 16;
  localparam int unsigned AXI_WR_BURST_MAX = 16;

  // APB4 slave
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // Rings and job table
  localparam int unsigned RINGS = 4;
  localparam int unsigned RING_W = 2;
  localparam int unsigned RING_IDX_W = 16;
  localparam int unsigned JOB_SLOTS = 8;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned SEQ_W = 8;

  // Channel buffer
  localparam int unsigned GRANULES = 8;
  localparam int unsigned GRANULE_W = 3;
  localparam int unsigned GRANULE_ROWS = M_MAX / 4;
  localparam int unsigned CHBUF_ROWS = 2 * M_MAX;
  localparam int unsigned CHBUF_ROW_W = $clog2(CHBUF_ROWS);
  localparam int unsigned SAMPLES_PER_BEAT = AXI_DATA_W / 32;
  localparam int unsigned ROW_PARTS = (K_MAX + SAMPLES_PER_BEAT - 1) / SAMPLES_PER_BEAT;
  localparam int unsigned ROW_PART_W = (ROW_PARTS > 1) ? $clog2(ROW_PARTS) : 1;
  localparam int unsigned CHBUF_RD_LAT = 2;

  // Reflector store
  localparam int unsigned REFL_SLOTS = 4;
  localparam int unsigned REFL_VEC_WORDS = K_MAX * (K_MAX - 1) / 2;
  localparam int unsigned REFL_SLOT_WORDS = REFL_VEC_WORDS + 2 * K_MAX;
  localparam int unsigned REFL_ADDR_W = $clog2(REFL_SLOT_WORDS);

  // Export buffers, in 64-bit words laid out as in memory
  localparam int unsigned GRAM_WORDS = K_MAX * (K_MAX + 1) / 2;
  localparam int unsigned SIGMA_WORDS = 32;
  localparam int unsigned V_COL_WORDS = ((K_MAX + 3) / 4) * 4;
  localparam int unsigned SV_WORDS = SIGMA_WORDS + K_MAX * V_COL_WORDS;
  localparam int unsigned U_COL_WORDS = ((M_MAX + 3) / 4) * 4;
  localparam int unsigned U_WORDS = K_MAX * U_COL_WORDS;

  // FP32 operator latencies
  localparam int unsigned LAT_ADD = 2;
  localparam int unsigned LAT_MUL = 2;
  localparam int unsigned LAT_CMAC = 6;
  localparam int unsigned LAT_DIV = 8;
  localparam int unsigned LAT_RECIP = 8;
  localparam int unsigned LAT_SQRT = 8;
  localparam int unsigned LAT_I2F = 2;
  localparam int unsigned LAT_F2I = 2;

  // FP32 values
  typedef logic [31:0] msv_fp32_t;

  typedef struct packed {
    msv_fp32_t im;
    msv_fp32_t re;
  } msv_cfp32_t;

  typedef struct packed {
    logic signed [15:0] im;
    logic signed [15:0] re;
  } msv_cint16_t;

  localparam msv_fp32_t FP32_ZERO = 32'h0000_0000;
  localparam msv_fp32_t FP32_ONE = 32'h3f80_0000;
  localparam msv_fp32_t FP32_QNAN = 32'h7fc0_0000;
  localparam msv_fp32_t FP32_INF = 32'h7f80_0000;

  // Output mask bits
  localparam int unsigned OUT_SIGMA = 0;
  localparam int unsigned OUT_V = 1;
  localparam int unsigned OUT_U = 2;
  localparam int unsigned OUT_GRAM = 3;

  // Job outcome, record word 0 bits 43:40
  typedef enum logic [3:0] {
    OUTCOME_OK = 4'd0,
    OUTCOME_PARAM_ERROR = 4'd1,
    OUTCOME_RELEASE_CONFLICT = 4'd2,
    OUTCOME_LATE_INPUT = 4'd3,
    OUTCOME_INPUT_BUS_ERROR = 4'd4,
    OUTCOME_TIMEBASE_JUMP = 4'd5
  } msv_outcome_e;

  // Record flags, record word 0 bits 51:48
  localparam int unsigned FLAG_DEADLINE_MISS = 0;
  localparam int unsigned FLAG_WRITE_BUS_ERROR = 1;
  localparam int unsigned FLAG_WRITE_OVERRUN = 2;
  localparam int unsigned FLAG_TIMEBASE_JUMP = 3;
  localparam int unsigned FLAGS_W = 4;

  // Export kinds
  typedef enum logic [1:0] {
    EXPORT_GRAM = 2'd0,
    EXPORT_SV = 2'd1,
    EXPORT_U = 2'd2
  } msv_export_e;

  // Export banks, two of each kind. msv_cmd and msv_dma index them {kind, bank}, in the abort
  // mask between them too.
  localparam int unsigned EXPORT_BANKS = 6;
  localparam int unsigned EXPORT_BANK_W = $clog2(EXPORT_BANKS);

  function automatic logic [EXPORT_BANK_W-1:0] export_bank(input msv_export_e kind,
                                                           input logic bank);
    return {kind, bank};
  endfunction

  // Descriptor, 64 bytes in memory, word 0 at the lowest address
  typedef struct packed {
    logic [63:0] gram_addr;
    logic [63:0] u_addr;
    logic [63:0] sv_addr;
    logic [31:0] u_stride;
    logic [31:0] in_stride;
    logic [63:0] in_addr;
    logic [63:0] release_time;
    logic [31:0] deadline;
    logic [15:0] rsvd1;
    logic [7:0] slot_id;
    logic [1:0] rsvd1b;
    logic slot_rel;
    logic u_int16;
    logic [3:0] out_mask;
    logic [2:0] rsvd0;
    logic [4:0] iters;
    logic [7:0] t;
    logic [7:0] k;
    logic [7:0] m;
    logic [31:0] tag;
  } msv_desc_t;

  // Completion record, 64 bytes in memory
  typedef struct packed {
    logic [63:0] rsvd7;
    logic [63:0] deadline_time;
    logic [63:0] release_time;
    logic [31:0] rsvd4;
    logic [NDEFL_W-1:0] ndefl;
    logic [7:0] rsvd4b;
    logic [7:0] rank;
    logic [63:0] wb_time;
    logic [63:0] finish_time;
    logic [63:0] start_time;
    logic phase;
    logic [10:0] rsvd0;
    logic [FLAGS_W-1:0] flags;
    logic [3:0] rsvd0b;
    msv_outcome_e outcome;
    logic [5:0] rsvd0c;
    logic [RING_W-1:0] ring;
    logic [31:0] tag;
  } msv_record_t;

  // Job context, carried through the compute stages with every start pulse
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [SEQ_W-1:0] seq;
    logic [M_W-1:0] m;
    logic [K_W-1:0] k;
    logic [K_W-1:0] t;
    logic [ITERS_W-1:0] iters;
    logic [GRANULE_W-1:0] granule;
    logic [3:0] out_mask;
    logic u_int16;
    msv_fp32_t trunc_frac;
    logic [K_W-1:0] rank;
    logic [NDEFL_W-1:0] ndefl;
  } msv_job_t;

  // Rows moved between units in one cycle
  typedef msv_fp32_t [K_MAX-1:0] msv_fp32_row_t;
  typedef msv_cint16_t [K_MAX-1:0] msv_h_row_t;

  localparam int unsigned DC_RD_LAT = 2;
  localparam int unsigned REFL_RD_LAT = 1;
  localparam int unsigned XBUF_RD_LAT = 1;
  localparam int unsigned GRAM_XADDR_W = $clog2(GRAM_WORDS);
  localparam int unsigned SV_XADDR_W = $clog2(SV_WORDS);
  localparam int unsigned U_XADDR_W = $clog2(U_WORDS);
  localparam int unsigned U_BEATS = U_WORDS / 4;
  localparam int unsigned SV_BEATS = (SV_WORDS + 3) / 4;
  localparam int unsigned XBEAT_W = $clog2((U_BEATS > SV_BEATS) ? U_BEATS : SV_BEATS);

  // msv_cmd to msv_dma requests and their replies
  typedef struct packed {
    logic [RING_W-1:0] ring;
    logic [ADDR_W-1:0] addr;
  } msv_desc_req_t;

  typedef struct packed {
    logic [RING_W-1:0] ring;
    logic bus_error;
    msv_desc_t desc;
  } msv_desc_rsp_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [RING_W-1:0] ring;
    logic [ADDR_W-1:0] in_addr;
    logic [31:0] in_stride;
    logic [M_W-1:0] m;
    logic [K_W-1:0] k;
    logic [GRANULE_W-1:0] granule;
  } msv_pf_req_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic bus_error;
    logic cancelled;
  } msv_pf_rsp_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [RING_W-1:0] ring;
    msv_export_e kind;
    logic bank;
    logic [ADDR_W-1:0] addr;
    logic [31:0] pitch;
    logic [M_W-1:0] m;
    logic [K_W-1:0] k;
    logic [K_W-1:0] t;
    logic want_sigma;
    logic want_v;
    logic u_int16;
  } msv_exp_req_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    msv_export_e kind;
    logic bus_error;
    logic overrun;
    logic stopped;
  } msv_exp_rsp_t;

  typedef struct packed {
    logic [RING_W-1:0] ring;
    logic [ADDR_W-1:0] addr;
    msv_record_t record;
  } msv_rec_req_t;

  typedef struct packed {
    logic [RING_W-1:0] ring;
    logic bus_error;
  } msv_rec_rsp_t;

  // One bus error, from msv_dma to the error capture registers
  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [1:0] source;
    logic [RING_W-1:0] ring;
    logic [1:0] resp;
  } msv_buserr_t;

  // Buffer selection, all derived from the admission sequence number
  // The accessors and FP32 helpers take whole values and read a few bits of them.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic job_bank(input msv_job_t job);
    return job.seq[0];
  endfunction

  function automatic logic job_engine(input msv_job_t job);
    return job.seq[0];
  endfunction

  function automatic logic job_dc_bank(input msv_job_t job);
    return job.seq[1];
  endfunction

  function automatic logic [1:0] job_refl_slot(input msv_job_t job);
    return job.seq[1:0];
  endfunction

  // FP32 helpers without rounding
  function automatic logic fp32_is_zero(input msv_fp32_t a);
    return a[30:23] == 8'd0;
  endfunction

  function automatic logic fp32_is_nan(input msv_fp32_t a);
    return (a[30:23] == 8'hff) && (a[22:0] != 23'd0);
  endfunction

  function automatic msv_fp32_t fp32_neg(input msv_fp32_t a);
    return {~a[31], a[30:0]};
  endfunction

  function automatic msv_fp32_t fp32_abs(input msv_fp32_t a);
    return {1'b0, a[30:0]};
  endfunction

  // a < b on non-NaN values, subnormals and both zeros equal to zero
  function automatic logic fp32_lt(input msv_fp32_t a, input msv_fp32_t b);
    logic a_zero;
    logic b_zero;
    logic a_neg;
    logic b_neg;
    a_zero = fp32_is_zero(a);
    b_zero = fp32_is_zero(b);
    a_neg  = a[31] && !a_zero;
    b_neg  = b[31] && !b_zero;
    if (a_zero && b_zero) return 1'b0;
    if (a_neg != b_neg) return a_neg;
    if (a_zero) return !b_neg;
    if (b_zero) return a_neg;
    if (a_neg) return a[30:0] > b[30:0];
    return a[30:0] < b[30:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
