// Selection and admission of one head at a time against the reservation table.
// The candidate is the eligible head with the earliest release. It is checked first,
// then every higher-priority head with a known release is checked twice, against the
// current table and against the table after the candidate, and the candidate is
// rejected if it is what would make one of them fail.
module msv_cmd_admit
  import msv_pkg::*;
  import msv_ctrl_pkg::*;
(
    // Struct ports are shared, and this module reads only some of their fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                        clk,
    input  logic                        rst_n,
    input  msv_regs_cfg_t               regs_cmd_cfg,
    input  logic          [CYCLE_W-1:0] time_now,
    input  logic          [CYCLE_W-1:0] time_offset,
    input  logic                        time_jump,
    input  msv_head_t     [  RINGS-1:0] fetch_admit_head,
    input  logic          [  RINGS-1:0] fetch_admit_refilling,
    output logic                        admit_fetch_take,
    output logic          [ RING_W-1:0] admit_fetch_take_ring,
    output logic                        admit_jobs_valid,
    output msv_decision_t               admit_jobs_decision,
    output msv_resv_t                   admit_resv
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef enum logic [2:0] {
    ADMIT_IDLE,
    ADMIT_CALC_CAND,
    ADMIT_NEXT_HIGHER,
    ADMIT_CALC_HIGHER,
    ADMIT_COMMIT
  } admit_state_e;

  localparam int unsigned MAX_GRANULES = 4;

  admit_state_e state_q;
  logic [RING_W-1:0] cand_ring_q;
  msv_desc_t cand_desc_q;
  logic [CYCLE_W-1:0] cand_release_q;
  logic cand_known_q;
  msv_fp32_t cand_trunc_frac_q;
  logic [RINGS-1:0] higher_q;
  logic [RINGS-1:0] higher_seen_q;
  msv_outcome_e outcome_q;
  // Only the export bank ends of the checked schedule are handed on
  /* verilator lint_off UNUSEDSIGNAL */
  msv_sched_t cand_sched_q;
  /* verilator lint_on UNUSEDSIGNAL */
  msv_resv_t resv_q;
  msv_resv_t tent_q;
  logic [CYCLE_W-1:0] prefetch_time_q;

  logic [RINGS-1:0][RINGS-1:0] release_ge;
  logic refill_hold;
  logic sel_valid;
  logic [RING_W-1:0] sel_ring;
  logic sel_valid_q;
  logic [RING_W-1:0] sel_ring_q;
  logic [RINGS-1:0] higher_known;
  logic [RINGS-1:0] param_ok;

  logic calc_valid;
  msv_desc_t calc_desc;
  logic [CYCLE_W-1:0] calc_release;
  logic calc_out_valid;
  msv_sched_t calc_sched;
  logic calc_flush;
  logic abort;
  logic [31:0] check_prefetch_allow_q;
  logic [31:0] check_write_allow_q;
  logic [31:0] calc_prefetch_allow;
  logic [31:0] calc_write_allow;

  logic check_cur_ok;
  logic check_cur_ok_no_lead;
  logic check_tent_ok;
  msv_resv_t applied;
  logic [MAX_GRANULES-1:0][CYCLE_W-1:0] granule_time;
  logic [1:0][CYCLE_W-1:0] granule_pair_q;
  logic [RING_W-1:0] next_higher;
  logic start_calc;
  logic [RINGS-1:0] cand_higher;

  // Parameter check of the interface specification
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic params_valid(input msv_desc_t d);
    logic ok;
    logic [15:0] u_column_bytes;
    u_column_bytes = d.u_int16 ? {8'd0, d.m} << 2 : {8'd0, d.m} << 3;
    ok = (d.k >= 8'd1) && (d.k <= 8'(K_MAX)) && (d.m >= d.k) && (d.m <= 8'(M_MAX))
        && (d.t >= 8'd1) && (d.t <= d.k) && (d.iters != '0)
        && (d.in_addr[4:0] == '0) && (d.in_stride[4:0] == '0);
    if (d.out_mask[OUT_GRAM] && (d.gram_addr[4:0] != '0)) ok = 1'b0;
    if ((d.out_mask[OUT_SIGMA] || d.out_mask[OUT_V]) && (d.sv_addr[4:0] != '0)) ok = 1'b0;
    if (d.out_mask[OUT_U] && ((d.u_addr[4:0] != '0) || (d.u_stride[4:0] != '0)
        || (d.u_stride < {16'd0, u_column_bytes}))) begin
      ok = 1'b0;
    end
    return ok;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Every reservation that a schedule must respect
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic fits(input msv_sched_t s, input msv_resv_t v, input logic check_lead,
                                input logic [CYCLE_W-1:0] now);
    logic ok;
    logic bank;
    bank = v.seq[0];
    ok = cycle_ge(s.stage1_start, v.stage1_free) && cycle_ge(s.stage2_start, v.stage2_free) &&
        cycle_ge(s.stage3_start, v.engine_free[bank]) && cycle_ge(s.stage4_start, v.stage4_free) &&
        cycle_ge(s.stage5_start, v.stage5_free);
    if (check_lead && !cycle_ge(s.lead_limit, now)) ok = 1'b0;
    for (int i = 0; i < MAX_GRANULES; i++) begin
      logic [GRANULE_W-1:0] g;
      g = v.granule_next + GRANULE_W'(i);
      if ((3'(i) < s.granules) && !cycle_ge(s.prefetch_limit, v.granule_free[g])) ok = 1'b0;
    end
    if (s.want_gram && !cycle_ge(s.stage1_start, v.gram_bank_free[bank])) ok = 1'b0;
    if (s.want_sv && !cycle_ge(s.stage4_start, v.sv_bank_free[bank])) ok = 1'b0;
    if (s.want_u && !cycle_ge(s.stage5_start, v.u_bank_free[bank])) ok = 1'b0;
    return ok;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Eligible candidate, past slots first, then the earliest release. Nothing is selected
  // while any ring refills its head, because the new head may have the earliest release.
  // We compare the releases of every pair of heads in parallel and apply the refill hold at
  // the flops, because the completion room checks behind the hold and a chain of 64-bit
  // compares do not fit one cycle together.
  always_comb begin
    release_ge = '0;
    for (int r = 0; r < RINGS; r++) begin
      for (int j = r + 1; j < RINGS; j++) begin
        release_ge[j][r] =
            cycle_ge(fetch_admit_head[j].release_time, fetch_admit_head[r].release_time);
      end
    end
  end

  always_comb begin
    logic earlier;
    sel_valid = 1'b0;
    sel_ring  = '0;
    earlier   = 1'b0;
    for (int r = RINGS - 1; r >= 0; r--) begin
      if (fetch_admit_head[r].valid && fetch_admit_head[r].eligible) begin
        earlier = !sel_valid;
        for (int j = r + 1; j < RINGS; j++) begin
          if ((sel_ring == RING_W'(j)) && release_ge[j][r]) earlier = 1'b1;
        end
        if (earlier) sel_ring = RING_W'(r);
        sel_valid = 1'b1;
      end
    end
    for (int r = RINGS - 1; r >= 0; r--) begin
      if (fetch_admit_head[r].valid && fetch_admit_head[r].past_slot) begin
        sel_valid = 1'b1;
        sel_ring  = RING_W'(r);
      end
    end
  end

  assign refill_hold = |fetch_admit_refilling;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid_q <= 1'b0;
      sel_ring_q  <= '0;
    end else begin
      sel_valid_q <= sel_valid && !refill_hold && (state_q == ADMIT_IDLE);
      sel_ring_q  <= refill_hold ? '0 : sel_ring;
    end
  end

  // Higher-priority heads whose release is known
  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      param_ok[r] = params_valid(fetch_admit_head[r].desc);
      higher_known[r] = fetch_admit_head[r].valid && fetch_admit_head[r].known
          && !fetch_admit_head[r].past_slot && (RING_W'(r) < cand_ring_q) && param_ok[r];
    end
  end

  // Calculator input
  always_comb begin
    calc_valid = (state_q == ADMIT_IDLE) && sel_valid_q && start_calc;
    calc_desc = fetch_admit_head[sel_ring_q].desc;
    calc_release = fetch_admit_head[sel_ring_q].release_time + time_offset;
    if ((state_q == ADMIT_NEXT_HIGHER) && (higher_q != '0)) begin
      calc_valid = 1'b1;
      calc_desc = fetch_admit_head[next_higher].desc;
      calc_release = fetch_admit_head[next_higher].release_time + time_offset;
    end
  end

  always_comb begin
    next_higher = '0;
    for (int r = RINGS - 1; r >= 0; r--) begin
      if (higher_q[r]) next_higher = RING_W'(r);
    end
  end

  // The allowances of a check are read when the candidate's calculation starts, and every
  // higher head of the same check uses those, so a register write during the check cannot
  // turn the comparison against the candidate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_prefetch_allow_q <= '0;
      check_write_allow_q <= '0;
    end else if (calc_valid && (state_q == ADMIT_IDLE)) begin
      check_prefetch_allow_q <= regs_cmd_cfg.prefetch_allow;
      check_write_allow_q <= regs_cmd_cfg.write_allow;
    end
  end

  assign calc_prefetch_allow =
      (state_q == ADMIT_IDLE) ? regs_cmd_cfg.prefetch_allow : check_prefetch_allow_q;
  assign calc_write_allow = (state_q == ADMIT_IDLE) ? regs_cmd_cfg.write_allow : check_write_allow_q;

  msv_cmd_calc u_calc (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .calc_flush               (calc_flush),
      .admit_calc_valid         (calc_valid),
      .admit_calc_desc          (calc_desc),
      .admit_calc_release       (calc_release),
      .admit_calc_prefetch_allow(calc_prefetch_allow),
      .admit_calc_write_allow   (calc_write_allow),
      .calc_admit_valid         (calc_out_valid),
      .calc_admit_sched         (calc_sched)
  );

  // Checks and the table after the candidate
  assign check_cur_ok = fits(calc_sched, resv_q, 1'b1, time_now);
  assign check_cur_ok_no_lead = fits(calc_sched, resv_q, 1'b0, time_now);
  assign check_tent_ok = fits(calc_sched, tent_q, 1'b0, time_now);

  always_comb begin
    logic bank;
    applied = resv_q;
    bank = resv_q.seq[0];
    applied.stage1_free = calc_sched.stage2_start;
    applied.stage2_free = calc_sched.stage3_start;
    applied.engine_free[bank] = calc_sched.stage4_start;
    applied.stage4_free = calc_sched.stage5_start;
    applied.stage5_free = calc_sched.stage5_finish;
    for (int i = 0; i < MAX_GRANULES; i++) begin
      logic [GRANULE_W-1:0] g;
      g = resv_q.granule_next + GRANULE_W'(i);
      granule_time[i] = time_now;
      if (3'(i) < calc_sched.granules) begin
        applied.granule_free[g] = calc_sched.stage5_finish;
        granule_time[i] = resv_q.granule_free[g];
      end
    end
    applied.granule_next = resv_q.granule_next + GRANULE_W'(calc_sched.granules);
    if (calc_sched.want_gram) applied.gram_bank_free[bank] = calc_sched.gram_end;
    if (calc_sched.want_sv) applied.sv_bank_free[bank] = calc_sched.sv_end;
    if (calc_sched.want_u) applied.u_bank_free[bank] = calc_sched.u_end;
    applied.seq = resv_q.seq + 1'b1;
  end

  // Restart on a jump or on a new higher-priority head
  always_comb begin
    cand_higher = '0;
    for (int r = 0; r < RINGS; r++) begin
      cand_higher[r] = fetch_admit_head[r].valid && fetch_admit_head[r].known
          && !fetch_admit_head[r].past_slot && (RING_W'(r) < sel_ring_q)
          && params_valid(fetch_admit_head[r].desc);
    end
    start_calc = fetch_admit_head[sel_ring_q].valid && !fetch_admit_head[sel_ring_q].past_slot
        && params_valid(fetch_admit_head[sel_ring_q].desc) && !time_jump;
  end

  assign abort = time_jump || ((state_q != ADMIT_IDLE) && (higher_known != higher_seen_q));
  assign calc_flush = abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ADMIT_IDLE;
      cand_ring_q <= '0;
      higher_q <= '0;
      higher_seen_q <= '0;
      outcome_q <= OUTCOME_OK;
    end else if (abort && (state_q != ADMIT_IDLE)) begin
      state_q <= ADMIT_IDLE;
    end else begin
      unique case (state_q)
        ADMIT_IDLE: begin
          if (sel_valid_q && fetch_admit_head[sel_ring_q].valid && !time_jump) begin
            cand_ring_q <= sel_ring_q;
            higher_q <= cand_higher;
            higher_seen_q <= cand_higher;
            if (fetch_admit_head[sel_ring_q].past_slot) begin
              outcome_q <= OUTCOME_RELEASE_CONFLICT;
              state_q   <= ADMIT_COMMIT;
            end else if (!params_valid(fetch_admit_head[sel_ring_q].desc)) begin
              outcome_q <= OUTCOME_PARAM_ERROR;
              state_q   <= ADMIT_COMMIT;
            end else begin
              outcome_q <= OUTCOME_OK;
              state_q   <= ADMIT_CALC_CAND;
            end
          end
        end
        ADMIT_CALC_CAND: begin
          if (calc_out_valid) begin
            if (check_cur_ok) begin
              state_q <= ADMIT_NEXT_HIGHER;
            end else begin
              outcome_q <= OUTCOME_RELEASE_CONFLICT;
              state_q   <= ADMIT_COMMIT;
            end
          end
        end
        ADMIT_NEXT_HIGHER: begin
          if (higher_q == '0) begin
            state_q <= ADMIT_COMMIT;
          end else begin
            higher_q[next_higher] <= 1'b0;
            state_q <= ADMIT_CALC_HIGHER;
          end
        end
        ADMIT_CALC_HIGHER: begin
          if (calc_out_valid) begin
            if (check_cur_ok_no_lead && !check_tent_ok) begin
              outcome_q <= OUTCOME_RELEASE_CONFLICT;
              state_q   <= ADMIT_COMMIT;
            end else begin
              state_q <= ADMIT_NEXT_HIGHER;
            end
          end
        end
        ADMIT_COMMIT: state_q <= ADMIT_IDLE;
        default: state_q <= ADMIT_IDLE;
      endcase
    end
  end

  // Candidate data, TRUNC_FRAC read with the allowances, and the schedule it was checked with
  always_ff @(posedge clk) begin
    if ((state_q == ADMIT_IDLE) && sel_valid_q) begin
      cand_desc_q <= fetch_admit_head[sel_ring_q].desc;
      cand_release_q <= fetch_admit_head[sel_ring_q].release_time;
      cand_known_q <= fetch_admit_head[sel_ring_q].known;
      cand_trunc_frac_q <= regs_cmd_cfg.trunc_frac;
    end
    if ((state_q == ADMIT_CALC_CAND) && calc_out_valid) begin
      cand_sched_q <= calc_sched;
      tent_q <= applied;
      granule_pair_q[0] <= cycle_ge(
          granule_time[1], granule_time[0]
      ) ? granule_time[1] : granule_time[0];
      granule_pair_q[1] <= cycle_ge(
          granule_time[3], granule_time[2]
      ) ? granule_time[3] : granule_time[2];
    end

    // The prefetch waits for the last of the job's granules, taken over two cycles
    if (state_q == ADMIT_NEXT_HIGHER) begin
      prefetch_time_q <= cycle_ge(granule_pair_q[1], granule_pair_q[0]) ? granule_pair_q[1] :
          granule_pair_q[0];
    end
  end

  // Reservation table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resv_q <= '0;
    end else if ((state_q == ADMIT_COMMIT) && !abort && (outcome_q == OUTCOME_OK)) begin
      resv_q <= tent_q;
    end
  end

  assign admit_resv = resv_q;

  // Decision
  assign admit_fetch_take = (state_q == ADMIT_COMMIT) && !abort;
  assign admit_fetch_take_ring = cand_ring_q;
  assign admit_jobs_valid = admit_fetch_take;

  always_comb begin
    admit_jobs_decision = '0;
    admit_jobs_decision.ring = cand_ring_q;
    admit_jobs_decision.outcome = outcome_q;
    admit_jobs_decision.desc = cand_desc_q;
    admit_jobs_decision.release_time = cand_release_q;
    admit_jobs_decision.release_known = (outcome_q != OUTCOME_PARAM_ERROR) && cand_known_q;
    if (!admit_jobs_decision.release_known) admit_jobs_decision.release_time = '0;
    admit_jobs_decision.seq = resv_q.seq;
    admit_jobs_decision.granule = resv_q.granule_next;
    admit_jobs_decision.prefetch_time = prefetch_time_q;
    admit_jobs_decision.gram_end = cand_sched_q.gram_end;
    admit_jobs_decision.sv_end = cand_sched_q.sv_end;
    admit_jobs_decision.u_end = cand_sched_q.u_end;
    admit_jobs_decision.trunc_frac = cand_trunc_frac_q;
  end

endmodule
