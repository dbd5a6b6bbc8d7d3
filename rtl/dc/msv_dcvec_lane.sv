// One lane of the merge datapath, with its Q and U RAMs
//
// The lane holds one eigenvalue and one eigenvector column of its block, and
// after the sort one pole of the block by position. Everything it needs from
// other lanes comes in on the cross-lane arrays, and it only ever writes its
// own state, so all lanes share one module and the lane index is a port.
module msv_dcvec_lane
  import msv_pkg::*;
  import msv_dc_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    output dc_vec_req_t                   ops_req,
    input  dc_vec_res_t                   ops_res,
    input  logic        [     KIDX_W-1:0] lane,
    input  dc_ctrl_t                      ctrl,
    input  dc_ahead_t                     ahead,
    input  logic                          start,
    input  msv_fp32_t                     t_diag,
    input  msv_fp32_t                     t_offdiag,
    input  msv_fp32_t                     root_tau     [K_MAX],
    input  msv_fp32_t                     root_org     [K_MAX],
    input  msv_fp32_t                     lam          [K_MAX],
    input  msv_fp32_t                     offdiag      [K_MAX],
    input  msv_fp32_t                     z_source     [K_MAX],
    input  logic        [      POS_W-1:0] rank         [K_MAX],
    input  dc_rot_t                       rotation     [K_MAX],
    input  msv_fp32_t                     zh           [K_MAX],
    input  msv_fp32_t                     q_rd_data    [K_MAX],
    input  msv_fp32_t                     pole         [K_MAX],
    input  msv_fp32_t                     weight_z     [K_MAX],
    input  logic                          live         [K_MAX],
    output msv_fp32_t                     lane_lam,
    output msv_fp32_t                     lane_offdiag,
    output msv_fp32_t                     lane_z_source,
    output logic        [      POS_W-1:0] lane_rank,
    output dc_rot_t                       lane_rotation,
    output msv_fp32_t                     lane_zh,
    output msv_fp32_t                     lane_q_rd,
    output msv_fp32_t                     lane_pole,
    output msv_fp32_t                     lane_weight_z,
    output logic        [LIVE_GROUPS-1:0] lane_live,
    output logic                          lane_dead,
    output msv_fp32_t                     lane_rho
);

  localparam int unsigned ADDERS = VEC_ADDERS;
  localparam int unsigned MULTIPLIERS = VEC_MULTIPLIERS;
  localparam int unsigned MM_TAG_STAGES = 5;
  localparam int unsigned UNDO_STAGES = 6;

  msv_fp32_t rho_own;

  logic [K_W-1:0] base;
  logic [POS_W-1:0] offset;
  logic [K_W-1:0] size;
  logic [K_W-1:0] half;
  logic merged;
  logic active;
  logic [STEP_W-1:0] block;

  dc_vec_decode_t decode_q;

  dc_op_t add_op[ADDERS];
  dc_op_t mul_op[MULTIPLIERS];
  dc_op_t div_op;
  dc_op_t sqrt_op;
  msv_fp32_t add_res[ADDERS];
  msv_fp32_t mul_res[MULTIPLIERS];
  msv_fp32_t div_res;
  msv_fp32_t sqrt_res;

  // Lane state
  msv_fp32_t diag_q;
  msv_fp32_t offdiag_q;
  msv_fp32_t lam_q;
  logic q_bank_q;
  logic [POS_W-1:0] rank_q;
  msv_fp32_t z_source_q;
  msv_fp32_t pole_q;
  msv_fp32_t z_q;
  logic live_q;
  logic live_copy_q[LIVE_GROUPS];
  logic live_load;
  logic live_next;
  dc_rot_t rot_q;
  msv_fp32_t dmax_q;
  msv_fp32_t zmax_q;
  msv_fp32_t rz_q;
  msv_fp32_t tol_q;
  msv_fp32_t zh_q;

  // Close-pole tree
  logic role_left_q;
  logic role_right_q;
  logic [POS_W-1:0] pair_i_q;
  logic [POS_W-1:0] pair_j_q;
  logic role_left;
  logic role_right;
  logic [POS_W-1:0] pair_i;
  logic [POS_W-1:0] pair_j;
  msv_fp32_t pair_pole_i;
  msv_fp32_t pair_pole_j;
  msv_fp32_t pair_weight_i;
  msv_fp32_t pair_weight_j;
  msv_fp32_t gap_q;
  msv_fp32_t zi_square_q;
  msv_fp32_t tau_q;
  msv_fp32_t test_q;
  msv_fp32_t bound_q;
  logic pair_close;

  // Recorded rotation, its cosine and sine are formed after the tree
  msv_fp32_t rot_zi_q;
  msv_fp32_t rot_zj_q;
  msv_fp32_t rot_tau_q;

  // Vectors
  msv_fp32_t prod_even_q;
  msv_fp32_t norm_even_q;
  msv_fp32_t inv_q;

  // Rotation undo pipeline, stage s is s + 1 cycles after the reads
  logic [UNDO_STAGES-1:0] undo_valid_q;
  logic [POS_W-1:0] undo_i_q[UNDO_STAGES];
  logic [POS_W-1:0] undo_j_q[UNDO_STAGES];
  msv_fp32_t undo_c_q[2];
  msv_fp32_t undo_s_q[2];
  msv_fp32_t undo_ui_q;
  msv_fp32_t undo_uj_q;
  logic undo_slot;
  logic undo_hit;
  logic [POS_W-1:0] undo_pos;
  dc_rot_t undo_rot;

  // Merge multiply tags, stage s is s + 1 cycles after the issue
  logic mm_valid_q[MM_TAG_STAGES];
  logic mm_right_col_q[MM_TAG_STAGES];
  logic mm_right_row_q[MM_TAG_STAGES];
  logic [POS_W-1:0] mm_row_q[MM_TAG_STAGES];
  logic [POS_W-1:0] mm_col_q[MM_TAG_STAGES];
  msv_fp32_t mm_even_q;
  msv_fp32_t mm_right_even_q;
  msv_fp32_t mm_right_sum_q;
  logic mm_row_done_q[2];
  logic mm_right_done_q[3];
  logic [POS_W-1:0] mm_done_row_q[3];

  // RAM ports
  msv_fp32_t q_rd;
  logic u_rd_en;
  msv_fp32_t u_rd_a;
  msv_fp32_t u_rd_b;

  // Sort
  logic sort_before;
  logic perm_hit;
  msv_fp32_t perm_pole;
  msv_fp32_t perm_z;
  logic [KIDX_W-1:0] scan_lane;

  // Merge multiply issue
  logic mm_issue;
  logic [POS_W-1:0] mm_row;
  logic [POS_W-1:0] mm_col;
  logic mm_right_col;
  logic mm_right_row;

  msv_dcvec_decode u_decode (
      .clk   (clk),
      .rst_n (rst_n),
      .lane  (lane),
      .ahead (ahead),
      .block (block),
      .base  (base),
      .offset(offset),
      .size  (size),
      .half  (half),
      .merged(merged),
      .active(active),
      .decode(decode_q)
  );

  assign lane_lam      = lam_q;
  assign lane_offdiag  = offdiag_q;
  assign lane_z_source = z_source_q;
  assign lane_rank     = rank_q;
  assign lane_rotation = rot_q;
  assign lane_zh       = zh_q;
  assign lane_q_rd     = q_rd;
  assign lane_pole     = pole_q;
  assign lane_weight_z = z_q;
  assign lane_dead     = active && !live_q;
  assign rho_own       = offdiag[KIDX_W'(base+half-K_W'(1))];
  assign lane_rho      = rho_own;

  function automatic logic [KIDX_W-1:0] bus_index(input logic [KIDX_W-1:0] j);
    return KIDX_W'(base) | j;
  endfunction


  logic unused_undo;
  assign unused_undo = ^{undo_rot.valid, undo_rot.tree};

  msv_dcvec_select u_select (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctrl        (ctrl),
      .lane        (lane),
      .base        (base),
      .offset      (offset),
      .size        (size),
      .half        (half),
      .active      (active),
      .pair_left   (decode_q.pair_left),
      .pair_right  (decode_q.pair_right),
      .live_q      (live_q),
      .lam_q       (lam_q),
      .live        (live),
      .rotation    (rotation),
      .rank        (rank),
      .lam         (lam),
      .z_source    (z_source),
      .pole        (pole),
      .weight_z    (weight_z),
      .pair_i      (pair_i),
      .pair_j      (pair_j),
      .pole_i      (pair_pole_i),
      .pole_j      (pair_pole_j),
      .weight_i    (pair_weight_i),
      .weight_j    (pair_weight_j),
      .role_left   (role_left),
      .role_right  (role_right),
      .undo_slot   (undo_slot),
      .undo_hit    (undo_hit),
      .undo_pos    (undo_pos),
      .undo_rot    (undo_rot),
      .mm_issue    (mm_issue),
      .mm_row      (mm_row),
      .mm_col      (mm_col),
      .mm_right_col(mm_right_col),
      .mm_right_row(mm_right_row),
      .sort_before (sort_before),
      .perm_hit    (perm_hit),
      .perm_pole   (perm_pole),
      .perm_z      (perm_z)
  );

  // The step numbers chain the operator latencies (2 for add and multiply, 8
  // for divide, reciprocal and square root), so every result is consumed in
  // the cycle it appears and nothing waits on a valid.
  // Operator requests
  always_comb begin
    msv_fp32_t term;
    for (int unit = 0; unit < ADDERS; unit++) add_op[unit] = OP_NONE;
    for (int unit = 0; unit < MULTIPLIERS; unit++) mul_op[unit] = OP_NONE;
    div_op  = OP_NONE;
    sqrt_op = OP_NONE;
    term    = FP32_ZERO;

    // Tearing
    if (decode_q.load_diff) begin
      add_op[0] = op_sub(diag_q, (lane == '0) ? FP32_ZERO : offdiag[lane-KIDX_W'(1)]);
    end
    if (decode_q.load_tear) add_op[0] = op_sub(add_res[0], offdiag_q);

    // Tolerance
    if (decode_q.tol_first) begin
      mul_op[0] = op_add(rho_own, zmax_q);
      mul_op[1] = op_add(rho_own, z_q);
    end
    if (decode_q.tol_second) begin
      mul_op[0] = op_add(FP_TOL_C, fp32_maxabs(dmax_q, mul_res[0]));
    end

    // Close-pole tree
    if (decode_q.defl_pair) begin
      mul_op[0] = op_add(pair_weight_i, pair_weight_i);
      mul_op[1] = op_add(pair_weight_j, pair_weight_j);
      add_op[0] = op_sub(pair_pole_j, pair_pole_i);
    end
    if (decode_q.defl_square) begin
      add_op[0] = op_add(mul_res[0], mul_res[1]);
      mul_op[0] = op_add(add_res[0], weight_z[bus_index(KIDX_W'(pair_i_q))]);
    end
    if (decode_q.defl_root) begin
      div_op    = op_add(zi_square_q, add_res[0]);
      sqrt_op   = op_add(add_res[0], FP32_ZERO);
      mul_op[0] = op_add(mul_res[0], weight_z[bus_index(KIDX_W'(pair_j_q))]);
      mul_op[1] = op_add(tol_q, add_res[0]);
    end
    if (decode_q.defl_scale) mul_op[0] = op_add(gap_q, div_res);
    if (decode_q.defl_move) begin
      add_op[0] = op_add(pole[bus_index(KIDX_W'(pair_i_q))], mul_res[0]);
      add_op[1] = op_sub(pole[bus_index(KIDX_W'(pair_j_q))], mul_res[0]);
    end

    // Cosine and sine of the recorded rotation
    if (decode_q.origin_first) div_op = op_add(FP32_ONE, rot_tau_q);
    if (decode_q.origin_cs) begin
      mul_op[0] = op_add(rot_zj_q, div_res);
      mul_op[1] = op_add(rot_zi_q, div_res);
    end

    // Rank-one vector from the roots
    if (decode_q.zhat_diff) add_op[0] = op_sub(pole_q, root_org[decode_q.step_index]);
    if (decode_q.zhat_shift) begin
      add_op[1] = op_sub(add_res[0], root_tau[decode_q.shift_index]);
      add_op[2] = op_sub(pole_q, pole[decode_q.shift_index]);
    end
    if (decode_q.zhat_recip) begin
      div_op = op_add(add_res[1], decode_q.zhat_self ? FP32_ONE : add_res[2]);
    end
    if (decode_q.zhat_prod) begin
      term = live[decode_q.square_index] ? div_res : FP32_ONE;
      mul_op[0] = op_add(decode_q.zhat_prod_start ? FP32_ONE : mul_res[0], term);
    end
    if (decode_q.zhat_fold) mul_op[0] = op_add(prod_even_q, mul_res[0]);
    if (decode_q.zhat_ratio) div_op = op_add(fp32_neg(mul_res[0]), rho_own);
    if (decode_q.zhat_sqrt) sqrt_op = op_add(fp32_abs(div_res), FP32_ZERO);

    // Eigenvectors
    if (decode_q.vec_sum) add_op[3] = op_add(root_org[lane], root_tau[lane]);
    if (decode_q.vec_diff) add_op[0] = op_sub(pole[decode_q.step_index], root_org[lane]);
    if (decode_q.vec_shift) add_op[1] = op_sub(add_res[0], root_tau[lane]);
    if (decode_q.vec_quot) div_op = op_add(zh[decode_q.quot_index], add_res[1]);
    if (decode_q.vec_square) begin
      term = live[decode_q.square_index] ? div_res : FP32_ZERO;
      mul_op[0] = op_add(term, term);
    end
    if (decode_q.vec_norm) begin
      term = live[decode_q.norm_index] ? mul_res[0] : FP32_ZERO;
      add_op[2] = op_add(decode_q.vec_norm_start ? FP32_ZERO : add_res[2], term);
    end
    if (decode_q.vec_fold) add_op[2] = op_add(norm_even_q, add_res[2]);
    if (decode_q.vec_sqrt) sqrt_op = op_add(add_res[2], FP32_ZERO);
    if (decode_q.vec_inv) div_op = op_add(FP32_ONE, sqrt_res);
    if (decode_q.vec_scale) mul_op[0] = op_add(u_rd_a, inv_q);

    // Rotations back, c and s of the pair in flight
    if (decode_q.undo) begin
      if (undo_valid_q[0]) begin
        mul_op[0] = op_add(undo_c_q[0], u_rd_a);
        mul_op[1] = op_add(undo_s_q[0], u_rd_b);
      end
      if (undo_valid_q[1]) begin
        mul_op[0] = op_add(undo_c_q[1], undo_uj_q);
        mul_op[1] = op_add(undo_s_q[1], undo_ui_q);
      end
      if (undo_valid_q[2]) add_op[0] = op_add(mul_res[0], mul_res[1]);
      if (undo_valid_q[3]) add_op[1] = op_sub(mul_res[0], mul_res[1]);
    end

    // Merge multiply
    if (decode_q.mmul) begin
      if (mm_valid_q[0]) begin
        mul_op[0] = op_add(q_rd_data[KIDX_W'(base)+KIDX_W'(mm_col_q[0])], u_rd_a);
        mul_op[1] = op_add(q_rd_data[KIDX_W'(base)+KIDX_W'(half)+KIDX_W'(mm_col_q[0])], u_rd_b);
      end
      if (mm_valid_q[2]) begin
        add_op[0] = op_add((mm_col_q[2] < POS_W'(2)) ? FP32_ZERO : add_res[0], mul_res[0]);
        add_op[2] = op_add(
          (mm_col_q[2] < POS_W'(2)) ? FP32_ZERO : add_res[2],
          mm_right_col_q[2] ? mul_res[1] : FP32_ZERO
        );
      end
      if (mm_valid_q[4] && (K_W'(mm_col_q[4]) == half - K_W'(1))) begin
        add_op[1] = (half > K_W'(1)) ? op_add(mm_even_q, add_res[0]) :
            op_add(add_res[0], FP32_ZERO);
        add_op[3] = (half > K_W'(1)) ? op_add(mm_right_even_q, add_res[2]) :
            op_add(add_res[2], FP32_ZERO);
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

  assign ops_req.div  = div_op;
  assign ops_req.sqrt = sqrt_op;
  assign div_res      = ops_res.div;
  assign sqrt_res     = ops_res.sqrt;

  msv_dcvec_ram u_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctrl         (ctrl),
      .lane         (lane),
      .base         (base),
      .offset       (offset),
      .size         (size),
      .half         (half),
      .merged       (merged),
      .active       (active),
      .live_q       (live_q),
      .q_bank_q     (q_bank_q),
      .live         (live),
      .rank         (rank),
      .mm_issue     (mm_issue),
      .mm_own_col   (decode_q.mm_own_col),
      .out_lane     (decode_q.out_lane),
      .mm_row       (mm_row),
      .mm_col       (mm_col),
      .mm_left_done (mm_row_done_q[1]),
      .mm_right_done(mm_right_done_q[2]),
      .mm_left_row  (mm_done_row_q[1]),
      .mm_right_row (mm_done_row_q[2]),
      .mm_left_sum  (add_res[1]),
      .mm_right_sum (mm_right_sum_q),
      .vec_quotient (div_res),
      .vec_scaled   (mul_res[0]),
      .undo_slot    (undo_slot),
      .undo_hit     (undo_hit),
      .undo_pos     (undo_pos),
      .undo_partner (undo_rot.partner),
      .undo_i_valid (undo_valid_q[4]),
      .undo_j_valid (undo_valid_q[5]),
      .undo_i       (undo_i_q[4]),
      .undo_j       (undo_j_q[5]),
      .undo_i_sum   (add_res[0]),
      .undo_j_sum   (add_res[1]),
      .q_rd         (q_rd),
      .u_rd_en      (u_rd_en),
      .u_rd_a       (u_rd_a),
      .u_rd_b       (u_rd_b)
  );

  assign scan_lane  = bus_index(KIDX_W'(ctrl.step - STEP_W'(2)));

  // Close-pole test of the pair
  assign pair_close = !fp32_is_nan(test_q) && fp32_le(fp32_abs(test_q), bound_q);

  // Live flag, cleared by the tolerance test or by a close-pole rotation
  always_comb begin
    live_load = 1'b0;
    live_next = live_q;
    if ((ctrl.phase == PH_TOL) && (ctrl.step == STEP_W'(4))) begin
      live_load = 1'b1;
      live_next = active && fp32_lt(mul_res[0], fp32_abs(rz_q));
    end
    if ((ctrl.phase == PH_DEFL) && (ctrl.tree < ctrl.level) && (ctrl.sub == STEP_W'(16)) &&
        role_left_q && pair_close) begin
      live_load = 1'b1;
      live_next = 1'b0;
    end
  end

  // The flag goes to the lanes of the engine through one copy per lane group, so that no flop
  // drives the selects of all 64 lanes in one cycle, which missed 3 ns into lane 0's operator
  // set. Synthesis merges equal flops, so each copy sits in a process of its own marked keep.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else if (live_load) live_q <= live_next;
  end

  for (genvar group = 0; group < LIVE_GROUPS; group++) begin : g_live_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) live_copy_q[group] <= 1'b0;
      else if (live_load) live_copy_q[group] <= live_next;
    end

    assign lane_live[group] = live_copy_q[group];
  end

  // Control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_bank_q        <= 1'b0;
      rot_q           <= '0;
      undo_valid_q    <= '0;
      role_left_q     <= 1'b0;
      role_right_q    <= 1'b0;
      mm_row_done_q   <= '{default: 1'b0};
      mm_right_done_q <= '{default: 1'b0};
      for (int stage = 0; stage < MM_TAG_STAGES; stage++) mm_valid_q[stage] <= 1'b0;
    end else begin
      if (start) q_bank_q <= 1'b0;
      if ((ctrl.phase == PH_MMUL) && ctrl.last && merged) q_bank_q <= !q_bank_q;

      if ((ctrl.phase == PH_TOL) && (ctrl.step == STEP_W'(4))) rot_q <= '0;

      if ((ctrl.phase == PH_DEFL) && (ctrl.tree < ctrl.level)) begin
        if (ctrl.sub == STEP_W'(0)) begin
          role_left_q  <= role_left;
          role_right_q <= role_right;
        end
        if ((ctrl.sub == STEP_W'(16)) && role_left_q && pair_close) begin
          rot_q <= '{
              valid: 1'b1,
              tree: ctrl.tree,
              partner: pair_j_q,
              c: FP32_ZERO,
              s: FP32_ZERO
          };
        end
      end

      if ((ctrl.phase == PH_ORIGIN) && (ctrl.step == STEP_W'(10)) && rot_q.valid) begin
        rot_q.c <= mul_res[0];
        rot_q.s <= mul_res[1];
      end

      // Rotation undo issue
      undo_valid_q[0] <= (ctrl.phase == PH_UNDO) && u_rd_en;
      for (int stage = 1; stage < UNDO_STAGES; stage++)
      undo_valid_q[stage] <= undo_valid_q[stage-1];

      // Merge multiply issue and row ends
      mm_valid_q[0] <= mm_issue && active;
      for (int stage = 1; stage < MM_TAG_STAGES; stage++) mm_valid_q[stage] <= mm_valid_q[stage-1];
      mm_row_done_q[0] <= (ctrl.phase == PH_MMUL) && mm_valid_q[4] &&
                          (K_W'(mm_col_q[4]) == half - K_W'(1));
      mm_row_done_q[1] <= mm_row_done_q[0];
      mm_right_done_q[0] <= (ctrl.phase == PH_MMUL) && mm_valid_q[4] &&
                            (K_W'(mm_col_q[4]) == half - K_W'(1)) && mm_right_row_q[4];
      mm_right_done_q[1] <= mm_right_done_q[0];
      mm_right_done_q[2] <= mm_right_done_q[1];
    end
  end

  // Datapath registers
  always_ff @(posedge clk) begin
    // T copy
    if ((ctrl.phase == PH_LOAD) && (ctrl.step == STEP_W'(lane))) begin
      diag_q    <= t_diag;
      offdiag_q <= (K_W'(lane) + K_W'(1) < ctrl.k) ? t_offdiag : FP32_ZERO;
    end
    if ((ctrl.phase == PH_LOAD) && (ctrl.step == STEP_W'(ctrl.k) + STEP_W'(4))) lam_q <= add_res[0];

    // Sort and z
    if ((ctrl.phase == PH_SORT) || (ctrl.phase == PH_OUT)) begin
      if (ctrl.step == STEP_W'(0)) rank_q <= '0;
      if (sort_before) rank_q <= ((ctrl.step == STEP_W'(0)) ? '0 : rank_q) + POS_W'(1);
    end
    if ((ctrl.phase == PH_SORT) && (ctrl.step == STEP_W'(1))) z_source_q <= q_rd;
    if (perm_hit) begin
      pole_q <= perm_pole;
      z_q    <= perm_z;
    end

    // Tolerance maxima over the lanes while the ranks settle, order is free
    if ((ctrl.phase == PH_SORT) && (ctrl.step >= STEP_W'(2)) &&
        (ctrl.step < STEP_W'(size) + STEP_W'(2))) begin
      dmax_q <= fp32_maxabs((ctrl.step == STEP_W'(2)) ? FP32_ZERO : dmax_q, lam[scan_lane]);
      zmax_q <= fp32_maxabs((ctrl.step == STEP_W'(2)) ? FP32_ZERO : zmax_q, z_source[scan_lane]);
    end
    if (ctrl.phase == PH_TOL) begin
      if (ctrl.step == STEP_W'(2)) rz_q <= mul_res[1];
      if (ctrl.step == STEP_W'(4)) tol_q <= mul_res[0];
    end

    // Close-pole tree
    if ((ctrl.phase == PH_DEFL) && (ctrl.tree < ctrl.level)) begin
      case (ctrl.sub)
        STEP_W'(0): begin
          pair_i_q <= pair_i;
          pair_j_q <= pair_j;
        end
        STEP_W'(2): begin
          gap_q       <= add_res[0];
          zi_square_q <= mul_res[0];
        end
        STEP_W'(6): begin
          test_q  <= mul_res[0];
          bound_q <= mul_res[1];
        end
        STEP_W'(12): tau_q <= sqrt_res;
        STEP_W'(16): begin
          if (pair_close) begin
            if (role_left_q) begin
              pole_q    <= add_res[0];
              z_q       <= FP32_ZERO;
              rot_zi_q  <= weight_z[bus_index(KIDX_W'(pair_i_q))];
              rot_zj_q  <= weight_z[bus_index(KIDX_W'(pair_j_q))];
              rot_tau_q <= tau_q;
            end
            if (role_right_q) begin
              pole_q <= add_res[1];
              z_q    <= tau_q;
            end
          end
        end
        default:     ;
      endcase
    end

    // Rank-one vector
    if (ctrl.phase == PH_ZHAT) begin
      if (ctrl.step == block + STEP_W'(12)) prod_even_q <= mul_res[0];
    end

    // Eigenvectors and the new eigenvalue
    if (ctrl.phase == PH_VEC) begin
      if ((ctrl.step == STEP_W'(3)) && active && live_q) zh_q <= {z_q[31], sqrt_res[30:0]};
      if ((ctrl.step == STEP_W'(2)) && active) lam_q <= live_q ? add_res[3] : pole_q;
      if (ctrl.step == block + STEP_W'(14)) norm_even_q <= add_res[2];
      if (ctrl.step == block + STEP_W'(33)) inv_q <= div_res;
    end

    // Rotation undo data
    if (ctrl.phase == PH_UNDO) begin
      undo_i_q[0] <= undo_pos;
      undo_j_q[0] <= undo_rot.partner;
      undo_c_q[0] <= undo_rot.c;
      undo_s_q[0] <= undo_rot.s;
    end
    for (int stage = 1; stage < UNDO_STAGES; stage++) begin
      undo_i_q[stage] <= undo_i_q[stage-1];
      undo_j_q[stage] <= undo_j_q[stage-1];
    end
    for (int stage = 1; stage < 2; stage++) begin
      undo_c_q[stage] <= undo_c_q[stage-1];
      undo_s_q[stage] <= undo_s_q[stage-1];
    end
    if (undo_valid_q[0]) begin
      undo_ui_q <= u_rd_a;
      undo_uj_q <= u_rd_b;
    end

    // Merge multiply tags
    mm_row_q[0]       <= mm_row;
    mm_col_q[0]       <= mm_col;
    mm_right_col_q[0] <= mm_right_col;
    mm_right_row_q[0] <= mm_right_row;
    for (int stage = 1; stage < MM_TAG_STAGES; stage++) begin
      mm_row_q[stage]       <= mm_row_q[stage-1];
      mm_col_q[stage]       <= mm_col_q[stage-1];
      mm_right_col_q[stage] <= mm_right_col_q[stage-1];
      mm_right_row_q[stage] <= mm_right_row_q[stage-1];
    end
    if (mm_valid_q[4] && (K_W'(mm_col_q[4]) == half - K_W'(2))) begin
      mm_even_q       <= add_res[0];
      mm_right_even_q <= add_res[2];
    end
    if (mm_right_done_q[1]) mm_right_sum_q <= add_res[3];
    mm_done_row_q[0] <= mm_row_q[4];
    mm_done_row_q[1] <= mm_done_row_q[0];
    mm_done_row_q[2] <= mm_done_row_q[1];
  end

endmodule
