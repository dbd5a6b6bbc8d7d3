// Pairwise complex adder tree over K_MAX leaves.
// The leaves form one, two or four equal groups (in_group_log2), and out_sum[c] is the sum of
// group c, taken from the node that roots it. Group sums from the lower levels are delayed to the
// root's time, so the latency does not depend on the grouping.
module msv_ubuild_tree
  import msv_pkg::*;
#(
    parameter int unsigned LEAVES = K_MAX
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  logic       [       1:0] in_group_log2,
    input  msv_cfp32_t [LEAVES-1:0] in_leaf,
    output logic                    out_valid,
    output msv_cfp32_t [       3:0] out_sum
);

  localparam int unsigned LEVELS = $clog2(LEAVES);
  localparam int unsigned NODES = 2 * LEAVES - 1;
  localparam int unsigned GROUPS_MAX = 4;
  localparam int unsigned HALF_DELAY = LAT_ADD;
  localparam int unsigned QUARTER_DELAY = 2 * LAT_ADD;

  // Heap order, node i has children 2i+1 and 2i+2 and leaf k is node LEAVES-1+k
  msv_cfp32_t [NODES-1:0] node;
  logic [LEVELS:0] level_valid;

  function automatic int unsigned node_height(input int unsigned index);
    int unsigned depth;
    depth = 0;
    for (int unsigned step = 1; step <= LEVELS; step++) begin
      if (index + 1 >= (1 << step)) depth = step;
    end
    return LEVELS - depth;
  endfunction

  assign node[NODES-1:LEAVES-1] = in_leaf;
  assign level_valid[0] = in_valid;

  for (genvar index = 0; index < LEAVES - 1; index++) begin : g_node
    localparam int unsigned HEIGHT = node_height(index);

    // Only the leftmost node's re_valid is used, the others duplicate it
    /* verilator lint_off UNUSEDSIGNAL */
    logic re_valid;
    logic im_valid;
    /* verilator lint_on UNUSEDSIGNAL */

    msv_fp_add u_add_re (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (level_valid[HEIGHT-1]),
        .in_sub    (1'b0),
        .in_a      (node[2*index+1].re),
        .in_b      (node[2*index+2].re),
        .out_valid (re_valid),
        .out_result(node[index].re)
    );

    msv_fp_add u_add_im (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (level_valid[HEIGHT-1]),
        .in_sub    (1'b0),
        .in_a      (node[2*index+1].im),
        .in_b      (node[2*index+2].im),
        .out_valid (im_valid),
        .out_result(node[index].im)
    );

    // The leftmost node of each level carries the level's valid
    if (index == (1 << (LEVELS - HEIGHT)) - 1) begin : g_level_valid
      assign level_valid[HEIGHT] = re_valid;
    end
  end

  // Half and quarter sums held back to the root's time
  msv_cfp32_t [HALF_DELAY:1][1:0] half_sum;
  msv_cfp32_t [QUARTER_DELAY:1][GROUPS_MAX-1:0] quarter_sum;

  always_ff @(posedge clk) begin
    half_sum[1] <= node[2:1];
    quarter_sum[1] <= node[6:3];
    for (int stage = 2; stage <= HALF_DELAY; stage++) half_sum[stage] <= half_sum[stage-1];
    for (int stage = 2; stage <= QUARTER_DELAY; stage++) begin
      quarter_sum[stage] <= quarter_sum[stage-1];
    end
  end

  always_comb begin
    case (in_group_log2)
      2'd2: out_sum = quarter_sum[QUARTER_DELAY];
      2'd1: out_sum = {half_sum[HALF_DELAY], half_sum[HALF_DELAY]};
      default: out_sum = {GROUPS_MAX{node[0]}};
    endcase
  end

  assign out_valid = level_valid[LEVELS];

  if (LEVELS < 2) begin : g_size_check
    $error("msv_ubuild_tree needs at least four leaves");
  end

endmodule
