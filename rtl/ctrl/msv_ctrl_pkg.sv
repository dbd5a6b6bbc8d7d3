// Control-plane types shared by msv_regs and msv_cmd
package msv_ctrl_pkg;
  import msv_pkg::*;

  localparam int unsigned IRQ_W = 8;
  localparam int unsigned IRQ_JOB_DONE = 0;
  localparam int unsigned IRQ_DEADLINE_MISS = 1;
  localparam int unsigned IRQ_RELEASE_CONFLICT = 2;
  localparam int unsigned IRQ_PARAM_ERROR = 3;
  localparam int unsigned IRQ_RING_HALT = 4;
  localparam int unsigned IRQ_BUS_ERROR = 5;
  localparam int unsigned IRQ_RECORD_LOST = 6;
  localparam int unsigned IRQ_TIMEBASE_JUMP = 7;

  // RING_STATUS error codes
  localparam logic [3:0] RING_ERR_NONE = 4'd0;
  localparam logic [3:0] RING_ERR_DESC_BUS = 4'd1;
  localparam logic [3:0] RING_ERR_MALFORMED = 4'd2;

  // BUSERR_INFO sources
  typedef enum logic [1:0] {
    BUSERR_DESC = 2'd0,
    BUSERR_CHANNEL = 2'd1,
    BUSERR_EXPORT = 2'd2,
    BUSERR_RECORD = 2'd3
  } msv_buserr_src_e;

  // Ring registers as seen by msv_cmd
  typedef struct packed {
    logic [ADDR_W-1:0] dring_base;
    logic [RING_IDX_W-1:0] dring_size;
    logic [RING_IDX_W-1:0] dring_tail;
    logic [ADDR_W-1:0] cring_base;
    logic [RING_IDX_W-1:0] cring_size;
    logic [RING_IDX_W-1:0] cring_tail;
    logic enable;
    logic enable_set;
    logic dring_head_we;
    logic cring_head_we;
    logic [RING_IDX_W-1:0] head_wdata;
  } msv_ring_cfg_t;

  typedef struct packed {
    msv_ring_cfg_t [RINGS-1:0] ring;
    logic [31:0] admit_window;
    logic [31:0] prefetch_allow;
    logic [31:0] write_allow;
    msv_fp32_t trunc_frac;
  } msv_regs_cfg_t;

  // Ring state owned by msv_cmd
  typedef struct packed {
    logic [RING_IDX_W-1:0] dring_head;
    logic [RING_IDX_W-1:0] cring_head;
    logic halted;
    logic [3:0] error;
    logic phase;
  } msv_ring_stat_t;

  typedef struct packed {
    msv_ring_stat_t [RINGS-1:0] ring;
    logic idle;
    logic [CYCLE_W-1:0] timebase;
    logic [31:0] slot_count;
    logic [CYCLE_W-1:0] slot_time;
    logic [CYCLE_W-1:0] tbjump_old;
    logic [CYCLE_W-1:0] tbjump_new;
    logic buserr_seen;
    msv_buserr_src_e buserr_source;
    logic [RING_W-1:0] buserr_ring;
    logic [1:0] buserr_resp;
    logic [ADDR_W-1:0] buserr_addr;
    logic [IRQ_W-1:0] irq_set;
    logic cnt_jobs_inc;
    logic cnt_deadline_inc;
    logic cnt_conflict_inc;
    logic [NDEFL_W-1:0] cnt_defl_add;
    logic [7:0] cnt_trunc_add;
  } msv_cmd_stat_t;

  // One head register, from fetch to selection and admission
  typedef struct packed {
    logic valid;
    logic known;
    logic past_slot;
    logic eligible;
    logic [CYCLE_W-1:0] release_time;
    msv_desc_t desc;
  } msv_head_t;

  // Schedule of one job on the internal cycle counter
  typedef struct packed {
    logic [CYCLE_W-1:0] stage1_start;
    logic [CYCLE_W-1:0] stage2_start;
    logic [CYCLE_W-1:0] stage3_start;
    logic [CYCLE_W-1:0] stage4_start;
    logic [CYCLE_W-1:0] stage5_start;
    logic [CYCLE_W-1:0] stage5_finish;
    logic [CYCLE_W-1:0] gram_end;
    logic [CYCLE_W-1:0] sv_end;
    logic [CYCLE_W-1:0] u_end;
    logic [CYCLE_W-1:0] lead_limit;
    logic [CYCLE_W-1:0] prefetch_limit;
    logic [2:0] granules;
    logic want_gram;
    logic want_sv;
    logic want_u;
  } msv_sched_t;

  // Admission reservations
  typedef struct packed {
    logic [CYCLE_W-1:0] stage1_free;
    logic [CYCLE_W-1:0] stage2_free;
    logic [1:0][CYCLE_W-1:0] engine_free;
    logic [CYCLE_W-1:0] stage4_free;
    logic [CYCLE_W-1:0] stage5_free;
    logic [GRANULES-1:0][CYCLE_W-1:0] granule_free;
    logic [1:0][CYCLE_W-1:0] gram_bank_free;
    logic [1:0][CYCLE_W-1:0] sv_bank_free;
    logic [1:0][CYCLE_W-1:0] u_bank_free;
    logic [GRANULE_W-1:0] granule_next;
    logic [SEQ_W-1:0] seq;
  } msv_resv_t;

  // Admission decision handed to the job table
  typedef struct packed {
    logic [RING_W-1:0] ring;
    msv_outcome_e outcome;
    msv_desc_t desc;
    logic [CYCLE_W-1:0] release_time;
    logic release_known;
    logic [SEQ_W-1:0] seq;
    logic [GRANULE_W-1:0] granule;
    logic [CYCLE_W-1:0] prefetch_time;
    logic [CYCLE_W-1:0] gram_end;
    logic [CYCLE_W-1:0] sv_end;
    logic [CYCLE_W-1:0] u_end;
    msv_fp32_t trunc_frac;
  } msv_decision_t;

  // a >= b on a wrapping cycle counter
  function automatic logic cycle_ge(input logic [CYCLE_W-1:0] a, input logic [CYCLE_W-1:0] b);
    logic [CYCLE_W-1:0] diff;
    diff = a - b;
    return !diff[CYCLE_W-1];
  endfunction

  // Write bursts of the exports
  localparam int unsigned WRITE_PAGE_BEATS = 4096 / AXI_BEAT_BYTES;
  localparam int unsigned WRITE_PAGE_W = $clog2(WRITE_PAGE_BEATS);
  localparam int unsigned WRITE_PAGE_LSB = $clog2(AXI_BEAT_BYTES);
  localparam int unsigned WRITE_BURST_BEATS = AXI_WR_BURST_MAX;
  localparam int unsigned WRITE_BURST_W = $clog2(WRITE_BURST_BEATS);
  localparam int unsigned SEGMENT_BEATS_W = 8;
  localparam int unsigned BURSTS_W = 8;
  localparam int unsigned DRAIN_W = 16;
  localparam int unsigned DRAIN_PER_BURST = 112;
  localparam int unsigned V_START_BEATS = SIGMA_WORDS / 4;

  function automatic logic [15:0] beats_gram(input logic [7:0] k);
    logic [15:0] entries;
    entries = ({8'd0, k} * ({8'd0, k} + 16'd1));
    return (entries + 16'd7) >> 3;
  endfunction

  function automatic logic [BURSTS_W-1:0] bursts_unsplit(input logic [SEGMENT_BEATS_W-1:0] beats);
    logic [SEGMENT_BEATS_W:0] rounded;
    rounded = (SEGMENT_BEATS_W + 1)'(beats) + (SEGMENT_BEATS_W + 1)'(WRITE_BURST_BEATS - 1);
    return BURSTS_W'(rounded >> WRITE_BURST_W);
  endfunction

  // A segment that crosses a 4 KB boundary takes one burst more than bursts_unsplit when the
  // boundary is off the 16-beat grid of its start. That is the case exactly when the low four
  // bits of its page offset and of its length less one carry.
  function automatic logic page_split(input logic [WRITE_PAGE_W-1:0] offset,
                                      input logic [SEGMENT_BEATS_W-1:0] beats);
    logic [SEGMENT_BEATS_W-1:0] before_last;
    logic [SEGMENT_BEATS_W:0] last;
    logic [WRITE_BURST_W:0] grid;
    before_last = beats - SEGMENT_BEATS_W'(1);
    last = (SEGMENT_BEATS_W + 1)'(offset) + (SEGMENT_BEATS_W + 1)'(before_last);
    grid = (WRITE_BURST_W + 1)'(offset[WRITE_BURST_W-1:0]) +
        (WRITE_BURST_W + 1)'(before_last[WRITE_BURST_W-1:0]);
    return (last >= (SEGMENT_BEATS_W + 1)'(WRITE_PAGE_BEATS)) && grid[WRITE_BURST_W];
  endfunction

  // Ones of a column mask, added in pairs as a balanced tree
  function automatic logic [K_W-1:0] count_ones(input logic [K_MAX-1:0] bits);
    logic [K_W-1:0] sum[K_MAX];
    for (int unsigned i = 0; i < K_MAX; i++) sum[i] = K_W'(bits[i]);
    for (int unsigned span = 1; span < K_MAX; span = span * 2) begin
      for (int unsigned i = 0; i + span < K_MAX; i = i + 2 * span) sum[i] = sum[i] + sum[i+span];
    end
    return sum[0];
  endfunction

  // Drain bound without the write allowance
  function automatic logic [DRAIN_W-1:0] drain_cycles(input logic [BURSTS_W-1:0] bursts);
    return DRAIN_W'(bursts) * DRAIN_W'(DRAIN_PER_BURST);
  endfunction

  // Full shares of five bursts behind the first five, floor((bursts - 1) / 5). The product with
  // 205 and the shift by 10 divide by five exactly for every value below 1024.
  localparam int unsigned SHARE_ROUNDS_W = 6;
  localparam int unsigned SHARE_LATENCY = 448;

  function automatic logic [SHARE_ROUNDS_W-1:0] share_rounds(input logic [BURSTS_W-1:0] bursts);
    logic [  BURSTS_W-1:0] behind;
    logic [BURSTS_W+8-1:0] scaled;
    behind = (bursts == '0) ? '0 : bursts - BURSTS_W'(1);
    scaled = (BURSTS_W + 8)'(behind) * (BURSTS_W + 8)'(205);
    return SHARE_ROUNDS_W'(scaled >> 10);
  endfunction

endpackage
