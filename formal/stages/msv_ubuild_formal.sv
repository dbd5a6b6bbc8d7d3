// Formal harness of the stage 5 sequencer: done comes exactly lat_ub after the start
module msv_ubuild_formal
  import msv_pkg::*;
  import msv_sched_pkg::*;
(
    input logic                   clk,
    input logic                   back_ub_start,
    input msv_job_t               back_ub_job,
    input logic                   back_ub_wr_valid,
    input logic                   back_ub_wr_bank,
    input logic                   back_ub_wr_sigma,
    input logic       [KIDX_W-1:0] back_ub_wr_row,
    input logic       [KIDX_W-1:0] back_ub_wr_col,
    input msv_cfp32_t [       3:0] back_ub_wr_data,
    input logic       [       3:0] back_ub_wr_word_en,
    input msv_h_row_t              chbuf_ub_rd_data
);

  localparam int unsigned COUNT_W = 10;

  // Table latencies by M, K and T, constants for the solver
  typedef logic [M_MAX:1][K_MAX:1][K_MAX:1][COUNT_W-1:0] lat_table_t;

  function automatic lat_table_t lat_table();
    lat_table_t table_value;
    table_value = '0;
    for (int unsigned m = 1; m <= M_MAX; m++) begin
      for (int unsigned k = 1; k <= K_MAX; k++) begin
        for (int unsigned t = 1; t <= k; t++) table_value[m][k][t] = COUNT_W'(lat_ub(m, k, t));
      end
    end
    return table_value;
  endfunction

  localparam lat_table_t LAT_TABLE = lat_table();

  logic rst_n;
  logic init_q = 1'b1;
  logic ub_chbuf_rd_valid;
  logic [CHBUF_ROW_W-1:0] ub_chbuf_rd_row;
  logic ub_xbuf_wr_valid;
  logic ub_xbuf_wr_bank;
  logic [U_XADDR_W-1:0] ub_xbuf_wr_addr;
  logic [AXI_DATA_W-1:0] ub_xbuf_wr_data;
  logic [3:0] ub_xbuf_wr_word_en;
  logic ub_cmd_done;
  msv_job_t ub_cmd_job;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  msv_ubuild u_ubuild (
      .clk               (clk),
      .rst_n             (rst_n),
      .back_ub_start     (back_ub_start),
      .back_ub_job       (back_ub_job),
      .back_ub_wr_valid  (back_ub_wr_valid),
      .back_ub_wr_bank   (back_ub_wr_bank),
      .back_ub_wr_sigma  (back_ub_wr_sigma),
      .back_ub_wr_row    (back_ub_wr_row),
      .back_ub_wr_col    (back_ub_wr_col),
      .back_ub_wr_data   (back_ub_wr_data),
      .back_ub_wr_word_en(back_ub_wr_word_en),
      .ub_chbuf_rd_valid (ub_chbuf_rd_valid),
      .ub_chbuf_rd_row   (ub_chbuf_rd_row),
      .chbuf_ub_rd_data  (chbuf_ub_rd_data),
      .ub_xbuf_wr_valid  (ub_xbuf_wr_valid),
      .ub_xbuf_wr_bank   (ub_xbuf_wr_bank),
      .ub_xbuf_wr_addr   (ub_xbuf_wr_addr),
      .ub_xbuf_wr_data   (ub_xbuf_wr_data),
      .ub_xbuf_wr_word_en(ub_xbuf_wr_word_en),
      .ub_cmd_done       (ub_cmd_done),
      .ub_cmd_job        (ub_cmd_job)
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
    end else if (back_ub_start) begin
      busy_q <= 1'b1;
      count_q <= COUNT_W'(1);
      latency_q <= LAT_TABLE[back_ub_job.m][back_ub_job.k][back_ub_job.t];
    end else begin
      if (ub_cmd_done) busy_q <= 1'b0;
      if (busy_q && (count_q != '1)) count_q <= count_q + 1'b1;
    end
  end

  // msv_cmd starts a job only with parameters in range and only on a free stage, or in the
  // cycle the stage reports done
  always_comb begin
    if (!rst_n) assume (!back_ub_start);
    if (back_ub_start) begin
      assume ((back_ub_job.k >= K_W'(1)) && (32'(back_ub_job.k) <= K_MAX)
          && (32'(back_ub_job.m) >= 32'(back_ub_job.k)) && (32'(back_ub_job.m) <= M_MAX)
          && (back_ub_job.t >= K_W'(1)) && (back_ub_job.t <= back_ub_job.k));
      assume (!busy_q || ub_cmd_done);
    end
  end

  always_comb begin
    if (rst_n) begin
      if (ub_cmd_done) assert (busy_q && (count_q == latency_q));
      if (busy_q && (count_q == latency_q)) assert (ub_cmd_done);
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (ub_cmd_done && (ub_cmd_job.k >= K_W'(2)));
      cover (ub_cmd_done && back_ub_start);
    end
  end

endmodule
