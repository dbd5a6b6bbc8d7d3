// D&C stage checker: engine hand-offs, T reads and the off-diagonal sign
module msv_dc_chk
  import msv_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      hh_dc_start,
    input msv_job_t  hh_dc_job,
    input logic      hh_dc_wr_valid,
    input logic      hh_dc_wr_offdiag,
    input msv_fp32_t hh_dc_wr_data,
    input logic      engine_done_0,
    input logic      engine_done_1,
    input logic      engine_t_valid_0,
    input logic      engine_t_valid_1,
    input logic      engine_t_bank_0,
    input logic      engine_t_bank_1,
    input logic      back_dc_rd_valid,
    input logic      dc_back_start
);

  logic offdiag_sign_ok;

  // Admission keeps the two finishes apart
  a_finishes_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(engine_done_0 && engine_done_1))
  else $error("%m: both engines finished in one cycle");

  // Each engine reads only the T copy of its own bank
  a_t_bank_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!engine_t_valid_0 || !engine_t_bank_0) && (!engine_t_valid_1 || engine_t_bank_1))
  else $error("%m: an engine read the T bank of the other engine");

  assign offdiag_sign_ok = !hh_dc_wr_data[31] || fp32_is_zero(hh_dc_wr_data);

  // The brackets of the secular solver need rho >= 0
  a_offdiag_sign :
  assert property (@(posedge clk) disable iff (!rst_n)
      hh_dc_wr_valid && hh_dc_wr_offdiag |-> offdiag_sign_ok)
  else $error("%m: negative off-diagonal %h", hh_dc_wr_data);

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {hh_dc_start, back_dc_rd_valid, dc_back_start}
  ))
  else $error("%m: control input unknown");

  a_start_job_known :
  assert property (@(posedge clk) disable iff (!rst_n) hh_dc_start |-> !$isunknown(hh_dc_job))
  else $error("%m: start with an unknown job");

endmodule

bind msv_dc msv_dc_chk u_dc_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .hh_dc_start     (hh_dc_start),
    .hh_dc_job       (hh_dc_job),
    .hh_dc_wr_valid  (hh_dc_wr_valid),
    .hh_dc_wr_offdiag(hh_dc_wr_offdiag),
    .hh_dc_wr_data   (hh_dc_wr_data),
    .engine_done_0   (engine_done[0]),
    .engine_done_1   (engine_done[1]),
    .engine_t_valid_0(engine_t_valid[0]),
    .engine_t_valid_1(engine_t_valid[1]),
    .engine_t_bank_0 (engine_t_bank[0]),
    .engine_t_bank_1 (engine_t_bank[1]),
    .back_dc_rd_valid(back_dc_rd_valid),
    .dc_back_start   (dc_back_start)
);
