// FP32 operators of one D&C lane
//
// There is no reciprocal unit. The lanes never need a reciprocal in a cycle in
// which they divide, so they form 1/x as ONE/x on the divider, which gives the
// same correctly rounded result as the reciprocal operator.
module msv_dc_ops
  import msv_pkg::*;
  import msv_dc_pkg::*;
#(
    parameter int unsigned ADDERS = 4,
    parameter int unsigned MULTIPLIERS = 2
) (
    input  logic      clk,
    input  logic      rst_n,
    input  dc_op_t    add_op     [     ADDERS],
    input  dc_op_t    mul_op     [MULTIPLIERS],
    input  dc_op_t    div_op,
    input  dc_op_t    sqrt_op,
    output msv_fp32_t add_result [     ADDERS],
    output msv_fp32_t mul_result [MULTIPLIERS],
    output msv_fp32_t div_result,
    output msv_fp32_t sqrt_result
);

  for (genvar unit = 0; unit < ADDERS; unit++) begin : g_add
    logic out_valid_unused;  // results are taken by schedule, not by valid

    msv_fp_add u_add (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (add_op[unit].valid),
        .in_sub    (add_op[unit].sub),
        .in_a      (add_op[unit].a),
        .in_b      (add_op[unit].b),
        .out_valid (out_valid_unused),
        .out_result(add_result[unit])
    );
  end

  for (genvar unit = 0; unit < MULTIPLIERS; unit++) begin : g_mul
    logic out_valid_unused;  // results are taken by schedule, not by valid

    msv_fp_mul u_mul (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (mul_op[unit].valid),
        .in_a      (mul_op[unit].a),
        .in_b      (mul_op[unit].b),
        .out_valid (out_valid_unused),
        .out_result(mul_result[unit])
    );
  end

  logic unused_fields;
  assign unused_fields = ^{div_op.sub, sqrt_op.sub, sqrt_op.b};

  logic div_valid_unused;  // results are taken by schedule, not by valid
  logic sqrt_valid_unused;  // results are taken by schedule, not by valid

  msv_fp_div u_div (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (div_op.valid),
      .in_a      (div_op.a),
      .in_b      (div_op.b),
      .out_valid (div_valid_unused),
      .out_result(div_result)
  );

  msv_fp_sqrt u_sqrt (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (sqrt_op.valid),
      .in_a      (sqrt_op.a),
      .out_valid (sqrt_valid_unused),
      .out_result(sqrt_result)
  );

endmodule
