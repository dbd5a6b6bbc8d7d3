// Schedule calculator checker: answer time, stage starts and finish against the schedule table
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
    input logic       [       31:0] admit_calc_prefetch_allow,
    input logic                     calc_admit_valid,
    input msv_sched_t               calc_admit_sched
);

  // Cycles from a request to its schedule (interface specification, Admission)
  localparam int unsigned CALC_CYCLES = 14;

  msv_sched_t s;
  msv_desc_t d;
  logic [CYCLE_W-1:0] release_q;
  logic [31:0] prefetch_allow_q;
  logic pending_q;
  logic [4:0] age_q;

  always_ff @(posedge clk) begin
    if (admit_calc_valid) begin
      d <= admit_calc_desc;
      release_q <= admit_calc_release;
      prefetch_allow_q <= admit_calc_prefetch_allow;
    end
  end

  // Request in flight and the cycles since it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      age_q <= '0;
    end else begin
      pending_q <= !calc_flush && (admit_calc_valid || (pending_q && !calc_admit_valid));
      age_q <= admit_calc_valid ? 5'd1 : (age_q == '1) ? age_q : age_q + 5'd1;
    end
  end

  assign s = calc_admit_sched;

  // One schedule at a time, the next request no earlier than the answer to the last
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    admit_calc_valid |-> !pending_q || calc_admit_valid)
  else $error("%m: request while a schedule is being computed");

  // A result comes exactly CALC_CYCLES cycles after its request, unless flushed
  a_result_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
    calc_admit_valid |-> pending_q && (age_q == 5'(CALC_CYCLES)))
  else $error("%m: schedule without a request %0d cycles before", CALC_CYCLES);

  a_result_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    pending_q && (age_q == 5'(CALC_CYCLES)) |-> calc_admit_valid)
  else $error("%m: request without a schedule %0d cycles later", CALC_CYCLES);

  // Stage 1 starts at the release, each stage after the previous one's table latency
  a_schedule :
  assert property (@(posedge clk) disable iff (!rst_n)
    calc_admit_valid |-> (s.stage1_start == release_q) && (s.stage2_start - s.stage1_start == CYCLE_W'(lat_gram(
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

  // Prefetch by R - PREFETCH_ALLOW, and the lead 79 cycles before that
  a_limits :
  assert property (@(posedge clk) disable iff (!rst_n)
    calc_admit_valid |-> (s.prefetch_limit == release_q - CYCLE_W'(prefetch_allow_q))
      && (s.lead_limit == s.prefetch_limit - CYCLE_W'(79)))
  else $error("%m: prefetch or lead limit off for R=%0d", release_q);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind msv_cmd_calc msv_cmd_calc_chk u_msv_cmd_calc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .calc_flush(calc_flush),
    .admit_calc_valid(admit_calc_valid),
    .admit_calc_desc(admit_calc_desc),
    .admit_calc_release(admit_calc_release),
    .admit_calc_prefetch_allow(admit_calc_prefetch_allow),
    .calc_admit_valid(calc_admit_valid),
    .calc_admit_sched(calc_admit_sched)
);
