// FP32 add and subtract, two stages
//
// The first stage orders the operands by magnitude, aligns the smaller one
// with guard, round and sticky bits and adds or subtracts, so the sum is never
// negative. The second stage normalizes with a leading zero count and rounds.
module msv_fp_add
  import msv_pkg::*;
  import msv_fp_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      in_valid,
    input  logic      in_sub,
    input  msv_fp32_t in_a,
    input  msv_fp32_t in_b,
    output logic      out_valid,
    output msv_fp32_t out_result
);

  localparam int unsigned ALIGN_W = MANT_W + 3;
  localparam int unsigned SUM_W = ALIGN_W + 1;

  typedef struct packed {
    logic             sign;
    logic [EXP_W-1:0] exp;
    logic [SUM_W-1:0] magnitude;
    logic             zero_sign;
    logic             is_nan;
    logic             is_inf;
  } add_stage_t;

  msv_fp_unpacked_t a_fields;
  msv_fp_unpacked_t b_fields;
  logic a_is_larger;
  logic larger_sign;
  logic [EXP_W-1:0] larger_exp;
  logic [MANT_W-1:0] larger_mant;
  logic [EXP_W-1:0] smaller_exp;
  logic [MANT_W-1:0] smaller_mant;
  logic [EXP_W-1:0] exp_diff;
  logic [2*ALIGN_W-1:0] smaller_shifted;
  logic [ALIGN_W-1:0] smaller_aligned;
  logic effective_sub;
  add_stage_t stage_d;
  add_stage_t stage_s1;
  logic valid_s1;

  logic [4:0] lead_zeros;
  logic [ALIGN_W-1:0] normalized;
  msv_fp_exp_t norm_exp;
  msv_fp32_t result;

  // Operands, with b negated for a subtract
  always_comb begin
    a_fields = fp_unpack(in_a);
    b_fields = fp_unpack(in_b);
    b_fields.sign = in_b[31] ^ in_sub;
  end

  // Order by magnitude
  assign a_is_larger = {a_fields.exp, a_fields.mant} >= {b_fields.exp, b_fields.mant};
  assign larger_sign = a_is_larger ? a_fields.sign : b_fields.sign;
  assign larger_exp = a_is_larger ? a_fields.exp : b_fields.exp;
  assign larger_mant = a_is_larger ? a_fields.mant : b_fields.mant;
  assign smaller_exp = a_is_larger ? b_fields.exp : a_fields.exp;
  assign smaller_mant = a_is_larger ? b_fields.mant : a_fields.mant;
  assign exp_diff = larger_exp - smaller_exp;
  assign effective_sub = a_fields.sign ^ b_fields.sign;

  // Align with sticky
  always_comb begin
    smaller_shifted = {smaller_mant, 3'b000, ALIGN_W'(0)};
    if (exp_diff < EXP_W'(ALIGN_W)) begin
      smaller_shifted = smaller_shifted >> exp_diff;
    end else begin
      smaller_shifted = {ALIGN_W'(0), smaller_mant, 3'b000};
    end
    smaller_aligned = smaller_shifted[2*ALIGN_W-1-:ALIGN_W];
    smaller_aligned[0] = smaller_aligned[0] | (|smaller_shifted[ALIGN_W-1:0]);
  end

  // Magnitude sum and special cases
  always_comb begin
    stage_d.sign = larger_sign;
    stage_d.exp  = larger_exp;
    if (effective_sub) begin
      stage_d.magnitude = {1'b0, larger_mant, 3'b000} - {1'b0, smaller_aligned};
    end else begin
      stage_d.magnitude = {1'b0, larger_mant, 3'b000} + {1'b0, smaller_aligned};
    end
    stage_d.zero_sign = a_fields.is_zero && b_fields.is_zero && a_fields.sign && b_fields.sign;
    stage_d.is_nan = a_fields.is_nan || b_fields.is_nan
        || (a_fields.is_inf && b_fields.is_inf && effective_sub);
    stage_d.is_inf = a_fields.is_inf || b_fields.is_inf;
    if (a_fields.is_inf) begin
      stage_d.sign = a_fields.sign;
    end else if (b_fields.is_inf) begin
      stage_d.sign = b_fields.sign;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      stage_s1 <= stage_d;
    end
  end

  // Normalize
  always_comb begin
    lead_zeros = lzc27(stage_s1.magnitude[ALIGN_W-1:0]);
    if (stage_s1.magnitude[SUM_W-1]) begin
      normalized = stage_s1.magnitude[SUM_W-1:1];
      normalized[0] = normalized[0] | stage_s1.magnitude[0];
      norm_exp = msv_fp_exp_t'(stage_s1.exp) + msv_fp_exp_t'(1);
    end else begin
      normalized = stage_s1.magnitude[ALIGN_W-1:0] << lead_zeros;
      norm_exp   = msv_fp_exp_t'(stage_s1.exp) - msv_fp_exp_t'(lead_zeros);
    end
  end

  // Round and select
  always_comb begin
    if (stage_s1.is_nan) begin
      result = FP32_QNAN;
    end else if (stage_s1.is_inf) begin
      result = {stage_s1.sign, FP32_INF[30:0]};
    end else if (stage_s1.magnitude == '0) begin
      result = {stage_s1.zero_sign, 31'd0};
    end else begin
      result = fp_round(stage_s1.sign, norm_exp, normalized[ALIGN_W-1:3], normalized[2],
                        |normalized[1:0]);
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
