// Divider, reciprocal and square root side by side for the C++ sweep
module tb_fpu_sweep
  import msv_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      in_valid,
    input  msv_fp32_t in_a,
    input  msv_fp32_t in_b,
    input  msv_fp32_t in_root,
    output logic      div_valid,
    output msv_fp32_t div_result,
    output logic      recip_valid,
    output msv_fp32_t recip_result,
    output logic      sqrt_valid,
    output msv_fp32_t sqrt_result
);

  msv_fp_div u_div (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_a      (in_a),
      .in_b      (in_b),
      .out_valid (div_valid),
      .out_result(div_result)
  );

  msv_fp_recip u_recip (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_a      (in_b),
      .out_valid (recip_valid),
      .out_result(recip_result)
  );

  msv_fp_sqrt u_sqrt (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_a      (in_root),
      .out_valid (sqrt_valid),
      .out_result(sqrt_result)
  );

endmodule
