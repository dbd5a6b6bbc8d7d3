// Job table of the taken jobs in admission order, with release, prefetch and records.
// Entries are written by admission and retired from the other end, so records leave in
// admission order. Each admitted job is prefetched once its granules free and started on the
// cycle the timebase equals its release. Its exports and their bank reservations are kept by
// msv_cmd_exports, which also gives the job's wb_time.
module msv_cmd_jobs
  import msv_pkg::*;
  import msv_ctrl_pkg::*;
(
    // Struct ports are shared, and this module reads only some of their fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                              clk,
    input  logic                              rst_n,
    input  msv_regs_cfg_t                     regs_cmd_cfg,
    input  logic           [     CYCLE_W-1:0] timebase,
    input  logic           [     CYCLE_W-1:0] time_now,
    input  logic                              time_jump,
    input  msv_ring_stat_t [       RINGS-1:0] fetch_ring_stat,
    input  logic                              admit_jobs_valid,
    input  msv_decision_t                     admit_jobs_decision,
    output logic                              jobs_fetch_rec_done,
    output logic           [      RING_W-1:0] jobs_fetch_rec_ring,
    // Prefetch
    output msv_pf_req_t                       cmd_dma_pf_req,
    output logic                              cmd_dma_pf_req_valid,
    input  logic                              dma_cmd_pf_req_ready,
    output logic                              cmd_dma_pf_cancel_valid,
    output logic           [      SLOT_W-1:0] cmd_dma_pf_cancel_slot,
    input  msv_pf_rsp_t                       dma_cmd_pf_rsp,
    input  logic                              dma_cmd_pf_rsp_valid,
    // Exports
    output msv_exp_req_t                      cmd_dma_exp_req,
    output logic                              cmd_dma_exp_req_valid,
    input  logic                              dma_cmd_exp_req_ready,
    output logic           [EXPORT_BANKS-1:0] cmd_dma_exp_abort_banks,
    input  msv_exp_rsp_t                      dma_cmd_exp_rsp,
    input  logic                              dma_cmd_exp_rsp_valid,
    // Records
    output msv_rec_req_t                      cmd_dma_rec_req,
    output logic                              cmd_dma_rec_req_valid,
    input  logic                              dma_cmd_rec_req_ready,
    input  msv_rec_rsp_t                      dma_cmd_rec_rsp,
    input  logic                              dma_cmd_rec_rsp_valid,
    // Stages
    output logic                              cmd_gram_start,
    output msv_job_t                          cmd_gram_job,
    input  logic                              gram_hh_start,
    input  msv_job_t                          gram_hh_job,
    input  logic                              back_ub_start,
    input  msv_job_t                          back_ub_job,
    input  logic                              ub_cmd_done,
    input  msv_job_t                          ub_cmd_job,
    // Events
    output logic           [       IRQ_W-1:0] jobs_irq_set,
    output logic                              jobs_cnt_jobs_inc,
    output logic                              jobs_cnt_deadline_inc,
    output logic                              jobs_cnt_conflict_inc,
    output logic           [     NDEFL_W-1:0] jobs_cnt_defl_add,
    output logic           [             7:0] jobs_cnt_trunc_add
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned PTR_W = SLOT_W + 1;
  localparam int unsigned KINDS = 3;

  typedef enum logic [1:0] {
    REC_IDLE,
    REC_REQ,
    REC_WAIT
  } rec_state_e;

  // Entry contents fixed at admission
  typedef struct packed {
    logic [RING_W-1:0] ring;
    logic admitted;
    msv_desc_t desc;
    logic [CYCLE_W-1:0] release_time;
    logic [CYCLE_W-1:0] deadline_time;
    logic [SEQ_W-1:0] seq;
    logic [GRANULE_W-1:0] granule;
    logic [CYCLE_W-1:0] prefetch_time;
    logic [KINDS-1:0][CYCLE_W-1:0] export_end;
    msv_fp32_t trunc_frac;
  } entry_t;

  entry_t [JOB_SLOTS-1:0] entry_q;
  logic [JOB_SLOTS-1:0] valid_q;
  msv_outcome_e [JOB_SLOTS-1:0] outcome_q;
  logic [JOB_SLOTS-1:0] pf_issued_q;
  logic [JOB_SLOTS-1:0] pf_done_q;
  logic [JOB_SLOTS-1:0] pf_error_q;
  logic [JOB_SLOTS-1:0] cancel_sent_q;
  logic [JOB_SLOTS-1:0] started_q;
  logic [JOB_SLOTS-1:0] finished_q;
  logic [JOB_SLOTS-1:0][KINDS-1:0] exp_need_q;
  logic [JOB_SLOTS-1:0][KINDS-1:0] exp_done_q;
  logic [JOB_SLOTS-1:0][FLAGS_W-1:0] flags_q;
  logic [JOB_SLOTS-1:0][CYCLE_W-1:0] start_time_q;
  logic [JOB_SLOTS-1:0][CYCLE_W-1:0] finish_time_q;
  logic [CYCLE_W-1:0] ret_wb_time;
  logic [JOB_SLOTS-1:0][K_W-1:0] rank_q;
  logic [JOB_SLOTS-1:0][NDEFL_W-1:0] ndefl_q;

  logic [PTR_W-1:0] alloc_ptr_q;
  logic [PTR_W-1:0] rel_ptr_q;
  logic [PTR_W-1:0] pf_ptr_q;
  logic [PTR_W-1:0] ret_ptr_q;

  logic [SLOT_W-1:0] alloc_slot;
  logic [SLOT_W-1:0] rel_slot;
  logic [SLOT_W-1:0] pf_slot;
  logic [SLOT_W-1:0] ret_slot;

  // Release
  logic rel_pending;
  logic rel_skip;
  logic rel_match;
  logic rel_start;
  logic rel_fail;
  msv_outcome_e rel_fail_outcome;
  logic [CYCLE_W-1:0] rel_release;
  logic [PTR_W-1:0] rel_ptr_next;
  logic [SLOT_W-1:0] rel_slot_next;

  // Prefetch
  logic pf_valid_q;
  logic [SLOT_W-1:0] pf_req_slot_q;
  msv_pf_req_t pf_req_q;
  logic pf_pending;
  logic pf_skip;
  logic pf_issue;
  logic pf_accept;
  logic [JOB_SLOTS-1:0] cancel_need;
  logic [SLOT_W-1:0] cancel_slot;

  // Exports
  logic [JOB_SLOTS-1:0] entry_bank;
  logic [JOB_SLOTS-1:0][KINDS-1:0][CYCLE_W-1:0] entry_export_end;
  msv_desc_t [JOB_SLOTS-1:0] entry_desc;
  logic [JOB_SLOTS-1:0][RING_W-1:0] entry_ring;
  logic [JOB_SLOTS-1:0][KINDS-1:0] exports_jobs_done;
  logic [JOB_SLOTS-1:0] exports_jobs_bus_error;
  logic [JOB_SLOTS-1:0] exports_jobs_overrun;
  logic [JOB_SLOTS-1:0][CYCLE_W-1:0] exports_jobs_wb_time;

  // Records
  rec_state_e rec_state_q;
  msv_rec_req_t rec_req_q;
  logic ret_ready;
  msv_record_t ret_record;
  logic ret_ran;
  logic rec_done;

  assign alloc_slot = alloc_ptr_q[SLOT_W-1:0];
  assign rel_slot = rel_ptr_q[SLOT_W-1:0];
  assign pf_slot = pf_ptr_q[SLOT_W-1:0];
  assign ret_slot = ret_ptr_q[SLOT_W-1:0];

  // Job context as the compute stages see it
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic msv_job_t job_context(input entry_t e, input logic [SLOT_W-1:0] slot);
    msv_job_t job;
    job = '0;
    job.slot = slot;
    job.seq = e.seq;
    job.m = M_W'(e.desc.m);
    job.k = K_W'(e.desc.k);
    job.t = K_W'(e.desc.t);
    job.iters = e.desc.iters;
    job.granule = e.granule;
    job.out_mask = e.desc.out_mask;
    job.u_int16 = e.desc.u_int16;
    job.trunc_frac = e.trunc_frac;
    return job;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Release of the oldest admitted job that has not started
  assign rel_pending = (rel_ptr_q != alloc_ptr_q) && valid_q[rel_slot];
  assign rel_skip = rel_pending && (!entry_q[rel_slot].admitted || started_q[rel_slot]
      || (outcome_q[rel_slot] != OUTCOME_OK));
  // Release of the next entry registered ahead, from the table or from the entry being written
  assign rel_ptr_next = rel_ptr_q + PTR_W'(rel_skip || rel_match);
  assign rel_slot_next = rel_ptr_next[SLOT_W-1:0];

  always_ff @(posedge clk) begin
    if (admit_jobs_valid && (alloc_slot == rel_slot_next)) begin
      rel_release <= admit_jobs_decision.release_time;
    end else begin
      rel_release <= entry_q[rel_slot_next].release_time;
    end
  end

  assign rel_match = rel_pending && !rel_skip && !time_jump && (timebase == rel_release);
  assign rel_start = rel_match && pf_done_q[rel_slot] && !pf_error_q[rel_slot];
  assign rel_fail = rel_match && !rel_start;
  assign rel_fail_outcome = (pf_done_q[rel_slot] && pf_error_q[rel_slot]) ?
      OUTCOME_INPUT_BUS_ERROR : OUTCOME_LATE_INPUT;

  assign cmd_gram_start = rel_start;
  assign cmd_gram_job = job_context(entry_q[rel_slot], rel_slot);

  // Prefetch of the oldest admitted job once its granules are free
  assign pf_pending = (pf_ptr_q != alloc_ptr_q) && valid_q[pf_slot];
  assign pf_skip = pf_pending && (!entry_q[pf_slot].admitted
      || (outcome_q[pf_slot] != OUTCOME_OK) || pf_issued_q[pf_slot]);
  assign pf_issue = pf_pending && !pf_skip && !pf_valid_q && cycle_ge(
      time_now, entry_q[pf_slot].prefetch_time
  );
  assign pf_accept = pf_valid_q && dma_cmd_pf_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_valid_q <= 1'b0;
      pf_req_slot_q <= '0;
    end else if (pf_issue) begin
      pf_valid_q <= 1'b1;
      pf_req_slot_q <= pf_slot;
    end else if (pf_accept) begin
      pf_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pf_issue) begin
      pf_req_q.slot <= pf_slot;
      pf_req_q.ring <= entry_q[pf_slot].ring;
      pf_req_q.in_addr <= entry_q[pf_slot].desc.in_addr;
      pf_req_q.in_stride <= entry_q[pf_slot].desc.in_stride;
      pf_req_q.m <= M_W'(entry_q[pf_slot].desc.m);
      pf_req_q.k <= K_W'(entry_q[pf_slot].desc.k);
      pf_req_q.granule <= entry_q[pf_slot].granule;
    end
  end

  assign cmd_dma_pf_req = pf_req_q;
  assign cmd_dma_pf_req_valid = pf_valid_q;

  // Cancel of issued reads of a job that will not start
  always_comb begin
    cancel_slot = '0;
    for (int s = 0; s < JOB_SLOTS; s++) begin
      cancel_need[s] = valid_q[s] && entry_q[s].admitted && (outcome_q[s] != OUTCOME_OK)
          && pf_issued_q[s] && !pf_done_q[s] && !cancel_sent_q[s];
    end
    for (int s = JOB_SLOTS - 1; s >= 0; s--) begin
      if (cancel_need[s]) cancel_slot = SLOT_W'(s);
    end
  end

  assign cmd_dma_pf_cancel_valid = |cancel_need;
  assign cmd_dma_pf_cancel_slot  = cancel_slot;

  // Exports
  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      entry_bank[s] = entry_q[s].seq[0];
      entry_export_end[s] = entry_q[s].export_end;
      entry_desc[s] = entry_q[s].desc;
      entry_ring[s] = entry_q[s].ring;
    end
  end

  msv_cmd_exports #(
      .KINDS(KINDS)
  ) u_exports (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .timebase               (timebase),
      .time_now               (time_now),
      .jobs_exports_alloc     (admit_jobs_valid),
      .jobs_exports_alloc_slot(alloc_slot),
      .jobs_exports_need      (exp_need_q),
      .jobs_exports_bank      (entry_bank),
      .jobs_exports_end       (entry_export_end),
      .jobs_exports_desc      (entry_desc),
      .jobs_exports_ring      (entry_ring),
      .exports_jobs_done      (exports_jobs_done),
      .exports_jobs_bus_error (exports_jobs_bus_error),
      .exports_jobs_overrun   (exports_jobs_overrun),
      .exports_jobs_wb_time   (exports_jobs_wb_time),
      .gram_hh_start          (gram_hh_start),
      .gram_hh_job            (gram_hh_job),
      .back_ub_start          (back_ub_start),
      .back_ub_job            (back_ub_job),
      .ub_cmd_done            (ub_cmd_done),
      .ub_cmd_job             (ub_cmd_job),
      .cmd_dma_exp_req        (cmd_dma_exp_req),
      .cmd_dma_exp_req_valid  (cmd_dma_exp_req_valid),
      .dma_cmd_exp_req_ready  (dma_cmd_exp_req_ready),
      .cmd_dma_exp_abort_banks(cmd_dma_exp_abort_banks),
      .dma_cmd_exp_rsp        (dma_cmd_exp_rsp),
      .dma_cmd_exp_rsp_valid  (dma_cmd_exp_rsp_valid)
  );

  // Retirement of the oldest entry
  assign ret_ran = started_q[ret_slot];

  always_comb begin
    logic waiting_reads;
    waiting_reads = (pf_issued_q[ret_slot] && !pf_done_q[ret_slot])
        || (pf_valid_q && (pf_req_slot_q == ret_slot));
    ret_ready = 1'b0;
    if ((ret_ptr_q != alloc_ptr_q) && valid_q[ret_slot]) begin
      if (ret_ran) begin
        ret_ready = finished_q[ret_slot]
            && ((exp_done_q[ret_slot] & exp_need_q[ret_slot]) == exp_need_q[ret_slot]);
      end else if (outcome_q[ret_slot] != OUTCOME_OK) begin
        ret_ready = !waiting_reads;
      end
    end
  end

  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    entry_t e;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [FLAGS_W-1:0] flags;
    e = entry_q[ret_slot];
    flags = flags_q[ret_slot];
    ret_wb_time = exports_jobs_wb_time[ret_slot];
    if (ret_ran && (e.deadline_time != '0) && (ret_wb_time > e.deadline_time)) begin
      flags[FLAG_DEADLINE_MISS] = 1'b1;
    end
    ret_record = '0;
    ret_record.tag = e.desc.tag;
    ret_record.ring = e.ring;
    ret_record.outcome = ret_ran ? OUTCOME_OK : outcome_q[ret_slot];
    ret_record.flags = flags;
    ret_record.phase = fetch_ring_stat[e.ring].phase;
    ret_record.release_time = e.release_time;
    ret_record.deadline_time = e.deadline_time;
    if (ret_ran) begin
      ret_record.start_time = start_time_q[ret_slot];
      ret_record.finish_time = finish_time_q[ret_slot];
      ret_record.wb_time = ret_wb_time;
      ret_record.rank = 8'(rank_q[ret_slot]);
      ret_record.ndefl = ndefl_q[ret_slot];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_state_q <= REC_IDLE;
    end else begin
      unique case (rec_state_q)
        REC_IDLE: if (ret_ready) rec_state_q <= REC_REQ;
        REC_REQ:  if (dma_cmd_rec_req_ready) rec_state_q <= REC_WAIT;
        REC_WAIT: if (dma_cmd_rec_rsp_valid) rec_state_q <= REC_IDLE;
        default:  rec_state_q <= REC_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if ((rec_state_q == REC_IDLE) && ret_ready) begin
      rec_req_q.ring <= entry_q[ret_slot].ring;
      rec_req_q.addr <= regs_cmd_cfg.ring[entry_q[ret_slot].ring].cring_base
          + CYCLE_W'({fetch_ring_stat[entry_q[ret_slot].ring].cring_head, 6'd0});
      rec_req_q.record <= ret_record;
    end
  end

  assign cmd_dma_rec_req = rec_req_q;
  assign cmd_dma_rec_req_valid = (rec_state_q == REC_REQ);
  assign rec_done = (rec_state_q == REC_WAIT) && dma_cmd_rec_rsp_valid;
  assign jobs_fetch_rec_done = rec_done;
  assign jobs_fetch_rec_ring = rec_req_q.ring;

  // Events of a finished record
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    msv_record_t r;
    /* verilator lint_on UNUSEDSIGNAL */
    r = rec_req_q.record;
    jobs_irq_set = '0;
    jobs_cnt_jobs_inc = 1'b0;
    jobs_cnt_deadline_inc = 1'b0;
    jobs_cnt_conflict_inc = 1'b0;
    jobs_cnt_defl_add = '0;
    jobs_cnt_trunc_add = '0;
    if (rec_done) begin
      jobs_irq_set[IRQ_JOB_DONE] = !dma_cmd_rec_rsp.bus_error;
      jobs_irq_set[IRQ_RECORD_LOST] = dma_cmd_rec_rsp.bus_error;
      jobs_irq_set[IRQ_DEADLINE_MISS] = r.flags[FLAG_DEADLINE_MISS];
      jobs_irq_set[IRQ_RELEASE_CONFLICT] = (r.outcome == OUTCOME_RELEASE_CONFLICT)
          || (r.outcome == OUTCOME_LATE_INPUT);
      jobs_irq_set[IRQ_PARAM_ERROR] = (r.outcome == OUTCOME_PARAM_ERROR);
      jobs_cnt_deadline_inc = r.flags[FLAG_DEADLINE_MISS];
      jobs_cnt_conflict_inc = jobs_irq_set[IRQ_RELEASE_CONFLICT];
      if (started_q[ret_slot]) begin
        jobs_cnt_jobs_inc  = 1'b1;
        jobs_cnt_defl_add  = r.ndefl;
        jobs_cnt_trunc_add = entry_q[ret_slot].desc.t - r.rank;
      end
    end
  end

  // Pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q <= '0;
      rel_ptr_q <= '0;
      pf_ptr_q <= '0;
      ret_ptr_q <= '0;
    end else begin
      if (admit_jobs_valid) alloc_ptr_q <= alloc_ptr_q + 1'b1;
      rel_ptr_q <= rel_ptr_next;
      if (pf_skip || pf_issue) pf_ptr_q <= pf_ptr_q + 1'b1;
      if (rec_done) ret_ptr_q <= ret_ptr_q + 1'b1;
    end
  end

  // Entry status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      outcome_q <= {JOB_SLOTS{OUTCOME_OK}};
      pf_issued_q <= '0;
      pf_done_q <= '0;
      pf_error_q <= '0;
      cancel_sent_q <= '0;
      started_q <= '0;
      finished_q <= '0;
      exp_need_q <= '0;
      exp_done_q <= '0;
      flags_q <= '0;
    end else begin
      for (int s = 0; s < JOB_SLOTS; s++) begin
        logic [SLOT_W-1:0] slot;
        slot = SLOT_W'(s);
        if (admit_jobs_valid && (alloc_slot == slot)) begin
          /* verilator lint_off UNUSEDSIGNAL */
          msv_desc_t d;
          /* verilator lint_on UNUSEDSIGNAL */
          logic admitted;
          d = admit_jobs_decision.desc;
          admitted = (admit_jobs_decision.outcome == OUTCOME_OK);
          valid_q[s] <= 1'b1;
          outcome_q[s] <= admit_jobs_decision.outcome;
          pf_issued_q[s] <= 1'b0;
          pf_done_q[s] <= 1'b0;
          pf_error_q[s] <= 1'b0;
          cancel_sent_q[s] <= 1'b0;
          started_q[s] <= 1'b0;
          finished_q[s] <= 1'b0;
          exp_need_q[s][EXPORT_GRAM] <= admitted && d.out_mask[OUT_GRAM];
          exp_need_q[s][EXPORT_SV] <= admitted && (d.out_mask[OUT_SIGMA] || d.out_mask[OUT_V]);
          exp_need_q[s][EXPORT_U] <= admitted && d.out_mask[OUT_U];
          exp_done_q[s] <= '0;
          flags_q[s] <= '0;
        end else begin
          if (rec_done && (ret_slot == slot)) valid_q[s] <= 1'b0;

          // Outcomes of jobs that do not start
          if (rel_fail && (rel_slot == slot)) begin
            outcome_q[s] <= rel_fail_outcome;
          end else if (time_jump && valid_q[s] && entry_q[s].admitted && !started_q[s]
              && (outcome_q[s] == OUTCOME_OK)) begin
            outcome_q[s] <= OUTCOME_TIMEBASE_JUMP;
          end

          if (pf_accept && (pf_req_slot_q == slot)) pf_issued_q[s] <= 1'b1;
          if (dma_cmd_pf_rsp_valid && (dma_cmd_pf_rsp.slot == slot)) begin
            pf_done_q[s]  <= 1'b1;
            pf_error_q[s] <= dma_cmd_pf_rsp.bus_error;
          end
          if (cmd_dma_pf_cancel_valid && (cancel_slot == slot)) cancel_sent_q[s] <= 1'b1;
          if (rel_start && (rel_slot == slot)) started_q[s] <= 1'b1;
          if (ub_cmd_done && (ub_cmd_job.slot == slot)) finished_q[s] <= 1'b1;

          // Export completion, a dropped request counts as done
          for (int k = 0; k < KINDS; k++) begin
            if (exports_jobs_done[s][k]) exp_done_q[s][k] <= 1'b1;
          end

          // Flags
          if (time_jump && valid_q[s] && started_q[s]) flags_q[s][FLAG_TIMEBASE_JUMP] <= 1'b1;
          if (exports_jobs_bus_error[s]) flags_q[s][FLAG_WRITE_BUS_ERROR] <= 1'b1;
          if (exports_jobs_overrun[s]) flags_q[s][FLAG_WRITE_OVERRUN] <= 1'b1;
        end
      end
    end
  end

  // Entry data
  always_ff @(posedge clk) begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      logic [SLOT_W-1:0] slot;
      slot = SLOT_W'(s);
      if (admit_jobs_valid && (alloc_slot == slot)) begin
        msv_decision_t dec;
        dec = admit_jobs_decision;
        entry_q[s].ring <= dec.ring;
        entry_q[s].admitted <= (dec.outcome == OUTCOME_OK);
        entry_q[s].desc <= dec.desc;
        entry_q[s].release_time <= dec.release_time;
        entry_q[s].deadline_time <= ((dec.desc.deadline == '0) || !dec.release_known) ? '0 :
            dec.release_time + CYCLE_W'(dec.desc.deadline);
        entry_q[s].seq <= dec.seq;
        entry_q[s].granule <= dec.granule;
        entry_q[s].prefetch_time <= dec.prefetch_time;
        entry_q[s].export_end[EXPORT_GRAM] <= dec.gram_end;
        entry_q[s].export_end[EXPORT_SV] <= dec.sv_end;
        entry_q[s].export_end[EXPORT_U] <= dec.u_end;
        entry_q[s].trunc_frac <= dec.trunc_frac;
        start_time_q[s] <= '0;
        finish_time_q[s] <= '0;
        rank_q[s] <= '0;
        ndefl_q[s] <= '0;
      end else begin
        if (rel_start && (rel_slot == slot)) start_time_q[s] <= timebase;
        if (ub_cmd_done && (ub_cmd_job.slot == slot)) begin
          finish_time_q[s] <= timebase;
          rank_q[s] <= ub_cmd_job.rank;
          ndefl_q[s] <= ub_cmd_job.ndefl;
        end
      end
    end
  end

endmodule
