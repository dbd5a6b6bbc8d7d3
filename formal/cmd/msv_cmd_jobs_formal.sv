// Formal harness of the job table: record order, no loss or duplication, deadline flags
module msv_cmd_jobs_formal
  import msv_pkg::*;
  import msv_sched_pkg::*;
  import msv_ctrl_pkg::*;
#(
    // Each proof task checks one group, because the solver takes far longer on all at once
    parameter bit CHECK_ORDER    = 1'b1,
    parameter bit CHECK_DEADLINE = 1'b1,
    parameter bit CHECK_RELEASE  = 1'b1,
    parameter bit CHECK_RESPONSE = 1'b1
) (
    input logic                              clk,
    input msv_regs_cfg_t                     regs_cmd_cfg,
    input logic           [     CYCLE_W-1:0] timebase,
    input logic           [     CYCLE_W-1:0] time_now,
    input logic                              time_jump,
    input msv_ring_stat_t [       RINGS-1:0] fetch_ring_stat,
    input logic                              admit_jobs_valid,
    input msv_decision_t                     admit_jobs_decision,
    input logic                              dma_cmd_pf_req_ready,
    input msv_pf_rsp_t                       dma_cmd_pf_rsp,
    input logic                              dma_cmd_pf_rsp_valid,
    input logic                              dma_cmd_exp_req_ready,
    input msv_exp_rsp_t                      dma_cmd_exp_rsp,
    input logic                              dma_cmd_exp_rsp_valid,
    input logic                              dma_cmd_rec_req_ready,
    input msv_rec_rsp_t                      dma_cmd_rec_rsp,
    input logic                              dma_cmd_rec_rsp_valid,
    input logic                              gram_hh_start,
    input msv_job_t                          gram_hh_job,
    input logic                              back_ub_start,
    input msv_job_t                          back_ub_job,
    input logic                              ub_cmd_done,
    input msv_job_t                          ub_cmd_job,
    input logic           [            31:0] tag_a_any,
    input logic           [            31:0] tag_b_any
);

  localparam int unsigned PTR_W = SLOT_W + 1;
  localparam int unsigned COUNT_W = 4;
  // State encodings of msv_cmd_jobs, whose enum cannot be named across the hierarchy
  localparam logic [1:0] REC_IDLE = 2'd0;
  localparam logic [1:0] REC_WAIT = 2'd2;

  logic rst_n;
  logic init_q = 1'b1;
  logic jobs_fetch_rec_done;
  logic [RING_W-1:0] jobs_fetch_rec_ring;
  msv_pf_req_t cmd_dma_pf_req;
  logic cmd_dma_pf_req_valid;
  logic cmd_dma_pf_cancel_valid;
  logic [SLOT_W-1:0] cmd_dma_pf_cancel_slot;
  msv_exp_req_t cmd_dma_exp_req;
  logic cmd_dma_exp_req_valid;
  logic [EXPORT_BANKS-1:0] cmd_dma_exp_abort_banks;
  msv_rec_req_t cmd_dma_rec_req;
  logic cmd_dma_rec_req_valid;
  logic cmd_gram_start;
  msv_job_t cmd_gram_job;
  logic [IRQ_W-1:0] jobs_irq_set;
  logic jobs_cnt_jobs_inc;
  logic jobs_cnt_deadline_inc;
  logic jobs_cnt_conflict_inc;
  logic [NDEFL_W-1:0] jobs_cnt_defl_add;
  logic [7:0] jobs_cnt_trunc_add;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  msv_cmd_jobs u_jobs (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_cmd_cfg           (regs_cmd_cfg),
      .timebase               (timebase),
      .time_now               (time_now),
      .time_jump              (time_jump),
      .fetch_ring_stat        (fetch_ring_stat),
      .admit_jobs_valid       (admit_jobs_valid),
      .admit_jobs_decision    (admit_jobs_decision),
      .jobs_fetch_rec_done    (jobs_fetch_rec_done),
      .jobs_fetch_rec_ring    (jobs_fetch_rec_ring),
      .cmd_dma_pf_req         (cmd_dma_pf_req),
      .cmd_dma_pf_req_valid   (cmd_dma_pf_req_valid),
      .dma_cmd_pf_req_ready   (dma_cmd_pf_req_ready),
      .cmd_dma_pf_cancel_valid(cmd_dma_pf_cancel_valid),
      .cmd_dma_pf_cancel_slot (cmd_dma_pf_cancel_slot),
      .dma_cmd_pf_rsp         (dma_cmd_pf_rsp),
      .dma_cmd_pf_rsp_valid   (dma_cmd_pf_rsp_valid),
      .cmd_dma_exp_req        (cmd_dma_exp_req),
      .cmd_dma_exp_req_valid  (cmd_dma_exp_req_valid),
      .dma_cmd_exp_req_ready  (dma_cmd_exp_req_ready),
      .cmd_dma_exp_abort_banks(cmd_dma_exp_abort_banks),
      .dma_cmd_exp_rsp        (dma_cmd_exp_rsp),
      .dma_cmd_exp_rsp_valid  (dma_cmd_exp_rsp_valid),
      .cmd_dma_rec_req        (cmd_dma_rec_req),
      .cmd_dma_rec_req_valid  (cmd_dma_rec_req_valid),
      .dma_cmd_rec_req_ready  (dma_cmd_rec_req_ready),
      .dma_cmd_rec_rsp        (dma_cmd_rec_rsp),
      .dma_cmd_rec_rsp_valid  (dma_cmd_rec_rsp_valid),
      .cmd_gram_start         (cmd_gram_start),
      .cmd_gram_job           (cmd_gram_job),
      .gram_hh_start          (gram_hh_start),
      .gram_hh_job            (gram_hh_job),
      .back_ub_start          (back_ub_start),
      .back_ub_job            (back_ub_job),
      .ub_cmd_done            (ub_cmd_done),
      .ub_cmd_job             (ub_cmd_job),
      .jobs_irq_set           (jobs_irq_set),
      .jobs_cnt_jobs_inc      (jobs_cnt_jobs_inc),
      .jobs_cnt_deadline_inc  (jobs_cnt_deadline_inc),
      .jobs_cnt_conflict_inc  (jobs_cnt_conflict_inc),
      .jobs_cnt_defl_add      (jobs_cnt_defl_add),
      .jobs_cnt_trunc_add     (jobs_cnt_trunc_add)
  );

  // msv_dma side: responses only to accepted requests
  logic [JOB_SLOTS-1:0] pf_out_q;
  logic [JOB_SLOTS-1:0][2:0] exp_out_q;
  logic rec_out_q;
  logic [RING_W-1:0] rec_ring_q;
  logic [CYCLE_W-1:0] now_q;
  logic pf_accept;
  logic exp_accept;
  logic rec_accept;
  logic rec_done;
  msv_record_t rec;
  msv_record_t rec_held;

  assign pf_accept = cmd_dma_pf_req_valid && dma_cmd_pf_req_ready;
  assign exp_accept = cmd_dma_exp_req_valid && dma_cmd_exp_req_ready;
  assign rec_accept = cmd_dma_rec_req_valid && dma_cmd_rec_req_ready;
  assign rec_done = jobs_fetch_rec_done;
  assign rec = cmd_dma_rec_req.record;
  assign rec_held = u_jobs.rec_req_q.record;

  always_ff @(posedge clk) begin
    now_q <= time_now;
    if (!rst_n) begin
      pf_out_q <= '0;
      exp_out_q <= '0;
      rec_out_q <= 1'b0;
      rec_ring_q <= '0;
    end else begin
      for (int s = 0; s < JOB_SLOTS; s++) begin
        if (pf_accept && (cmd_dma_pf_req.slot == SLOT_W'(s))) pf_out_q[s] <= 1'b1;
        else if (dma_cmd_pf_rsp_valid && (dma_cmd_pf_rsp.slot == SLOT_W'(s))) pf_out_q[s] <= 1'b0;
        for (int k = 0; k < 3; k++) begin
          if (exp_accept && (cmd_dma_exp_req.slot == SLOT_W'(s))
              && (cmd_dma_exp_req.kind == msv_export_e'(k))) begin
            exp_out_q[s][k] <= 1'b1;
          end else if (dma_cmd_exp_rsp_valid && (dma_cmd_exp_rsp.slot == SLOT_W'(s))
              && (dma_cmd_exp_rsp.kind == msv_export_e'(k))) begin
            exp_out_q[s][k] <= 1'b0;
          end
        end
      end
      if (rec_accept) begin
        rec_out_q <= 1'b1;
        rec_ring_q <= cmd_dma_rec_req.ring;
      end else if (dma_cmd_rec_rsp_valid) begin
        rec_out_q <= 1'b0;
      end
    end
  end

  // Jobs without a record. msv_cmd_fetch holds a job slot for each of them and makes a
  // decision only into a free slot, so at most eight are ever counted.
  logic [COUNT_W-1:0] live_q;

  always_ff @(posedge clk) begin
    if (!rst_n) live_q <= '0;
    else live_q <= live_q + COUNT_W'(admit_jobs_valid) - COUNT_W'(rec_done);
  end

  // Two followed decisions, told apart by their tags. The solver picks both tags in reset and
  // each is decided at most once, so every pair of decisions is checked. The job table never
  // looks at a tag, so two distinct tags cover equal tags as well.
  logic [31:0] tag_a;
  logic [31:0] tag_b;
  logic dec_a;
  logic dec_b;
  logic seen_a_q;
  logic seen_b_q;
  logic sent_a_q;
  logic sent_b_q;
  logic a_first_q;
  logic [SLOT_W-1:0] slot_a_q;
  logic [SLOT_W-1:0] slot_b_q;
  logic [RING_W-1:0] ring_a_q;
  logic [CYCLE_W-1:0] release_a_q;
  logic [CYCLE_W-1:0] deadline_a_q;
  logic [SLOT_W-1:0] alloc_slot;
  logic [SLOT_W-1:0] ret_slot;
  logic [PTR_W-1:0] used;

  assign alloc_slot = u_jobs.alloc_slot;
  assign ret_slot = u_jobs.ret_slot;
  assign used = u_jobs.alloc_ptr_q - u_jobs.ret_ptr_q;
  assign dec_a = admit_jobs_valid && (admit_jobs_decision.desc.tag == tag_a);
  assign dec_b = admit_jobs_valid && (admit_jobs_decision.desc.tag == tag_b);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_a <= tag_a_any;
      tag_b <= tag_b_any;
      seen_a_q <= 1'b0;
      seen_b_q <= 1'b0;
      sent_a_q <= 1'b0;
      sent_b_q <= 1'b0;
      a_first_q <= 1'b0;
    end else begin
      if (dec_a) begin
        seen_a_q <= 1'b1;
        slot_a_q <= alloc_slot;
        ring_a_q <= admit_jobs_decision.ring;
        release_a_q <= admit_jobs_decision.release_time;
        deadline_a_q <= ((admit_jobs_decision.desc.deadline == '0)
            || !admit_jobs_decision.release_known) ? '0 :
            admit_jobs_decision.release_time + CYCLE_W'(admit_jobs_decision.desc.deadline);
        a_first_q <= !seen_b_q;
      end
      if (dec_b) begin
        seen_b_q <= 1'b1;
        slot_b_q <= alloc_slot;
      end
      if (rec_accept && (rec.tag == tag_a)) sent_a_q <= 1'b1;
      if (rec_accept && (rec.tag == tag_b)) sent_b_q <= 1'b1;
    end
  end

  // Place of a slot in the queue, 0 for the oldest job
  function automatic logic [SLOT_W-1:0] place(input logic [SLOT_W-1:0] slot,
                                              input logic [SLOT_W-1:0] oldest);
    return slot - oldest;
  endfunction

  always_comb begin
    if (!rst_n) begin
      assume (!admit_jobs_valid && !dma_cmd_pf_rsp_valid && !dma_cmd_exp_rsp_valid
          && !dma_cmd_rec_rsp_valid && !gram_hh_start && !back_ub_start && !ub_cmd_done);
      assume (tag_a_any != tag_b_any);
    end else begin
      assume (time_now == now_q + 1'b1);
    end
    if (dec_a) assume (!seen_a_q);
    if (dec_b) assume (!seen_b_q);
    if (admit_jobs_valid) assume (live_q < COUNT_W'(JOB_SLOTS));
    if (dma_cmd_pf_rsp_valid) assume (pf_out_q[dma_cmd_pf_rsp.slot]);
    if (dma_cmd_exp_rsp_valid) begin
      assume (exp_out_q[dma_cmd_exp_rsp.slot][dma_cmd_exp_rsp.kind]);
      assume (dma_cmd_exp_rsp.kind != 2'd3);
    end
    if (dma_cmd_rec_rsp_valid) assume (rec_out_q && (dma_cmd_rec_rsp.ring == rec_ring_q));
    if (gram_hh_start) assume (u_jobs.valid_q[gram_hh_job.slot] && u_jobs.started_q[gram_hh_job.slot]);
    if (back_ub_start) assume (u_jobs.valid_q[back_ub_job.slot] && u_jobs.started_q[back_ub_job.slot]);
    if (ub_cmd_done) assume (u_jobs.valid_q[ub_cmd_job.slot] && u_jobs.started_q[ub_cmd_job.slot]);
  end

  // Queue shape, shared by every group as the base of the induction
  always_comb begin
    if (rst_n) begin
      assert (tag_a != tag_b);
      assert (live_q == COUNT_W'(used));
      assert (used <= PTR_W'(JOB_SLOTS));
      for (int s = 0; s < JOB_SLOTS; s++) begin
        assert (u_jobs.valid_q[s] == (PTR_W'(place(SLOT_W'(s), ret_slot)) < used));
      end
      assert (rec_out_q == (u_jobs.rec_state_q == REC_WAIT));
      if (u_jobs.rec_state_q != REC_IDLE) begin
        assert (u_jobs.valid_q[ret_slot]);
        assert (rec_held.tag == u_jobs.entry_q[ret_slot].desc.tag);
        assert (rec_held.ring == u_jobs.entry_q[ret_slot].ring);
        assert (u_jobs.rec_req_q.ring == u_jobs.entry_q[ret_slot].ring);
      end
      if (rec_out_q) assert (rec_ring_q == u_jobs.rec_req_q.ring);
    end
  end

  always_comb begin
    if (rst_n && CHECK_ORDER) begin
      // A record with a followed tag only for its decision, once, on its ring
      if (rec_accept && (rec.tag == tag_a)) assert (seen_a_q && !sent_a_q && (rec.ring == ring_a_q));
      if (rec_accept && (rec.tag == tag_b)) assert (seen_b_q && !sent_b_q);
      // Records leave in decision order
      if (rec_accept && (rec.tag == tag_b) && a_first_q) assert (sent_a_q);
      if (rec_accept && (rec.tag == tag_a) && seen_b_q && !a_first_q) assert (sent_b_q);
      // Its own release and deadline
      if (rec_accept && (rec.tag == tag_a)) begin
        assert ((rec.release_time == release_a_q) && (rec.deadline_time == deadline_a_q));
      end
      if (seen_a_q && !sent_a_q) begin
        assert ((u_jobs.entry_q[slot_a_q].release_time == release_a_q)
            && (u_jobs.entry_q[slot_a_q].deadline_time == deadline_a_q));
      end
      if (u_jobs.rec_state_q != REC_IDLE) begin
        assert ((rec_held.release_time == u_jobs.entry_q[ret_slot].release_time)
            && (rec_held.deadline_time == u_jobs.entry_q[ret_slot].deadline_time));
      end
      // A decided job stays in its slot until its record is sent, and only there
      if (seen_a_q && !sent_a_q) begin
        assert (u_jobs.valid_q[slot_a_q] && (u_jobs.entry_q[slot_a_q].desc.tag == tag_a)
            && (u_jobs.entry_q[slot_a_q].ring == ring_a_q));
      end
      if (seen_b_q && !sent_b_q) begin
        assert (u_jobs.valid_q[slot_b_q] && (u_jobs.entry_q[slot_b_q].desc.tag == tag_b));
      end
      for (int s = 0; s < JOB_SLOTS; s++) begin
        if (u_jobs.valid_q[s] && (u_jobs.entry_q[s].desc.tag == tag_a)) begin
          assert (seen_a_q && (slot_a_q == SLOT_W'(s)));
          if (sent_a_q) assert ((u_jobs.rec_state_q == REC_WAIT) && (ret_slot == SLOT_W'(s)));
        end
        if (u_jobs.valid_q[s] && (u_jobs.entry_q[s].desc.tag == tag_b)) begin
          assert (seen_b_q && (slot_b_q == SLOT_W'(s)));
          if (sent_b_q) assert ((u_jobs.rec_state_q == REC_WAIT) && (ret_slot == SLOT_W'(s)));
        end
      end
      if (seen_a_q && seen_b_q && !sent_a_q && !sent_b_q) begin
        assert (a_first_q == (place(slot_a_q, ret_slot) < place(slot_b_q, ret_slot)));
      end
      if (u_jobs.rec_state_q == REC_WAIT) begin
        assert ((rec_held.tag != tag_a) || sent_a_q);
        assert ((rec_held.tag != tag_b) || sent_b_q);
      end
      if (a_first_q || sent_a_q) assert (seen_a_q);
      if (sent_b_q) assert (seen_b_q);
      if (seen_a_q && !seen_b_q) assert (a_first_q);
      if (a_first_q && sent_b_q) assert (sent_a_q);
      if (seen_b_q && !a_first_q && sent_a_q) assert (sent_b_q);
    end
  end

  always_comb begin
    if (rst_n && CHECK_DEADLINE) begin
      // Deadline flag exactly when the results were late, counted in the cycle its record ends
      if (rec_accept) begin
        assert (rec.flags[FLAG_DEADLINE_MISS] == ((rec.outcome == OUTCOME_OK)
            && (rec.deadline_time != '0) && (rec.wb_time > rec.deadline_time)));
      end
      assert (jobs_cnt_deadline_inc == (rec_done && rec_held.flags[FLAG_DEADLINE_MISS]));
      for (int s = 0; s < JOB_SLOTS; s++) assert (!u_jobs.flags_q[s][FLAG_DEADLINE_MISS]);
      if (u_jobs.rec_state_q != REC_IDLE) begin
        assert (rec_held.flags[FLAG_DEADLINE_MISS] == ((rec_held.outcome == OUTCOME_OK)
            && (rec_held.deadline_time != '0) && (rec_held.wb_time > rec_held.deadline_time)));
      end
    end
  end

  always_comb begin
    if (rst_n && CHECK_RELEASE) begin
      // Stage 1 starts only in the release cycle, once per job, and its start stamp is the release
      if (cmd_gram_start) begin
        assert ((timebase == u_jobs.entry_q[u_jobs.rel_slot].release_time)
            && !u_jobs.started_q[cmd_gram_job.slot] && u_jobs.valid_q[cmd_gram_job.slot]);
      end
      if (rec_accept && (rec.outcome == OUTCOME_OK)) assert (rec.start_time == rec.release_time);
      for (int s = 0; s < JOB_SLOTS; s++) begin
        if (u_jobs.valid_q[s] && u_jobs.started_q[s]) begin
          assert (u_jobs.start_time_q[s] == u_jobs.entry_q[s].release_time);
        end
      end
      if (u_jobs.rec_state_q != REC_IDLE && (rec_held.outcome == OUTCOME_OK)) begin
        assert (rec_held.start_time == rec_held.release_time);
      end
    end
    // The release pointer, which the response proof needs as well
    if (rst_n && (CHECK_RELEASE || CHECK_RESPONSE)) begin
      if (u_jobs.rel_pending) assert (u_jobs.rel_release == u_jobs.entry_q[u_jobs.rel_slot].release_time);
      assert (PTR_W'(u_jobs.rel_ptr_q - u_jobs.ret_ptr_q) <= used);
      if (u_jobs.rec_state_q != REC_IDLE) assert (u_jobs.rel_ptr_q != u_jobs.ret_ptr_q);
      for (int s = 0; s < JOB_SLOTS; s++) begin
        if (u_jobs.valid_q[s]) begin
          assert (u_jobs.entry_q[s].admitted || (u_jobs.outcome_q[s] != OUTCOME_OK));
          if (PTR_W'(place(SLOT_W'(s), ret_slot)) < PTR_W'(u_jobs.rel_ptr_q - u_jobs.ret_ptr_q)) begin
            assert (u_jobs.started_q[s] || (u_jobs.outcome_q[s] != OUTCOME_OK));
          end else begin
            assert (!u_jobs.started_q[s]);
          end
        end
      end
    end
  end

  // Bounded response. msv_dma takes a request within ACCEPT_MAX cycles and answers an accepted
  // one within ANSWER_MAX cycles. A job is admitted at most RELEASE_MAX timebase cycles before
  // its release and EXPORT_MAX cycles before its export reservations end, and once started it
  // reaches msv_hh, msv_ubuild and its finish within HH_MAX, UB_MAX and FINISH_MAX cycles.
  localparam int unsigned ACCEPT_MAX = 3;
  localparam int unsigned ANSWER_MAX = 12;
  localparam int unsigned RELEASE_MAX = 200;
  localparam int unsigned EXPORT_MAX = 400;
  localparam int unsigned HH_MAX = 20;
  localparam int unsigned UB_MAX = 40;
  localparam int unsigned FINISH_MAX = 60;
  // Ages by which a job has had its last producer pulse, its last export loaded, everything it
  // needs done, and its record answered once it is the oldest and ready
  localparam int unsigned PULSE_MAX = RELEASE_MAX + FINISH_MAX + 2;
  localparam int unsigned LOAD_MAX = (EXPORT_MAX > PULSE_MAX) ? EXPORT_MAX : PULSE_MAX;
  localparam int unsigned READY_MAX = LOAD_MAX + ACCEPT_MAX + ANSWER_MAX + 4;
  localparam int unsigned RECORD_MAX = ACCEPT_MAX + ANSWER_MAX + 3;
  localparam int unsigned RESPONSE_MAX = READY_MAX + JOB_SLOTS * RECORD_MAX;
  localparam int unsigned WAIT_W = 5;
  localparam int unsigned RUN_W = 8;
  localparam int unsigned AGE_W = 11;
  localparam logic [1:0] REC_REQ = 2'd1;

  logic [JOB_SLOTS-1:0][AGE_W-1:0] age_q;
  logic [JOB_SLOTS-1:0][RUN_W-1:0] run_q;
  logic [JOB_SLOTS-1:0] hh_seen_q;
  logic [JOB_SLOTS-1:0] ub_seen_q;
  logic [WAIT_W-1:0] pf_wait_q;
  logic [WAIT_W-1:0] exp_wait_q;
  logic [WAIT_W-1:0] rec_wait_q;
  logic [JOB_SLOTS-1:0][WAIT_W-1:0] pf_answer_q;
  logic [JOB_SLOTS-1:0][2:0][WAIT_W-1:0] exp_answer_q;
  logic [WAIT_W-1:0] rec_answer_q;
  logic [AGE_W-1:0] rec_progress_q;
  logic [CYCLE_W-1:0] timebase_q;
  logic [JOB_SLOTS-1:0][AGE_W-1:0] release_left_q;
  logic [AGE_W-1:0] decision_left;
  logic [JOB_SLOTS-1:0][2:0][AGE_W-1:0] export_span_q;
  logic [2:0][CYCLE_W-1:0] decision_end;
  logic [JOB_SLOTS-1:0] waiting_ok;
  logic [JOB_SLOTS-1:0] reads_open;
  logic [JOB_SLOTS-1:0] own_ready;
  logic [JOB_SLOTS-1:0][2:0] pulse_seen;

  always_ff @(posedge clk) begin
    timebase_q <= timebase;
    if (!rst_n) begin
      age_q <= '0;
      run_q <= '0;
      hh_seen_q <= '0;
      ub_seen_q <= '0;
      pf_wait_q <= '0;
      exp_wait_q <= '0;
      rec_wait_q <= '0;
      pf_answer_q <= '0;
      exp_answer_q <= '0;
      rec_answer_q <= '0;
      rec_progress_q <= '0;
    end else begin
      for (int s = 0; s < JOB_SLOTS; s++) begin
        if (admit_jobs_valid && (alloc_slot == SLOT_W'(s))) release_left_q[s] <= decision_left;
        else release_left_q[s] <= release_left_q[s] - 1'b1;
        for (int k = 0; k < 3; k++) begin
          if (admit_jobs_valid && (alloc_slot == SLOT_W'(s))) begin
            export_span_q[s][k] <= AGE_W'(decision_end[k] - time_now);
          end
        end
        if (admit_jobs_valid && (alloc_slot == SLOT_W'(s))) begin
          age_q[s] <= '0;
          hh_seen_q[s] <= 1'b0;
          ub_seen_q[s] <= 1'b0;
        end else begin
          if (u_jobs.valid_q[s]) age_q[s] <= age_q[s] + 1'b1;
          if (gram_hh_start && (gram_hh_job.slot == SLOT_W'(s))) hh_seen_q[s] <= 1'b1;
          if (back_ub_start && (back_ub_job.slot == SLOT_W'(s))) ub_seen_q[s] <= 1'b1;
        end
        if (u_jobs.rel_start && (u_jobs.rel_slot == SLOT_W'(s))) run_q[s] <= '0;
        else if (run_q[s] != '1) run_q[s] <= run_q[s] + 1'b1;
        if (pf_accept && (cmd_dma_pf_req.slot == SLOT_W'(s))) pf_answer_q[s] <= '0;
        else if (pf_out_q[s]) pf_answer_q[s] <= pf_answer_q[s] + 1'b1;
        for (int k = 0; k < 3; k++) begin
          if (exp_accept && (cmd_dma_exp_req.slot == SLOT_W'(s))
              && (cmd_dma_exp_req.kind == msv_export_e'(k))) begin
            exp_answer_q[s][k] <= '0;
          end else if (exp_out_q[s][k]) begin
            exp_answer_q[s][k] <= exp_answer_q[s][k] + 1'b1;
          end
        end
      end
      pf_wait_q <= (cmd_dma_pf_req_valid && !dma_cmd_pf_req_ready) ? pf_wait_q + 1'b1 : '0;
      exp_wait_q <= (cmd_dma_exp_req_valid && !dma_cmd_exp_req_ready) ? exp_wait_q + 1'b1 : '0;
      rec_wait_q <= (cmd_dma_rec_req_valid && !dma_cmd_rec_req_ready) ? rec_wait_q + 1'b1 : '0;
      if (rec_accept) rec_answer_q <= '0;
      else if (rec_out_q) rec_answer_q <= rec_answer_q + 1'b1;
      if (u_jobs.rec_state_q == REC_IDLE) rec_progress_q <= AGE_W'(u_jobs.ret_ready);
      else if (rec_done) rec_progress_q <= '0;
      else rec_progress_q <= rec_progress_q + 1'b1;
    end
  end

  // Timebase cycles from the cycle after a decision to its release
  assign decision_left = AGE_W'(admit_jobs_decision.release_time - timebase) - 1'b1;
  assign decision_end[EXPORT_GRAM] = admit_jobs_decision.gram_end;
  assign decision_end[EXPORT_SV] = admit_jobs_decision.sv_end;
  assign decision_end[EXPORT_U] = admit_jobs_decision.u_end;

  // A job waiting for its release, reads of a job still open, and what the job needs before
  // its record: its finish and exports when it ran, its reads when it did not
  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      waiting_ok[s] = u_jobs.valid_q[s] && u_jobs.entry_q[s].admitted && !u_jobs.started_q[s]
          && (u_jobs.outcome_q[s] == OUTCOME_OK);
      reads_open[s] = (u_jobs.pf_issued_q[s] && !u_jobs.pf_done_q[s])
          || (u_jobs.pf_valid_q && (u_jobs.pf_req_slot_q == SLOT_W'(s)));
      own_ready[s] = u_jobs.started_q[s] ? (u_jobs.finished_q[s]
          && ((u_jobs.exp_done_q[s] & u_jobs.exp_need_q[s]) == u_jobs.exp_need_q[s]))
          : ((u_jobs.outcome_q[s] != OUTCOME_OK) && !reads_open[s]);
      pulse_seen[s][EXPORT_GRAM] = hh_seen_q[s];
      pulse_seen[s][EXPORT_SV] = ub_seen_q[s];
      pulse_seen[s][EXPORT_U] = u_jobs.finished_q[s];
    end
  end

  always_comb begin
    if (rst_n && CHECK_RESPONSE) begin
      // The timebase counts unless it jumps, and admission makes no decision in a jump cycle
      if (!init_q && !time_jump) assume (timebase == timebase_q + 1'b1);
      if (admit_jobs_valid) assume (!time_jump);
      // An admitted job's release and export ends are near enough, and its release at least
      // JOB_SLOTS cycles after the release of every job still waiting, as stage 1 spacing gives
      if (admit_jobs_valid && (admit_jobs_decision.outcome == OUTCOME_OK)) begin
        assume ((admit_jobs_decision.release_time - timebase >= CYCLE_W'(JOB_SLOTS))
            && (admit_jobs_decision.release_time - timebase <= CYCLE_W'(RELEASE_MAX)));
        assume (admit_jobs_decision.gram_end - time_now <= CYCLE_W'(EXPORT_MAX));
        assume (admit_jobs_decision.sv_end - time_now <= CYCLE_W'(EXPORT_MAX));
        assume (admit_jobs_decision.u_end - time_now <= CYCLE_W'(EXPORT_MAX));
        for (int s = 0; s < JOB_SLOTS; s++) begin
          if (waiting_ok[s]) assume (decision_left >= release_left_q[s] + AGE_W'(JOB_SLOTS));
        end
      end
      // msv_dma
      if (cmd_dma_pf_req_valid && (pf_wait_q >= WAIT_W'(ACCEPT_MAX))) assume (dma_cmd_pf_req_ready);
      if (cmd_dma_exp_req_valid && (exp_wait_q >= WAIT_W'(ACCEPT_MAX))) assume (dma_cmd_exp_req_ready);
      if (cmd_dma_rec_req_valid && (rec_wait_q >= WAIT_W'(ACCEPT_MAX))) assume (dma_cmd_rec_req_ready);
      for (int s = 0; s < JOB_SLOTS; s++) begin
        if (pf_out_q[s] && (pf_answer_q[s] >= WAIT_W'(ANSWER_MAX))) begin
          assume (dma_cmd_pf_rsp_valid && (dma_cmd_pf_rsp.slot == SLOT_W'(s)));
        end
        for (int k = 0; k < 3; k++) begin
          if (exp_out_q[s][k] && (exp_answer_q[s][k] >= WAIT_W'(ANSWER_MAX))) begin
            assume (dma_cmd_exp_rsp_valid && (dma_cmd_exp_rsp.slot == SLOT_W'(s))
                && (dma_cmd_exp_rsp.kind == msv_export_e'(k)));
          end
        end
      end
      if (rec_out_q && (rec_answer_q >= WAIT_W'(ANSWER_MAX))) assume (dma_cmd_rec_rsp_valid);
      // Each started job passes msv_hh, msv_ubuild and its finish once, in that order and in time
      if (gram_hh_start) assume (!hh_seen_q[gram_hh_job.slot]);
      if (back_ub_start) assume (hh_seen_q[back_ub_job.slot] && !ub_seen_q[back_ub_job.slot]);
      if (ub_cmd_done) assume (ub_seen_q[ub_cmd_job.slot] && !u_jobs.finished_q[ub_cmd_job.slot]);
      for (int s = 0; s < JOB_SLOTS; s++) begin
        if (u_jobs.valid_q[s] && u_jobs.started_q[s]) begin
          if (!hh_seen_q[s] && (run_q[s] >= RUN_W'(HH_MAX))) begin
            assume (gram_hh_start && (gram_hh_job.slot == SLOT_W'(s)));
          end
          if (hh_seen_q[s] && !ub_seen_q[s] && (run_q[s] >= RUN_W'(UB_MAX))) begin
            assume (back_ub_start && (back_ub_job.slot == SLOT_W'(s)));
          end
          if (ub_seen_q[s] && !u_jobs.finished_q[s] && (run_q[s] >= RUN_W'(FINISH_MAX))) begin
            assume (ub_cmd_done && (ub_cmd_job.slot == SLOT_W'(s)));
          end
        end
      end
      // A producer pulse lands only on an export bank whose job has ended or reached its
      // reservation end, and never on a request pending behind the presented one. The bank
      // reservations of admission give both, and msv_cmd_chk checks them in every simulation.
      assume (!u_jobs.u_exports.pend_on_live);
      assume (!u_jobs.u_exports.pend_overwrite);
    end
  end

  // Every decided job has its record answered and leaves the table within RESPONSE_MAX cycles
  always_comb begin
    if (rst_n && CHECK_RESPONSE) begin
      for (int s = 0; s < JOB_SLOTS; s++) begin
        if (u_jobs.valid_q[s]) assert (age_q[s] <= AGE_W'(RESPONSE_MAX));
      end
    end
  end

  // Induction invariants of the response: each job is ready on its own by READY_MAX, older jobs
  // are older, and the record of the oldest makes progress every cycle once it is ready
  always_comb begin
    if (rst_n && CHECK_RESPONSE) begin
      // Records
      if (u_jobs.rec_state_q == REC_IDLE) assert (rec_progress_q == '0);
      if (u_jobs.rec_state_q != REC_IDLE) assert (own_ready[ret_slot]);
      if (u_jobs.rec_state_q == REC_REQ) begin
        assert ((rec_wait_q <= WAIT_W'(ACCEPT_MAX)) && (rec_progress_q == AGE_W'(rec_wait_q) + 1'b1));
      end
      if (u_jobs.rec_state_q == REC_WAIT) begin
        assert ((rec_answer_q <= WAIT_W'(ANSWER_MAX))
            && (rec_progress_q <= AGE_W'(rec_answer_q) + AGE_W'(ACCEPT_MAX + 2)));
      end
      assert (u_jobs.rec_state_q != 2'd3);

      // Prefetch reads
      if (u_jobs.pf_valid_q) begin
        assert (pf_wait_q <= WAIT_W'(ACCEPT_MAX));
        assert (cmd_dma_pf_req.slot == u_jobs.pf_req_slot_q);
        assert (waiting_ok[u_jobs.pf_req_slot_q] || (u_jobs.valid_q[u_jobs.pf_req_slot_q]
            && u_jobs.entry_q[u_jobs.pf_req_slot_q].admitted
            && !u_jobs.started_q[u_jobs.pf_req_slot_q]));
        assert (!u_jobs.pf_issued_q[u_jobs.pf_req_slot_q] && !pf_out_q[u_jobs.pf_req_slot_q]);
        assert (age_q[u_jobs.pf_req_slot_q] <= AGE_W'(RELEASE_MAX + 1) + AGE_W'(pf_wait_q));
      end
      for (int s = 0; s < JOB_SLOTS; s++) begin
        if (u_jobs.valid_q[s] && u_jobs.started_q[s]) assert (u_jobs.pf_done_q[s]);
        if (u_jobs.valid_q[s] && u_jobs.pf_done_q[s]) assert (u_jobs.pf_issued_q[s]);
        assert (pf_out_q[s] == (u_jobs.valid_q[s] && u_jobs.pf_issued_q[s] && !u_jobs.pf_done_q[s]));
        if (pf_out_q[s]) begin
          assert (u_jobs.entry_q[s].admitted && !u_jobs.started_q[s]);
          assert (pf_answer_q[s] <= WAIT_W'(ANSWER_MAX));
          assert (age_q[s] <= AGE_W'(RELEASE_MAX + ACCEPT_MAX + 2) + AGE_W'(pf_answer_q[s]));
        end
      end

      // Jobs waiting for their release, in release order with room for the release pointer.
      // A jump turns every one of them into a record without a start.
      for (int s = 0; s < JOB_SLOTS; s++) begin
        if (waiting_ok[s]) assert (age_q[s] <= AGE_W'(RELEASE_MAX));
        if (waiting_ok[s] && !time_jump) begin
          assert (u_jobs.entry_q[s].release_time == timebase + CYCLE_W'(release_left_q[s]));
        end
        if (waiting_ok[s]) begin
          assert (release_left_q[s] < AGE_W'(RELEASE_MAX));
          assert ((AGE_W + 1)'(age_q[s]) + (AGE_W + 1)'(release_left_q[s]) < (AGE_W + 1)'(RELEASE_MAX));
          assert (release_left_q[s] >= AGE_W'(place(SLOT_W'(s), u_jobs.rel_slot)));
          for (int j = 0; j < JOB_SLOTS; j++) begin
            if (waiting_ok[j] && (place(SLOT_W'(j), ret_slot) < place(SLOT_W'(s), ret_slot))) begin
              assert (release_left_q[s] >= release_left_q[j] + AGE_W'(place(SLOT_W'(s), SLOT_W'(j))));
            end
          end
        end
      end

      // Started jobs and their stage pulses
      for (int s = 0; s < JOB_SLOTS; s++) begin
        if (u_jobs.valid_q[s]) begin
          if (!u_jobs.started_q[s]) assert (!hh_seen_q[s]);
          if (u_jobs.started_q[s]) begin
            assert (u_jobs.entry_q[s].admitted && (u_jobs.outcome_q[s] == OUTCOME_OK));
          end
          if (u_jobs.exp_need_q[s] != '0) assert (u_jobs.entry_q[s].admitted);
          if (ub_seen_q[s]) assert (hh_seen_q[s]);
          if (u_jobs.finished_q[s]) assert (ub_seen_q[s]);
          if (u_jobs.started_q[s]) begin
            assert ((age_q[s] <= AGE_W'(RELEASE_MAX + 1) + AGE_W'(run_q[s])) || (run_q[s] == '1));
            if (!hh_seen_q[s]) assert (run_q[s] <= RUN_W'(HH_MAX));
            if (!ub_seen_q[s]) assert (run_q[s] <= RUN_W'(UB_MAX));
            if (!u_jobs.finished_q[s]) assert (run_q[s] <= RUN_W'(FINISH_MAX));
          end
          // Each reservation end, as cycles from the decision
          if (u_jobs.entry_q[s].admitted) begin
            for (int k = 0; k < 3; k++) begin
              assert (export_span_q[s][k] <= AGE_W'(EXPORT_MAX));
              assert (u_jobs.entry_q[s].export_end[k] == time_now - CYCLE_W'(age_q[s]) - 1'b1
                  + CYCLE_W'(export_span_q[s][k]));
            end
          end
        end
      end

      // Exports: a pulse sets a request pending on the job's bank, which is loaded, accepted
      // and answered, or dropped at the reservation end. A pulse of the next job on the bank
      // of a presented request leaves that request stale, still of the older job, whose
      // reservation end has passed, and the new job's request pending behind it.
      for (int i = 0; i < EXPORT_BANKS; i++) begin
        if (u_jobs.u_exports.pend_q[i]) begin
          logic [SLOT_W-1:0] slot;
          slot = u_jobs.u_exports.pend_slot_q[i];
          assert (u_jobs.u_exports.track_q[i] && (u_jobs.u_exports.track_slot_q[i] == slot));
          assert (u_jobs.valid_q[slot] && u_jobs.started_q[slot] && u_jobs.exp_need_q[slot][i>>1]
              && !u_jobs.exp_done_q[slot][i>>1] && !exp_out_q[slot][i>>1]
              && pulse_seen[slot][i>>1] && (u_jobs.entry_q[slot].seq[0] == i[0]));
          assert (u_jobs.u_exports.track_end_q[i] == u_jobs.entry_q[slot].export_end[i>>1]);
          if (u_jobs.u_exports.track_late_q[i]) assert (export_span_q[slot][i>>1] <= age_q[slot]);
          if (!u_jobs.u_exports.exp_owned[i]) assert (age_q[slot] <= AGE_W'(LOAD_MAX));
        end
      end
      if (u_jobs.u_exports.exp_stale_q) assert (u_jobs.u_exports.exp_valid_q);
      if (u_jobs.u_exports.exp_valid_q) begin
        logic [2:0] index;
        logic [SLOT_W-1:0] slot;
        logic [1:0] kind;
        index = u_jobs.u_exports.exp_index_q;
        slot = cmd_dma_exp_req.slot;
        kind = index[2:1];
        assert (index < 3'(EXPORT_BANKS));
        assert (cmd_dma_exp_req.kind == msv_export_e'(kind));
        assert (exp_wait_q <= WAIT_W'(ACCEPT_MAX));
        assert (age_q[slot] <= AGE_W'(LOAD_MAX + 1) + AGE_W'(exp_wait_q));
        if (!u_jobs.u_exports.exp_stale_q) begin
          assert (u_jobs.u_exports.pend_q[index]);
          assert (slot == u_jobs.u_exports.pend_slot_q[index]);
        end else begin
          assert (u_jobs.valid_q[slot] && u_jobs.started_q[slot] && u_jobs.exp_need_q[slot][kind]
              && !u_jobs.exp_done_q[slot][kind] && !exp_out_q[slot][kind]
              && pulse_seen[slot][kind] && (u_jobs.entry_q[slot].seq[0] == index[0]));
          assert (export_span_q[slot][kind] <= age_q[slot]);
          if (u_jobs.u_exports.pend_q[index]) assert (u_jobs.u_exports.pend_slot_q[index] != slot);
          if (u_jobs.u_exports.track_q[index]) assert (u_jobs.u_exports.track_slot_q[index] != slot);
        end
      end
      for (int s = 0; s < JOB_SLOTS; s++) begin
        for (int k = 0; k < 3; k++) begin
          if (exp_out_q[s][k]) begin
            assert (u_jobs.valid_q[s] && u_jobs.started_q[s] && u_jobs.exp_need_q[s][k]
                && !u_jobs.exp_done_q[s][k] && pulse_seen[s][k]);
            assert (exp_answer_q[s][k] <= WAIT_W'(ANSWER_MAX));
            assert (age_q[s] <= AGE_W'(LOAD_MAX + ACCEPT_MAX + 2) + AGE_W'(exp_answer_q[s][k]));
          end
          if (u_jobs.valid_q[s] && !pulse_seen[s][k]) begin
            assert (!u_jobs.exp_done_q[s][k] && !exp_out_q[s][k]);
            assert (!(u_jobs.u_exports.pend_q[{k[1:0], u_jobs.entry_q[s].seq[0]}]
                && (u_jobs.u_exports.pend_slot_q[{k[1:0], u_jobs.entry_q[s].seq[0]}] == SLOT_W'(s))));
          end
          if (u_jobs.valid_q[s] && u_jobs.exp_need_q[s][k] && !u_jobs.exp_done_q[s][k]
              && pulse_seen[s][k]) begin
            assert (exp_out_q[s][k] || (u_jobs.u_exports.pend_q[{k[1:0], u_jobs.entry_q[s].seq[0]}]
                && (u_jobs.u_exports.pend_slot_q[{k[1:0], u_jobs.entry_q[s].seq[0]}] == SLOT_W'(s)))
                || (u_jobs.u_exports.exp_valid_q && u_jobs.u_exports.exp_stale_q
                && (u_jobs.u_exports.exp_index_q == {k[1:0], u_jobs.entry_q[s].seq[0]})
                && (cmd_dma_exp_req.slot == SLOT_W'(s))));
          end
        end
      end

      // Own readiness by READY_MAX, and the queue
      for (int s = 0; s < JOB_SLOTS; s++) begin
        if (u_jobs.valid_q[s]) begin
          if (!own_ready[s]) assert (age_q[s] < AGE_W'(READY_MAX));
          assert (age_q[s] + AGE_W'((place(SLOT_W'(s), ret_slot) + 1) * RECORD_MAX)
              <= AGE_W'(RESPONSE_MAX) + rec_progress_q);
          for (int j = 0; j < JOB_SLOTS; j++) begin
            if (u_jobs.valid_q[j] && (place(SLOT_W'(j), ret_slot) < place(SLOT_W'(s), ret_slot))) begin
              assert (age_q[j] >= age_q[s]);
            end
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (rec_accept && (rec.outcome == OUTCOME_OK));
      cover (rec_accept && rec.flags[FLAG_DEADLINE_MISS]);
      cover (rec_accept && (rec.tag == tag_b) && a_first_q);
      cover (cmd_gram_start);
      cover (admit_jobs_valid && u_jobs.alloc_ptr_q == PTR_W'(JOB_SLOTS + 1));
      cover (rec_done && (rec_held.outcome == OUTCOME_OK) && (u_jobs.ret_ptr_q == PTR_W'(1)));
    end
  end

endmodule
