// One lane of the secular solver: the root of one live position
module msv_dcsec_lane
  import msv_pkg::*;
  import msv_dc_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    output dc_sec_req_t              ops_req,
    input  dc_sec_res_t              ops_res,
    input  logic        [KIDX_W-1:0] lane,
    input  dc_ctrl_t                 ctrl,
    input  dc_ahead_t                ahead,
    input  msv_fp32_t                pole       [K_MAX],
    input  msv_fp32_t                weight_z   [K_MAX],
    input  logic                     live       [K_MAX],
    input  msv_fp32_t                rho,
    input  msv_fp32_t                weight     [K_MAX],
    output msv_fp32_t                lane_weight,
    output msv_fp32_t                lane_tau,
    output msv_fp32_t                lane_org
);

  localparam int unsigned ADDERS = SEC_ADDERS;
  localparam int unsigned MULTIPLIERS = SEC_MULTIPLIERS;

  logic [K_W-1:0] base;
  logic [POS_W-1:0] offset;
  logic [K_W-1:0] size;
  logic active;
  dc_sec_decode_t decode_q;

  logic unused_ctrl;
  assign unused_ctrl = ^{ctrl.sub, ctrl.tree, ctrl.level, ctrl.k, ctrl.last, base};

  dc_op_t add_op[ADDERS];
  dc_op_t mul_op[MULTIPLIERS];
  dc_op_t div_op;
  dc_op_t sqrt_op;
  msv_fp32_t add_res[ADDERS];
  msv_fp32_t mul_res[MULTIPLIERS];
  msv_fp32_t div_res;
  msv_fp32_t sqrt_res;

  // Lane state
  msv_fp32_t weight_q;
  msv_fp32_t sumw_q;
  logic interior_q;
  logic [POS_W-1:0] next_q;
  logic [POS_W-1:0] split_q;
  logic [POS_W-1:0] upper_q;
  msv_fp32_t gap_q;
  msv_fp32_t mid_q;
  msv_fp32_t org_q;
  msv_fp32_t tau_q;
  msv_fp32_t lo_q;
  msv_fp32_t hi_q;

  // Evaluation pipeline
  msv_fp32_t recip_d1_q;
  msv_fp32_t recip_d2_q;
  msv_fp32_t delta_a_q;
  msv_fp32_t delta_b_q;
  msv_fp32_t psi_even_q;
  msv_fp32_t phi_even_q;
  msv_fp32_t dpsi_even_q;
  msv_fp32_t dphi_even_q;

  // Step chain
  msv_fp32_t sum_ab_q;
  msv_fp32_t prod_ab_q;
  msv_fp32_t bdphi_q;
  msv_fp32_t f_q;
  logic f_zero_q;
  msv_fp32_t bq_q;
  msv_fp32_t cq_q;
  msv_fp32_t big_c_q;
  msv_fp32_t bisect_q;
  msv_fp32_t ab4_q;
  msv_fp32_t four_c_q;
  msv_fp32_t two_big_c_q;
  msv_fp32_t two_cq_q;
  msv_fp32_t newton_q;
  msv_fp32_t shrunk_q;
  logic shrunk_inside_q;
  logic step_sign_flip;
  logic step_crossed;
  logic shrunk_bracketed;
  logic shrunk_inside;
  logic num_is_sum_q;
  logic step_defined;
  logic step_bracketed;
  logic step_inside;

  // New tau, two cycles after the end of the origin phase or an iteration
  logic [1:0] tau_due_q;
  logic [1:0] tau_from_origin_q;

  // Next and previous live positions
  logic [POS_W-1:0] next_pos;
  logic [POS_W-1:0] prev_pos;
  logic has_next;
  logic has_prev;

  logic eval_on;
  logic [STEP_W-1:0] eval_step;
  msv_fp32_t eval_org;
  msv_fp32_t eval_tau;
  logic [STEP_W-1:0] block;

  msv_dcsec_decode u_decode (
      .clk   (clk),
      .rst_n (rst_n),
      .lane  (lane),
      .ahead (ahead),
      .split (split_q),
      .block (block),
      .base  (base),
      .offset(offset),
      .size  (size),
      .active(active),
      .decode(decode_q)
  );

  assign lane_weight = weight_q;
  assign lane_tau    = tau_q;
  assign lane_org    = org_q;

  // Pole j of this lane's block
  function automatic logic [KIDX_W-1:0] bus_index(input logic [KIDX_W-1:0] j);
    return KIDX_W'(base) | j;
  endfunction

  always_comb begin
    has_next = 1'b0;
    has_prev = 1'b0;
    next_pos = '0;
    prev_pos = '0;
    for (int position = K_MAX - 1; position >= 0; position--) begin
      if ((position > int'(offset)) && (position < int'(size)) &&
          live[KIDX_W'(base) | KIDX_W'(position)]) begin
        has_next = 1'b1;
        next_pos = POS_W'(position);
      end
    end
    for (int position = 0; position < K_MAX; position++) begin
      if ((position < int'(offset)) && live[KIDX_W'(base)|KIDX_W'(position)]) begin
        has_prev = 1'b1;
        prev_pos = POS_W'(position);
      end
    end
  end

  // Evaluation window
  always_comb begin
    eval_on   = 1'b0;
    eval_step = '0;
    eval_org  = org_q;
    eval_tau  = tau_q;
    if ((ctrl.phase == PH_ORIGIN) && (ctrl.step >= STEP_W'(4))) begin
      eval_on   = 1'b1;
      eval_step = ctrl.step - STEP_W'(4);
    end else if (ctrl.phase == PH_ITER) begin
      eval_on   = 1'b1;
      eval_step = ctrl.step;
    end
    if (decode_q.eval_origin) begin
      eval_org = pole[lane];
      eval_tau = mid_q;
    end
  end

  // The step numbers chain the operator latencies (2 for add and multiply, 8
  // for divide, reciprocal and square root), so every result is consumed in
  // the cycle it appears and nothing waits on a valid.
  // Operator requests
  always_comb begin
    msv_fp32_t term;
    msv_fp32_t lo_next;
    msv_fp32_t hi_next;
    msv_fp32_t f_now;
    for (int unit = 0; unit < ADDERS; unit++) add_op[unit] = OP_NONE;
    for (int unit = 0; unit < MULTIPLIERS; unit++) mul_op[unit] = OP_NONE;
    div_op  = OP_NONE;
    sqrt_op = OP_NONE;
    term    = FP32_ZERO;
    lo_next = lo_q;
    hi_next = hi_q;
    f_now   = add_res[2];

    // Weight bound of the last root, over every position before the rotations
    if (decode_q.defl_first) mul_op[0] = op_add(weight_z[lane], weight_z[lane]);
    if (decode_q.defl_second) mul_op[0] = op_add(rho, mul_res[0]);
    if (decode_q.defl_sum) begin
      term = decode_q.defl_sum_in ? weight[decode_q.defl_index] : FP32_ZERO;
      add_op[0] = op_add(decode_q.defl_sum_start ? FP32_ZERO : add_res[0], term);
    end
    if (decode_q.defl_fold) add_op[1] = op_add(psi_even_q, add_res[0]);
    if (decode_q.defl_slack) mul_op[0] = op_add(add_res[1], FP_SLACK);

    // Weights and the interval of the root
    if (decode_q.origin_first) begin
      add_op[0] = op_sub(pole[bus_index(KIDX_W'(next_pos))], pole[lane]);
      mul_op[0] = op_add(weight_z[lane], weight_z[lane]);
    end
    if (decode_q.origin_second) begin
      mul_op[0] = op_add(rho, mul_res[0]);
      mul_op[1] = op_add(interior_q ? add_res[0] : sumw_q, FP_HALF);
    end
    if (decode_q.origin_pick) begin
      if (fp32_le(FP32_ZERO, add_res[2])) add_op[0] = op_add(FP32_ZERO, mid_q);
      else if (interior_q) add_op[0] = op_add(fp32_neg(mid_q), FP32_ZERO);
      else add_op[0] = op_add(mid_q, gap_q);
    end
    if (decode_q.origin_half) mul_op[0] = op_add(add_res[0], FP_HALF);

    // Secular function at tau
    if (decode_q.eval_on) begin
      if (decode_q.eval_diff) begin
        add_op[0] = op_sub(pole[decode_q.eval_index], eval_org);
      end
      if (decode_q.eval_shift) begin
        add_op[1] = op_sub(add_res[0], eval_tau);
      end
      if (decode_q.eval_recip) begin
        div_op = op_add(FP32_ONE, add_res[1]);
      end
      if (decode_q.eval_weight) begin
        mul_op[0] = op_add(weight[decode_q.weight_index], div_res);
      end
      if (decode_q.eval_psi) begin
        term = live[decode_q.psi_index] ? mul_res[0] : FP32_ZERO;
        mul_op[1] = op_add(mul_res[0], recip_d2_q);
        add_op[2] = op_add(decode_q.eval_psi_start ? FP32_ZERO : add_res[2],
                           decode_q.eval_psi_low ? term : FP32_ZERO);
        add_op[3] = op_add(decode_q.eval_psi_start ? FP32_ZERO : add_res[3],
                           decode_q.eval_psi_low ? FP32_ZERO : term);
      end
      if (decode_q.eval_dpsi) begin
        term = live[decode_q.dpsi_index] ? mul_res[1] : FP32_ZERO;
        add_op[4] = op_add(
          decode_q.eval_dpsi_start ? FP32_ZERO : add_res[4],
          decode_q.eval_dpsi_low ? term : FP32_ZERO
        );
        add_op[5] = op_add(
          decode_q.eval_dpsi_start ? FP32_ZERO : add_res[5],
          decode_q.eval_dpsi_low ? FP32_ZERO : term
        );
      end
      if (decode_q.eval_even) begin
        add_op[2] = op_add(psi_even_q, add_res[2]);
        add_op[3] = op_add(phi_even_q, add_res[3]);
      end
      if (decode_q.eval_odd) begin
        add_op[2] = op_add(add_res[2], add_res[3]);
        add_op[4] = op_add(dpsi_even_q, add_res[4]);
        add_op[5] = op_add(dphi_even_q, add_res[5]);
      end
      if (decode_q.eval_one) begin
        add_op[2] = op_add(add_res[2], FP32_ONE);
        add_op[4] = op_add(add_res[4], add_res[5]);
      end
    end

    // Middle-way step
    if (decode_q.iter_sum) add_op[0] = op_add(delta_a_q, delta_b_q);
    if (decode_q.iter_prod) mul_op[0] = op_add(delta_a_q, delta_b_q);
    if (decode_q.iter_four) mul_op[1] = op_add(FP_FOUR, mul_res[0]);
    if (decode_q.iter_deltas) begin
      mul_op[0] = op_add(delta_a_q, add_res[4]);
      mul_op[1] = op_add(delta_b_q, add_res[5]);
    end
    if (decode_q.iter_f) begin
      if (!fp32_is_zero(f_now) && fp32_lt(f_now, FP32_ZERO)) lo_next = tau_q;
      if (!fp32_is_zero(f_now) && !fp32_lt(f_now, FP32_ZERO)) hi_next = tau_q;
      mul_op[0] = op_add(sum_ab_q, f_now);
      mul_op[1] = op_add(prod_ab_q, add_res[4]);
      add_op[0] = op_sub(f_now, mul_res[0]);
      add_op[1] = op_add(lo_next, hi_next);
      div_op    = op_add(fp32_neg(f_now), add_res[4]);
    end
    if (decode_q.iter_quad) begin
      mul_op[0] = op_add(prod_ab_q, f_q);
      mul_op[1] = op_add(ab4_q, f_q);
    end
    if (decode_q.iter_c) begin
      add_op[1] = op_sub(mul_res[0], mul_res[1]);
      add_op[0] = op_sub(add_res[0], bdphi_q);
      mul_op[1] = op_add(add_res[1], FP_HALF);
    end
    if (decode_q.iter_bc) begin
      mul_op[0] = op_add(add_res[1], add_res[1]);
      mul_op[1] = op_add(add_res[0], four_c_q);
    end
    if (decode_q.iter_two) begin
      mul_op[0] = op_add(FP_TWO, big_c_q);
      mul_op[1] = op_add(FP_TWO, cq_q);
    end
    if (decode_q.iter_disc) begin
      add_op[0] = op_sub(mul_res[0], mul_res[1]);
      mul_op[0] = op_add(tau_q, FP_SHRINK);
    end
    if (decode_q.iter_sqrt) sqrt_op = op_add(fp32_abs(add_res[0]), FP32_ZERO);
    if (decode_q.iter_root) begin
      add_op[0] = interior_q ?
      '{valid: 1'b1, sub: fp32_le(bq_q, FP32_ZERO), a: bq_q, b: sqrt_res}
      :
      '{valid: 1'b1, sub: fp32_lt(bq_q, FP32_ZERO), a: bq_q, b: sqrt_res};
    end
    if (decode_q.iter_div) begin
      div_op = num_is_sum_q ? op_add(add_res[0], two_cq_q) : op_add(two_big_c_q, add_res[0]);
    end
    if (decode_q.iter_step) begin
      if (fp32_is_nan(div_res) || fp32_is_zero(div_res) || (div_res[31] == f_q[31])) begin
        add_op[0] = op_add(tau_q, newton_q);
      end else begin
        add_op[0] = op_add(tau_q, div_res);
      end
    end
  end

  // Lane operator set, shared with the other unit
  for (genvar unit = 0; unit < ADDERS; unit++) begin : g_add
    assign ops_req.add[unit] = add_op[unit];
    assign add_res[unit]     = ops_res.add[unit];
  end

  for (genvar unit = 0; unit < MULTIPLIERS; unit++) begin : g_mul
    assign ops_req.mul[unit] = mul_op[unit];
    assign mul_res[unit]     = ops_res.mul[unit];
  end

  assign ops_req.div      = div_op;
  assign ops_req.sqrt     = sqrt_op;
  assign div_res          = ops_res.div;
  assign sqrt_res         = ops_res.sqrt;

  // New tau inside the closed bracket and off the origin pole
  assign step_defined     = !fp32_is_nan(add_res[0]) && !fp32_is_zero(add_res[0]);
  assign step_bracketed   = fp32_le(lo_q, add_res[0]) && fp32_le(add_res[0], hi_q);
  assign step_inside      = step_defined && step_bracketed;

  // A step that lands on or beyond the origin pole shrinks tau toward it
  assign step_sign_flip   = add_res[0][31] != tau_q[31];
  assign step_crossed     = !fp32_is_nan(add_res[0]) && (!step_defined || step_sign_flip);
  assign shrunk_bracketed = fp32_le(lo_q, mul_res[0]) && fp32_le(mul_res[0], hi_q);
  assign shrunk_inside    = !fp32_is_zero(mul_res[0]) && shrunk_bracketed;

  // Datapath registers, committed only on the lane's own schedule
  always_ff @(posedge clk) begin
    recip_d1_q <= div_res;
    recip_d2_q <= recip_d1_q;

    if (ctrl.phase == PH_DEFL) begin
      if (ctrl.step == STEP_W'(4)) weight_q <= mul_res[0];
      if (ctrl.step == block + STEP_W'(5)) psi_even_q <= add_res[0];
      if (ctrl.step == block + STEP_W'(10)) sumw_q <= mul_res[0];
    end

    if (ctrl.phase == PH_ORIGIN) begin
      if (ctrl.step == STEP_W'(0)) begin
        interior_q <= has_next;
        next_q     <= next_pos;
        split_q    <= has_next ? offset : (has_prev ? prev_pos : offset);
        upper_q    <= has_next ? next_pos : offset;
      end
      if (ctrl.step == STEP_W'(2)) gap_q <= interior_q ? add_res[0] : sumw_q;
      if (ctrl.step == STEP_W'(4)) begin
        weight_q <= mul_res[0];
        mid_q    <= mul_res[1];
      end
      if (ctrl.step == block + STEP_W'(25)) begin
        if (fp32_le(FP32_ZERO, add_res[2])) begin
          org_q <= pole[lane];
          lo_q  <= FP32_ZERO;
          hi_q  <= mid_q;
        end else if (interior_q) begin
          org_q <= pole[bus_index(KIDX_W'(next_q))];
          lo_q  <= fp32_neg(mid_q);
          hi_q  <= FP32_ZERO;
        end else begin
          org_q <= pole[lane];
          lo_q  <= mid_q;
          hi_q  <= gap_q;
        end
      end
    end

    if (tau_due_q[1]) begin
      if (tau_from_origin_q[1]) begin
        tau_q <= mul_res[0];
      end else if (active && live[lane] && !f_zero_q) begin
        if (step_inside) tau_q <= add_res[0];
        else if (step_crossed && shrunk_inside_q) tau_q <= shrunk_q;
        else tau_q <= bisect_q;
      end
    end

    if (eval_on) begin
      if (eval_step == STEP_W'(split_q) + STEP_W'(4)) delta_a_q <= add_res[1];
      if (eval_step == STEP_W'(upper_q) + STEP_W'(4)) delta_b_q <= add_res[1];
      if (eval_step == block + STEP_W'(14)) begin
        psi_even_q <= add_res[2];
        phi_even_q <= add_res[3];
      end
      if (eval_step == block + STEP_W'(16)) begin
        dpsi_even_q <= add_res[4];
        dphi_even_q <= add_res[5];
      end
    end

    if (ctrl.phase == PH_ITER) begin
      if (ctrl.step == block + STEP_W'(6)) sum_ab_q <= add_res[0];
      if (ctrl.step == block + STEP_W'(14)) prod_ab_q <= mul_res[0];
      if (ctrl.step == block + STEP_W'(16)) ab4_q <= mul_res[1];
      if (ctrl.step == block + STEP_W'(21)) begin
        f_q      <= add_res[2];
        f_zero_q <= fp32_is_zero(add_res[2]);
        bdphi_q  <= mul_res[1];
        if (!fp32_is_zero(add_res[2])) begin
          if (fp32_lt(add_res[2], FP32_ZERO)) lo_q <= tau_q;
          else hi_q <= tau_q;
        end
      end
      if (ctrl.step == block + STEP_W'(24)) begin
        big_c_q  <= mul_res[0];
        four_c_q <= mul_res[1];
      end
      if (ctrl.step == block + STEP_W'(25)) begin
        bq_q     <= add_res[1];
        cq_q     <= add_res[0];
        bisect_q <= mul_res[1];
      end
      if (ctrl.step == block + STEP_W'(28)) begin
        two_big_c_q <= mul_res[0];
        two_cq_q    <= mul_res[1];
      end
      if (ctrl.step == block + STEP_W'(29)) begin
        newton_q <= div_res;
        shrunk_q <= mul_res[0];
        shrunk_inside_q <= shrunk_inside;
      end
      if (ctrl.step == block + STEP_W'(37)) begin
        num_is_sum_q <= interior_q ? fp32_le(bq_q, FP32_ZERO) : fp32_le(FP32_ZERO, bq_q);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tau_due_q         <= '0;
      tau_from_origin_q <= '0;
    end else begin
      tau_due_q[0] <= ((ctrl.phase == PH_ORIGIN) && (ctrl.step == block + STEP_W'(27))) ||
          ((ctrl.phase == PH_ITER) && (ctrl.step == block + STEP_W'(47)));
      tau_from_origin_q[0] <= ctrl.phase == PH_ORIGIN;
      tau_due_q[1] <= tau_due_q[0];
      tau_from_origin_q[1] <= tau_from_origin_q[0];
    end
  end

endmodule
