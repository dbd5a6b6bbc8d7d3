// FP operator checker: fixed latency, known results, aligned lanes
module msv_fpu_chk #(
    parameter int unsigned LAT     = 2,
    parameter int unsigned IN_W    = 64,
    parameter int unsigned OUT_W   = 32,
    parameter int unsigned LANES_W = 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic [   IN_W-1:0] in_data,
    input logic               out_valid,
    input logic [  OUT_W-1:0] out_result,
    input logic [LANES_W-1:0] lanes_agree
);

  logic [LAT-1:0] expect_valid_q;
  // Checks start disabled, because a reset held from time zero gives no
  // negedge and the flops would otherwise start from random values. This is
  // checker code only, so the initial value is waived.
  /* verilator lint_off PROCASSINIT */
  logic active_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  // Disabled through a flop so that rst_n stays a pure async reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid_q <= '0;
      active_q <= 1'b0;
    end else begin
      expect_valid_q <= {expect_valid_q[LAT-2:0], in_valid};
      active_q <= 1'b1;
    end
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!active_q) out_valid == expect_valid_q[LAT-1])
  else $error("%m: out_valid is not in_valid delayed by %0d cycles", LAT);

  a_in_valid_known :
  assert property (@(posedge clk) disable iff (!active_q) !$isunknown(in_valid))
  else $error("%m: in_valid is unknown");

  a_result_known :
  assert property (@(posedge clk) disable iff (!active_q) out_valid |-> !$isunknown(out_result))
  else $error("%m: result is unknown");

  a_lanes_aligned :
  assert property (@(posedge clk) disable iff (!active_q) &lanes_agree)
  else $error("%m: internal lanes disagree on valid");

  // Inputs are only sampled with in_valid, so we only watch them then
  a_operands_known :
  assert property (@(posedge clk) disable iff (!active_q) in_valid |-> !$isunknown(in_data))
  else $warning("%m: operand has unknown bits");

endmodule

bind msv_fp_add msv_fpu_chk #(
    .LAT  (msv_pkg::LAT_ADD),
    .IN_W (65),
    .OUT_W(32)
) u_fpu_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_data    ({in_sub, in_a, in_b}),
    .out_valid  (out_valid),
    .out_result (out_result),
    .lanes_agree(1'b1)
);

bind msv_fp_mul msv_fpu_chk #(
    .LAT  (msv_pkg::LAT_MUL),
    .IN_W (64),
    .OUT_W(32)
) u_fpu_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_data    ({in_a, in_b}),
    .out_valid  (out_valid),
    .out_result (out_result),
    .lanes_agree(1'b1)
);

bind msv_fp_cmac msv_fpu_chk #(
    .LAT    (msv_pkg::LAT_CMAC),
    .IN_W   (194),
    .OUT_W  (64),
    .LANES_W(3)
) u_fpu_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_data({in_conj_b, in_sub, in_acc, in_a, in_b}),
    .out_valid(out_valid),
    .out_result(out_result),
    .lanes_agree({
      mul_out_valid == '0 || mul_out_valid == '1,
      sum_out_valid == '0 || sum_out_valid == '1,
      acc_out_valid == '0 || acc_out_valid == '1
    })
);

bind msv_fp_div msv_fpu_chk #(
    .LAT  (msv_pkg::LAT_DIV),
    .IN_W (64),
    .OUT_W(32)
) u_fpu_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_data    ({in_a, in_b}),
    .out_valid  (out_valid),
    .out_result (out_result),
    .lanes_agree(1'b1)
);

bind msv_fp_recip msv_fpu_chk #(
    .LAT  (msv_pkg::LAT_RECIP),
    .IN_W (32),
    .OUT_W(32)
) u_fpu_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_data    (in_a),
    .out_valid  (out_valid),
    .out_result (out_result),
    .lanes_agree(1'b1)
);

bind msv_fp_sqrt msv_fpu_chk #(
    .LAT  (msv_pkg::LAT_SQRT),
    .IN_W (32),
    .OUT_W(32)
) u_fpu_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_data    (in_a),
    .out_valid  (out_valid),
    .out_result (out_result),
    .lanes_agree(1'b1)
);

bind msv_fp_i2f msv_fpu_chk #(
    .LAT  (msv_pkg::LAT_I2F),
    .IN_W (40),
    .OUT_W(32)
) u_fpu_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_data    (in_a),
    .out_valid  (out_valid),
    .out_result (out_result),
    .lanes_agree(1'b1)
);

bind msv_fp_f2i16 msv_fpu_chk #(
    .LAT  (msv_pkg::LAT_F2I),
    .IN_W (40),
    .OUT_W(16)
) u_fpu_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_data    ({in_shift, in_a}),
    .out_valid  (out_valid),
    .out_result (out_result),
    .lanes_agree(1'b1)
);
