// Formal harness of the stage 1 sequencer: the hand-off comes exactly lat_gram after the start
module msv_gram_formal
  import msv_pkg::*;
  import msv_sched_pkg::*;
(
    input logic                  clk,
    input logic                  cmd_gram_start,
    input msv_job_t              cmd_gram_job,
    input msv_h_row_t            chbuf_gram_rd_data
);

  localparam int unsigned COUNT_W = 8;

  logic rst_n;
  logic init_q = 1'b1;
  logic gram_chbuf_rd_valid;
  logic [CHBUF_ROW_W-1:0] gram_chbuf_rd_row;
  logic gram_hh_wr_valid;
  logic gram_hh_wr_bank;
  logic [KIDX_W-1:0] gram_hh_wr_row;
  logic [KIDX_W-1:0] gram_hh_wr_col;
  msv_cfp32_t gram_hh_wr_data;
  logic gram_xbuf_wr_valid;
  logic gram_xbuf_wr_bank;
  logic [GRAM_XADDR_W-1:0] gram_xbuf_wr_addr;
  logic [63:0] gram_xbuf_wr_data;
  logic gram_hh_start;
  msv_job_t gram_hh_job;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  msv_gram u_gram (
      .clk                (clk),
      .rst_n              (rst_n),
      .cmd_gram_start     (cmd_gram_start),
      .cmd_gram_job       (cmd_gram_job),
      .gram_chbuf_rd_valid(gram_chbuf_rd_valid),
      .gram_chbuf_rd_row  (gram_chbuf_rd_row),
      .chbuf_gram_rd_data (chbuf_gram_rd_data),
      .gram_hh_wr_valid   (gram_hh_wr_valid),
      .gram_hh_wr_bank    (gram_hh_wr_bank),
      .gram_hh_wr_row     (gram_hh_wr_row),
      .gram_hh_wr_col     (gram_hh_wr_col),
      .gram_hh_wr_data    (gram_hh_wr_data),
      .gram_xbuf_wr_valid (gram_xbuf_wr_valid),
      .gram_xbuf_wr_bank  (gram_xbuf_wr_bank),
      .gram_xbuf_wr_addr  (gram_xbuf_wr_addr),
      .gram_xbuf_wr_data  (gram_xbuf_wr_data),
      .gram_hh_start      (gram_hh_start),
      .gram_hh_job        (gram_hh_job)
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
    end else if (cmd_gram_start) begin
      busy_q <= 1'b1;
      count_q <= COUNT_W'(1);
      latency_q <= COUNT_W'(lat_gram(int'(cmd_gram_job.m), int'(cmd_gram_job.k)));
    end else begin
      if (gram_hh_start) busy_q <= 1'b0;
      if (busy_q && (count_q != '1)) count_q <= count_q + 1'b1;
    end
  end

  // msv_cmd starts a job only with parameters in range and only on a free stage, or in the
  // cycle the stage hands its job on
  always_comb begin
    if (!rst_n) assume (!cmd_gram_start);
    if (cmd_gram_start) begin
      assume ((cmd_gram_job.k >= K_W'(1)) && (32'(cmd_gram_job.k) <= K_MAX)
          && (32'(cmd_gram_job.m) >= 32'(cmd_gram_job.k)) && (32'(cmd_gram_job.m) <= M_MAX));
      assume (!busy_q || gram_hh_start);
    end
  end

  always_comb begin
    if (rst_n) begin
      if (gram_hh_start) assert (busy_q && (count_q == latency_q));
      if (busy_q && (count_q == latency_q)) assert (gram_hh_start);
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (gram_hh_start && (latency_q == COUNT_W'(lat_gram(M_MAX, K_MAX))));
      cover (gram_hh_start && cmd_gram_start);
    end
  end

endmodule
