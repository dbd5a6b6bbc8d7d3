// Gram stage latency checker: the hand-off comes exactly lat_gram cycles after the start
/* verilator lint_off UNUSEDSIGNAL */
module msv_gram_latency_chk
  import msv_pkg::*;
  import msv_sched_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     cmd_gram_start,
    input msv_job_t cmd_gram_job,
    input logic     gram_hh_start
);

  logic busy_q;
  logic [LAT_W-1:0] cycles_q;
  logic [LAT_W-1:0] latency_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      cycles_q <= '0;
      latency_q <= '0;
    end else if (cmd_gram_start) begin
      busy_q <= 1'b1;
      cycles_q <= LAT_W'(1);
      latency_q <= LAT_W'(lat_gram(int'(cmd_gram_job.m), int'(cmd_gram_job.k)));
    end else begin
      if (gram_hh_start) busy_q <= 1'b0;
      if (busy_q && (cycles_q != '1)) cycles_q <= cycles_q + 1'b1;
    end
  end

  // Neither early nor late
  a_handoff_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    gram_hh_start |-> busy_q && (cycles_q == latency_q))
  else $error("%m: hand-off after %0d cycles, table %0d", cycles_q, latency_q);

  a_handoff_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    busy_q && (cycles_q == latency_q) |-> gram_hh_start)
  else $error("%m: no hand-off at the table latency of %0d cycles", latency_q);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind msv_gram msv_gram_latency_chk u_msv_gram_latency_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_gram_start(cmd_gram_start),
    .cmd_gram_job(cmd_gram_job),
    .gram_hh_start(gram_hh_start)
);
