// One row lane of the reflector pipeline.
// The lane forms its leaf conj-product with the current reflector entry and, once the
// scaled column sum h comes back, subtracts u_k[r] h from its Y entry. Y waits for h in a
// delay line, and the reflector entry is copied from the leaf stage to the update stage when
// the first column of a pass gets there, so two reflectors can be in flight at once.
module msv_back_lane
  import msv_pkg::*;
#(
    parameter int unsigned Y_DELAY = 18,
    parameter int unsigned TAP_W   = 5
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   u_load_valid,
    input  msv_cfp32_t             u_load_data,
    input  logic                   u_leaf_take,
    input  logic                   u_update_take,
    input  logic                   leaf_valid,
    input  msv_cfp32_t             leaf_y,
    input  logic                   leaf_keep,
    input  logic                   update_valid,
    input  logic       [TAP_W-1:0] update_tap,
    input  msv_cfp32_t             update_h,
    output msv_cfp32_t             out_leaf,
    output msv_cfp32_t             out_y
);

  msv_cfp32_t               u_next;
  msv_cfp32_t               u_leaf;
  msv_cfp32_t               u_update;
  msv_cfp32_t [Y_DELAY-1:0] y_pipe;
  msv_cfp32_t               product;

  // Reflector entry, loaded ahead and moved down the pipeline
  always_ff @(posedge clk) begin
    if (u_load_valid) u_next <= u_load_data;
    if (u_leaf_take) u_leaf <= u_next;
    if (u_update_take) u_update <= u_leaf;
  end

  // msv_back tracks every column in its own pipeline, so the operator valids go unused
  /* verilator lint_off PINCONNECTEMPTY */

  // Leaf conj(u) Y
  msv_fp_cmac u_leaf_mul (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (leaf_valid),
      .in_acc    ('0),
      .in_a      (leaf_y),
      .in_b      (u_leaf),
      .in_conj_b (1'b1),
      .in_sub    (1'b0),
      .out_valid (),
      .out_result(product)
  );

  assign out_leaf = leaf_keep ? product : '0;

  // Y waits for h, for as long as the job's tree takes
  always_ff @(posedge clk) begin
    y_pipe <= {y_pipe[Y_DELAY-2:0], leaf_y};
  end

  // Update Y - u h
  msv_fp_cmac u_update_mac (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (update_valid),
      .in_acc    (y_pipe[update_tap]),
      .in_a      (u_update),
      .in_b      (update_h),
      .in_conj_b (1'b0),
      .in_sub    (1'b1),
      .out_valid (),
      .out_result(out_y)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
