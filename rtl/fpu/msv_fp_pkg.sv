// Shared FP32 operator fields, unpack and round
package msv_fp_pkg;

  import msv_pkg::*;

  localparam int unsigned EXP_W = 8;
  localparam int unsigned FRAC_W = 23;
  localparam int unsigned MANT_W = FRAC_W + 1;
  localparam int unsigned WIDE_EXP_W = 10;
  localparam int unsigned EXP_BIAS = 127;
  localparam logic [EXP_W-1:0] EXP_MAX = '1;

  // Digit-recurrence residual, 5 integer and 25 fraction bits
  localparam int unsigned RES_FRAC_W = 25;
  localparam int unsigned RES_W = RES_FRAC_W + 5;
  localparam int unsigned EST_W = RES_W - RES_FRAC_W + 1;

  typedef logic signed [WIDE_EXP_W-1:0] msv_fp_exp_t;
  typedef logic [RES_W-1:0] msv_fp_res_t;

  typedef struct packed {
    logic              sign;
    logic [EXP_W-1:0]  exp;
    logic [MANT_W-1:0] mant;
    logic              is_zero;
    logic              is_inf;
    logic              is_nan;
  } msv_fp_unpacked_t;

  // Unpack, reading subnormals as signed zero
  function automatic msv_fp_unpacked_t fp_unpack(input msv_fp32_t value);
    msv_fp_unpacked_t fields;
    logic exp_zero;
    logic exp_ones;
    exp_zero = value[30:23] == '0;
    exp_ones = value[30:23] == EXP_MAX;
    fields.sign = value[31];
    fields.exp = exp_zero ? '0 : value[30:23];
    fields.mant = exp_zero ? '0 : {1'b1, value[22:0]};
    fields.is_zero = exp_zero;
    fields.is_inf = exp_ones && (value[22:0] == '0);
    fields.is_nan = exp_ones && (value[22:0] != '0);
    return fields;
  endfunction

  // Round to nearest even and flush tiny results to signed zero. The value is
  // 1.mant x 2^(exp - 127) with an unbounded exponent, so tininess is judged
  // after rounding. The carry out of the increment is found from the mantissa
  // alone to keep the exponent select off the adder path.
  function automatic msv_fp32_t fp_round(input logic sign, input msv_fp_exp_t exp,
                                         input logic [MANT_W-1:0] mant, input logic round_bit,
                                         input logic sticky);
    logic increment;
    logic carry;
    logic [FRAC_W-1:0] frac_rounded;
    logic overflow;
    logic tiny;
    logic [EXP_W-1:0] exp_out;
    increment = round_bit && (sticky || mant[0]);
    carry = increment && (&mant);
    frac_rounded = mant[FRAC_W-1:0] + FRAC_W'(increment);
    overflow = carry ? (exp >= msv_fp_exp_t'(254)) : (exp >= msv_fp_exp_t'(255));
    tiny = carry ? (exp <= msv_fp_exp_t'(-1)) : (exp <= msv_fp_exp_t'(0));
    exp_out = carry ? EXP_W'(exp + msv_fp_exp_t'(1)) : EXP_W'(exp);
    if (overflow) return {sign, EXP_MAX, FRAC_W'(0)};
    if (tiny) return {sign, 31'd0};
    return {sign, exp_out, frac_rounded};
  endfunction

  // Leading zero count
  function automatic logic [4:0] lzc27(input logic [26:0] value);
    logic [4:0] count;
    count = 5'd27;
    for (int i = 0; i < 27; i++) begin
      if (value[i]) count = 5'(26 - i);
    end
    return count;
  endfunction

  function automatic logic [5:0] lzc40(input logic [39:0] value);
    logic [5:0] count;
    count = 6'd40;
    for (int i = 0; i < 40; i++) begin
      if (value[i]) count = 6'(39 - i);
    end
    return count;
  endfunction

  // Carry-save sum is zero, without propagating carries
  function automatic logic csa_is_zero(input msv_fp_res_t sum, input msv_fp_res_t carry);
    return (sum ^ carry) == ((sum | carry) << 1);
  endfunction

  function automatic msv_fp_res_t csa_sum(input msv_fp_res_t a, input msv_fp_res_t b,
                                          input msv_fp_res_t c);
    return a ^ b ^ c;
  endfunction

  function automatic msv_fp_res_t csa_carry(input msv_fp_res_t a, input msv_fp_res_t b,
                                            input msv_fp_res_t c);
    return ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  // Radix-2 digit selection from the top bits of the shifted residual. The
  // estimate truncates both words to half units, so it is at most one unit
  // below the true value. It returns +1 for >= 0, 0 for -1/2, -1 below.
  typedef enum logic [1:0] {
    DIGIT_ZERO  = 2'b00,
    DIGIT_PLUS  = 2'b01,
    DIGIT_MINUS = 2'b11
  } msv_fp_digit_e;

  function automatic msv_fp_digit_e srt_select(input logic [EST_W-1:0] sum_top,
                                               input logic [EST_W-1:0] carry_top);
    logic [EST_W-1:0] estimate;
    estimate = sum_top + carry_top;
    if (!estimate[EST_W-1]) return DIGIT_PLUS;
    if (estimate == '1) return DIGIT_ZERO;
    return DIGIT_MINUS;
  endfunction

endpackage
