// Operator set of one D&C lane, shared by the merge datapath and the solver
//
// The two units of a lane only issue together in the close-pole tree and the
// origin phase, and there they use different operators, so one set of six
// adders, three multipliers, a divider and a square root serves both. The
// solver owns the shared operators in the origin phase and in every iteration
// but their cycle 0, except for the multiplier that forms the rotation cosines
// in origin cycle 8. Results go back by a fixed binding, so only the operands
// are selected.
module msv_dc_lane_ops
  import msv_pkg::*;
  import msv_dc_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  dc_ctrl_t    ctrl,
    input  dc_sec_req_t sec_req,
    input  dc_vec_req_t vec_req,
    output dc_sec_res_t sec_res,
    output dc_vec_res_t vec_res
);

  localparam int unsigned ADDERS = SEC_ADDERS;
  localparam int unsigned MULTIPLIERS = 3;

  // Adders 0 and 1 and multiplier 0 belong to the solver alone, multiplier 2
  // to the merge datapath alone
  localparam int unsigned VEC_ADD_FIRST = ADDERS - VEC_ADDERS;
  localparam int unsigned VEC_MUL_FIRST = MULTIPLIERS - VEC_MULTIPLIERS;

  logic sec_owns_q;
  logic sec_owns_mul_q;
  logic solver_next;

  dc_op_t add_op[ADDERS];
  dc_op_t mul_op[MULTIPLIERS];
  dc_op_t div_op;
  dc_op_t sqrt_op;
  msv_fp32_t add_res[ADDERS];
  msv_fp32_t mul_res[MULTIPLIERS];
  msv_fp32_t div_res;
  msv_fp32_t sqrt_res;

  logic unused_ctrl;
  assign unused_ctrl = ^{ctrl.sub, ctrl.tree, ctrl.level, ctrl.k};

  // Owner of the next cycle, registered so the operand select is a flop
  assign solver_next = ((ctrl.phase == PH_ORIGIN) || (ctrl.phase == PH_ITER)) && !ctrl.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sec_owns_q     <= 1'b0;
      sec_owns_mul_q <= 1'b0;
    end else begin
      sec_owns_q     <= solver_next;
      sec_owns_mul_q <= solver_next && !((ctrl.phase == PH_ORIGIN) && (ctrl.step == STEP_W'(7)));
    end
  end

  // Operand select
  always_comb begin
    for (int unit = 0; unit < ADDERS; unit++) begin
      if (unit < VEC_ADD_FIRST) add_op[unit] = sec_req.add[unit];
      else add_op[unit] = sec_owns_q ? sec_req.add[unit] : vec_req.add[unit-VEC_ADD_FIRST];
    end
    mul_op[0] = sec_req.mul[0];
    mul_op[1] = sec_owns_mul_q ? sec_req.mul[1] : vec_req.mul[0];
    mul_op[2] = vec_req.mul[1];
    div_op    = sec_owns_q ? sec_req.div : vec_req.div;
    sqrt_op   = sec_owns_q ? sec_req.sqrt : vec_req.sqrt;
  end

  msv_dc_ops #(
      .ADDERS     (ADDERS),
      .MULTIPLIERS(MULTIPLIERS)
  ) u_ops (
      .clk        (clk),
      .rst_n      (rst_n),
      .add_op     (add_op),
      .mul_op     (mul_op),
      .div_op     (div_op),
      .sqrt_op    (sqrt_op),
      .add_result (add_res),
      .mul_result (mul_res),
      .div_result (div_res),
      .sqrt_result(sqrt_res)
  );

  // Result binding
  always_comb begin
    for (int unit = 0; unit < SEC_ADDERS; unit++) sec_res.add[unit] = add_res[unit];
    for (int unit = 0; unit < VEC_ADDERS; unit++) vec_res.add[unit] = add_res[VEC_ADD_FIRST+unit];
    for (int unit = 0; unit < SEC_MULTIPLIERS; unit++) sec_res.mul[unit] = mul_res[unit];
    for (int unit = 0; unit < VEC_MULTIPLIERS; unit++)
    vec_res.mul[unit] = mul_res[VEC_MUL_FIRST+unit];
    sec_res.div  = div_res;
    sec_res.sqrt = sqrt_res;
    vec_res.div  = div_res;
    vec_res.sqrt = sqrt_res;
  end

endmodule
