// FP32 square root, correctly rounded, eight stages
//
// The same radix-2 SRT scheme as the divider, with the partial root taking
// the place of the divisor. The root starts at 1 and the remainder at x - 1,
// where x is the significand scaled into [1/4, 1) with an even exponent left
// over. Stages 1 to 6 unroll the 25 steps, stage 7 picks the root from the
// remainder sign and stage 8 rounds.
module msv_fp_sqrt
  import msv_pkg::*;
  import msv_fp_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      in_valid,
    input  msv_fp32_t in_a,
    output logic      out_valid,
    output msv_fp32_t out_result
);

  localparam int unsigned STEP_STAGES = 6;
  localparam int unsigned ROOT_W = RES_FRAC_W + 1;
  localparam int unsigned STAGES = STEP_STAGES + 2;

  // Steps per stage, 25 in all, and the first step of each stage
  localparam int unsigned STEPS[STEP_STAGES] = '{4, 4, 4, 5, 4, 4};
  localparam int unsigned FIRST_STEP[STEP_STAGES] = '{0, 4, 8, 12, 17, 21};

  typedef struct packed {
    logic              sign;
    msv_fp_exp_t       exp;
    msv_fp_res_t       res_sum;
    msv_fp_res_t       res_carry;
    logic [ROOT_W-1:0] root;
    logic [ROOT_W-1:0] root_minus;
    logic              is_nan;
    logic              is_inf;
    logic              is_zero;
  } sqrt_state_t;

  typedef struct packed {
    logic              sign;
    msv_fp_exp_t       exp;
    logic [ROOT_W-2:0] root;
    logic              sticky;
    logic              is_nan;
    logic              is_inf;
    logic              is_zero;
  } sqrt_final_t;

  // Step j appends the root digit of weight 2^-(j+1)
  function automatic sqrt_state_t sqrt_step(input sqrt_state_t state, input int step);
    sqrt_state_t next;
    msv_fp_res_t sum_shifted;
    msv_fp_res_t carry_shifted;
    msv_fp_res_t addend;
    logic [ROOT_W-1:0] unit;
    msv_fp_digit_e digit;
    next = state;
    unit = ROOT_W'(1) << (RES_FRAC_W - step - 1);
    sum_shifted = state.res_sum << 1;
    carry_shifted = state.res_carry << 1;
    digit = srt_select(sum_shifted[RES_W-1-:EST_W], carry_shifted[RES_W-1-:EST_W]);
    case (digit)
      DIGIT_PLUS: begin
        addend = ~RES_W'({state.root, 1'b0} | (ROOT_W + 1)'(unit));
        carry_shifted[0] = 1'b1;
        next.root = state.root | unit;
        next.root_minus = state.root;
      end
      DIGIT_MINUS: begin
        addend = RES_W'({state.root_minus, 1'b0} | (ROOT_W + 1)'(3 * unit));
        next.root = state.root_minus | unit;
        next.root_minus = state.root_minus;
      end
      default: begin
        addend = '0;
        next.root = state.root;
        next.root_minus = state.root_minus | unit;
      end
    endcase
    next.res_sum   = csa_sum(sum_shifted, carry_shifted, addend);
    next.res_carry = csa_carry(sum_shifted, carry_shifted, addend);
    return next;
  endfunction

  msv_fp_unpacked_t a_fields;
  logic exp_odd;
  sqrt_state_t start;
  sqrt_state_t step_in[STEP_STAGES];
  sqrt_state_t step_out[STEP_STAGES];
  sqrt_state_t step_q[STEP_STAGES];
  logic [STAGES-1:0] valid_q;

  msv_fp_res_t remainder;
  sqrt_final_t final_d;
  sqrt_final_t final_q;
  msv_fp32_t result;

  // Operand scaled into [1/4, 1), remainder x - 1 against a 2^-25 unit
  always_comb begin
    a_fields = fp_unpack(in_a);
    exp_odd = !a_fields.exp[0];
    start.sign = a_fields.sign;
    start.exp = (msv_fp_exp_t'(a_fields.exp) + msv_fp_exp_t'(EXP_BIAS)
        - msv_fp_exp_t'(exp_odd)) >>> 1;
    start.res_sum = {
      {(RES_W - RES_FRAC_W) {1'b1}}, exp_odd ? {a_fields.mant, 1'b0} : {1'b0, a_fields.mant}
    };
    start.res_carry = '0;
    start.root = ROOT_W'(1) << RES_FRAC_W;
    start.root_minus = '0;
    start.is_nan = a_fields.is_nan || (a_fields.sign && !a_fields.is_zero);
    start.is_inf = a_fields.is_inf;
    start.is_zero = a_fields.is_zero;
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
        step_out[s] = sqrt_step(step_out[s], int'(FIRST_STEP[s]) + i);
      end
    end

    always_ff @(posedge clk) begin
      if ((s == 0) ? in_valid : valid_q[s-1]) begin
        step_q[s] <= step_out[s];
      end
    end
  end

  // Root selection by remainder sign. A square root never falls exactly on a
  // rounding tie, so a nonzero remainder marks the sticky bit even when it is
  // the one-unit-high root that gets corrected.
  always_comb begin
    remainder = step_q[STEP_STAGES-1].res_sum + step_q[STEP_STAGES-1].res_carry;
    final_d.sign = step_q[STEP_STAGES-1].sign;
    final_d.exp = step_q[STEP_STAGES-1].exp;
    final_d.is_nan = step_q[STEP_STAGES-1].is_nan;
    final_d.is_inf = step_q[STEP_STAGES-1].is_inf;
    final_d.is_zero = step_q[STEP_STAGES-1].is_zero;
    final_d.sticky = remainder != '0;
    if (remainder[RES_W-1]) begin
      final_d.root = step_q[STEP_STAGES-1].root_minus[ROOT_W-2:0];
    end else begin
      final_d.root = step_q[STEP_STAGES-1].root[ROOT_W-2:0];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[STAGES-3]) begin
      final_q <= final_d;
    end
  end

  // Round and select, root in [1/2, 1)
  always_comb begin
    if (final_q.is_nan) begin
      result = FP32_QNAN;
    end else if (final_q.is_zero) begin
      result = {final_q.sign, 31'd0};
    end else if (final_q.is_inf) begin
      result = FP32_INF;
    end else begin
      result = fp_round(1'b0, final_q.exp, final_q.root[ROOT_W-2-:MANT_W], final_q.root[0],
                        final_q.sticky);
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
