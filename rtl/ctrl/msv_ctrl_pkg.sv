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

  // Export beat counts of the interface specification
  function automatic logic [15:0] beats_gram(input logic [7:0] k);
    logic [15:0] entries;
    entries = ({8'd0, k} * ({8'd0, k} + 16'd1));
    return (entries + 16'd7) >> 3;
  endfunction

  function automatic logic [15:0] beats_sv(input logic [7:0] k, input logic [7:0] t,
                                           input logic want_sigma, input logic want_v);
    logic [15:0] sigma_beats;
    logic [15:0] v_beats;
    sigma_beats = want_sigma ? ({8'd0, t} + 16'd3) >> 2 : 16'd0;
    v_beats = want_v ? {8'd0, t} * (({8'd0, k} + 16'd3) >> 2) : 16'd0;
    return sigma_beats + v_beats;
  endfunction

  function automatic logic [15:0] beats_u(input logic [7:0] m, input logic [7:0] t,
                                          input logic u_int16);
    if (u_int16) return 16'd1 + {8'd0, t} * (({8'd0, m} + 16'd7) >> 3);
    return {8'd0, t} * (({8'd0, m} + 16'd3) >> 2);
  endfunction

  // Drain bound without the write allowance, 112 cycles per 16 beats
  function automatic logic [23:0] drain_cycles(input logic [15:0] beats);
    logic [15:0] groups;
    groups = (beats + 16'd15) >> 4;
    return {8'd0, groups} * 24'd112;
  endfunction

endpackage
