// Scalar chain of a Householder step: the leading magnitude and phase, alpha, beta
// from the norm sum, the lead entry of u, the running phase delta, and the two
// multiplies by beta and by the correction scale. Every result is held in a register
// for the rest of the step and each operation starts from its input's valid, except
// the products with alpha, which the controller starts at a fixed cycle.
module msv_hh_scalar
  import msv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Norm results and the lead entry of x
    input logic       lead_norm_valid,
    input msv_fp32_t  lead_norm,
    input logic       norm_sum_valid,
    input msv_fp32_t  norm_sum,
    input msv_cfp32_t lead_x,

    // Fixed-cycle start of the products with alpha
    input logic chain_start,
    input logic delta_init,

    output logic       alpha_valid,
    output msv_fp32_t  alpha,
    output logic       zero_column,
    output logic       lead_u_valid,
    output msv_cfp32_t lead_u,
    output msv_fp32_t  beta,
    output msv_cfp32_t delta,

    // Product y * beta, one a cycle
    input  logic       product_valid,
    input  msv_cfp32_t product_in,
    output logic       product_out_valid,
    output msv_cfp32_t product_out,

    // Correction scale kk = q.re * beta / 2
    input  logic      corr_valid,
    input  msv_fp32_t corr_in,
    output logic      corr_out_valid,
    output msv_fp32_t corr_out
);

  localparam msv_fp32_t FP32_HALF = 32'h3f00_0000;
  localparam msv_cfp32_t CFP32_ZERO = '0;
  localparam msv_cfp32_t CFP32_ONE = '{re: FP32_ONE, im: FP32_ZERO};

  // Magnitude and phase of the lead entry
  logic       magnitude_valid;
  msv_fp32_t  magnitude;
  logic       inverse_valid;
  msv_fp32_t  inverse;
  logic       phase_valid;
  msv_fp32_t  phase_re;
  msv_fp32_t  phase_im;

  msv_fp32_t  magnitude_q;
  logic       magnitude_zero_q;
  msv_cfp32_t phase_q;

  msv_fp_sqrt u_lead_sqrt (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (lead_norm_valid),
      .in_a      (lead_norm),
      .out_valid (magnitude_valid),
      .out_result(magnitude)
  );

  always_ff @(posedge clk) begin
    if (magnitude_valid) begin
      magnitude_q      <= magnitude;
      magnitude_zero_q <= fp32_is_zero(magnitude);
    end
  end

  msv_fp_recip u_lead_recip (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (magnitude_valid),
      .in_a      (magnitude),
      .out_valid (inverse_valid),
      .out_result(inverse)
  );

  msv_fp_mul u_phase_re (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (inverse_valid),
      .in_a      (lead_x.re),
      .in_b      (inverse),
      .out_valid (phase_valid),
      .out_result(phase_re)
  );

  // Its partner operator of the same launch carries the valid
  /* verilator lint_off PINCONNECTEMPTY */
  msv_fp_mul u_phase_im (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (inverse_valid),
      .in_a      (lead_x.im),
      .in_b      (inverse),
      .out_valid (),
      .out_result(phase_im)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A zero lead entry takes phase 1
  always_ff @(posedge clk) begin
    if (phase_valid) begin
      phase_q <= magnitude_zero_q ? CFP32_ONE : '{re: phase_re, im: phase_im};
    end
  end

  // Norm sum and alpha
  msv_fp32_t norm_sum_q;
  logic      zero_q;
  msv_fp32_t alpha_q;

  always_ff @(posedge clk) begin
    if (norm_sum_valid) begin
      norm_sum_q <= norm_sum;
      zero_q     <= fp32_is_zero(norm_sum);
    end
  end

  msv_fp_sqrt u_alpha_sqrt (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (norm_sum_valid),
      .in_a      (norm_sum),
      .out_valid (alpha_valid),
      .out_result(alpha)
  );

  always_ff @(posedge clk) begin
    if (alpha_valid) begin
      alpha_q <= alpha;
    end
  end

  assign zero_column = zero_q;

  // Products with alpha
  logic      product_alpha_valid;
  msv_fp32_t alpha_magnitude;
  msv_fp32_t shift_re;
  msv_fp32_t shift_im;

  msv_fp_mul u_cross (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (chain_start),
      .in_a      (alpha_q),
      .in_b      (magnitude_q),
      .out_valid (product_alpha_valid),
      .out_result(alpha_magnitude)
  );

  // Its partner operator of the same launch carries the valid
  /* verilator lint_off PINCONNECTEMPTY */
  msv_fp_mul u_shift_re (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (chain_start),
      .in_a      (phase_q.re),
      .in_b      (alpha_q),
      .out_valid (),
      .out_result(shift_re)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Its partner operator of the same launch carries the valid
  /* verilator lint_off PINCONNECTEMPTY */
  msv_fp_mul u_shift_im (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (chain_start),
      .in_a      (phase_q.im),
      .in_b      (alpha_q),
      .out_valid (),
      .out_result(shift_im)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Denominator and lead entry of u
  logic      denominator_valid;
  msv_fp32_t denominator;

  msv_fp_add u_denominator (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (product_alpha_valid),
      .in_sub    (1'b0),
      .in_a      (norm_sum_q),
      .in_b      (alpha_magnitude),
      .out_valid (denominator_valid),
      .out_result(denominator)
  );

  // Its partner operator of the same launch carries the valid
  /* verilator lint_off PINCONNECTEMPTY */
  msv_fp_add u_lead_re (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (product_alpha_valid),
      .in_sub    (1'b0),
      .in_a      (lead_x.re),
      .in_b      (shift_re),
      .out_valid (),
      .out_result(lead_u.re)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Its partner operator of the same launch carries the valid
  /* verilator lint_off PINCONNECTEMPTY */
  msv_fp_add u_lead_im (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (product_alpha_valid),
      .in_sub    (1'b0),
      .in_a      (lead_x.im),
      .in_b      (shift_im),
      .out_valid (),
      .out_result(lead_u.im)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign lead_u_valid = denominator_valid;

  // beta and beta / 2
  logic      beta_raw_valid;
  msv_fp32_t beta_raw;
  msv_fp32_t beta_now;
  msv_fp32_t beta_q;
  logic      half_valid;
  msv_fp32_t half;
  msv_fp32_t half_q;

  msv_fp_recip u_beta_recip (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (denominator_valid),
      .in_a      (denominator),
      .out_valid (beta_raw_valid),
      .out_result(beta_raw)
  );

  assign beta_now = zero_q ? FP32_ZERO : beta_raw;

  always_ff @(posedge clk) begin
    if (beta_raw_valid) begin
      beta_q <= beta_now;
    end
  end

  msv_fp_mul u_half (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (beta_raw_valid),
      .in_a      (beta_now),
      .in_b      (FP32_HALF),
      .out_valid (half_valid),
      .out_result(half)
  );

  always_ff @(posedge clk) begin
    if (half_valid) begin
      half_q <= half;
    end
  end

  assign beta = beta_q;

  // Running phase, delta_{k+1} = delta_k * -ph_k
  logic       delta_valid;
  msv_cfp32_t delta_next;
  msv_cfp32_t delta_q;

  msv_fp_cmac u_delta (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (chain_start),
      .in_acc    (CFP32_ZERO),
      .in_a      (delta_q),
      .in_b      ('{re: fp32_neg(phase_q.re), im: fp32_neg(phase_q.im)}),
      .in_conj_b (1'b0),
      .in_sub    (1'b0),
      .out_valid (delta_valid),
      .out_result(delta_next)
  );

  always_ff @(posedge clk) begin
    if (delta_init) begin
      delta_q <= CFP32_ONE;
    end else if (delta_valid) begin
      delta_q <= delta_next;
    end
  end

  assign delta = delta_q;

  // p_t = beta * y_t
  msv_fp_mul u_product_re (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (product_valid),
      .in_a      (product_in.re),
      .in_b      (beta_q),
      .out_valid (product_out_valid),
      .out_result(product_out.re)
  );

  // Its partner operator of the same launch carries the valid
  /* verilator lint_off PINCONNECTEMPTY */
  msv_fp_mul u_product_im (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (product_valid),
      .in_a      (product_in.im),
      .in_b      (beta_q),
      .out_valid (),
      .out_result(product_out.im)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // kk = q.re * beta / 2
  msv_fp_mul u_corr (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (corr_valid),
      .in_a      (corr_in),
      .in_b      (half_q),
      .out_valid (corr_out_valid),
      .out_result(corr_out)
  );

endmodule
