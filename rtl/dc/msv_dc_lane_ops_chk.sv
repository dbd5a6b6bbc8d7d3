// Lane operator set checker: a shared operator is only issued by its owner
module msv_dc_lane_ops_chk
  import msv_pkg::*;
  import msv_dc_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        sec_owns,
    input logic        sec_owns_mul,
    input dc_sec_req_t sec_req,
    input dc_vec_req_t vec_req
);

  logic [VEC_ADDERS-1:0] add_lost;
  logic mul_lost;
  logic div_lost;
  logic sqrt_lost;

  // Requests that the operand select drops this cycle
  always_comb begin
    for (int unit = 0; unit < VEC_ADDERS; unit++) begin
      add_lost[unit] = sec_owns ? vec_req.add[unit].valid :
          sec_req.add[SEC_ADDERS-VEC_ADDERS+unit].valid;
    end
    mul_lost  = sec_owns_mul ? vec_req.mul[0].valid : sec_req.mul[1].valid;
    div_lost  = sec_owns ? vec_req.div.valid : sec_req.div.valid;
    sqrt_lost = sec_owns ? vec_req.sqrt.valid : sec_req.sqrt.valid;
  end

  a_add_owner :
  assert property (@(posedge clk) disable iff (!rst_n) add_lost == '0)
  else $error("%m: shared adders %b issued by the unit that does not own them", add_lost);

  a_mul_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !mul_lost)
  else $error("%m: shared multiplier issued by the unit that does not own it");

  a_div_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !div_lost)
  else $error("%m: divider issued by the unit that does not own it");

  a_sqrt_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !sqrt_lost)
  else $error("%m: square root issued by the unit that does not own it");

endmodule

bind msv_dc_lane_ops msv_dc_lane_ops_chk u_dc_lane_ops_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .sec_owns    (sec_owns_q),
    .sec_owns_mul(sec_owns_mul_q),
    .sec_req     (sec_req),
    .vec_req     (vec_req)
);
