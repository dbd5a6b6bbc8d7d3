// Schedule calculator: stage starts and finish, export bank ends and prefetch limits of one job.
// Admission asks for one schedule at a time, so we walk it with one multiply-accumulate, one time
// a step, and answer 14 cycles after the request. The parts of each stage latency that depend on
// K alone come from a constant table per K, built at elaboration from the msv_sched_pkg latency
// functions. The drain bound of a bank counts the write bursts of its export, with the page
// offset of every column found in parallel.
module msv_cmd_calc
  import msv_pkg::*;
  import msv_sched_pkg::*;
  import msv_ctrl_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     calc_flush,
    input  logic                     admit_calc_valid,
    input  msv_desc_t                admit_calc_desc,
    input  logic       [CYCLE_W-1:0] admit_calc_release,
    input  logic       [       31:0] admit_calc_prefetch_allow,
    input  logic       [       31:0] admit_calc_write_allow,
    output logic                     calc_admit_valid,
    output msv_sched_t               calc_admit_sched
);

  // The check may be followed by three higher heads of 15 cycles and the commit, 47 cycles
  // in all, and the release must still lie 32 cycles past PREFETCH_ALLOW at the decision
  localparam int unsigned LEAD_MARGIN = 79;
  localparam int unsigned FACTOR_W = 8;
  localparam int unsigned COEFF_W = 32;
  localparam int unsigned PRODUCT_W = FACTOR_W + COEFF_W;
  localparam int unsigned GROUP_LOG2_W = 2;

  // Latency parts of one K. A latency is a base plus a slope times M, iters or T, and the
  // Gram latency has a second line from M = GRAM_LANES on, where a pass covers all M rows.
  typedef struct packed {
    logic [LAT_W-1:0] gram_low_base;
    logic [LAT_W-1:0] gram_low_slope;
    logic [LAT_W-1:0] gram_high_base;
    logic [LAT_W-1:0] gram_high_slope;
    logic [LAT_W-1:0] hh;
    logic [LAT_W-1:0] dc_base;
    logic [LAT_W-1:0] dc_slope;
    logic [LAT_W-1:0] back_base;
    logic [LAT_W-1:0] back_slope;
    logic [LAT_W-1:0] ub_base;
    logic [GROUP_LOG2_W-1:0] ub_group_log2;
  } entry_t;

  typedef entry_t [K_MAX:0] table_t;

  // The U builder takes 2^g columns a pass. g is the largest value for which the first 2^g
  // columns of a job with M = 4 all fall in the first pass, one quad row each.
  function automatic logic [GROUP_LOG2_W-1:0] ub_group_log2(input int unsigned k);
    logic [GROUP_LOG2_W-1:0] group_log2;
    int unsigned added;
    group_log2 = '0;
    for (int unsigned g = 1; g < (1 << GROUP_LOG2_W) - 1; g++) begin
      added = lat_ub(4, k, 1 << g) - lat_ub(4, k, 1);
      if ((int'(group_log2) == g - 1) && (added == (1 << g) - 1)) group_log2 = GROUP_LOG2_W'(g);
    end
    return group_log2;
  endfunction

  function automatic entry_t table_entry(input int unsigned k);
    entry_t entry;
    int unsigned gram_low_slope;
    int unsigned gram_high_slope;
    int unsigned back_slope;
    gram_low_slope = lat_gram(2, k) - lat_gram(1, k);
    gram_high_slope = lat_gram(GRAM_LANES + 1, k) - lat_gram(GRAM_LANES, k);
    back_slope = (k > 1) ? lat_back(k, 2) - lat_back(k, 1) : 0;
    entry.gram_low_base = LAT_W'(lat_gram(1, k) - gram_low_slope);
    entry.gram_low_slope = LAT_W'(gram_low_slope);
    entry.gram_high_base = LAT_W'(lat_gram(GRAM_LANES, k) - gram_high_slope * GRAM_LANES);
    entry.gram_high_slope = LAT_W'(gram_high_slope);
    entry.hh = LAT_W'(lat_hh(k));
    entry.dc_base = LAT_W'(lat_dc(k, 0));
    entry.dc_slope = LAT_W'(lat_dc(k, 1) - lat_dc(k, 0));
    entry.back_base = LAT_W'(lat_back(k, 1) - back_slope);
    entry.back_slope = LAT_W'(back_slope);
    entry.ub_base = LAT_W'(lat_ub(0, k, 1));
    entry.ub_group_log2 = ub_group_log2(k);
    return entry;
  endfunction

  function automatic table_t schedule_table();
    table_t entries;
    entries[0] = '0;
    for (int unsigned k = 1; k <= K_MAX; k++) entries[k] = table_entry(k);
    return entries;
  endfunction

  localparam table_t TABLE = schedule_table();

  typedef enum logic [3:0] {
    STEP_IDLE,
    STEP_GRAM,
    STEP_HH,
    STEP_DC,
    STEP_BACK,
    STEP_UB,
    STEP_PREFETCH,
    STEP_LEAD,
    STEP_GRAM_DRAIN,
    STEP_GRAM_SHARE,
    STEP_SV_DRAIN,
    STEP_SV_SHARE,
    STEP_U_DRAIN,
    STEP_U_SHARE
  } step_e;

  step_e step_q;
  logic done_q;

  // Only the job dimensions, output mask and export addresses of the descriptor are used here
  /* verilator lint_off UNUSEDSIGNAL */
  msv_desc_t desc_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0] prefetch_allow_q;
  logic [31:0] write_allow_q;
  logic [CYCLE_W-1:0] acc_q;
  msv_sched_t sched_q;

  entry_t entry;
  logic [M_W-1:0] quads;
  logic [K_W-1:0] ub_passes;
  logic [K_W-1:0] ub_last;
  logic [FACTOR_W-1:0] ub_weight;
  logic [COEFF_W-1:0] write_excess;

  logic [SEGMENT_BEATS_W-1:0] gram_beats;
  logic [SEGMENT_BEATS_W-1:0] sigma_beats;
  logic [SEGMENT_BEATS_W-1:0] v_beats;
  logic [SEGMENT_BEATS_W-1:0] u_beats;
  logic [WRITE_PAGE_W-1:0] gram_offset;
  logic [WRITE_PAGE_W-1:0] sigma_offset;
  logic [WRITE_PAGE_W-1:0] v_offset;
  logic [WRITE_PAGE_W-1:0] v_pitch;
  logic [WRITE_PAGE_W-1:0] u_offset;
  logic [WRITE_PAGE_W-1:0] u_pitch;
  logic [K_MAX-1:0] v_split;
  logic [K_MAX-1:0] u_split;
  logic gram_split_q;
  logic sigma_split_q;
  logic [K_MAX-1:0] v_split_q;
  logic [K_MAX-1:0] u_split_q;
  logic [BURSTS_W-1:0] gram_bursts;
  logic [BURSTS_W-1:0] sv_bursts;
  logic [BURSTS_W-1:0] u_bursts;
  logic [BURSTS_W-1:0] gram_bursts_q;
  logic [BURSTS_W-1:0] sv_bursts_q;
  logic [BURSTS_W-1:0] u_bursts_q;
  logic [SHARE_ROUNDS_W-1:0] gram_rounds_q;
  logic [SHARE_ROUNDS_W-1:0] sv_rounds_q;
  logic [SHARE_ROUNDS_W-1:0] u_rounds_q;

  logic [CYCLE_W-1:0] mac_source;
  logic [CYCLE_W-1:0] mac_addend;
  logic [FACTOR_W-1:0] mac_factor;
  logic [COEFF_W-1:0] mac_coeff;
  logic [PRODUCT_W-1:0] mac_product;
  logic [CYCLE_W-1:0] mac_result;

  // Steps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= STEP_IDLE;
      done_q <= 1'b0;
    end else if (calc_flush) begin
      step_q <= STEP_IDLE;
      done_q <= 1'b0;
    end else begin
      done_q <= (step_q == STEP_U_SHARE);
      if (admit_calc_valid) begin
        step_q <= STEP_GRAM;
      end else if (step_q == STEP_U_SHARE) begin
        step_q <= STEP_IDLE;
      end else if (step_q != STEP_IDLE) begin
        step_q <= step_e'(step_q + 1'b1);
      end
    end
  end

  // Request
  always_ff @(posedge clk) begin
    if (admit_calc_valid) begin
      desc_q <= admit_calc_desc;
      prefetch_allow_q <= admit_calc_prefetch_allow;
      write_allow_q <= admit_calc_write_allow;
    end
  end

  // Table entry, selected by a compare per K so that synthesis builds it as logic and not as
  // a ROM macro
  always_comb begin
    entry = '0;
    for (int unsigned k = 1; k <= K_MAX; k++) begin
      if (desc_q.k == 8'(k)) entry = TABLE[k];
    end
  end

  // The U builder's weight of one quad row, 4 per pass and 1 per last column
  assign quads = M_W'((desc_q.m + 8'd3) >> 2);
  assign ub_passes = K_W'((desc_q.t + (8'd1 << entry.ub_group_log2) - 8'd1) >> entry.ub_group_log2);
  assign ub_last = K_W'(desc_q.t) - ((ub_passes - K_W'(1)) << entry.ub_group_log2);
  assign ub_weight = (FACTOR_W'(ub_passes) << 2) + FACTOR_W'(ub_last);

  // Allowance beyond the share latency
  assign write_excess = (write_allow_q > 32'(SHARE_LATENCY)) ? write_allow_q - 32'(SHARE_LATENCY) :
      '0;

  // Export segments
  assign gram_beats = SEGMENT_BEATS_W'(beats_gram(desc_q.k));
  assign sigma_beats = SEGMENT_BEATS_W'((desc_q.t + 8'd3) >> 2);
  assign v_beats = SEGMENT_BEATS_W'((desc_q.k + 8'd3) >> 2);
  assign u_beats = desc_q.u_int16 ? SEGMENT_BEATS_W'((desc_q.m + 8'd7) >> 3)
                                  : SEGMENT_BEATS_W'((desc_q.m + 8'd3) >> 2);
  assign gram_offset = desc_q.gram_addr[WRITE_PAGE_LSB+:WRITE_PAGE_W];
  assign sigma_offset = desc_q.sv_addr[WRITE_PAGE_LSB+:WRITE_PAGE_W];
  assign v_offset = sigma_offset + WRITE_PAGE_W'(V_START_BEATS);
  assign v_pitch = WRITE_PAGE_W'(v_beats);
  assign u_offset = desc_q.u_addr[WRITE_PAGE_LSB+:WRITE_PAGE_W] + WRITE_PAGE_W'(desc_q.u_int16);
  assign u_pitch = desc_q.u_stride[WRITE_PAGE_LSB+:WRITE_PAGE_W];

  // Columns split at a page boundary
  for (genvar column = 0; column < K_MAX; column++) begin : g_column
    localparam logic [WRITE_PAGE_W-1:0] Index = WRITE_PAGE_W'(column);
    logic [WRITE_PAGE_W-1:0] v_start;
    logic [WRITE_PAGE_W-1:0] u_start;
    logic used;

    assign v_start = v_offset + v_pitch * Index;
    assign u_start = u_offset + u_pitch * Index;
    assign used = 8'(column) < desc_q.t;
    assign v_split[column] = used && page_split(v_start, v_beats);
    assign u_split[column] = used && page_split(u_start, u_beats);
  end

  always_ff @(posedge clk) begin
    if (step_q == STEP_GRAM) begin
      gram_split_q <= page_split(gram_offset, gram_beats);
      sigma_split_q <= page_split(sigma_offset, sigma_beats);
      v_split_q <= v_split;
      u_split_q <= u_split;
    end
  end

  // Burst counts
  always_comb begin
    logic [BURSTS_W-1:0] sigma_bursts;
    logic [BURSTS_W-1:0] v_bursts;
    logic [BURSTS_W-1:0] u_column_bursts;
    sigma_bursts = BURSTS_W'(1) + BURSTS_W'(sigma_split_q);
    v_bursts = BURSTS_W'(desc_q.t) + BURSTS_W'(count_ones(v_split_q));
    u_column_bursts = BURSTS_W'(desc_q.t) * BURSTS_W'(bursts_unsplit(u_beats));
    gram_bursts = bursts_unsplit(gram_beats) + BURSTS_W'(gram_split_q);
    sv_bursts = (desc_q.out_mask[OUT_SIGMA] ? sigma_bursts : '0) +
        (desc_q.out_mask[OUT_V] ? v_bursts : '0);
    u_bursts = BURSTS_W'(desc_q.u_int16) + u_column_bursts + BURSTS_W'(count_ones(u_split_q));
  end

  always_ff @(posedge clk) begin
    if (step_q == STEP_HH) begin
      gram_bursts_q <= gram_bursts;
      sv_bursts_q <= sv_bursts;
      u_bursts_q <= u_bursts;
      gram_rounds_q <= share_rounds(gram_bursts);
      sv_rounds_q <= share_rounds(sv_bursts);
      u_rounds_q <= share_rounds(u_bursts);
    end
  end

  // Operands of each step. The drain bound of an export takes two steps, the producer's end
  // plus WRITE_ALLOW and 112 cycles a burst, then the excess allowance once a full share.
  always_comb begin
    mac_source = acc_q;
    mac_addend = '0;
    mac_factor = '0;
    mac_coeff  = '0;
    unique case (step_q)
      STEP_GRAM: begin
        mac_factor = FACTOR_W'(desc_q.m);
        if (desc_q.m >= 8'(GRAM_LANES)) begin
          mac_addend = CYCLE_W'(entry.gram_high_base);
          mac_coeff  = COEFF_W'(entry.gram_high_slope);
        end else begin
          mac_addend = CYCLE_W'(entry.gram_low_base);
          mac_coeff  = COEFF_W'(entry.gram_low_slope);
        end
      end
      STEP_HH:   mac_addend = CYCLE_W'(entry.hh);
      STEP_DC: begin
        mac_addend = CYCLE_W'(entry.dc_base);
        mac_factor = FACTOR_W'(desc_q.iters);
        mac_coeff  = COEFF_W'(entry.dc_slope);
      end
      STEP_BACK: begin
        mac_addend = CYCLE_W'(entry.back_base);
        mac_factor = FACTOR_W'(desc_q.t);
        mac_coeff  = COEFF_W'(entry.back_slope);
      end
      STEP_UB: begin
        mac_addend = CYCLE_W'(entry.ub_base);
        mac_factor = FACTOR_W'(quads);
        mac_coeff  = COEFF_W'(ub_weight);
      end
      STEP_PREFETCH: begin
        mac_source = sched_q.stage1_start;
        mac_addend = -CYCLE_W'(prefetch_allow_q);
      end
      STEP_LEAD: mac_addend = -CYCLE_W'(LEAD_MARGIN);
      STEP_GRAM_DRAIN: begin
        mac_source = sched_q.stage2_start;
        mac_addend = CYCLE_W'(write_allow_q);
        mac_factor = FACTOR_W'(gram_bursts_q);
        mac_coeff  = COEFF_W'(DRAIN_PER_BURST);
      end
      STEP_GRAM_SHARE: begin
        mac_factor = FACTOR_W'(gram_rounds_q);
        mac_coeff  = write_excess;
      end
      STEP_SV_DRAIN: begin
        mac_source = sched_q.stage5_start;
        mac_addend = CYCLE_W'(write_allow_q);
        mac_factor = FACTOR_W'(sv_bursts_q);
        mac_coeff  = COEFF_W'(DRAIN_PER_BURST);
      end
      STEP_SV_SHARE: begin
        mac_factor = FACTOR_W'(sv_rounds_q);
        mac_coeff  = write_excess;
      end
      STEP_U_DRAIN: begin
        mac_source = sched_q.stage5_finish;
        mac_addend = CYCLE_W'(write_allow_q);
        mac_factor = FACTOR_W'(u_bursts_q);
        mac_coeff  = COEFF_W'(DRAIN_PER_BURST);
      end
      STEP_U_SHARE: begin
        mac_factor = FACTOR_W'(u_rounds_q);
        mac_coeff  = write_excess;
      end
      default:   ;
    endcase
  end

  // Multiply-accumulate
  assign mac_product = PRODUCT_W'(mac_factor) * PRODUCT_W'(mac_coeff);
  assign mac_result  = mac_source + mac_addend + CYCLE_W'(mac_product);

  // Schedule, one time a step
  always_ff @(posedge clk) begin
    if (admit_calc_valid) begin
      acc_q <= admit_calc_release;
      sched_q.stage1_start <= admit_calc_release;
    end else if (step_q != STEP_IDLE) begin
      acc_q <= mac_result;
    end

    unique case (step_q)
      STEP_GRAM: begin
        sched_q.stage2_start <= mac_result;
        sched_q.granules <= 3'((desc_q.m + 8'(GRANULE_ROWS - 1)) >> $clog2(GRANULE_ROWS));
        sched_q.want_gram <= desc_q.out_mask[OUT_GRAM];
        sched_q.want_sv <= desc_q.out_mask[OUT_SIGMA] || desc_q.out_mask[OUT_V];
        sched_q.want_u <= desc_q.out_mask[OUT_U];
      end
      STEP_HH: sched_q.stage3_start <= mac_result;
      STEP_DC: sched_q.stage4_start <= mac_result;
      STEP_BACK: sched_q.stage5_start <= mac_result;
      STEP_UB: sched_q.stage5_finish <= mac_result;
      STEP_PREFETCH: sched_q.prefetch_limit <= mac_result;
      STEP_LEAD: sched_q.lead_limit <= mac_result;
      STEP_GRAM_DRAIN, STEP_GRAM_SHARE: sched_q.gram_end <= mac_result;
      STEP_SV_DRAIN, STEP_SV_SHARE: sched_q.sv_end <= mac_result;
      STEP_U_DRAIN, STEP_U_SHARE: sched_q.u_end <= mac_result;
      default: ;
    endcase
  end

  assign calc_admit_valid = done_q;
  assign calc_admit_sched = sched_q;

endmodule
