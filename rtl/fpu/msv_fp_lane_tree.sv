// Pairwise complex adder tree over the lanes, with a result tap after any level.
// A node whose right child starts at lane K or above must pass its left child on. We add -0
// there instead of muxing a delayed copy, because x + (-0) returns every operator result
// unchanged, both zeros included.
module msv_fp_lane_tree
  import msv_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic       [                    K_W-1:0] job_k,
    input  logic       [$clog2($clog2(LANES)+1)-1:0] levels,
    input  logic                                     in_valid,
    input  msv_cfp32_t [                  LANES-1:0] in_leaf,
    output logic                                     out_valid,
    output msv_cfp32_t                               out_sum
);

  localparam int unsigned LEVELS = $clog2(LANES);
  localparam msv_fp32_t FP32_NEG_ZERO = 32'h8000_0000;

  logic       [LEVELS:0]            level_valid;
  msv_cfp32_t [LEVELS:0][LANES-1:0] level_sum;

  assign level_valid[0] = in_valid;
  assign level_sum[0]   = in_leaf;

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned NODES = LANES >> (level + 1);
    logic node_valid;

    for (genvar node = 0; node < NODES; node++) begin : g_node
      localparam int unsigned RIGHT_LANE = (2 * node + 1) << level;
      logic       pass_left;
      msv_cfp32_t right;
      // Node 0 carries the valid of the level
      /* verilator lint_off UNUSEDSIGNAL */
      logic       node_valid_node;
      /* verilator lint_on UNUSEDSIGNAL */

      assign pass_left = ({1'b0, job_k} <= (K_W + 1)'(RIGHT_LANE));
      assign right.re  = pass_left ? FP32_NEG_ZERO : level_sum[level][2*node+1].re;
      assign right.im  = pass_left ? FP32_NEG_ZERO : level_sum[level][2*node+1].im;

      msv_fp_add u_add_re (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  (level_valid[level]),
          .in_sub    (1'b0),
          .in_a      (level_sum[level][2*node].re),
          .in_b      (right.re),
          .out_valid (node_valid_node),
          .out_result(level_sum[level+1][node].re)
      );

      /* verilator lint_off PINCONNECTEMPTY */
      msv_fp_add u_add_im (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  (level_valid[level]),
          .in_sub    (1'b0),
          .in_a      (level_sum[level][2*node].im),
          .in_b      (right.im),
          .out_valid (),
          .out_result(level_sum[level+1][node].im)
      );
      /* verilator lint_on PINCONNECTEMPTY */

      if (node == 0) begin : g_valid
        assign node_valid = node_valid_node;
      end
    end

    assign level_valid[level+1] = node_valid;

    for (genvar lane = NODES; lane < LANES; lane++) begin : g_unused
      assign level_sum[level+1][lane] = '0;
    end
  end

  // Levels above ceil(log2 K) only pass node 0 on
  assign out_valid = level_valid[levels];
  assign out_sum   = level_sum[levels][0];

endmodule
