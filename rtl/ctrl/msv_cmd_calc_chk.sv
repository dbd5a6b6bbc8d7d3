// Schedule calculator checker: stage starts and finish against the schedule table
/* verilator lint_off UNUSEDSIGNAL */
module msv_cmd_calc_chk
  import msv_pkg::*;
  import msv_sched_pkg::*;
  import msv_ctrl_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     calc_flush,
    input logic                     admit_calc_valid,
    input msv_desc_t                admit_calc_desc,
    input logic       [CYCLE_W-1:0] admit_calc_release,
    input logic                     calc_admit_valid,
    input msv_sched_t               calc_admit_sched
);

  localparam int unsigned STAGES = 5;

  msv_sched_t s;
  msv_desc_t d;
  msv_desc_t [STAGES:1] desc_q;

  always_ff @(posedge clk) begin
    desc_q[1] <= admit_calc_desc;
    for (int stage = 2; stage <= STAGES; stage++) desc_q[stage] <= desc_q[stage-1];
  end

  assign s = calc_admit_sched;
  assign d = desc_q[STAGES];

  // A result comes exactly five cycles after its descriptor, unless flushed
  a_result_delay :
  assert property (@(posedge clk) disable iff (!rst_n) calc_admit_valid |-> $past(
      admit_calc_valid, STAGES
  ))
  else $error("%m: schedule without a descriptor five cycles before");

  a_result_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    admit_calc_valid ##1 !calc_flush [* STAGES - 1] |=> calc_admit_valid)
  else $error("%m: descriptor without a schedule five cycles later");

  // Stage 1 starts at the release, each stage after the previous one's table latency
  a_schedule :
  assert property (@(posedge clk) disable iff (!rst_n)
    calc_admit_valid |-> (s.stage1_start == $past(
      admit_calc_release, STAGES
  )) && (s.stage2_start - s.stage1_start == CYCLE_W'(lat_gram(
      int'(d.m), int'(d.k)
  ))) && (s.stage3_start - s.stage2_start == CYCLE_W'(lat_hh(
      int'(d.k)
  ))) && (s.stage4_start - s.stage3_start == CYCLE_W'(lat_dc(
      int'(d.k), int'(d.iters)
  ))) && (s.stage5_start - s.stage4_start == CYCLE_W'(lat_back(
      int'(d.k), int'(d.t)
  ))) && (s.stage5_finish - s.stage5_start == CYCLE_W'(lat_ub(
      int'(d.m), int'(d.k), int'(d.t)
  ))))
  else $error("%m: schedule off the table for M=%0d K=%0d T=%0d iters=%0d", d.m, d.k, d.t, d.iters);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind msv_cmd_calc msv_cmd_calc_chk u_msv_cmd_calc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .calc_flush(calc_flush),
    .admit_calc_valid(admit_calc_valid),
    .admit_calc_desc(admit_calc_desc),
    .admit_calc_release(admit_calc_release),
    .calc_admit_valid(calc_admit_valid),
    .calc_admit_sched(calc_admit_sched)
);
