// FP32 multiply, two stages
//
// The first stage forms the full 48-bit significand significand and the exponent
// sum. The second stage normalizes by at most one place and rounds.
module msv_fp_mul
  import msv_pkg::*;
  import msv_fp_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      in_valid,
    input  msv_fp32_t in_a,
    input  msv_fp32_t in_b,
    output logic      out_valid,
    output msv_fp32_t out_result
);

  localparam int unsigned PRODUCT_W = 2 * MANT_W;

  typedef struct packed {
    logic                 sign;
    msv_fp_exp_t          exp;
    logic [PRODUCT_W-1:0] significand;
    logic                 is_zero;
    logic                 is_nan;
    logic                 is_inf;
  } mul_stage_t;

  msv_fp_unpacked_t a_fields;
  msv_fp_unpacked_t b_fields;
  mul_stage_t stage_d;
  mul_stage_t stage_s1;
  logic valid_s1;

  logic [MANT_W-1:0] mant;
  logic round_bit;
  logic sticky;
  msv_fp_exp_t norm_exp;
  msv_fp32_t result;

  // Product and special cases
  always_comb begin
    a_fields = fp_unpack(in_a);
    b_fields = fp_unpack(in_b);
    stage_d.sign = a_fields.sign ^ b_fields.sign;
    stage_d.exp = msv_fp_exp_t'(a_fields.exp) + msv_fp_exp_t'(b_fields.exp)
        - msv_fp_exp_t'(EXP_BIAS);
    stage_d.significand = a_fields.mant * b_fields.mant;
    stage_d.is_zero = a_fields.is_zero || b_fields.is_zero;
    stage_d.is_inf = a_fields.is_inf || b_fields.is_inf;
    stage_d.is_nan = a_fields.is_nan || b_fields.is_nan
        || (a_fields.is_inf && b_fields.is_zero) || (a_fields.is_zero && b_fields.is_inf);
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      stage_s1 <= stage_d;
    end
  end

  // Normalize
  always_comb begin
    if (stage_s1.significand[PRODUCT_W-1]) begin
      mant = stage_s1.significand[PRODUCT_W-1-:MANT_W];
      round_bit = stage_s1.significand[MANT_W-1];
      sticky = |stage_s1.significand[MANT_W-2:0];
      norm_exp = stage_s1.exp + msv_fp_exp_t'(1);
    end else begin
      mant = stage_s1.significand[PRODUCT_W-2-:MANT_W];
      round_bit = stage_s1.significand[MANT_W-2];
      sticky = |stage_s1.significand[MANT_W-3:0];
      norm_exp = stage_s1.exp;
    end
  end

  // Round and select
  always_comb begin
    if (stage_s1.is_nan) begin
      result = FP32_QNAN;
    end else if (stage_s1.is_inf) begin
      result = {stage_s1.sign, FP32_INF[30:0]};
    end else if (stage_s1.is_zero) begin
      result = {stage_s1.sign, 31'd0};
    end else begin
      result = fp_round(stage_s1.sign, norm_exp, mant, round_bit, sticky);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      out_result <= result;
    end
  end

  // Valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      valid_s1  <= in_valid;
      out_valid <= valid_s1;
    end
  end

endmodule
