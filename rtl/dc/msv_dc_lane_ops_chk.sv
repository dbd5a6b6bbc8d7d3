// Lane operator set checker: each unit issues to a shared operator only in its own cycles
module msv_dc_lane_ops_chk
  import msv_pkg::*;
  import msv_dc_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input dc_ctrl_t    ctrl,
    input dc_sec_req_t sec_req,
    input dc_vec_req_t vec_req
);

  logic sec_cycle;
  logic sec_mul_cycle;
  logic sec_shared;
  logic vec_shared;
  logic sec_mul_shared;
  logic vec_mul_shared;

  logic unused_ctrl;
  assign unused_ctrl = ^{ctrl.sub, ctrl.tree, ctrl.level, ctrl.k, ctrl.last};

  // The solver's cycles: origin and iterations, past their first cycle
  assign sec_cycle = ((ctrl.phase == PH_ORIGIN) || (ctrl.phase == PH_ITER)) && (ctrl.step != '0);
  assign sec_mul_cycle = sec_cycle && !((ctrl.phase == PH_ORIGIN) && (ctrl.step == STEP_W'(8)));

  // Requests to the shared adders, divider and square root, and to the shared multiplier
  always_comb begin
    sec_shared = sec_req.div.valid || sec_req.sqrt.valid;
    vec_shared = vec_req.div.valid || vec_req.sqrt.valid;
    for (int unit = 0; unit < VEC_ADDERS; unit++) begin
      sec_shared = sec_shared || sec_req.add[SEC_ADDERS-VEC_ADDERS+unit].valid;
      vec_shared = vec_shared || vec_req.add[unit].valid;
    end
    sec_mul_shared = sec_req.mul[1].valid;
    vec_mul_shared = vec_req.mul[0].valid;
  end

  a_sec_owner :
  assert property (@(posedge clk) disable iff (!rst_n) sec_shared |-> sec_cycle)
  else
    $error("%m: solver issued to a shared operator in phase %0d step %0d", ctrl.phase, ctrl.step);

  a_vec_owner :
  assert property (@(posedge clk) disable iff (!rst_n) vec_shared |-> !sec_cycle)
  else
    $error(
        "%m: merge datapath issued to a shared operator in phase %0d step %0d",
        ctrl.phase,
        ctrl.step
    );

  a_sec_mul_owner :
  assert property (@(posedge clk) disable iff (!rst_n) sec_mul_shared |-> sec_mul_cycle)
  else
    $error(
        "%m: solver issued to the shared multiplier in phase %0d step %0d", ctrl.phase, ctrl.step
    );

  a_vec_mul_owner :
  assert property (@(posedge clk) disable iff (!rst_n) vec_mul_shared |-> !sec_mul_cycle)
  else
    $error(
        "%m: merge datapath issued to the shared multiplier in phase %0d step %0d",
        ctrl.phase,
        ctrl.step
    );

endmodule

bind msv_dc_lane_ops msv_dc_lane_ops_chk u_dc_lane_ops_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .ctrl   (ctrl),
    .sec_req(sec_req),
    .vec_req(vec_req)
);
