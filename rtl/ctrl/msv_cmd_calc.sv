// Schedule calculator: stage starts, finishes and export bank ends of one job.
// The stage latencies come from the msv_sched_pkg functions, and the sums are split
// over five register stages so no stage adds more than four operands.
// The drain bound of a bank counts the write bursts of its export. We find the page offset of
// every column in parallel in the first stage, and count the columns that a 4 KB boundary
// splits in the second. A write allowance above the share latency is booked again for every
// full share of five bursts behind the first five.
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

  localparam int unsigned STAGES = 5;
  localparam int unsigned OFFSET_W = 40;
  localparam int unsigned LEAD_MARGIN = 32;

  // Rounds times the excess allowance, one shifted copy per bit of the rounds
  function automatic logic [OFFSET_W-1:0] share_extra(input logic [SHARE_ROUNDS_W-1:0] rounds,
                                                      input logic [OFFSET_W-1:0] excess);
    logic [OFFSET_W-1:0] sum;
    sum = '0;
    for (int unsigned i = 0; i < SHARE_ROUNDS_W; i++) begin
      if (rounds[i]) sum = sum + (excess << i);
    end
    return sum;
  endfunction

  typedef struct packed {
    logic [CYCLE_W-1:0] release_time;
    logic [OFFSET_W-1:0] lat1;
    logic [OFFSET_W-1:0] lat2;
    logic [OFFSET_W-1:0] lat3;
    logic [OFFSET_W-1:0] lat4;
    logic [OFFSET_W-1:0] lat5;
    logic [OFFSET_W-1:0] prefetch_allow;
    logic [OFFSET_W-1:0] write_allow;
    logic [OFFSET_W-1:0] write_excess;
    logic [SEGMENT_BEATS_W-1:0] gram_beats;
    logic [WRITE_PAGE_W-1:0] gram_offset;
    logic sigma_split;
    logic [K_MAX-1:0] v_split;
    logic [K_MAX-1:0] u_split;
    logic [1:0] u_column_bursts;
    logic [7:0] columns;
    logic [2:0] granules;
    logic want_gram;
    logic want_sigma;
    logic want_v;
    logic want_u;
    logic u_int16;
  } lat_t;

  typedef struct packed {
    logic [CYCLE_W-1:0] release_time;
    logic [OFFSET_W-1:0] off2;
    logic [OFFSET_W-1:0] off3;
    logic [OFFSET_W-1:0] off4;
    logic [OFFSET_W-1:0] off5;
    logic [OFFSET_W-1:0] off_finish;
    logic [OFFSET_W-1:0] prefetch_allow;
    logic [OFFSET_W-1:0] write_allow;
    logic [OFFSET_W-1:0] write_excess;
    logic [BURSTS_W-1:0] gram_bursts;
    logic [BURSTS_W-1:0] sv_bursts;
    logic [BURSTS_W-1:0] u_bursts;
    logic [SHARE_ROUNDS_W-1:0] gram_rounds;
    logic [SHARE_ROUNDS_W-1:0] sv_rounds;
    logic [SHARE_ROUNDS_W-1:0] u_rounds;
    logic [2:0] granules;
    logic want_gram;
    logic want_sv;
    logic want_u;
  } part_t;

  typedef struct packed {
    logic [CYCLE_W-1:0] release_time;
    logic [OFFSET_W-1:0] off2;
    logic [OFFSET_W-1:0] off3;
    logic [OFFSET_W-1:0] off4;
    logic [OFFSET_W-1:0] off5;
    logic [OFFSET_W-1:0] off_finish;
    logic [OFFSET_W-1:0] drain_gram;
    logic [OFFSET_W-1:0] drain_sv;
    logic [OFFSET_W-1:0] drain_u;
    logic [OFFSET_W-1:0] extra_gram;
    logic [OFFSET_W-1:0] extra_sv;
    logic [OFFSET_W-1:0] extra_u;
    logic [OFFSET_W-1:0] prefetch_allow;
    logic [2:0] granules;
    logic want_gram;
    logic want_sv;
    logic want_u;
  } offset_t;

  logic [STAGES-1:0] valid_q;
  // Only the job dimensions, output mask and export addresses of the descriptor are used here
  /* verilator lint_off UNUSEDSIGNAL */
  msv_desc_t desc_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CYCLE_W-1:0] release_s1;
  logic [OFFSET_W-1:0] prefetch_allow_s1;
  logic [OFFSET_W-1:0] write_allow_s1;
  logic [OFFSET_W-1:0] write_excess_s1;
  logic [SEGMENT_BEATS_W-1:0] sigma_beats_s1;
  logic [SEGMENT_BEATS_W-1:0] v_beats_s1;
  logic [SEGMENT_BEATS_W-1:0] u_beats_s1;
  logic [WRITE_PAGE_W-1:0] sigma_offset_s1;
  logic [WRITE_PAGE_W-1:0] v_offset_s1;
  logic [WRITE_PAGE_W-1:0] v_pitch_s1;
  logic [WRITE_PAGE_W-1:0] u_offset_s1;
  logic [WRITE_PAGE_W-1:0] u_pitch_s1;
  logic [K_MAX-1:0] v_split_s1;
  logic [K_MAX-1:0] u_split_s1;
  lat_t lat_s2;
  logic gram_split_s2;
  logic [K_W-1:0] v_splits_s2;
  logic [K_W-1:0] u_splits_s2;
  logic [BURSTS_W-1:0] gram_bursts_s2;
  logic [BURSTS_W-1:0] sv_bursts_s2;
  logic [BURSTS_W-1:0] u_bursts_s2;
  part_t part_s3;
  offset_t off_s4;
  msv_sched_t sched_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (calc_flush) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], admit_calc_valid};
    end
  end

  // Inputs
  always_ff @(posedge clk) begin
    if (admit_calc_valid) begin
      desc_s1 <= admit_calc_desc;
      release_s1 <= admit_calc_release;
      prefetch_allow_s1 <= OFFSET_W'(admit_calc_prefetch_allow);
      write_allow_s1 <= OFFSET_W'(admit_calc_write_allow);
    end
  end

  // Allowance beyond the share latency
  assign write_excess_s1 = (write_allow_s1 > OFFSET_W'(SHARE_LATENCY)) ?
      write_allow_s1 - OFFSET_W'(SHARE_LATENCY) : '0;

  // Export segments
  assign sigma_beats_s1 = SEGMENT_BEATS_W'((desc_s1.t + 8'd3) >> 2);
  assign v_beats_s1 = SEGMENT_BEATS_W'((desc_s1.k + 8'd3) >> 2);
  assign u_beats_s1 = desc_s1.u_int16 ? SEGMENT_BEATS_W'((desc_s1.m + 8'd7) >> 3)
                                      : SEGMENT_BEATS_W'((desc_s1.m + 8'd3) >> 2);
  assign sigma_offset_s1 = desc_s1.sv_addr[WRITE_PAGE_LSB+:WRITE_PAGE_W];
  assign v_offset_s1 = sigma_offset_s1 + WRITE_PAGE_W'(V_START_BEATS);
  assign v_pitch_s1 = WRITE_PAGE_W'(v_beats_s1);
  assign u_offset_s1 = desc_s1.u_addr[WRITE_PAGE_LSB+:WRITE_PAGE_W] +
      WRITE_PAGE_W'(desc_s1.u_int16);
  assign u_pitch_s1 = desc_s1.u_stride[WRITE_PAGE_LSB+:WRITE_PAGE_W];

  // Columns split at a page boundary
  for (genvar column = 0; column < K_MAX; column++) begin : g_column
    localparam logic [WRITE_PAGE_W-1:0] Index = WRITE_PAGE_W'(column);
    logic [WRITE_PAGE_W-1:0] v_start;
    logic [WRITE_PAGE_W-1:0] u_start;
    logic used;

    assign v_start = v_offset_s1 + v_pitch_s1 * Index;
    assign u_start = u_offset_s1 + u_pitch_s1 * Index;
    assign used = 8'(column) < desc_s1.t;
    assign v_split_s1[column] = used && page_split(v_start, v_beats_s1);
    assign u_split_s1[column] = used && page_split(u_start, u_beats_s1);
  end

  // Stage latencies and export segments
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      int unsigned m;
      int unsigned k;
      int unsigned t;
      int unsigned iters;
      m = int'(desc_s1.m);
      k = int'(desc_s1.k);
      t = int'(desc_s1.t);
      iters = int'(desc_s1.iters);
      lat_s2.release_time <= release_s1;
      lat_s2.lat1 <= OFFSET_W'(lat_gram(m, k));
      lat_s2.lat2 <= OFFSET_W'(lat_hh(k));
      lat_s2.lat3 <= OFFSET_W'(lat_dc(k, iters));
      lat_s2.lat4 <= OFFSET_W'(lat_back(k, t));
      lat_s2.lat5 <= OFFSET_W'(lat_ub(m, k, t));
      lat_s2.prefetch_allow <= prefetch_allow_s1;
      lat_s2.write_allow <= write_allow_s1;
      lat_s2.write_excess <= write_excess_s1;
      lat_s2.gram_beats <= SEGMENT_BEATS_W'(beats_gram(desc_s1.k));
      lat_s2.gram_offset <= desc_s1.gram_addr[WRITE_PAGE_LSB+:WRITE_PAGE_W];
      lat_s2.sigma_split <= page_split(sigma_offset_s1, sigma_beats_s1);
      lat_s2.v_split <= v_split_s1;
      lat_s2.u_split <= u_split_s1;
      lat_s2.u_column_bursts <= 2'(bursts_unsplit(u_beats_s1));
      lat_s2.columns <= desc_s1.t;
      lat_s2.granules <= 3'((desc_s1.m + 8'(GRANULE_ROWS - 1)) >> $clog2(GRANULE_ROWS));
      lat_s2.want_gram <= desc_s1.out_mask[OUT_GRAM];
      lat_s2.want_sigma <= desc_s1.out_mask[OUT_SIGMA];
      lat_s2.want_v <= desc_s1.out_mask[OUT_V];
      lat_s2.want_u <= desc_s1.out_mask[OUT_U];
      lat_s2.u_int16 <= desc_s1.u_int16;
    end
  end

  // Burst counts
  assign gram_split_s2 = page_split(lat_s2.gram_offset, lat_s2.gram_beats);
  assign v_splits_s2   = count_ones(lat_s2.v_split);
  assign u_splits_s2   = count_ones(lat_s2.u_split);

  always_comb begin
    logic [BURSTS_W-1:0] sigma_bursts;
    logic [BURSTS_W-1:0] v_bursts;
    logic [BURSTS_W-1:0] u_column_bursts;
    sigma_bursts = BURSTS_W'(1) + BURSTS_W'(lat_s2.sigma_split);
    v_bursts = BURSTS_W'(lat_s2.columns) + BURSTS_W'(v_splits_s2);
    u_column_bursts = BURSTS_W'(lat_s2.columns) * BURSTS_W'(lat_s2.u_column_bursts);
    gram_bursts_s2 = bursts_unsplit(lat_s2.gram_beats) + BURSTS_W'(gram_split_s2);
    sv_bursts_s2 = (lat_s2.want_sigma ? sigma_bursts : '0) + (lat_s2.want_v ? v_bursts : '0);
    u_bursts_s2 = BURSTS_W'(lat_s2.u_int16) + u_column_bursts + BURSTS_W'(u_splits_s2);
  end

  // Partial sums
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      part_s3.release_time <= lat_s2.release_time;
      part_s3.off2 <= lat_s2.lat1;
      part_s3.off3 <= lat_s2.lat1 + lat_s2.lat2;
      part_s3.off4 <= lat_s2.lat3;
      part_s3.off5 <= lat_s2.lat3 + lat_s2.lat4;
      part_s3.off_finish <= lat_s2.lat5;
      part_s3.prefetch_allow <= lat_s2.prefetch_allow;
      part_s3.write_allow <= lat_s2.write_allow;
      part_s3.write_excess <= lat_s2.write_excess;
      part_s3.gram_bursts <= gram_bursts_s2;
      part_s3.sv_bursts <= sv_bursts_s2;
      part_s3.u_bursts <= u_bursts_s2;
      part_s3.gram_rounds <= share_rounds(gram_bursts_s2);
      part_s3.sv_rounds <= share_rounds(sv_bursts_s2);
      part_s3.u_rounds <= share_rounds(u_bursts_s2);
      part_s3.granules <= lat_s2.granules;
      part_s3.want_gram <= lat_s2.want_gram;
      part_s3.want_sv <= lat_s2.want_sigma || lat_s2.want_v;
      part_s3.want_u <= lat_s2.want_u;
    end
  end

  // Offsets from the release and drain bounds
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      off_s4.release_time <= part_s3.release_time;
      off_s4.off2 <= part_s3.off2;
      off_s4.off3 <= part_s3.off3;
      off_s4.off4 <= part_s3.off3 + part_s3.off4;
      off_s4.off5 <= part_s3.off3 + part_s3.off5;
      off_s4.off_finish <= part_s3.off3 + part_s3.off5 + part_s3.off_finish;
      off_s4.drain_gram <= OFFSET_W'(drain_cycles(part_s3.gram_bursts)) + part_s3.write_allow;
      off_s4.drain_sv <= OFFSET_W'(drain_cycles(part_s3.sv_bursts)) + part_s3.write_allow;
      off_s4.drain_u <= OFFSET_W'(drain_cycles(part_s3.u_bursts)) + part_s3.write_allow;
      off_s4.extra_gram <= share_extra(part_s3.gram_rounds, part_s3.write_excess);
      off_s4.extra_sv <= share_extra(part_s3.sv_rounds, part_s3.write_excess);
      off_s4.extra_u <= share_extra(part_s3.u_rounds, part_s3.write_excess);
      off_s4.prefetch_allow <= part_s3.prefetch_allow;
      off_s4.granules <= part_s3.granules;
      off_s4.want_gram <= part_s3.want_gram;
      off_s4.want_sv <= part_s3.want_sv;
      off_s4.want_u <= part_s3.want_u;
    end
  end

  // Absolute cycles
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      logic [ CYCLE_W-1:0] r;
      logic [OFFSET_W-1:0] gram_off;
      logic [OFFSET_W-1:0] sv_off;
      logic [OFFSET_W-1:0] u_off;
      r = off_s4.release_time;
      gram_off = off_s4.off2 + off_s4.drain_gram + off_s4.extra_gram;
      sv_off = off_s4.off5 + off_s4.drain_sv + off_s4.extra_sv;
      u_off = off_s4.off_finish + off_s4.drain_u + off_s4.extra_u;
      sched_s5.stage1_start <= r;
      sched_s5.stage2_start <= r + CYCLE_W'(off_s4.off2);
      sched_s5.stage3_start <= r + CYCLE_W'(off_s4.off3);
      sched_s5.stage4_start <= r + CYCLE_W'(off_s4.off4);
      sched_s5.stage5_start <= r + CYCLE_W'(off_s4.off5);
      sched_s5.stage5_finish <= r + CYCLE_W'(off_s4.off_finish);
      sched_s5.gram_end <= r + CYCLE_W'(gram_off);
      sched_s5.sv_end <= r + CYCLE_W'(sv_off);
      sched_s5.u_end <= r + CYCLE_W'(u_off);
      sched_s5.lead_limit <= r - CYCLE_W'(off_s4.prefetch_allow) - CYCLE_W'(LEAD_MARGIN);
      sched_s5.prefetch_limit <= r - CYCLE_W'(off_s4.prefetch_allow);
      sched_s5.granules <= off_s4.granules;
      sched_s5.want_gram <= off_s4.want_gram;
      sched_s5.want_sv <= off_s4.want_sv;
      sched_s5.want_u <= off_s4.want_u;
    end
  end

  assign calc_admit_valid = valid_q[STAGES-1];
  assign calc_admit_sched = sched_s5;

endmodule
