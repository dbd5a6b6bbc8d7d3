// D&C lane decode checker: what is registered a cycle early is formed from the current state
module msv_dc_decode_chk
  import msv_pkg::*;
  import msv_dc_pkg::*;
#(
    parameter bit CHECK_VEC = 1'b0
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic      [KIDX_W-1:0] lane,
    input dc_ahead_t              ahead,
    input logic      [STEP_W-1:0] block,
    input logic      [   K_W-1:0] base,
    input logic      [ POS_W-1:0] offset,
    input logic      [   K_W-1:0] size,
    input logic                   active,
    input logic      [ K_MAX-1:0] pair_left,
    input logic      [ K_MAX-1:0] pair_right,
    input logic                   mm_own_col,
    input logic                   out_lane
);

  logic [K_W-1:0] expected_base;
  logic [POS_W-1:0] expected_offset;
  logic [K_W-1:0] expected_size;
  logic [K_W-1:0] expected_half;
  logic expected_merged;
  logic expected_active;
  logic [K_MAX-1:0] expected_left;
  logic [K_MAX-1:0] expected_right;
  logic [POS_W-1:0] expected_column;
  logic [POS_W-1:0] expected_child;
  dc_ahead_t ctrl;
  logic reset_seen;
  logic loaded;

  logic unused_fields;
  assign unused_fields = ^{ctrl.phase, ctrl.sub, expected_merged};

  msv_dc_geom u_geom (
      .lane  (lane),
      .level (ctrl.level),
      .k     (ctrl.k),
      .base  (expected_base),
      .offset(expected_offset),
      .size  (expected_size),
      .half  (expected_half),
      .merged(expected_merged),
      .active(expected_active)
  );

  // Sequencer state of this cycle. The engine checker holds the lookahead to the next
  // cycle's state, so the registered lookahead stands for the lane's ctrl.
  always @(posedge clk) ctrl <= ahead;

  // The lane reset comes from the synchronizer, whose output is random until its first clock
  // edge under reset, so the checks wait for a clock with reset low. The decode registers load
  // on the first clock after reset, and base resets to 0 rather than to the lane index, so the
  // checks start a cycle later.
  initial begin
    reset_seen = 1'b0;
    loaded     = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    loaded <= rst_n && reset_seen;
  end

  a_geometry :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) loaded |->
      (block == (STEP_W'(1) << ctrl.level)) && (base == expected_base) &&
      (offset == expected_offset) && (size == expected_size) && (active == expected_active))
  else
    $error(
        "%m: lane geometry at level %0d k %0d is block %0d base %0d size %0d, expected %0d %0d %0d",
        ctrl.level,
        ctrl.k,
        block,
        base,
        size,
        STEP_W'(1) << ctrl.level,
        expected_base,
        expected_size
    );

  // Lanes of the two halves of the tree group at the current tree step, by position
  always_comb begin
    logic [K_W-1:0] group;
    logic [K_W-1:0] group_base;
    group          = K_W'(2) << ctrl.tree;
    group_base     = K_W'(expected_offset) & ~(group - K_W'(1));
    expected_left  = '0;
    expected_right = '0;
    for (int position = 0; position < K_MAX; position++) begin
      if (K_W'(position) < expected_size) begin
        if ((K_W'(position) >= group_base) && (K_W'(position) < group_base + (group >> 1))) begin
          expected_left[KIDX_W'(expected_base+K_W'(position))] = 1'b1;
        end
        if ((K_W'(position) >= group_base + (group >> 1)) &&
            (K_W'(position) < group_base + group)) begin
          expected_right[KIDX_W'(expected_base+K_W'(position))] = 1'b1;
        end
      end
    end
  end

  // Merge multiply column against the position in the lane's own child
  assign expected_column = POS_W'(ctrl.step & (((STEP_W'(1) << ctrl.level) >> 1) - STEP_W'(1)));
  assign expected_child = (K_W'(expected_offset) < expected_half) ? expected_offset :
      POS_W'(K_W'(expected_offset) - expected_half);

  if (CHECK_VEC) begin : g_vec
    a_pair_window :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) loaded |->
        (pair_left == expected_left) && (pair_right == expected_right))
    else
      $error(
          "%m: pair window at tree step %0d is %b %b, expected %b %b",
          ctrl.tree,
          pair_left,
          pair_right,
          expected_left,
          expected_right
      );

    a_q_read_decode :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) loaded |->
        (mm_own_col == (expected_active && (expected_column == expected_child))) &&
        (out_lane == (K_W'(lane) < ctrl.k)))
    else
      $error(
          "%m: Q read decode at step %0d level %0d k %0d is %b %b",
          ctrl.step,
          ctrl.level,
          ctrl.k,
          mm_own_col,
          out_lane
      );
  end else begin : g_sec
    logic unused_vec;
    assign unused_vec = ^{
      pair_left, pair_right, mm_own_col, out_lane, expected_left, expected_right, expected_column,
      expected_child
    };
  end

endmodule

// Bound to the lane decode modules rather than the lanes, because the lanes are hierarchical
// blocks in the testbench library and Verilator also applies a bind to a block's port stub
bind msv_dcsec_decode msv_dc_decode_chk u_dc_decode_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .lane      (lane),
    .ahead     (ahead),
    .block     (block),
    .base      (base),
    .offset    (offset),
    .size      (size),
    .active    (active),
    .pair_left ('0),
    .pair_right('0),
    .mm_own_col(1'b0),
    .out_lane  (1'b0)
);

bind msv_dcvec_decode msv_dc_decode_chk #(
    .CHECK_VEC(1'b1)
) u_dc_decode_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .lane      (lane),
    .ahead     (ahead),
    .block     (block),
    .base      (base),
    .offset    (offset),
    .size      (size),
    .active    (active),
    .pair_left (decode.pair_left),
    .pair_right(decode.pair_right),
    .mm_own_col(decode.mm_own_col),
    .out_lane  (decode.out_lane)
);
