// Formal harness of the stage 4 sequencer: the hand-off comes exactly lat_back after the start
module msv_back_formal
  import msv_pkg::*;
  import msv_sched_pkg::*;
(
    input logic clk,
    input logic dc_back_start,
    input msv_job_t dc_back_job,
    input msv_fp32_row_t dc_back_rd_data,
    input msv_cfp32_t refl_back_rd_data
);

  localparam int unsigned COUNT_W = 8;

  // Table latencies by K and T, so that the solver sees constants and not the multipliers of
  // lat_back
  typedef logic [K_MAX:1][K_MAX:1][COUNT_W-1:0] lat_table_t;

  function automatic lat_table_t lat_table();
    lat_table_t table_value;
    table_value = '0;
    for (int unsigned k = 1; k <= K_MAX; k++) begin
      for (int unsigned t = 1; t <= k; t++) table_value[k][t] = COUNT_W'(lat_back(k, t));
    end
    return table_value;
  endfunction

  localparam lat_table_t LAT_TABLE = lat_table();

  // The schedule registers that msv_back forms over the first cycles of a job, by K and T.
  // The pass period uses at least one tree level, as the RTL does, which lat_back does not
  // need because a job of K = 1 has no pass.
  typedef struct packed {
    logic [COUNT_W-1:0] period;
    logic [COUNT_W-1:0] first;
    logic [COUNT_W-1:0] v_beats;
    logic [COUNT_W-1:0] pass_span;
    logic [COUNT_W-1:0] out_start;
  } plan_t;

  typedef plan_t [K_MAX:1][K_MAX:1] plan_table_t;

  function automatic plan_table_t plan_table();
    plan_table_t table_value;
    int unsigned sort_levels;
    int unsigned sorted;
    table_value = '0;
    sort_levels = clog2_small(LANES);
    sorted = DC_RD_LAT + (((sort_levels * (sort_levels + 1)) / 2 + 1) / 2);
    for (int unsigned k = 1; k <= K_MAX; k++) begin
      for (int unsigned t = 1; t <= k; t++) begin
        int unsigned tree_levels;
        int unsigned period;
        int unsigned first;
        int unsigned out_start;
        tree_levels = (k > 2) ? clog2_small(k) : 1;
        period = 17 + 2 * tree_levels;
        if (t > period) period = t;
        if (k + 1 > period) period = k + 1;
        first = (k + 6 > sorted) ? k + 6 : sorted;
        out_start = first + (k - 1) * period;
        if (sorted + 17 + t > out_start) out_start = sorted + 17 + t;
        table_value[k][t].period = COUNT_W'(period);
        table_value[k][t].first = COUNT_W'(first);
        table_value[k][t].v_beats = COUNT_W'(t * ((k + 3) / 4));
        table_value[k][t].pass_span = COUNT_W'((k - 1) * period);
        table_value[k][t].out_start = COUNT_W'(out_start);
      end
    end
    return table_value;
  endfunction

  localparam plan_table_t PLAN_TABLE = plan_table();

  logic rst_n;
  logic init_q = 1'b1;
  logic back_dc_rd_valid;
  logic back_dc_rd_engine;
  logic back_dc_rd_bank;
  logic back_dc_rd_lambda;
  logic [KIDX_W-1:0] back_dc_rd_row;
  logic back_refl_rd_valid;
  logic [1:0] back_refl_rd_slot;
  logic [REFL_ADDR_W-1:0] back_refl_rd_addr;
  logic back_ub_wr_valid;
  logic back_ub_wr_bank;
  logic back_ub_wr_sigma;
  logic [KIDX_W-1:0] back_ub_wr_row;
  logic [KIDX_W-1:0] back_ub_wr_col;
  msv_cfp32_t [3:0] back_ub_wr_data;
  logic [3:0] back_ub_wr_word_en;
  logic back_xbuf_wr_valid;
  logic back_xbuf_wr_bank;
  logic [SV_XADDR_W-1:0] back_xbuf_wr_addr;
  logic [AXI_DATA_W-1:0] back_xbuf_wr_data;
  logic [3:0] back_xbuf_wr_word_en;
  logic back_ub_start;
  msv_job_t back_ub_job;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  msv_back u_back (
      .clk(clk),
      .rst_n(rst_n),
      .dc_back_start(dc_back_start),
      .dc_back_job(dc_back_job),
      .back_dc_rd_valid(back_dc_rd_valid),
      .back_dc_rd_engine(back_dc_rd_engine),
      .back_dc_rd_bank(back_dc_rd_bank),
      .back_dc_rd_lambda(back_dc_rd_lambda),
      .back_dc_rd_row(back_dc_rd_row),
      .dc_back_rd_data(dc_back_rd_data),
      .back_refl_rd_valid(back_refl_rd_valid),
      .back_refl_rd_slot(back_refl_rd_slot),
      .back_refl_rd_addr(back_refl_rd_addr),
      .refl_back_rd_data(refl_back_rd_data),
      .back_ub_wr_valid(back_ub_wr_valid),
      .back_ub_wr_bank(back_ub_wr_bank),
      .back_ub_wr_sigma(back_ub_wr_sigma),
      .back_ub_wr_row(back_ub_wr_row),
      .back_ub_wr_col(back_ub_wr_col),
      .back_ub_wr_data(back_ub_wr_data),
      .back_ub_wr_word_en(back_ub_wr_word_en),
      .back_xbuf_wr_valid(back_xbuf_wr_valid),
      .back_xbuf_wr_bank(back_xbuf_wr_bank),
      .back_xbuf_wr_addr(back_xbuf_wr_addr),
      .back_xbuf_wr_data(back_xbuf_wr_data),
      .back_xbuf_wr_word_en(back_xbuf_wr_word_en),
      .back_ub_start(back_ub_start),
      .back_ub_job(back_ub_job)
  );

  // Cycles since the start of the job in the stage
  logic busy_q;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] latency_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      count_q <= '0;
      latency_q <= '0;
    end else if (dc_back_start) begin
      busy_q <= 1'b1;
      count_q <= COUNT_W'(1);
      latency_q <= LAT_TABLE[dc_back_job.k][dc_back_job.t];
    end else begin
      if (back_ub_start) busy_q <= 1'b0;
      if (busy_q && (count_q != '1)) count_q <= count_q + 1'b1;
    end
  end

  // msv_cmd starts a job only with parameters in range and only on a free stage, or in the
  // cycle the stage hands its job on
  always_comb begin
    if (!rst_n) assume (!dc_back_start);
    if (dc_back_start) begin
      assume ((32'(dc_back_job.k) >= 1) && (32'(dc_back_job.k) <= K_MAX)
          && (32'(dc_back_job.m) >= 32'(dc_back_job.k)) && (32'(dc_back_job.m) <= M_MAX)
          && (32'(dc_back_job.t) >= 1) && (32'(dc_back_job.t) <= 32'(dc_back_job.k)));
      assume (!busy_q || back_ub_start);
    end
  end

  always_comb begin
    if (rst_n) begin
      if (back_ub_start) assert (busy_q && (count_q == latency_q));
      if (busy_q && (count_q == latency_q)) assert (back_ub_start);
    end
  end

  // Sequencer state against the count, so that the proof is inductive. The job is the
  // sequencer's own copy.
  logic busy;
  logic [LAT_W-1:0] count;
  logic [K_W-1:0] job_k;
  logic [K_W-1:0] job_t;
  plan_t plan;

  assign busy = u_back.busy;
  assign count = u_back.count;
  assign job_k = u_back.job_q.k;
  assign job_t = u_back.job_q.t;
  assign plan = PLAN_TABLE[job_k][job_t];

  always_comb begin
    if (rst_n) begin
      assert (busy == busy_q);
      if (busy_q) begin
        assert ((job_k >= K_W'(1)) && (32'(job_k) <= K_MAX) && (job_t >= K_W'(1))
            && (job_t <= job_k));
        assert (latency_q == LAT_TABLE[job_k][job_t]);
        assert ((count_q <= latency_q) && (32'(count) + 1 == 32'(count_q)));
        if (count >= LAT_W'(1)) begin
          assert (32'(u_back.period_q) == 32'(plan.period));
          assert (32'(u_back.first_q) == 32'(plan.first));
          assert (32'(u_back.v_beats_q) == 32'(plan.v_beats));
        end
        if (count >= LAT_W'(2)) assert (32'(u_back.pass_span_q) == 32'(plan.pass_span));
        if (count >= LAT_W'(3)) assert (32'(u_back.out_start_q) == 32'(plan.out_start));
        if (count >= LAT_W'(4)) assert (32'(u_back.done_at_q) + 1 == 32'(latency_q));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (back_ub_start && (back_ub_job.k >= K_W'(2)));
      cover (back_ub_start && dc_back_start);
    end
  end

endmodule
