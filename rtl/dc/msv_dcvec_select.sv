// Cross-lane selects of one merge lane: the close-pole pair, the undo group,
// the merge multiply issue and the sort rank and permutation
module msv_dcvec_select
  import msv_pkg::*;
  import msv_dc_pkg::*;
(
    input  dc_ctrl_t               ctrl,
    input  logic      [KIDX_W-1:0] lane,
    input  logic      [   K_W-1:0] base,
    input  logic      [ POS_W-1:0] offset,
    input  logic      [   K_W-1:0] size,
    input  logic      [   K_W-1:0] half,
    input  logic                   active,
    input  logic      [ K_MAX-1:0] pair_left,
    input  logic      [ K_MAX-1:0] pair_right,
    input  logic                   live_q,
    input  msv_fp32_t              lam_q,
    input  logic                   live        [K_MAX],
    input  dc_rot_t                rotation    [K_MAX],
    input  logic      [ POS_W-1:0] rank        [K_MAX],
    input  msv_fp32_t              lam         [K_MAX],
    input  msv_fp32_t              z_source    [K_MAX],
    input  msv_fp32_t              pole        [K_MAX],
    input  msv_fp32_t              weight_z    [K_MAX],
    output logic      [ POS_W-1:0] pair_i,
    output logic      [ POS_W-1:0] pair_j,
    output msv_fp32_t              pole_i,
    output msv_fp32_t              pole_j,
    output msv_fp32_t              weight_i,
    output msv_fp32_t              weight_j,
    output logic                   role_left,
    output logic                   role_right,
    output logic                   undo_slot,
    output logic                   undo_hit,
    output logic      [ POS_W-1:0] undo_pos,
    output dc_rot_t                undo_rot,
    output logic                   mm_issue,
    output logic      [ POS_W-1:0] mm_row,
    output logic      [ POS_W-1:0] mm_col,
    output logic                   mm_right_col,
    output logic                   mm_right_row,
    output logic                   sort_before,
    output logic                   perm_hit,
    output msv_fp32_t              perm_pole,
    output msv_fp32_t              perm_z
);

  logic [STEP_W-1:0] block;
  logic perm_found;

  assign block = STEP_W'(1) << ctrl.level;

  logic unused_inputs;
  assign unused_inputs = ^{ctrl.last, base};

  // Close-pole pair of this position. The decode registers which lanes hold the two
  // halves of its tree group, so only the live flags are of this cycle. We pick the
  // operands one-hot over the lanes rather than through the encoded positions,
  // because live changes in the cycle before and the encoder and the wide index mux
  // behind it did not fit in the cycle with the operator's first stage. Without a
  // pair member the select falls back to position 0, as the encoded position does.
  always_comb begin
    logic [K_MAX-1:0] left;
    logic [K_MAX-1:0] right;
    logic [K_MAX-1:0] pick_i;
    logic [K_MAX-1:0] pick_j;
    for (int source = 0; source < K_MAX; source++) begin
      left[source]  = pair_left[source] && live[source];
      right[source] = pair_right[source] && live[source];
    end
    for (int source = 0; source < K_MAX; source++) begin
      pick_i[source] = left[source] && !(|(left >> (source + 1)));
      pick_j[source] = right[source] && !(|(right << (K_MAX - source)));
      if (K_W'(source) == base) begin
        pick_i[source] = pick_i[source] || !(|left);
        pick_j[source] = pick_j[source] || !(|right);
      end
    end
    pair_i   = '0;
    pair_j   = '0;
    pole_i   = FP32_ZERO;
    pole_j   = FP32_ZERO;
    weight_i = FP32_ZERO;
    weight_j = FP32_ZERO;
    for (int source = 0; source < K_MAX; source++) begin
      if (pick_i[source]) begin
        pair_i   = pair_i | POS_W'(K_W'(source) - base);
        pole_i   = pole_i | pole[source];
        weight_i = weight_i | weight_z[source];
      end
      if (pick_j[source]) begin
        pair_j   = pair_j | POS_W'(K_W'(source) - base);
        pole_j   = pole_j | pole[source];
        weight_j = weight_j | weight_z[source];
      end
    end
    role_left  = live_q && (|left) && (|right) && (pair_i == offset);
    role_right = live_q && (|left) && (|right) && (pair_j == offset);
  end

  // Rotation of the current undo group
  //
  // A group of tree step t holds at most one rotation of that step, at the left
  // position of its pair, so an OR over the group's left half picks it out. A
  // rotation holds both multipliers and writes U for two cycles, so the groups
  // issue every other sub-step.
  always_comb begin
    logic [K_W-1:0] group_base;
    logic [K_W-1:0] half_start;
    group_base = K_W'(ctrl.sub >> 1) << (ctrl.tree + LEVEL_W'(1));
    half_start = group_base + (K_W'(1) << ctrl.tree);
    undo_slot  = !ctrl.sub[0] && (ctrl.sub < (block >> ctrl.tree));
    undo_hit   = 1'b0;
    undo_pos   = '0;
    undo_rot   = '0;
    for (int position = 0; position < K_MAX; position++) begin
      if ((K_W'(position) >= group_base) && (K_W'(position) < half_start) &&
          rotation[KIDX_W'(base) | KIDX_W'(position)].valid &&
          (rotation[KIDX_W'(base) | KIDX_W'(position)].tree == ctrl.tree)) begin
        undo_hit = 1'b1;
        undo_pos = undo_pos | POS_W'(position);
        undo_rot = undo_rot | rotation[KIDX_W'(base)|KIDX_W'(position)];
      end
    end
  end

  // Merge multiply row and child column, for row r of the left child and row
  // H + r of the right child at once
  always_comb begin
    mm_issue = (ctrl.phase == PH_MMUL) && (ctrl.step < (block * block) >> 2);
    mm_row = POS_W'(ctrl.step >> (ctrl.level - LEVEL_W'(1)));
    mm_col = POS_W'(ctrl.step & ((block >> 1) - STEP_W'(1)));
    mm_right_col = half + K_W'(mm_col) < size;
    mm_right_row = half + K_W'(mm_row) < size;
  end

  // Rank count and permutation of the sort, the rank count also for the result order
  always_comb begin
    logic [KIDX_W-1:0] sort_base;
    logic [STEP_W-1:0] sort_len;
    logic [POS_W-1:0] me;
    msv_fp32_t other;
    sort_base = (ctrl.phase == PH_OUT) ? '0 : KIDX_W'(base);
    sort_len = (ctrl.phase == PH_OUT) ? STEP_W'(ctrl.k) : STEP_W'(size);
    me = (ctrl.phase == PH_OUT) ? POS_W'(lane) : offset;
    other = lam[sort_base|KIDX_W'(ctrl.step)];
    sort_before = (ctrl.step < sort_len) &&
        (fp32_lt(other, lam_q) || ((ctrl.step < STEP_W'(me)) && !fp32_lt(lam_q, other)));
  end

  // Source lane of this position, ranks are distinct so at most one matches
  always_comb begin
    perm_found = 1'b0;
    perm_pole  = FP32_ZERO;
    perm_z     = FP32_ZERO;
    for (int source = 0; source < K_MAX; source++) begin
      if ((K_W'(source) < size) && (rank[KIDX_W'(base)|KIDX_W'(source)] == offset)) begin
        perm_found = 1'b1;
        perm_pole  = perm_pole | lam[KIDX_W'(base)|KIDX_W'(source)];
        perm_z     = perm_z | z_source[KIDX_W'(base)|KIDX_W'(source)];
      end
    end
    perm_hit = (ctrl.phase == PH_SORT) && (ctrl.step == block) && active && perm_found;
  end

endmodule
