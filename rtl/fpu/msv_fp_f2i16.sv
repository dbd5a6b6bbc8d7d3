// FP32 times 2^shift to a saturated int16, two stages
//
// The first stage finds the unbiased exponent after the shift and aligns the
// significand to an integer with round and sticky bits. Values of 2^15 and up
// saturate there and values below 1/4 go straight to zero. The second stage
// rounds to nearest even, negates and clamps the one case that rounds up
// to 2^15.
module msv_fp_f2i16
  import msv_pkg::*;
  import msv_fp_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    input  msv_fp32_t          in_a,
    input  logic signed [ 7:0] in_shift,
    output logic               out_valid,
    output logic signed [15:0] out_result
);

  localparam int unsigned OUT_W = 16;
  localparam int unsigned ALIGN_W = 2 * MANT_W;
  localparam int signed SATURATE_EXP = OUT_W - 1;
  localparam int signed ZERO_EXP = -2;

  typedef struct packed {
    logic             sign;
    logic [OUT_W-2:0] integer_part;
    logic             round_bit;
    logic             sticky;
    logic             saturate;
    logic             is_zero;
  } f2i_stage_t;

  msv_fp_unpacked_t a_fields;
  msv_fp_exp_t exp;
  logic [4:0] right_shift;
  logic [ALIGN_W-1:0] aligned;
  f2i_stage_t stage_d;
  f2i_stage_t stage_s1;
  logic valid_s1;

  logic increment;
  logic [OUT_W-1:0] magnitude;
  logic signed [OUT_W-1:0] result;

  // Scale and align
  always_comb begin
    a_fields = fp_unpack(in_a);
    exp = msv_fp_exp_t'(a_fields.exp) - msv_fp_exp_t'(EXP_BIAS) + msv_fp_exp_t'(in_shift);
    right_shift = 5'(msv_fp_exp_t'(FRAC_W) - exp);
    aligned = {a_fields.mant, MANT_W'(0)} >> right_shift;
    stage_d.sign = a_fields.sign;
    stage_d.integer_part = aligned[ALIGN_W-1-(MANT_W-OUT_W+1)-:(OUT_W-1)];
    stage_d.round_bit = aligned[MANT_W-1];
    stage_d.sticky = |aligned[MANT_W-2:0];
    stage_d.saturate = a_fields.is_inf || (!a_fields.is_zero && exp >= msv_fp_exp_t'(SATURATE_EXP));
    stage_d.is_zero = a_fields.is_nan || a_fields.is_zero || exp <= msv_fp_exp_t'(ZERO_EXP);
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      stage_s1 <= stage_d;
    end
  end

  // Round, negate and clamp
  always_comb begin
    increment = stage_s1.round_bit && (stage_s1.sticky || stage_s1.integer_part[0]);
    magnitude = {1'b0, stage_s1.integer_part} + OUT_W'(increment);
    if (stage_s1.is_zero) begin
      result = '0;
    end else if (stage_s1.saturate || (magnitude[OUT_W-1] && !stage_s1.sign)) begin
      result = stage_s1.sign ? {1'b1, (OUT_W - 1)'(0)} : {1'b0, {(OUT_W - 1) {1'b1}}};
    end else begin
      result = stage_s1.sign ? -magnitude : magnitude;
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
