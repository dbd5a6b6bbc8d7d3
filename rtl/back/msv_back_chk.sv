// Assertions on msv_back
module msv_back_chk
  import msv_pkg::*;
  import msv_sched_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      dc_back_start,
    // The checker reads a few fields of the job
    /* verilator lint_off UNUSEDSIGNAL */
    input msv_job_t                  dc_back_job,
    input logic                      back_ub_start,
    input logic                      back_dc_rd_valid,
    input logic                      back_refl_rd_valid,
    input logic                      back_ub_wr_valid,
    input logic                      back_ub_wr_sigma,
    input logic     [    KIDX_W-1:0] back_ub_wr_row,
    input logic     [           3:0] back_ub_wr_word_en,
    input logic                      back_xbuf_wr_valid,
    input logic     [SV_XADDR_W-1:0] back_xbuf_wr_addr,
    input logic     [           3:0] back_xbuf_wr_word_en,
    input logic                      busy,
    input msv_job_t                  job_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic [LAT_W-1:0] elapsed;
  logic [LAT_W-1:0] expected;
  logic             holding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holding  <= 1'b0;
      elapsed  <= '0;
      expected <= '0;
    end else if (dc_back_start) begin
      holding  <= 1'b1;
      elapsed  <= 1;
      expected <= LAT_W'(lat_back(int'(dc_back_job.k), int'(dc_back_job.t)));
    end else if (holding) begin
      elapsed <= elapsed + 1'b1;
      if (back_ub_start) holding <= 1'b0;
    end
  end

  // One job at a time, the next one may start in the hand-off cycle
  a_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) dc_back_start |-> !holding || back_ub_start);

  // Hand-off exactly lat_back after the start
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      holding |-> (back_ub_start == (elapsed == expected)));

  a_no_stray_handoff :
  assert property (@(posedge clk) disable iff (!rst_n) back_ub_start |-> holding);

  // Reads and writes only while the stage holds the job
  a_dc_read_held :
  assert property (@(posedge clk) disable iff (!rst_n) back_dc_rd_valid |-> busy);

  a_refl_read_held :
  assert property (@(posedge clk) disable iff (!rst_n) back_refl_rd_valid |-> busy);

  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (back_ub_wr_valid || back_xbuf_wr_valid) |-> busy && !back_ub_start);

  // Export writes only for a job that asks for Sigma or V
  a_export_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      back_xbuf_wr_valid |-> job_q.out_mask[OUT_SIGMA] || job_q.out_mask[OUT_V]);

  a_export_follows_ub :
  assert property (@(posedge clk) disable iff (!rst_n) back_xbuf_wr_valid |-> back_ub_wr_valid);

  // Beat writes, aligned, and V enables run from word 0 without a gap
  a_ub_row_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      back_ub_wr_valid |-> back_ub_wr_row[1:0] == 2'd0);

  a_ub_sigma_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      back_ub_wr_valid && back_ub_wr_sigma |-> back_ub_wr_word_en == 4'b0001);

  a_ub_v_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      back_ub_wr_valid && !back_ub_wr_sigma |->
      back_ub_wr_word_en inside {4'b0001, 4'b0011, 4'b0111, 4'b1111});

  a_xbuf_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      back_xbuf_wr_valid |-> back_xbuf_wr_addr[1:0] == 2'd0 && back_xbuf_wr_word_en != 4'b0000);

  a_xbuf_sigma_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      back_xbuf_wr_valid && back_ub_wr_sigma |->
      back_xbuf_wr_word_en inside {4'b0001, 4'b0010, 4'b0100, 4'b1000});

  a_sigma_is_write :
  assert property (@(posedge clk) disable iff (!rst_n) back_ub_wr_sigma |-> back_ub_wr_valid);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        dc_back_start,
        back_ub_start,
        back_dc_rd_valid,
        back_refl_rd_valid,
        back_ub_wr_valid,
        back_xbuf_wr_valid
      }
  ));

endmodule

bind msv_back msv_back_chk u_msv_back_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .dc_back_start       (dc_back_start),
    .dc_back_job         (dc_back_job),
    .back_ub_start       (back_ub_start),
    .back_dc_rd_valid    (back_dc_rd_valid),
    .back_refl_rd_valid  (back_refl_rd_valid),
    .back_ub_wr_valid    (back_ub_wr_valid),
    .back_ub_wr_sigma    (back_ub_wr_sigma),
    .back_ub_wr_row      (back_ub_wr_row),
    .back_ub_wr_word_en  (back_ub_wr_word_en),
    .back_xbuf_wr_valid  (back_xbuf_wr_valid),
    .back_xbuf_wr_addr   (back_xbuf_wr_addr),
    .back_xbuf_wr_word_en(back_xbuf_wr_word_en),
    .busy                (busy),
    .job_q               (job_q)
);
