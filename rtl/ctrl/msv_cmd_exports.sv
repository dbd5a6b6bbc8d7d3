// Export requests and bank reservations of the job table, with the write-back time of each job.
// A producer pulse sets a pending request on its tracker (export kind and bank), and the
// requests go to msv_dma one at a time. Each tracker holds its bank until the export answers
// or the reservation end passes, when the export is aborted or, if never sent, dropped. An
// export still open at its reservation end is flagged and ends there in that cycle, even when
// its abort has to wait for a later cycle. A request presented past its end stays presented
// when the next job's pulse takes its tracker over, and is aborted in the cycle after msv_dma
// takes it, while the new job's request waits behind it.
module msv_cmd_exports
  import msv_pkg::*;
  import msv_ctrl_pkg::*;
#(
    parameter int unsigned KINDS = 3
) (
    // Struct ports are shared, and this module reads only some of their fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic         [     CYCLE_W-1:0]                           timebase,
    input  logic         [     CYCLE_W-1:0]                           time_now,
    // Job table
    input  logic                                                      jobs_exports_alloc,
    input  logic         [      SLOT_W-1:0]                           jobs_exports_alloc_slot,
    input  logic         [   JOB_SLOTS-1:0][  KINDS-1:0]              jobs_exports_need,
    input  logic         [   JOB_SLOTS-1:0]                           jobs_exports_bank,
    input  logic         [   JOB_SLOTS-1:0][  KINDS-1:0][CYCLE_W-1:0] jobs_exports_end,
    input  msv_desc_t    [   JOB_SLOTS-1:0]                           jobs_exports_desc,
    input  logic         [   JOB_SLOTS-1:0][ RING_W-1:0]              jobs_exports_ring,
    output logic         [   JOB_SLOTS-1:0][  KINDS-1:0]              exports_jobs_done,
    output logic         [   JOB_SLOTS-1:0]                           exports_jobs_bus_error,
    output logic         [   JOB_SLOTS-1:0]                           exports_jobs_overrun,
    output logic         [   JOB_SLOTS-1:0][CYCLE_W-1:0]              exports_jobs_wb_time,
    // Stages
    input  logic                                                      gram_hh_start,
    input  msv_job_t                                                  gram_hh_job,
    input  logic                                                      back_ub_start,
    input  msv_job_t                                                  back_ub_job,
    input  logic                                                      ub_cmd_done,
    input  msv_job_t                                                  ub_cmd_job,
    // msv_dma
    output msv_exp_req_t                                              cmd_dma_exp_req,
    output logic                                                      cmd_dma_exp_req_valid,
    input  logic                                                      dma_cmd_exp_req_ready,
    output logic         [EXPORT_BANKS-1:0]                           cmd_dma_exp_abort_banks,
    input  msv_exp_rsp_t                                              dma_cmd_exp_rsp,
    input  logic                                                      dma_cmd_exp_rsp_valid
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned TRACKERS = 2 * KINDS;
  localparam int unsigned TRACKER_W = $clog2(TRACKERS);
  // An export response reaches us 3 cycles after the B handshake of its last burst (the done
  // flop in msv_dma_wr, then the in-flight count and the response flop in msv_dma_wsched).
  // wb_time takes the timebase from that many cycles back, which stays exact across a jump.
  localparam int unsigned EXP_RSP_DELAY = 3;

  logic [TRACKERS-1:0] pend_q;
  logic [TRACKERS-1:0][SLOT_W-1:0] pend_slot_q;
  logic [TRACKERS-1:0] track_q;
  logic [TRACKERS-1:0][SLOT_W-1:0] track_slot_q;
  logic [TRACKERS-1:0][CYCLE_W-1:0] track_end_q;
  logic [TRACKERS-1:0] pend_set;
  logic [TRACKERS-1:0][SLOT_W-1:0] pend_set_slot;
  // Observed only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic pend_overwrite;
  logic pend_on_live;
  /* verilator lint_on UNUSEDSIGNAL */
  logic exp_valid_q;
  logic [TRACKER_W-1:0] exp_index_q;
  logic exp_stale_q;
  logic exp_taken;
  logic [TRACKERS-1:0] exp_owned;
  logic [TRACKERS-1:0] stale_abort_q;
  msv_exp_req_t exp_req_q;
  logic exp_load;
  logic [TRACKER_W-1:0] exp_pick;
  logic exp_pick_valid;
  logic [TRACKERS-1:0] track_responded;
  logic [TRACKERS-1:0] track_expired;
  logic [TRACKERS-1:0] track_late_q;
  logic [TRACKERS-1:0] track_end_reached;
  logic [TRACKERS-1:0] track_drop;
  logic [TRACKERS-1:0] track_stop;
  logic [TRACKERS-1:0] track_abort;
  logic [EXP_RSP_DELAY-1:0][CYCLE_W-1:0] timebase_history_q;
  logic [JOB_SLOTS-1:0] wb_seen_q;
  logic [JOB_SLOTS-1:0][CYCLE_W-1:0] wb_cycle_q;
  logic [JOB_SLOTS-1:0][CYCLE_W-1:0] wb_time_q;
  logic [CYCLE_W-1:0] rsp_cycle;
  logic [JOB_SLOTS-1:0] end_seen;
  logic [JOB_SLOTS-1:0] end_now;
  logic [JOB_SLOTS-1:0] end_rsp;
  logic [JOB_SLOTS-1:0] rsp_after_held;

  // Requests on the producer pulses
  always_comb begin
    pend_set = '0;
    pend_set_slot = '0;
    if (gram_hh_start && jobs_exports_need[gram_hh_job.slot][EXPORT_GRAM]) begin
      pend_set[export_bank(EXPORT_GRAM, jobs_exports_bank[gram_hh_job.slot])] = 1'b1;
      pend_set_slot[export_bank(EXPORT_GRAM, jobs_exports_bank[gram_hh_job.slot])] =
          gram_hh_job.slot;
    end
    if (back_ub_start && jobs_exports_need[back_ub_job.slot][EXPORT_SV]) begin
      pend_set[export_bank(EXPORT_SV, jobs_exports_bank[back_ub_job.slot])] = 1'b1;
      pend_set_slot[export_bank(EXPORT_SV, jobs_exports_bank[back_ub_job.slot])] = back_ub_job.slot;
    end
    if (ub_cmd_done && jobs_exports_need[ub_cmd_job.slot][EXPORT_U]) begin
      pend_set[export_bank(EXPORT_U, jobs_exports_bank[ub_cmd_job.slot])] = 1'b1;
      pend_set_slot[export_bank(EXPORT_U, jobs_exports_bank[ub_cmd_job.slot])] = ub_cmd_job.slot;
    end
  end

  // Presented request of each tracker's own job. A pulse that lands on the tracker of a
  // presented request makes that request stale, because it belongs to the older job from then on.
  assign exp_taken = exp_valid_q && dma_cmd_exp_req_ready;

  always_comb begin
    exp_owned = '0;
    if (exp_valid_q && !exp_stale_q) exp_owned[exp_index_q] = 1'b1;
  end

  assign pend_overwrite = |(pend_set & pend_q & ~exp_owned);
  assign pend_on_live   = |(pend_set & track_q & ~track_late_q);

  // Reservation end of each bank in use. A response releases a bank only when it comes from the
  // job that holds it, because an older export of the same bank that overran can still be
  // answering after the bank has passed to a newer job.
  always_comb begin
    for (int i = 0; i < TRACKERS; i++) begin
      track_responded[i] = dma_cmd_exp_rsp_valid && (dma_cmd_exp_rsp.slot == track_slot_q[i]) &&
          (export_bank(dma_cmd_exp_rsp.kind, jobs_exports_bank[dma_cmd_exp_rsp.slot]) ==
          TRACKER_W'(i));
      track_expired[i] = track_q[i] && cycle_ge(time_now, track_end_q[i]) && !track_responded[i];
      track_end_reached[i] = track_expired[i] && !track_late_q[i];
      track_drop[i] = track_expired[i] && pend_q[i] && !exp_owned[i];
    end
    for (int i = 0; i < TRACKERS; i++) begin
      track_abort[i] = track_expired[i] && !pend_q[i];
      track_stop[i]  = track_drop[i] || track_abort[i];
    end
  end

  // Every bank past its reservation end is aborted in the same cycle, because msv_dma judges
  // a late write response against the abort cycle and a queued abort would lose it. A stale
  // request taken by msv_dma is aborted in the next cycle, as its own tracker would have done.
  assign cmd_dma_exp_abort_banks = track_abort | stale_abort_q;

  // One request presented at a time, lowest tracker first
  always_comb begin
    exp_pick_valid = 1'b0;
    exp_pick = '0;
    for (int i = TRACKERS - 1; i >= 0; i--) begin
      if (pend_q[i] && !track_drop[i]) begin
        exp_pick_valid = 1'b1;
        exp_pick = TRACKER_W'(i);
      end
    end
  end

  assign exp_load = exp_pick_valid && (!exp_valid_q || dma_cmd_exp_req_ready)
      && !(exp_valid_q && (exp_index_q == exp_pick));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_valid_q <= 1'b0;
      exp_index_q <= '0;
      exp_stale_q <= 1'b0;
      stale_abort_q <= '0;
      pend_q <= '0;
      pend_slot_q <= '0;
      track_q <= '0;
      track_slot_q <= '0;
      track_late_q <= '0;
    end else begin
      if (exp_load) begin
        exp_valid_q <= 1'b1;
        exp_index_q <= exp_pick;
      end else if (exp_taken) begin
        exp_valid_q <= 1'b0;
      end

      if (exp_load || exp_taken) begin
        exp_stale_q <= 1'b0;
      end else if (exp_valid_q && pend_set[exp_index_q]) begin
        exp_stale_q <= 1'b1;
      end

      stale_abort_q <= '0;
      if (exp_taken && (exp_stale_q || pend_set[exp_index_q])) begin
        stale_abort_q[exp_index_q] <= 1'b1;
      end

      for (int i = 0; i < TRACKERS; i++) begin
        logic accepted;
        logic responded;
        accepted  = exp_taken && exp_owned[i];
        responded = track_responded[i];
        if (pend_set[i]) begin
          pend_q[i] <= 1'b1;
          pend_slot_q[i] <= pend_set_slot[i];
          track_q[i] <= 1'b1;
          track_slot_q[i] <= pend_set_slot[i];
          track_late_q[i] <= 1'b0;
        end else begin
          if (accepted || track_drop[i]) pend_q[i] <= 1'b0;
          if (responded || track_stop[i]) track_q[i] <= 1'b0;
          if (track_end_reached[i]) track_late_q[i] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < TRACKERS; i++) begin
      if (pend_set[i]) begin
        track_end_q[i] <= jobs_exports_end[pend_set_slot[i]][i>>1];
      end
    end
    if (exp_load) begin
      /* verilator lint_off UNUSEDSIGNAL */
      msv_desc_t   d;
      /* verilator lint_on UNUSEDSIGNAL */
      msv_export_e kind;
      d = jobs_exports_desc[pend_slot_q[exp_pick]];
      kind = msv_export_e'(exp_pick[TRACKER_W-1:1]);
      exp_req_q <= '0;
      exp_req_q.slot <= pend_slot_q[exp_pick];
      exp_req_q.ring <= jobs_exports_ring[pend_slot_q[exp_pick]];
      exp_req_q.kind <= kind;
      exp_req_q.bank <= exp_pick[0];
      exp_req_q.m <= M_W'(d.m);
      exp_req_q.k <= K_W'(d.k);
      exp_req_q.t <= K_W'(d.t);
      exp_req_q.want_sigma <= d.out_mask[OUT_SIGMA];
      exp_req_q.want_v <= d.out_mask[OUT_V];
      exp_req_q.u_int16 <= d.u_int16;
      unique case (kind)
        EXPORT_GRAM: exp_req_q.addr <= d.gram_addr;
        EXPORT_SV:   exp_req_q.addr <= d.sv_addr;
        default: begin
          exp_req_q.addr  <= d.u_addr;
          exp_req_q.pitch <= d.u_stride;
        end
      endcase
    end
  end

  assign cmd_dma_exp_req = exp_req_q;
  assign cmd_dma_exp_req_valid = exp_valid_q;

  // Completion and flags of each job, a dropped request counts as done
  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      logic rsp_here;
      rsp_here = dma_cmd_exp_rsp_valid && (dma_cmd_exp_rsp.slot == SLOT_W'(s));
      for (int k = 0; k < KINDS; k++) begin
        exports_jobs_done[s][k] = rsp_here && (dma_cmd_exp_rsp.kind == msv_export_e'(k));
      end
      for (int i = 0; i < TRACKERS; i++) begin
        if (track_drop[i] && (pend_slot_q[i] == SLOT_W'(s))) exports_jobs_done[s][i>>1] = 1'b1;
      end
      exports_jobs_bus_error[s] = rsp_here && dma_cmd_exp_rsp.bus_error;
      exports_jobs_overrun[s]   = rsp_here && dma_cmd_exp_rsp.overrun;
      for (int i = 0; i < TRACKERS; i++) begin
        if (track_end_reached[i] && (track_slot_q[i] == SLOT_W'(s))) begin
          exports_jobs_overrun[s] = 1'b1;
        end
      end
    end
  end

  // Timebase of the last cycles
  always_ff @(posedge clk) begin
    timebase_history_q <= {timebase_history_q[EXP_RSP_DELAY-2:0], timebase};
  end

  // Latest export end of each job. A reservation end or a finish is taken in its own cycle,
  // which is never earlier than an end held so far. A write response is three cycles old, so
  // it is taken only when it is not earlier than the held end, compared on the internal
  // counter because a backward timebase jump between the two would reverse their timebases.
  assign rsp_cycle = time_now - CYCLE_W'(EXP_RSP_DELAY);

  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      logic finish;
      logic stop;

      // Finish of a job without exports
      finish = ub_cmd_done && (ub_cmd_job.slot == SLOT_W'(s)) && (jobs_exports_need[s] == '0);

      stop   = 1'b0;
      for (int i = 0; i < TRACKERS; i++) begin
        if (track_end_reached[i] && (track_slot_q[i] == SLOT_W'(s))) stop = 1'b1;
      end

      rsp_after_held[s] = cycle_ge(rsp_cycle, wb_cycle_q[s]);
      end_now[s] = finish || stop;
      end_rsp[s] = dma_cmd_exp_rsp_valid && (dma_cmd_exp_rsp.slot == SLOT_W'(s))
          && !dma_cmd_exp_rsp.stopped && (!wb_seen_q[s] || rsp_after_held[s]) && !end_now[s];
      end_seen[s] = wb_seen_q[s] || end_now[s] || end_rsp[s];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_seen_q <= '0;
    end else begin
      for (int s = 0; s < JOB_SLOTS; s++) begin
        if (jobs_exports_alloc && (jobs_exports_alloc_slot == SLOT_W'(s))) begin
          wb_seen_q[s] <= 1'b0;
        end else begin
          wb_seen_q[s] <= end_seen[s];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      if (jobs_exports_alloc && (jobs_exports_alloc_slot == SLOT_W'(s))) begin
        wb_time_q[s] <= '0;
      end else if (end_now[s]) begin
        wb_cycle_q[s] <= time_now;
        wb_time_q[s]  <= timebase;
      end else if (end_rsp[s]) begin
        wb_cycle_q[s] <= rsp_cycle;
        wb_time_q[s]  <= timebase_history_q[EXP_RSP_DELAY-1];
      end
    end
  end

  assign exports_jobs_wb_time = wb_time_q;

endmodule
