// Merge lane select checker: the close-pole pair, a permutation source and one rotation per
// undo group
module msv_dcvec_select_chk
  import msv_pkg::*;
  import msv_dc_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input dc_ctrl_t              ctrl,
    input logic      [  K_W-1:0] base,
    input logic      [POS_W-1:0] offset,
    input logic      [  K_W-1:0] size,
    input logic                  active,
    input logic                  live     [K_MAX],
    input msv_fp32_t             pole     [K_MAX],
    input msv_fp32_t             weight_z [K_MAX],
    input dc_rot_t               rotation [K_MAX],
    input logic      [POS_W-1:0] pair_i,
    input logic      [POS_W-1:0] pair_j,
    input msv_fp32_t             pole_i,
    input msv_fp32_t             pole_j,
    input msv_fp32_t             weight_i,
    input msv_fp32_t             weight_j,
    input logic                  undo_slot,
    input logic                  undo_hit,
    input logic      [POS_W-1:0] undo_pos,
    input logic                  perm_hit
);

  logic [K_MAX-1:0] undo_match;
  logic [POS_W-1:0] expected_i;
  logic [POS_W-1:0] expected_j;
  logic reset_seen;
  logic unused_fields;

  assign unused_fields = ^{ctrl.last, ctrl.k, base};

  // The lane reset comes from the synchronizer, whose output is random until its first clock
  // edge under reset, so the checks wait for a clock with reset low
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // Rotations of the current tree step in the current undo group
  always_comb begin
    logic [K_W-1:0] group_base;
    group_base = K_W'(ctrl.sub >> 1) << (ctrl.tree + LEVEL_W'(1));
    undo_match = '0;
    for (int position = 0; position < K_MAX; position++) begin
      undo_match[position] = (K_W'(position) >= group_base) &&
          (K_W'(position) < group_base + (K_W'(1) << ctrl.tree)) &&
          rotation[KIDX_W'(base)|KIDX_W'(position)].valid &&
          (rotation[KIDX_W'(base)|KIDX_W'(position)].tree == ctrl.tree);
    end
  end

  // Close-pole pair of this position, formed from the current tree step: the last live
  // position of the left half of its group and the first of the right half, position 0
  // where a half has none
  always_comb begin
    logic [K_W-1:0] group;
    logic [K_W-1:0] group_base;
    logic [K_W-1:0] half_start;
    logic right_found;
    group = K_W'(2) << ctrl.tree;
    group_base = K_W'(offset) & ~(group - K_W'(1));
    half_start = group_base + (group >> 1);
    expected_i = '0;
    expected_j = '0;
    right_found = 1'b0;
    for (int position = 0; position < K_MAX; position++) begin
      if ((K_W'(position) < size) && live[KIDX_W'(base)|KIDX_W'(position)]) begin
        if ((K_W'(position) >= group_base) && (K_W'(position) < half_start)) begin
          expected_i = POS_W'(position);
        end
        if ((K_W'(position) >= half_start) && (K_W'(position) < group_base + group) &&
            !right_found) begin
          expected_j  = POS_W'(position);
          right_found = 1'b1;
        end
      end
    end
  end

  a_pair_pick :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (ctrl.phase == PH_DEFL) && (ctrl.tree < ctrl.level) && (ctrl.sub == STEP_W'(0)) && active |->
      (pair_i == expected_i) && (pair_j == expected_j) &&
      (pole_i == pole[KIDX_W'(base)|KIDX_W'(expected_i)]) &&
      (pole_j == pole[KIDX_W'(base)|KIDX_W'(expected_j)]) &&
      (weight_i == weight_z[KIDX_W'(base)|KIDX_W'(expected_i)]) &&
      (weight_j == weight_z[KIDX_W'(base)|KIDX_W'(expected_j)]))
  else
    $error("%m: pair %0d, %0d picked, %0d, %0d expected", pair_i, pair_j, expected_i, expected_j);

  // The select finds the source lane of the one-cycle permutation
  a_sort_source_found :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (ctrl.phase == PH_SORT) && (ctrl.step == STEP_W'(1) << ctrl.level) && active |-> perm_hit)
  else $error("%m: no source lane for the permutation");

  // The OR select of the undo needs at most one rotation per group
  a_undo_group_single :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (ctrl.phase == PH_UNDO) && undo_slot && active |-> $onehot0(
      undo_match
  ))
  else $error("%m: undo group at tree step %0d has rotations %b", ctrl.tree, undo_match);

  a_undo_pos_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (ctrl.phase == PH_UNDO) && undo_slot && undo_hit && active |->
      undo_match[undo_pos])
  else $error("%m: undo picked position %0d", undo_pos);

endmodule

// Bound to the select rather than the lane, because the lanes are hierarchical blocks in the
// testbench library and Verilator also applies a bind to a block's port stub
bind msv_dcvec_select msv_dcvec_select_chk u_dcvec_select_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .ctrl     (ctrl),
    .base     (base),
    .offset   (offset),
    .size     (size),
    .active   (active),
    .live     (live),
    .pole     (pole),
    .weight_z (weight_z),
    .rotation (rotation),
    .pair_i   (pair_i),
    .pair_j   (pair_j),
    .pole_i   (pole_i),
    .pole_j   (pole_j),
    .weight_i (weight_i),
    .weight_j (weight_j),
    .undo_slot(undo_slot),
    .undo_hit (undo_hit),
    .undo_pos (undo_pos),
    .perm_hit (perm_hit)
);
