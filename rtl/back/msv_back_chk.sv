// Assertions on msv_back
module msv_back_chk
  import msv_pkg::*;
  import msv_sched_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     dc_back_start,
    // The checker reads a few fields of the job
    /* verilator lint_off UNUSEDSIGNAL */
    input msv_job_t dc_back_job,
    input logic     back_ub_start,
    input logic     back_dc_rd_valid,
    input logic     back_refl_rd_valid,
    input logic     back_ub_wr_valid,
    input logic     back_ub_wr_sigma,
    input logic     back_xbuf_wr_valid,
    input logic     busy,
    input msv_job_t job_q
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
    .clk               (clk),
    .rst_n             (rst_n),
    .dc_back_start     (dc_back_start),
    .dc_back_job       (dc_back_job),
    .back_ub_start     (back_ub_start),
    .back_dc_rd_valid  (back_dc_rd_valid),
    .back_refl_rd_valid(back_refl_rd_valid),
    .back_ub_wr_valid  (back_ub_wr_valid),
    .back_ub_wr_sigma  (back_ub_wr_sigma),
    .back_xbuf_wr_valid(back_xbuf_wr_valid),
    .busy              (busy),
    .job_q             (job_q)
);
