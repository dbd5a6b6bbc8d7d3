// Formal harness of the job table: record order, no loss or duplication, deadline, release
module msv_cmd_jobs_formal
  import msv_pkg::*;
  import msv_sched_pkg::*;
  import msv_ctrl_pkg::*;
#(
    // Each proof task checks one group, because the solver takes far longer on all at once
    parameter bit CHECK_ORDER = 1'b1,
    parameter bit CHECK_JOBS  = 1'b1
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
    input logic           [             4:0] pick_any
);

  localparam int unsigned ORDER_W = 5;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned TIME_BITS = 12;

  logic rst_n;
  logic init_q = 1'b1;
  logic [ORDER_W-1:0] pick;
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

  // Decision whose record is followed. The solver chooses the number in reset, so every decision
  // is checked, with one tag register in place of a queue of them.
  always_ff @(posedge clk) if (!rst_n) pick <= pick_any;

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

  assign pf_accept = cmd_dma_pf_req_valid && dma_cmd_pf_req_ready;
  assign exp_accept = cmd_dma_exp_req_valid && dma_cmd_exp_req_ready;
  assign rec_accept = cmd_dma_rec_req_valid && dma_cmd_rec_req_ready;
  assign rec_done = rec_out_q && dma_cmd_rec_rsp_valid;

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

  // Decisions, at most one per free job slot as the fetch credits guarantee. The counters
  // cannot wrap within a proof of fewer than 32 cycles.
  logic [ORDER_W-1:0] order_wr_q;
  logic [ORDER_W-1:0] order_rd_q;
  logic [31:0] pick_tag_q;
  logic [RING_W-1:0] pick_ring_q;
  logic [COUNT_W-1:0] live_q;
  logic [COUNT_W-1:0] live_count;
  msv_record_t rec;

  assign rec = cmd_dma_rec_req.record;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_wr_q <= '0;
      order_rd_q <= '0;
      live_q <= '0;
    end else begin
      if (admit_jobs_valid) order_wr_q <= order_wr_q + 1'b1;
      if (admit_jobs_valid && (order_wr_q == pick)) begin
        pick_tag_q  <= admit_jobs_decision.desc.tag;
        pick_ring_q <= admit_jobs_decision.ring;
      end
      if (rec_accept) order_rd_q <= order_rd_q + 1'b1;
      live_q <= live_q + COUNT_W'(admit_jobs_valid) - COUNT_W'(rec_done);
    end
  end

  always_comb begin
    live_count = '0;
    for (int s = 0; s < JOB_SLOTS; s++) live_count = live_count + COUNT_W'(u_jobs.valid_q[s]);
  end

  always_comb begin
    if (!rst_n) begin
      assume (!admit_jobs_valid && !dma_cmd_pf_rsp_valid && !dma_cmd_exp_rsp_valid
          && !dma_cmd_rec_rsp_valid && !gram_hh_start && !back_ub_start && !ub_cmd_done);
    end else begin
      assume (time_now == now_q + 1'b1);
    end
    // Time values stay below 2^TIME_BITS, which keeps the solver on short adders
    assume (timebase[CYCLE_W-1:TIME_BITS] == '0);
    assume (time_now[CYCLE_W-1:TIME_BITS] == '0);
    assume (admit_jobs_decision.release_time[CYCLE_W-1:TIME_BITS] == '0);
    assume (admit_jobs_decision.prefetch_time[CYCLE_W-1:TIME_BITS] == '0);
    assume (admit_jobs_decision.gram_end[CYCLE_W-1:TIME_BITS] == '0);
    assume (admit_jobs_decision.sv_end[CYCLE_W-1:TIME_BITS] == '0);
    assume (admit_jobs_decision.u_end[CYCLE_W-1:TIME_BITS] == '0);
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

  always_comb begin
    if (rst_n && CHECK_ORDER) begin
      // Records leave in decision order over all rings, each decision exactly once
      if (rec_accept) assert (order_rd_q != order_wr_q);
      if (rec_accept && (order_rd_q == pick)) begin
        assert ((rec.tag == pick_tag_q) && (cmd_dma_rec_req.ring == pick_ring_q));
      end
    end
    if (rst_n && CHECK_JOBS) begin
      // A decided job is held until its record is written, none is lost
      assert (live_q == live_count);
      // Deadline flag exactly when the results were late
      if (rec_accept) begin
        assert (rec.flags[FLAG_DEADLINE_MISS] == ((rec.outcome == OUTCOME_OK)
            && (rec.deadline_time != '0) && (rec.wb_time > rec.deadline_time)));
      end
      // Stage 1 starts only in the release cycle, once per job
      if (cmd_gram_start) begin
        assert ((timebase == u_jobs.rel_release) && !u_jobs.started_q[cmd_gram_job.slot]
            && u_jobs.valid_q[cmd_gram_job.slot]);
      end
      if (rec_accept && (rec.outcome == OUTCOME_OK)) assert (rec.start_time == rec.release_time);
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (rec_accept && (rec.outcome == OUTCOME_OK));
      cover (rec_accept && (live_q == COUNT_W'(2)));
      cover (cmd_gram_start);
      cover (admit_jobs_valid && (order_wr_q == ORDER_W'(JOB_SLOTS)));
    end
  end

endmodule
