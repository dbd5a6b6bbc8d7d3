// Singular values, truncation and reciprocals of the sorted eigenvalues.
// The T selected values stream through one square root and one reciprocal, one a cycle.
// The threshold is formed from sigma_0 as it leaves the square root, well before the first
// reciprocal comes out, so every cut decision sees it.
module msv_back_sigma
  import msv_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_start,
    input  logic          [   K_W-1:0] in_t,
    input  msv_fp32_t                  in_trunc_frac,
    input  msv_fp32_row_t              in_lambda,
    output logic                       out_valid,
    output logic          [KIDX_W-1:0] out_col,
    output logic                       out_kept,
    output msv_fp32_t                  out_sigma,
    output msv_fp32_t                  out_inv
);

  localparam int unsigned RECIP_DELAY = LAT_RECIP;
  localparam int unsigned COUNT_W = K_W;

  logic                        issue_active;
  logic      [    COUNT_W-1:0] issue_count;
  logic                        issue_valid;
  logic                        issue_last;
  msv_fp32_t                   issue_lambda;

  logic                        sqrt_valid;
  msv_fp32_t                   sqrt_sigma;
  logic                        sqrt_first;
  logic      [   LAT_SQRT-1:0] sqrt_first_pipe;

  logic                        thr_valid;
  msv_fp32_t                   thr_value;
  msv_fp32_t                   thr_q;

  logic                        recip_valid;
  msv_fp32_t                   recip_inv;
  msv_fp32_t [RECIP_DELAY-1:0] sigma_pipe;

  logic                        cut;
  logic      [     KIDX_W-1:0] col_next;
  logic      [     KIDX_W-1:0] col_q;

  // Issue one lambda a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active <= 1'b0;
      issue_count  <= '0;
    end else if (in_start) begin
      issue_active <= 1'b1;
      issue_count  <= '0;
    end else if (issue_active) begin
      issue_count <= issue_count + 1'b1;
      if (issue_last) issue_active <= 1'b0;
    end
  end

  assign issue_valid  = issue_active;
  assign issue_last   = (issue_count + 1'b1 == COUNT_W'(in_t));
  assign issue_lambda = in_lambda[issue_count[KIDX_W-1:0]];

  msv_fp_sqrt u_sqrt (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (issue_valid),
      .in_a      (issue_lambda),
      .out_valid (sqrt_valid),
      .out_result(sqrt_sigma)
  );

  // First-value flag beside the square root
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sqrt_first_pipe <= '0;
    else sqrt_first_pipe <= {sqrt_first_pipe[LAT_SQRT-2:0], issue_valid && (issue_count == '0)};
  end
  assign sqrt_first = sqrt_first_pipe[LAT_SQRT-1];

  // Threshold
  msv_fp_mul u_thr (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (sqrt_valid && sqrt_first),
      .in_a      (in_trunc_frac),
      .in_b      (sqrt_sigma),
      .out_valid (thr_valid),
      .out_result(thr_value)
  );

  always_ff @(posedge clk) begin
    if (thr_valid) thr_q <= thr_value;
  end

  msv_fp_recip u_recip (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (sqrt_valid),
      .in_a      (sqrt_sigma),
      .out_valid (recip_valid),
      .out_result(recip_inv)
  );

  always_ff @(posedge clk) begin
    sigma_pipe <= {sigma_pipe[RECIP_DELAY-2:0], sqrt_sigma};
  end

  // Cut and write
  assign cut = fp32_is_zero(
      sigma_pipe[RECIP_DELAY-1]
  ) || (!fp32_is_nan(
      thr_q
  ) && fp32_lt(
      sigma_pipe[RECIP_DELAY-1], thr_q
  ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      col_next  <= '0;
      col_q     <= '0;
    end else begin
      out_valid <= recip_valid;
      if (recip_valid) begin
        col_q    <= col_next;
        col_next <= col_next + 1'b1;
      end else begin
        col_next <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (recip_valid) begin
      out_kept  <= !cut;
      out_sigma <= cut ? FP32_ZERO : sigma_pipe[RECIP_DELAY-1];
      out_inv   <= cut ? FP32_ZERO : recip_inv;
    end
  end

  assign out_col = col_q;

endmodule
