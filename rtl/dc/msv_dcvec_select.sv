// Cross-lane selects of one merge lane: the close-pole pair, the undo group,
// the merge multiply issue and the sort rank and permutation
module msv_dcvec_select
  import msv_pkg::*;
  import msv_dc_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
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

  // The clock and reset serve only the checker bound to this module, which needs the select
  // outputs inside the lane block
  logic unused_inputs;
  assign unused_inputs = ^{ctrl.last, clk, rst_n};

  // Close-pole pair of this position. The decode registers which lanes hold the two
  // halves of its tree group, so only the live flags are of this cycle. They change
  // in the cycle before, so we pick the pair through a tree of 2:1 selects, in which
  // each level waits only for the OR of its live flags. A one-hot pick behind a
  // priority encoder missed 3 ns into the adder's first stage. Without a pair member
  // the select falls back to position 0.
  always_comb begin
    logic [K_MAX-1:0] left_any;
    logic [K_MAX-1:0] right_any;
    logic [POS_W-1:0] left_position[K_MAX];
    logic [POS_W-1:0] right_position[K_MAX];
    msv_fp32_t left_pole[K_MAX];
    msv_fp32_t right_pole[K_MAX];
    msv_fp32_t left_weight[K_MAX];
    msv_fp32_t right_weight[K_MAX];
    for (int source = 0; source < K_MAX; source++) begin
      left_any[source]       = pair_left[source] && live[source];
      right_any[source]      = pair_right[source] && live[source];
      left_position[source]  = POS_W'(K_W'(source) - base);
      right_position[source] = POS_W'(K_W'(source) - base);
      left_pole[source]      = pole[source];
      right_pole[source]     = pole[source];
      left_weight[source]    = weight_z[source];
      right_weight[source]   = weight_z[source];
    end

    // Node at index node covers width 2 * span, the left member is the last live
    // lane and the right member the first
    for (int span = 1; span < K_MAX; span = span * 2) begin
      for (int node = 0; node < K_MAX; node = node + 2 * span) begin
        if (left_any[node+span]) begin
          left_position[node] = left_position[node+span];
          left_pole[node]     = left_pole[node+span];
          left_weight[node]   = left_weight[node+span];
        end
        if (!right_any[node]) begin
          right_position[node] = right_position[node+span];
          right_pole[node]     = right_pole[node+span];
          right_weight[node]   = right_weight[node+span];
        end
        left_any[node]  = left_any[node] || left_any[node+span];
        right_any[node] = right_any[node] || right_any[node+span];
      end
    end

    pair_i = left_any[0] ? left_position[0] : '0;
    pair_j = right_any[0] ? right_position[0] : '0;
    pole_i = left_any[0] ? left_pole[0] : pole[KIDX_W'(base)];
    pole_j = right_any[0] ? right_pole[0] : pole[KIDX_W'(base)];
    weight_i = left_any[0] ? left_weight[0] : weight_z[KIDX_W'(base)];
    weight_j = right_any[0] ? right_weight[0] : weight_z[KIDX_W'(base)];
    role_left = live_q && left_any[0] && right_any[0] && (pair_i == offset);
    role_right = live_q && left_any[0] && right_any[0] && (pair_j == offset);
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
