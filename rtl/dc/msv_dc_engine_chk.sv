// D&C engine checker: exact latency and one job at a time
module msv_dc_engine_chk
  import msv_pkg::*;
  import msv_sched_pkg::*;
  import msv_dc_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      start,
    input msv_job_t  start_job,
    input dc_phase_e phase,
    input dc_ctrl_t  ctrl,
    input dc_ahead_t ahead,
    input logic      done,
    input msv_job_t  done_job
);

  logic            busy_q;
  logic     [31:0] age_q;
  logic     [31:0] expected_q;
  msv_job_t        job_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q     <= 1'b0;
      age_q      <= '0;
      expected_q <= '0;
      job_q      <= '0;
    end else begin
      if (start) begin
        busy_q     <= 1'b1;
        age_q      <= 32'd1;
        expected_q <= 32'(lat_dc(32'(start_job.k), 32'(start_job.iters)));
        job_q      <= start_job;
      end else begin
        age_q <= age_q + 32'd1;
        if (done) busy_q <= 1'b0;
      end
    end
  end

  // A new job only when the last one is done, at the latest in its done cycle
  logic unused_context;
  assign unused_context = ^{done_job, job_q};

  a_start_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> (!busy_q || done))
  else $error("%m: engine started while busy");

  a_job_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> (start_job.k >= K_W'(1)) && (32'(start_job.k) <= K_MAX) && (start_job.iters != '0))
  else $error("%m: job out of range, k %0d iters %0d", start_job.k, start_job.iters);

  // Done exactly lat_dc after the start, and never without a job
  a_done_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> busy_q && (age_q == expected_q))
  else $error("%m: done after %0d cycles, lat_dc gives %0d", age_q, expected_q);

  a_done_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q && !start |-> (age_q <= expected_q))
  else $error("%m: job overdue");

  a_context_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> (done_job.seq == job_q.seq) && (done_job.k == job_q.k) &&
          (done_job.iters == job_q.iters))
  else $error("%m: job context changed");

  a_phase_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(phase))
  else $error("%m: phase unknown");

  // The lanes register their decode from ahead, so it must be the next cycle's state
  a_ahead_next :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (ctrl.phase == $past(
      ahead.phase
  )) && (ctrl.step == $past(
      ahead.step
  )) && (ctrl.sub == $past(
      ahead.sub
  )) && (ctrl.tree == $past(
      ahead.tree
  )) && (ctrl.level == $past(
      ahead.level
  )) && (ctrl.k == $past(
      ahead.k
  )))
  else
    $error(
        "%m: sequencer state in phase %0d step %0d differs from its lookahead",
        ctrl.phase,
        ctrl.step
    );

  logic unused_last;
  assign unused_last = ctrl.last;

endmodule

bind msv_dc_engine msv_dc_engine_chk u_dc_engine_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .start    (start),
    .start_job(start_job),
    .phase    (ctrl.phase),
    .ctrl     (ctrl),
    .ahead    (ahead),
    .done     (done),
    .done_job (done_job)
);
