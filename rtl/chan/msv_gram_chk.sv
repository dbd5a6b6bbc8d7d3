// Gram stage checker
module msv_gram_chk
  import msv_pkg::*;
  import msv_sched_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          cmd_gram_start,
    input msv_job_t                      cmd_gram_job,
    input logic                          gram_chbuf_rd_valid,
    input logic                          gram_hh_wr_valid,
    input logic                          gram_hh_wr_bank,
    input logic       [      KIDX_W-1:0] gram_hh_wr_row,
    input logic       [      KIDX_W-1:0] gram_hh_wr_col,
    input msv_cfp32_t                    gram_hh_wr_data,
    input logic                          gram_xbuf_wr_valid,
    input logic                          gram_xbuf_wr_bank,
    input logic       [GRAM_XADDR_W-1:0] gram_xbuf_wr_addr,
    input logic       [            63:0] gram_xbuf_wr_data,
    input logic                          gram_hh_start,
    input logic                          i2f_re_valid,
    input logic                          i2f_im_valid
);

  logic busy;
  msv_job_t job;
  logic [LAT_W-1:0] cycles;
  logic [LAT_W-1:0] writes;
  logic [LAT_W-1:0] expected_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy   <= 1'b0;
      cycles <= '0;
      writes <= '0;
    end else begin
      if (cmd_gram_start) begin
        busy   <= 1'b1;
        cycles <= LAT_W'(1);
        writes <= '0;
      end else begin
        if (gram_hh_start) busy <= 1'b0;
        cycles <= cycles + 1'b1;
        if (gram_hh_wr_valid) writes <= writes + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_gram_start) job <= cmd_gram_job;
  end

  assign expected_addr = LAT_W'(32'(gram_hh_wr_row) * 32'(job.k)
                                - ((32'(gram_hh_wr_row) * (32'(gram_hh_wr_row) - 1)) >> 1)
                                + 32'(gram_hh_wr_col) - 32'(gram_hh_wr_row));

  // Job parameters
  a_job_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_gram_start |-> (cmd_gram_job.k >= 1) && (32'(cmd_gram_job.k) <= K_MAX)
                       && (cmd_gram_job.m >= M_W'(cmd_gram_job.k))
                       && (32'(cmd_gram_job.m) <= M_MAX))
  else $error("%m: job M=%0d K=%0d out of range", cmd_gram_job.m, cmd_gram_job.k);

  // One job at a time, the next one no earlier than the hand-off
  a_start_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_gram_start |-> (!busy || gram_hh_start))
  else $error("%m: start while the stage holds a job");

  a_handoff_busy :
  assert property (@(posedge clk) disable iff (!rst_n) gram_hh_start |-> busy)
  else $error("%m: hand-off without a job");

  a_handoff_latency :
  assert property (@(posedge clk) disable iff (!rst_n) gram_hh_start |-> (32'(cycles) == lat_gram(
      32'(job.m), 32'(job.k)
  )))
  else
    $error(
        "%m: hand-off after %0d cycles, schedule says %0d", cycles, lat_gram(32'(job.m), 32'(job.k))
    );

  a_handoff_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
    gram_hh_start |-> (32'(writes) == ((32'(job.k) * (32'(job.k) + 1)) >> 1)))
  else $error("%m: %0d entries written, K=%0d", writes, job.k);

  // Reads and writes inside the job window
  a_reads_busy :
  assert property (@(posedge clk) disable iff (!rst_n) gram_chbuf_rd_valid |-> busy)
  else $error("%m: channel read without a job");

  a_writes_busy :
  assert property (@(posedge clk) disable iff (!rst_n) gram_hh_wr_valid |-> busy && !gram_hh_start)
  else $error("%m: write outside the job window");

  // Both buffers get the same entry
  a_writes_paired :
  assert property (@(posedge clk) disable iff (!rst_n)
    (gram_xbuf_wr_valid == (gram_hh_wr_valid && job.out_mask[OUT_GRAM]))
    && (!gram_xbuf_wr_valid || ((gram_xbuf_wr_data == gram_hh_wr_data)
                              && (gram_hh_wr_bank == gram_xbuf_wr_bank)
                              && (gram_hh_wr_bank == job_bank(
      job
  )))))
  else $error("%m: Householder and export writes differ");

  a_entry_in_triangle :
  assert property (@(posedge clk) disable iff (!rst_n)
    gram_hh_wr_valid |-> (gram_hh_wr_row <= gram_hh_wr_col) && (32'(gram_hh_wr_col) < 32'(job.k)))
  else $error("%m: entry (%0d, %0d) outside the triangle", gram_hh_wr_row, gram_hh_wr_col);

  a_export_address :
  assert property (@(posedge clk) disable iff (!rst_n)
    gram_xbuf_wr_valid |-> (32'(gram_xbuf_wr_addr) == 32'(expected_addr)))
  else
    $error(
        "%m: export word %0d for entry (%0d, %0d)",
        gram_xbuf_wr_addr,
        gram_hh_wr_row,
        gram_hh_wr_col
    );

  a_diagonal_real :
  assert property (@(posedge clk) disable iff (!rst_n)
    (gram_hh_wr_valid && (gram_hh_wr_row == gram_hh_wr_col)) |-> (gram_hh_wr_data.im == FP32_ZERO))
  else $error("%m: diagonal entry %0d has an imaginary part", gram_hh_wr_row);

  // Converters line up with the write pipeline
  a_converters_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    (i2f_re_valid == gram_hh_wr_valid) && (i2f_im_valid == gram_hh_wr_valid))
  else $error("%m: converter output out of step with the writes");

endmodule

bind msv_gram msv_gram_chk u_gram_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .cmd_gram_start     (cmd_gram_start),
    .cmd_gram_job       (cmd_gram_job),
    .gram_chbuf_rd_valid(gram_chbuf_rd_valid),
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
    .i2f_re_valid       (i2f_re_valid),
    .i2f_im_valid       (i2f_im_valid)
);
