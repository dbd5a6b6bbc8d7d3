// Assertions on msv_cmd: handshakes, stage occupancy, stage timing, record order
// Checkers watch only the fields their properties need
/* verilator lint_off UNUSEDSIGNAL */
module msv_cmd_chk
  import msv_pkg::*;
  import msv_sched_pkg::*;
  import msv_ctrl_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic          [  CYCLE_W-1:0]               timebase,
    input msv_desc_req_t                               cmd_dma_desc_req,
    input logic                                        cmd_dma_desc_req_valid,
    input logic                                        dma_cmd_desc_req_ready,
    input msv_pf_req_t                                 cmd_dma_pf_req,
    input logic                                        cmd_dma_pf_req_valid,
    input logic                                        dma_cmd_pf_req_ready,
    input msv_exp_req_t                                cmd_dma_exp_req,
    input logic                                        cmd_dma_exp_req_valid,
    input logic                                        dma_cmd_exp_req_ready,
    input msv_rec_req_t                                cmd_dma_rec_req,
    input logic                                        cmd_dma_rec_req_valid,
    input logic                                        dma_cmd_rec_req_ready,
    input logic                                        cmd_gram_start,
    input msv_job_t                                    cmd_gram_job,
    input logic                                        gram_hh_start,
    input msv_job_t                                    gram_hh_job,
    input logic                                        hh_dc_start,
    input msv_job_t                                    hh_dc_job,
    input logic                                        dc_back_start,
    input msv_job_t                                    dc_back_job,
    input logic                                        back_ub_start,
    input msv_job_t                                    back_ub_job,
    input logic                                        ub_cmd_done,
    input logic                                        admit_jobs_valid,
    input msv_decision_t                               admit_jobs_decision,
    input logic          [  CYCLE_W-1:0]               release_of_start,
    input logic                                        exp_pend_overwrite,
    input logic                                        exp_pend_on_live,
    input logic                                        desc_taken,
    input logic                                        dma_cmd_rec_rsp_valid_seen,
    input msv_desc_rsp_t                               dma_cmd_desc_rsp,
    input logic          [    RINGS-1:0]               head_valid,
    input logic          [JOB_SLOTS-1:0]               entry_valid,
    input logic          [          3:0]               slots_taken,
    input msv_sched_t                                  cand_sched,
    input msv_desc_t                                   cand_desc,
    input logic          [  CYCLE_W-1:0]               time_now,
    input logic          [  CYCLE_W-1:0]               time_offset,
    input logic          [         31:0]               prefetch_allow,
    input logic                                        admit_fetch_take,
    input logic          [   RING_W-1:0]               admit_fetch_take_ring,
    input logic          [    RINGS-1:0][        31:0] head_tag,
    input logic          [    RINGS-1:0][         1:0] head_state,
    input logic          [    RINGS-1:0][RING_IDX_W:0] ring_pending,
    input logic          [   RING_W-1:0]               jobs_fetch_rec_ring,
    input logic          [JOB_SLOTS-1:0]               entry_started,
    input logic          [          2:0]               admit_state,
    input logic                                        calc_start,
    input logic                                        calc_done,
    input logic          [  CYCLE_W-1:0]               cand_release,
    input msv_resv_t                                   resv
);

  localparam int unsigned ORDER_DEPTH = JOB_SLOTS;
  // Encodings of the head and admission states, whose enums are local to their modules
  localparam logic [1:0] HEAD_EMPTY = 2'd0;
  localparam logic [2:0] ADMIT_IDLE = 3'd0;
  localparam logic [2:0] ADMIT_CALC_CAND = 3'd1;
  localparam int unsigned LEAD_MARGIN = 79;
  localparam int unsigned DECISION_LEAD = 32;
  localparam int unsigned ORDER_W = $clog2(ORDER_DEPTH) + 1;

  // Handshakes hold their payload until accepted
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_dma_desc_req_valid && !dma_cmd_desc_req_ready |=> cmd_dma_desc_req_valid
      && $stable(
      cmd_dma_desc_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_dma_pf_req_valid && !dma_cmd_pf_req_ready |=> cmd_dma_pf_req_valid
      && $stable(
      cmd_dma_pf_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_dma_exp_req_valid && !dma_cmd_exp_req_ready |=> cmd_dma_exp_req_valid
      && $stable(
      cmd_dma_exp_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_dma_rec_req_valid && !dma_cmd_rec_req_ready |=> cmd_dma_rec_req_valid
      && $stable(
      cmd_dma_rec_req
  ));

  // A new export request never lands on one still waiting for its turn, nor on a bank whose
  // job has not reached its reservation end
  assert property (@(posedge clk) disable iff (!rst_n) !exp_pend_overwrite);
  assert property (@(posedge clk) disable iff (!rst_n) !exp_pend_on_live);

  // Release only in the cycle the timebase equals the release
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_gram_start |-> (timebase == release_of_start));

  // Stage occupancy and output timing
  logic [CYCLE_W-1:0] cycle_q;
  logic [3:0] busy_q;
  logic [1:0] engine_busy_q;
  logic [CYCLE_W-1:0] due1_q;
  logic [CYCLE_W-1:0] due2_q;
  logic [1:0][CYCLE_W-1:0] due3_q;
  logic [CYCLE_W-1:0] due4_q;
  logic [CYCLE_W-1:0] due5_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
      busy_q <= '0;
      engine_busy_q <= '0;
      due1_q <= '0;
      due2_q <= '0;
      due3_q <= '0;
      due4_q <= '0;
      due5_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (cmd_gram_start) begin
        busy_q[0] <= 1'b1;
        due1_q <= cycle_q + CYCLE_W'(lat_gram(int'(cmd_gram_job.m), int'(cmd_gram_job.k)));
      end else if (gram_hh_start) begin
        busy_q[0] <= 1'b0;
      end
      if (gram_hh_start) begin
        busy_q[1] <= 1'b1;
        due2_q <= cycle_q + CYCLE_W'(lat_hh(int'(gram_hh_job.k)));
      end else if (hh_dc_start) begin
        busy_q[1] <= 1'b0;
      end
      for (int e = 0; e < 2; e++) begin
        if (hh_dc_start && (job_engine(hh_dc_job) == e[0])) begin
          engine_busy_q[e] <= 1'b1;
          due3_q[e] <= cycle_q + CYCLE_W'(lat_dc(int'(hh_dc_job.k), int'(hh_dc_job.iters)));
        end else if (dc_back_start && (job_engine(dc_back_job) == e[0])) begin
          engine_busy_q[e] <= 1'b0;
        end
      end
      if (dc_back_start) begin
        busy_q[2] <= 1'b1;
        due4_q <= cycle_q + CYCLE_W'(lat_back(int'(dc_back_job.k), int'(dc_back_job.t)));
      end else if (back_ub_start) begin
        busy_q[2] <= 1'b0;
      end
      if (back_ub_start) begin
        busy_q[3] <= 1'b1;
        due5_q <= cycle_q + CYCLE_W'(lat_ub(
            int'(back_ub_job.m), int'(back_ub_job.k), int'(back_ub_job.t)
        ));
      end else if (ub_cmd_done) begin
        busy_q[3] <= 1'b0;
      end
    end
  end

  // A stage takes a job only when free, or in the cycle it hands its job on
  assert property (@(posedge clk) disable iff (!rst_n) cmd_gram_start |-> !busy_q[0] || gram_hh_start);
  assert property (@(posedge clk) disable iff (!rst_n) gram_hh_start |-> !busy_q[1] || hh_dc_start);
  assert property (@(posedge clk) disable iff (!rst_n) hh_dc_start |-> !engine_busy_q[job_engine(
      hh_dc_job
  )] || (dc_back_start && (job_engine(
      dc_back_job
  ) == job_engine(
      hh_dc_job
  ))));
  assert property (@(posedge clk) disable iff (!rst_n) dc_back_start |-> !busy_q[2] || back_ub_start);
  assert property (@(posedge clk) disable iff (!rst_n) back_ub_start |-> !busy_q[3] || ub_cmd_done);

  // Each output pulse comes exactly at its stage's latency
  assert property (@(posedge clk) disable iff (!rst_n) gram_hh_start |-> busy_q[0] && (cycle_q == due1_q));
  assert property (@(posedge clk) disable iff (!rst_n) hh_dc_start |-> busy_q[1] && (cycle_q == due2_q));
  assert property (@(posedge clk) disable iff (!rst_n) dc_back_start |-> engine_busy_q[job_engine(
      dc_back_job
  )] && (cycle_q == due3_q[job_engine(
      dc_back_job
  )]));
  assert property (@(posedge clk) disable iff (!rst_n) back_ub_start |-> busy_q[2] && (cycle_q == due4_q));
  assert property (@(posedge clk) disable iff (!rst_n) ub_cmd_done |-> busy_q[3] && (cycle_q == due5_q));

  // Records leave in decision order, each decision once
  logic [ORDER_DEPTH-1:0][RING_W-1:0] order_ring_q;
  logic [ORDER_DEPTH-1:0][31:0] order_tag_q;
  logic [ORDER_W-1:0] order_wr_q;
  logic [ORDER_W-1:0] order_rd_q;
  logic rec_accept;
  logic [ORDER_W-2:0] order_head;

  assign rec_accept = cmd_dma_rec_req_valid && dma_cmd_rec_req_ready;
  assign order_head = order_rd_q[ORDER_W-2:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_wr_q   <= '0;
      order_rd_q   <= '0;
      order_ring_q <= '0;
      order_tag_q  <= '0;
    end else begin
      if (admit_jobs_valid) begin
        order_ring_q[order_wr_q[ORDER_W-2:0]] <= admit_jobs_decision.ring;
        order_tag_q[order_wr_q[ORDER_W-2:0]] <= admit_jobs_decision.desc.tag;
        order_wr_q <= order_wr_q + 1'b1;
      end
      if (rec_accept) order_rd_q <= order_rd_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) rec_accept |-> (order_rd_q != order_wr_q));
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_accept |-> (cmd_dma_rec_req.record.tag == order_tag_q[order_head])
      && (cmd_dma_rec_req.ring == order_ring_q[order_head]));
  assert property (@(posedge clk) disable iff (!rst_n)
      admit_jobs_valid |-> ((order_wr_q - order_rd_q) < ORDER_W'(ORDER_DEPTH)));

  // Deadline flag and latency as written into the record
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_accept |-> cmd_dma_rec_req.record.flags[FLAG_DEADLINE_MISS] == ((cmd_dma_rec_req.record.outcome
      == OUTCOME_OK) && (cmd_dma_rec_req.record.deadline_time != '0)
      && (cmd_dma_rec_req.record.wb_time > cmd_dma_rec_req.record.deadline_time)));

  // Records of one ring leave in the order its descriptors were taken
  localparam int unsigned RING_DEPTH = JOB_SLOTS;
  logic [RINGS-1:0][RING_DEPTH-1:0][31:0] ring_tag_q;
  logic [RINGS-1:0][ORDER_W-1:0] ring_wr_q;
  logic [RINGS-1:0][ORDER_W-1:0] ring_rd_q;
  logic rec_done;
  logic [ORDER_W:0] live_q;
  logic [ORDER_W:0] live_count;

  assign rec_done = dma_cmd_rec_rsp_valid_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_wr_q  <= '0;
      ring_rd_q  <= '0;
      ring_tag_q <= '0;
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        if (desc_taken && (dma_cmd_desc_rsp.ring == RING_W'(r))) begin
          ring_tag_q[r][ring_wr_q[r][ORDER_W-2:0]] <= dma_cmd_desc_rsp.desc.tag;
          ring_wr_q[r] <= ring_wr_q[r] + 1'b1;
        end
        if (rec_accept && (cmd_dma_rec_req.ring == RING_W'(r))) ring_rd_q[r] <= ring_rd_q[r] + 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      rec_accept |-> (ring_rd_q[cmd_dma_rec_req.ring] != ring_wr_q[cmd_dma_rec_req.ring])
      && (cmd_dma_rec_req.record.tag
      == ring_tag_q[cmd_dma_rec_req.ring][ring_rd_q[cmd_dma_rec_req.ring][ORDER_W-2:0]]));

  // Every taken descriptor is held once, in a head register or the job table, until its record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else begin
      live_q <= live_q + (ORDER_W + 1)'(desc_taken) - (ORDER_W + 1)'(rec_done);
    end
  end

  always_comb begin
    live_count = '0;
    for (int r = 0; r < RINGS; r++) live_count = live_count + (ORDER_W + 1)'(head_valid[r]);
    for (int j = 0; j < JOB_SLOTS; j++) live_count = live_count + (ORDER_W + 1)'(entry_valid[j]);
  end

  assert property (@(posedge clk) disable iff (!rst_n) live_q == live_count);
  assert property (@(posedge clk) disable iff (!rst_n) slots_taken <= 4'(JOB_SLOTS));

  // An admitted schedule spans the schedule table latency
  assert property (@(posedge clk) disable iff (!rst_n)
      admit_jobs_valid && (admit_jobs_decision.outcome == OUTCOME_OK)
      |-> (cand_sched.stage5_finish - cand_sched.stage1_start) == CYCLE_W'(lat_total(
      int'(cand_desc.m), int'(cand_desc.k), int'(cand_desc.t), int'(cand_desc.iters)
  )));

  // Stage 1 starts once per job, only for a job in the table
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_gram_start |-> entry_valid[cmd_gram_job.slot] && !entry_started[cmd_gram_job.slot]);

  // A job that ran started on its release
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_accept && (cmd_dma_rec_req.record.outcome == OUTCOME_OK)
      |-> (cmd_dma_rec_req.record.start_time == cmd_dma_rec_req.record.release_time));

  // Head registers, job slots and completion places against the descriptors taken
  logic [RINGS-1:0] head_taken_q;
  logic [RINGS-1:0][31:0] head_tag_q;
  logic [RINGS-1:0] head_valid_q;
  logic [RINGS-1:0][ORDER_W:0] held_q;
  logic [ORDER_W+1:0] held_total;
  logic [ORDER_W+1:0] head_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_taken_q <= '0;
      head_tag_q <= '0;
      head_valid_q <= '0;
      held_q <= '0;
    end else begin
      head_valid_q <= head_valid;
      for (int r = 0; r < RINGS; r++) begin
        if (desc_taken && (dma_cmd_desc_rsp.ring == RING_W'(r))) begin
          head_taken_q[r] <= 1'b1;
          head_tag_q[r]   <= dma_cmd_desc_rsp.desc.tag;
        end else if (admit_fetch_take && (admit_fetch_take_ring == RING_W'(r))) begin
          head_taken_q[r] <= 1'b0;
        end
        held_q[r] <= held_q[r] + (ORDER_W + 1)'(admit_fetch_take
            && (admit_fetch_take_ring == RING_W'(r))) - (ORDER_W + 1)'(rec_done
            && (jobs_fetch_rec_ring == RING_W'(r)));
      end
    end
  end

  always_comb begin
    held_total = '0;
    head_count = '0;
    for (int r = 0; r < RINGS; r++) begin
      held_total = held_total + (ORDER_W + 2)'(held_q[r]);
      head_count = head_count + (ORDER_W + 2)'(head_state[r] != HEAD_EMPTY);
    end
  end

  for (genvar r = 0; r < RINGS; r++) begin : g_ring
    assert property (@(posedge clk) disable iff (!rst_n) head_valid[r] == head_taken_q[r]);
    assert property (@(posedge clk) disable iff (!rst_n)
        admit_fetch_take && (admit_fetch_take_ring == RING_W'(r)) |-> (head_tag[r] == head_tag_q[r]));
    assert property (@(posedge clk) disable iff (!rst_n)
        ring_pending[r] == (RING_IDX_W + 1)'(head_state[r] != HEAD_EMPTY)
        + (RING_IDX_W + 1)'(held_q[r]));
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      (ORDER_W + 2)'(slots_taken) == head_count + held_total);

  // Only a head that is there is taken
  assert property (@(posedge clk) disable iff (!rst_n)
      admit_fetch_take |-> head_valid[admit_fetch_take_ring] || head_valid_q[admit_fetch_take_ring]);

  // Admitted schedules: parameters, stage spacing, reservations and the prefetch room
  logic admitted;
  logic [CYCLE_W-1:0] check_time_q;
  logic [31:0] check_prefetch_q;

  assign admitted = admit_jobs_valid && (admit_jobs_decision.outcome == OUTCOME_OK);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_time_q <= '0;
      check_prefetch_q <= '0;
    end else begin
      if ((admit_state == ADMIT_IDLE) && calc_start) check_prefetch_q <= prefetch_allow;
      if ((admit_state == ADMIT_CALC_CAND) && calc_done) check_time_q <= time_now;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      admitted |-> (cand_desc.k >= 8'd1) && (cand_desc.k <= 8'(K_MAX)) && (cand_desc.m >= cand_desc.k)
      && (cand_desc.m <= 8'(M_MAX)) && (cand_desc.t >= 8'd1) && (cand_desc.t <= cand_desc.k)
      && (cand_desc.iters != '0));

  assert property (@(posedge clk) disable iff (!rst_n)
      admitted |-> (cand_sched.stage1_start == cand_release + time_offset)
      && (cand_sched.stage2_start - cand_sched.stage1_start == CYCLE_W'(lat_gram(
      int'(cand_desc.m), int'(cand_desc.k)
  ))) && (cand_sched.stage3_start - cand_sched.stage2_start == CYCLE_W'(lat_hh(
      int'(cand_desc.k)
  ))) && (cand_sched.stage4_start - cand_sched.stage3_start == CYCLE_W'(lat_dc(
      int'(cand_desc.k), int'(cand_desc.iters)
  ))) && (cand_sched.stage5_start - cand_sched.stage4_start == CYCLE_W'(lat_back(
      int'(cand_desc.k), int'(cand_desc.t)
  ))) && (cand_sched.stage5_finish - cand_sched.stage5_start == CYCLE_W'(lat_ub(
      int'(cand_desc.m), int'(cand_desc.k), int'(cand_desc.t)
  ))));

  assert property (@(posedge clk) disable iff (!rst_n) admitted |-> cycle_ge(
      cand_sched.stage1_start, resv.stage1_free
  ) && cycle_ge(
      cand_sched.stage2_start, resv.stage2_free
  ) && cycle_ge(
      cand_sched.stage3_start, resv.engine_free[resv.seq[0]]
  ) && cycle_ge(
      cand_sched.stage4_start, resv.stage4_free
  ) && cycle_ge(
      cand_sched.stage5_start, resv.stage5_free
  ));

  assert property (@(posedge clk) disable iff (!rst_n) admitted |-> cycle_ge(
      cand_sched.stage1_start, check_time_q + CYCLE_W'(check_prefetch_q) + CYCLE_W'(LEAD_MARGIN)
  ));

  // The prefetch allowance and 32 cycles still lie ahead of the release at the decision
  assert property (@(posedge clk) disable iff (!rst_n) admitted |-> cycle_ge(
      cand_sched.stage1_start, time_now + CYCLE_W'(check_prefetch_q) + CYCLE_W'(DECISION_LEAD)
  ));

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind msv_cmd msv_cmd_chk u_msv_cmd_chk (
    .clk(clk),
    .rst_n(rst_n),
    .timebase(timebase),
    .cmd_dma_desc_req(cmd_dma_desc_req),
    .cmd_dma_desc_req_valid(cmd_dma_desc_req_valid),
    .dma_cmd_desc_req_ready(dma_cmd_desc_req_ready),
    .cmd_dma_pf_req(cmd_dma_pf_req),
    .cmd_dma_pf_req_valid(cmd_dma_pf_req_valid),
    .dma_cmd_pf_req_ready(dma_cmd_pf_req_ready),
    .cmd_dma_exp_req(cmd_dma_exp_req),
    .cmd_dma_exp_req_valid(cmd_dma_exp_req_valid),
    .dma_cmd_exp_req_ready(dma_cmd_exp_req_ready),
    .cmd_dma_rec_req(cmd_dma_rec_req),
    .cmd_dma_rec_req_valid(cmd_dma_rec_req_valid),
    .dma_cmd_rec_req_ready(dma_cmd_rec_req_ready),
    .cmd_gram_start(cmd_gram_start),
    .cmd_gram_job(cmd_gram_job),
    .gram_hh_start(gram_hh_start),
    .gram_hh_job(gram_hh_job),
    .hh_dc_start(hh_dc_start),
    .hh_dc_job(hh_dc_job),
    .dc_back_start(dc_back_start),
    .dc_back_job(dc_back_job),
    .back_ub_start(back_ub_start),
    .back_ub_job(back_ub_job),
    .ub_cmd_done(ub_cmd_done),
    .admit_jobs_valid(admit_jobs_valid),
    .admit_jobs_decision(admit_jobs_decision),
    .release_of_start(u_jobs.rel_release),
    .exp_pend_overwrite(u_jobs.u_exports.pend_overwrite),
    .exp_pend_on_live(u_jobs.u_exports.pend_on_live),
    .desc_taken(u_fetch.rsp_ok),
    .dma_cmd_rec_rsp_valid_seen(u_jobs.rec_done),
    .dma_cmd_desc_rsp(dma_cmd_desc_rsp),
    .head_valid({
      fetch_admit_head[3].valid,
      fetch_admit_head[2].valid,
      fetch_admit_head[1].valid,
      fetch_admit_head[0].valid
    }),
    .entry_valid(u_jobs.valid_q),
    .slots_taken(u_fetch.taken_q),
    .cand_sched(u_admit.cand_sched_q),
    .cand_desc(u_admit.cand_desc_q),
    .time_now(time_now),
    .time_offset(time_offset),
    .prefetch_allow(regs_cmd_cfg.prefetch_allow),
    .admit_fetch_take(admit_fetch_take),
    .admit_fetch_take_ring(admit_fetch_take_ring),
    .head_tag({
      fetch_admit_head[3].desc.tag,
      fetch_admit_head[2].desc.tag,
      fetch_admit_head[1].desc.tag,
      fetch_admit_head[0].desc.tag
    }),
    .head_state(u_fetch.head_state_q),
    .ring_pending(u_fetch.pending_q),
    .jobs_fetch_rec_ring(jobs_fetch_rec_ring),
    .entry_started(u_jobs.started_q),
    .admit_state(u_admit.state_q),
    .calc_start(u_admit.calc_valid),
    .calc_done(u_admit.calc_out_valid),
    .cand_release(u_admit.cand_release_q),
    .resv(admit_resv)
);
