// Pairwise complex adder tree over K_MAX leaves
module msv_ubuild_tree
  import msv_pkg::*;
#(
    parameter int unsigned LEAVES = K_MAX
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  msv_cfp32_t [LEAVES-1:0] in_leaf,
    output logic                    out_valid,
    output msv_cfp32_t              out_sum
);

  localparam int unsigned LEVELS = $clog2(LEAVES);
  localparam int unsigned NODES = 2 * LEAVES - 1;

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

  assign out_valid = level_valid[LEVELS];
  assign out_sum   = node[0];

endmodule
