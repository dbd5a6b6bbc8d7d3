// Merge lane checker: single sources and single writes of the overlapped passes, used Q reads
module msv_dcvec_lane_chk
  import msv_pkg::*;
  import msv_dc_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input dc_ctrl_t              ctrl,
    input logic     [KIDX_W-1:0] lane,
    input logic     [   K_W-1:0] base,
    input logic     [ POS_W-1:0] offset,
    input logic     [   K_W-1:0] size,
    input logic     [   K_W-1:0] half,
    input logic                  active,
    input logic     [ POS_W-1:0] rank        [K_MAX],
    input logic                  q_row_done,
    input logic                  q_right_done,
    input logic                  u_write_i,
    input logic                  u_write_j,
    input logic                  q_read,
    input logic                  mm_issue,
    input logic     [ POS_W-1:0] mm_col
);

  logic [K_MAX-1:0] rank_match;
  logic mm_takes_own;
  logic reset_seen;
  logic unused_fields;

  assign unused_fields = ^{ctrl.sub, ctrl.tree, ctrl.last, base, half};

  // The lane reset comes from the synchronizer, whose output is random until its first clock
  // edge under reset, so the checks wait for a clock with reset low
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // Lanes of the block that hold this position's rank
  always_comb begin
    rank_match = '0;
    for (int source = 0; source < K_MAX; source++) begin
      rank_match[source] = (K_W'(source) < size) && (rank[KIDX_W'(base)|KIDX_W'(source)] == offset);
    end
  end

  // The one-cycle permutation needs exactly one source lane
  a_sort_source_single :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (ctrl.phase == PH_SORT) && (ctrl.step == STEP_W'(1) << ctrl.level) && active |->
      $onehot(
      rank_match
  ))
  else $error("%m: position %0d has source lanes %b", offset, rank_match);

  // Q and U have one write port each
  a_q_write_single :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(q_row_done && q_right_done))
  else $error("%m: two merge multiply rows written in one cycle");

  a_u_write_single :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(u_write_i && u_write_j))
  else $error("%m: two undo rows written in one cycle");

  // Every lane of the block issues the same column, so this lane's word read in the merge
  // multiply is taken exactly if this lane's own issue selects it, on the left half or on a
  // right half that has the column
  assign mm_takes_own = mm_issue && active &&
      ((KIDX_W'(base) + KIDX_W'(mm_col) == lane) ||
       ((KIDX_W'(base) + KIDX_W'(half) + KIDX_W'(mm_col) == lane) &&
        (half + K_W'(mm_col) < size)));

  a_q_read_used_sort :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (ctrl.phase == PH_SORT) && q_read |-> active)
  else $error("%m: Q read in the sort by a lane outside the job");

  a_q_read_used_merge :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (ctrl.phase == PH_MMUL) && q_read |-> mm_takes_own)
  else $error("%m: Q read in the merge multiply whose word is not taken");

  a_q_read_used_out :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (ctrl.phase == PH_OUT) && q_read |-> (K_W'(lane) < ctrl.k))
  else $error("%m: Q read in the result write by lane %0d of a job of %0d", lane, ctrl.k);

endmodule

// Bound to the lane RAM rather than the lane, because the lanes are hierarchical blocks in the
// testbench library and Verilator also applies a bind to a block's port stub, where the lane's
// own signals do not exist. The checks on the lane's select outputs are in msv_dcvec_select_chk.
bind msv_dcvec_ram msv_dcvec_lane_chk u_dcvec_lane_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .ctrl        (ctrl),
    .lane        (lane),
    .base        (base),
    .offset      (offset),
    .size        (size),
    .half        (half),
    .active      (active),
    .rank        (rank),
    .q_row_done  (mm_left_done),
    .q_right_done(mm_right_done),
    .u_write_i   (undo_i_valid),
    .u_write_j   (undo_j_valid),
    .q_read      (q_rd_en),
    .mm_issue    (mm_issue),
    .mm_col      (mm_col)
);
