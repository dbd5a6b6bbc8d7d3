// FP32 divide, correctly rounded, eight stages
//
// We run a radix-2 SRT recurrence with the partial remainder in carry-save
// form, so every step is one 3:2 compressor and a digit choice from five top
// bits. Stages 1 to 6 unroll the 26 steps, converting the signed digits to
// the quotient on the fly. Stage 7 resolves the remainder sign and whether it
// is zero, and stage 8 normalizes and rounds.
module msv_fp_div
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

  localparam int unsigned STEP_STAGES = 6;
  localparam int unsigned QUOT_W = 27;
  localparam int unsigned DIVISOR_W = MANT_W + 1;
  localparam int unsigned STAGES = STEP_STAGES + 2;

  // Steps per stage, 26 in all
  localparam int unsigned STEPS[STEP_STAGES] = '{4, 4, 4, 5, 5, 4};

  typedef struct packed {
    logic                 sign;
    msv_fp_exp_t          exp;
    msv_fp_res_t          res_sum;
    msv_fp_res_t          res_carry;
    logic [QUOT_W-1:0]    quot;
    logic [QUOT_W-1:0]    quot_minus;
    logic [DIVISOR_W-1:0] divisor;
    logic                 is_nan;
    logic                 is_inf;
    logic                 is_zero;
  } div_state_t;

  typedef struct packed {
    logic              sign;
    msv_fp_exp_t       exp;
    logic [QUOT_W-2:0] quot;
    logic              sticky;
    logic              is_nan;
    logic              is_inf;
    logic              is_zero;
  } div_final_t;

  // One recurrence step
  function automatic div_state_t div_step(input div_state_t state);
    div_state_t next;
    msv_fp_res_t sum_shifted;
    msv_fp_res_t carry_shifted;
    msv_fp_res_t addend;
    msv_fp_digit_e digit;
    next = state;
    sum_shifted = state.res_sum << 1;
    carry_shifted = state.res_carry << 1;
    digit = srt_select(sum_shifted[RES_W-1-:EST_W], carry_shifted[RES_W-1-:EST_W]);
    case (digit)
      DIGIT_PLUS: begin
        addend = ~RES_W'(state.divisor);
        carry_shifted[0] = 1'b1;
        next.quot = {state.quot[QUOT_W-2:0], 1'b1};
        next.quot_minus = {state.quot[QUOT_W-2:0], 1'b0};
      end
      DIGIT_MINUS: begin
        addend = RES_W'(state.divisor);
        next.quot = {state.quot_minus[QUOT_W-2:0], 1'b1};
        next.quot_minus = {state.quot_minus[QUOT_W-2:0], 1'b0};
      end
      default: begin
        addend = '0;
        next.quot = {state.quot[QUOT_W-2:0], 1'b0};
        next.quot_minus = {state.quot_minus[QUOT_W-2:0], 1'b1};
      end
    endcase
    next.res_sum   = csa_sum(sum_shifted, carry_shifted, addend);
    next.res_carry = csa_carry(sum_shifted, carry_shifted, addend);
    return next;
  endfunction

  msv_fp_unpacked_t a_fields;
  msv_fp_unpacked_t b_fields;
  div_state_t start;
  div_state_t step_in[STEP_STAGES];
  div_state_t step_out[STEP_STAGES];
  div_state_t step_q[STEP_STAGES];
  logic [STAGES-1:0] valid_q;

  msv_fp_res_t remainder;
  logic remainder_negative;
  msv_fp_res_t restore_sum;
  msv_fp_res_t restore_carry;
  div_final_t final_d;
  div_final_t final_q;

  logic [MANT_W-1:0] mant;
  logic round_bit;
  logic sticky;
  msv_fp_exp_t norm_exp;
  msv_fp32_t result;

  // Operands, remainder a/4 and divisor b/2 against a 2^-25 unit
  always_comb begin
    a_fields = fp_unpack(in_a);
    b_fields = fp_unpack(in_b);
    start.sign = a_fields.sign ^ b_fields.sign;
    start.exp = msv_fp_exp_t'(a_fields.exp) - msv_fp_exp_t'(b_fields.exp);
    start.res_sum = RES_W'(a_fields.mant);
    start.res_carry = '0;
    start.quot = '0;
    start.quot_minus = '1;
    start.divisor = {b_fields.mant, 1'b0};
    start.is_nan = a_fields.is_nan || b_fields.is_nan || (a_fields.is_zero && b_fields.is_zero)
        || (a_fields.is_inf && b_fields.is_inf);
    start.is_inf = a_fields.is_inf || b_fields.is_zero;
    start.is_zero = a_fields.is_zero || b_fields.is_inf;
  end

  // Recurrence stages
  for (genvar s = 0; s < STEP_STAGES; s++) begin : g_step
    if (s == 0) begin : g_first
      assign step_in[s] = start;
    end else begin : g_next
      assign step_in[s] = step_q[s-1];
    end

    always_comb begin
      step_out[s] = step_in[s];
      for (int i = 0; i < int'(STEPS[s]); i++) begin
        step_out[s] = div_step(step_out[s]);
      end
    end

    always_ff @(posedge clk) begin
      if ((s == 0) ? in_valid : valid_q[s-1]) begin
        step_q[s] <= step_out[s];
      end
    end
  end

  // Remainder sign and zero test. A negative remainder means the quotient is
  // one unit high, and the corrected remainder is zero exactly when
  // remainder + divisor is.
  always_comb begin
    remainder = step_q[STEP_STAGES-1].res_sum + step_q[STEP_STAGES-1].res_carry;
    remainder_negative = remainder[RES_W-1];
    restore_sum = csa_sum(
      step_q[STEP_STAGES-1].res_sum,
      step_q[STEP_STAGES-1].res_carry,
      RES_W'(step_q[STEP_STAGES-1].divisor)
    );
    restore_carry = csa_carry(
      step_q[STEP_STAGES-1].res_sum,
      step_q[STEP_STAGES-1].res_carry,
      RES_W'(step_q[STEP_STAGES-1].divisor)
    );
    final_d.sign = step_q[STEP_STAGES-1].sign;
    final_d.exp = step_q[STEP_STAGES-1].exp;
    final_d.is_nan = step_q[STEP_STAGES-1].is_nan;
    final_d.is_inf = step_q[STEP_STAGES-1].is_inf;
    final_d.is_zero = step_q[STEP_STAGES-1].is_zero;
    if (remainder_negative) begin
      final_d.quot   = step_q[STEP_STAGES-1].quot_minus[QUOT_W-2:0];
      final_d.sticky = !csa_is_zero(restore_sum, restore_carry);
    end else begin
      final_d.quot   = step_q[STEP_STAGES-1].quot[QUOT_W-2:0];
      final_d.sticky = remainder != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[STAGES-3]) begin
      final_q <= final_d;
    end
  end

  // Normalize, quotient in [1/4, 1)
  always_comb begin
    if (final_q.quot[QUOT_W-2]) begin
      mant = final_q.quot[QUOT_W-2-:MANT_W];
      round_bit = final_q.quot[1];
      sticky = final_q.sticky || final_q.quot[0];
      norm_exp = final_q.exp + msv_fp_exp_t'(EXP_BIAS);
    end else begin
      mant = final_q.quot[QUOT_W-3-:MANT_W];
      round_bit = final_q.quot[0];
      sticky = final_q.sticky;
      norm_exp = final_q.exp + msv_fp_exp_t'(EXP_BIAS - 1);
    end
  end

  // Round and select
  always_comb begin
    if (final_q.is_nan) begin
      result = FP32_QNAN;
    end else if (final_q.is_inf) begin
      result = {final_q.sign, FP32_INF[30:0]};
    end else if (final_q.is_zero) begin
      result = {final_q.sign, 31'd0};
    end else begin
      result = fp_round(final_q.sign, norm_exp, mant, round_bit, sticky);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[STAGES-2]) begin
      out_result <= result;
    end
  end

  // Valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  assign out_valid = valid_q[STAGES-1];

endmodule
