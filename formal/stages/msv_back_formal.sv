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

  localparam int unsigned COUNT_W = 9;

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
      latency_q <= COUNT_W'(lat_back(int'(dc_back_job.k), int'(dc_back_job.t)));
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

  always_comb begin
    if (rst_n) begin
      cover (back_ub_start && (back_ub_job.k == K_W'(K_MAX)));
      cover (back_ub_start && dc_back_start);
    end
  end

endmodule
