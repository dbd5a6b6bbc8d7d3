// FP32 complex multiply-add, acc +- a * b or acc +- a * conj(b)
//
// Four multipliers feed two adders that form the real and imaginary products,
// and two more adders apply the accumulator. Every step rounds on its own,
// so the result matches the separate operations bit for bit.
module msv_fp_cmac
  import msv_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       in_valid,
    input  msv_cfp32_t in_acc,
    input  msv_cfp32_t in_a,
    input  msv_cfp32_t in_b,
    input  logic       in_conj_b,
    input  logic       in_sub,
    output logic       out_valid,
    output msv_cfp32_t out_result
);

  localparam int unsigned ACC_DELAY = LAT_MUL + LAT_ADD;

  msv_fp32_t b_im;
  msv_fp32_t prod_rr;
  msv_fp32_t prod_ii;
  msv_fp32_t prod_ri;
  msv_fp32_t prod_ir;
  msv_fp32_t sum_re;
  msv_fp32_t sum_im;

  // Only one valid of each group drives the pipeline. The others are read
  // by the bound checker, which compares them.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [3:0] mul_out_valid;
  logic [1:0] sum_out_valid;
  logic [1:0] acc_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  msv_cfp32_t acc_delay_q[ACC_DELAY];
  logic sub_delay_q[ACC_DELAY];
  logic [ACC_DELAY-2:0] valid_delay_q;

  // Conjugate by sign flip, which is exact
  assign b_im = {in_b.im[31] ^ in_conj_b, in_b.im[30:0]};

  // Real products
  msv_fp_mul u_mul_rr (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_a      (in_a.re),
      .in_b      (in_b.re),
      .out_valid (mul_out_valid[0]),
      .out_result(prod_rr)
  );

  msv_fp_mul u_mul_ii (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_a      (in_a.im),
      .in_b      (b_im),
      .out_valid (mul_out_valid[1]),
      .out_result(prod_ii)
  );

  msv_fp_mul u_mul_ri (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_a      (in_a.re),
      .in_b      (b_im),
      .out_valid (mul_out_valid[2]),
      .out_result(prod_ri)
  );

  msv_fp_mul u_mul_ir (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_a      (in_a.im),
      .in_b      (in_b.re),
      .out_valid (mul_out_valid[3]),
      .out_result(prod_ir)
  );

  // Complex product
  msv_fp_add u_add_re (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (mul_out_valid[0]),
      .in_sub    (1'b1),
      .in_a      (prod_rr),
      .in_b      (prod_ii),
      .out_valid (sum_out_valid[0]),
      .out_result(sum_re)
  );

  msv_fp_add u_add_im (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (mul_out_valid[2]),
      .in_sub    (1'b0),
      .in_a      (prod_ri),
      .in_b      (prod_ir),
      .out_valid (sum_out_valid[1]),
      .out_result(sum_im)
  );

  // Accumulator delay
  always_ff @(posedge clk) begin
    if (in_valid) begin
      acc_delay_q[0] <= in_acc;
      sub_delay_q[0] <= in_sub;
    end
    for (int i = 1; i < ACC_DELAY; i++) begin
      if (valid_delay_q[i-1]) begin
        acc_delay_q[i] <= acc_delay_q[i-1];
        sub_delay_q[i] <= sub_delay_q[i-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_delay_q <= '0;
    end else begin
      valid_delay_q <= {valid_delay_q[ACC_DELAY-3:0], in_valid};
    end
  end

  // Accumulate
  msv_fp_add u_acc_re (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (sum_out_valid[0]),
      .in_sub    (sub_delay_q[ACC_DELAY-1]),
      .in_a      (acc_delay_q[ACC_DELAY-1].re),
      .in_b      (sum_re),
      .out_valid (acc_out_valid[0]),
      .out_result(out_result.re)
  );

  msv_fp_add u_acc_im (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (sum_out_valid[1]),
      .in_sub    (sub_delay_q[ACC_DELAY-1]),
      .in_a      (acc_delay_q[ACC_DELAY-1].im),
      .in_b      (sum_im),
      .out_valid (acc_out_valid[1]),
      .out_result(out_result.im)
  );

  // The lanes carry identical valids, compared in the checker
  assign out_valid = acc_out_valid[0];

endmodule
