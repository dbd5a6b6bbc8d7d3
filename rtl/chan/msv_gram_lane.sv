// Gram array lane.
// Each lane owns one entry B[r][c] for a whole pass. It picks samples r and c out of every H row,
// forms conj(H[r]) * H[c] with four exact 16x16 products and adds it into a 40-bit accumulator,
// which the first row of a pass loads instead of adding to.
module msv_gram_lane
  import msv_pkg::*;
#(
    parameter int unsigned ACC_W = 40
) (
    input  logic                     clk,
    input  msv_h_row_t               chbuf_row_s2,
    input  logic        [KIDX_W-1:0] lane_row,
    input  logic        [KIDX_W-1:0] lane_col,
    input  logic                     valid_s2,
    input  logic                     valid_s3,
    input  logic                     valid_s4,
    input  logic                     valid_s5,
    input  logic                     first_s5,
    output logic signed [ ACC_W-1:0] acc_re_s6,
    output logic signed [ ACC_W-1:0] acc_im_s6
);

  localparam int unsigned PROD_W = 32;
  localparam int unsigned SUM_W = PROD_W + 1;

  msv_cint16_t left_s3;
  msv_cint16_t right_s3;

  logic signed [PROD_W-1:0] prod_rr_s4;
  logic signed [PROD_W-1:0] prod_ii_s4;
  logic signed [PROD_W-1:0] prod_ri_s4;
  logic signed [PROD_W-1:0] prod_ir_s4;

  logic signed [SUM_W-1:0] sum_re_s5;
  logic signed [SUM_W-1:0] sum_im_s5;

  // Operand select
  always_ff @(posedge clk) begin
    if (valid_s2) begin
      left_s3  <= chbuf_row_s2[lane_row];
      right_s3 <= chbuf_row_s2[lane_col];
    end
  end

  // Products
  always_ff @(posedge clk) begin
    if (valid_s3) begin
      prod_rr_s4 <= left_s3.re * right_s3.re;
      prod_ii_s4 <= left_s3.im * right_s3.im;
      prod_ri_s4 <= left_s3.re * right_s3.im;
      prod_ir_s4 <= left_s3.im * right_s3.re;
    end
  end

  // Conjugate-left sums
  always_ff @(posedge clk) begin
    if (valid_s4) begin
      sum_re_s5 <= SUM_W'(prod_rr_s4) + SUM_W'(prod_ii_s4);
      sum_im_s5 <= SUM_W'(prod_ri_s4) - SUM_W'(prod_ir_s4);
    end
  end

  // Accumulate
  always_ff @(posedge clk) begin
    if (valid_s5) begin
      if (first_s5) begin
        acc_re_s6 <= ACC_W'(sum_re_s5);
        acc_im_s6 <= ACC_W'(sum_im_s5);
      end else begin
        acc_re_s6 <= acc_re_s6 + ACC_W'(sum_re_s5);
        acc_im_s6 <= acc_im_s6 + ACC_W'(sum_im_s5);
      end
    end
  end

endmodule
