// FP32 reciprocal, the divider with a constant dividend of one
module msv_fp_recip
  import msv_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      in_valid,
    input  msv_fp32_t in_a,
    output logic      out_valid,
    output msv_fp32_t out_result
);

  msv_fp_div u_div (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_a      (FP32_ONE),
      .in_b      (in_a),
      .out_valid (out_valid),
      .out_result(out_result)
  );

endmodule
