// One Householder lane: the column registers x, u, p and w of its matrix column, the
// norm term, and the two complex multiply-adds shared by the matrix-vector product,
// the correction, w and the rank-2 update. The stage controller picks the operation of
// the first multiply-add every cycle, and the second one only ever finishes the update.
module msv_hh_lane
  import msv_pkg::*;
  import msv_hh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Column registers
    input  logic       x_load,
    input  msv_cfp32_t x_row,
    input  logic       u_load,
    input  logic       u_take_lead,
    input  logic       u_keep_x,
    input  msv_cfp32_t u_lead,
    input  logic       p_load,
    input  msv_cfp32_t p_value,
    output msv_cfp32_t lane_x,
    output msv_cfp32_t lane_u,
    output msv_cfp32_t lane_w,

    // Norm term
    input  logic      norm_valid,
    output logic      norm_out_valid,
    output msv_fp32_t norm_out,

    // First multiply-add
    input  logic       first_valid,
    input  hh_op_e     first_op,
    input  msv_cfp32_t first_row,
    input  msv_cfp32_t first_u_row,
    input  msv_fp32_t  first_kk,
    output logic       first_out_valid,
    output msv_cfp32_t first_out,

    // Second multiply-add
    input  logic       second_valid,
    input  msv_cfp32_t second_w_row,
    output logic       second_out_valid,
    output msv_cfp32_t second_out
);

  localparam msv_cfp32_t CFP32_ZERO = '0;

  msv_cfp32_t x_q;
  msv_cfp32_t u_q;
  msv_cfp32_t p_q;
  msv_cfp32_t w_q;

  // Column parts below 2^-60 are flushed to a signed zero when they load. Their squares
  // would otherwise flush only in part and leave the norm sum and the phase inconsistent.
  localparam logic [7:0] X_EXP_MIN = 8'd67;

  function automatic msv_fp32_t flush_small(input msv_fp32_t value);
    if (value[30:23] < X_EXP_MIN) return {value[31], 31'd0};
    return value;
  endfunction

  always_ff @(posedge clk) begin
    if (x_load) begin
      x_q <= '{re: flush_small(x_row.re), im: flush_small(fp32_neg(x_row.im))};
    end
  end

  always_ff @(posedge clk) begin
    if (u_load) begin
      if (u_take_lead) begin
        u_q <= u_lead;
      end else if (u_keep_x) begin
        u_q <= x_q;
      end else begin
        u_q <= CFP32_ZERO;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (p_load) begin
      p_q <= p_value;
    end
  end

  // w lands from the first multiply-add
  logic w_load;

  always_ff @(posedge clk) begin
    if (w_load) begin
      w_q <= first_out;
    end
  end

  assign lane_x = x_q;
  assign lane_u = u_q;
  assign lane_w = w_q;

  // Norm term |x|^2
  logic      square_valid;
  msv_fp32_t square_re;
  msv_fp32_t square_im;

  msv_fp_mul u_square_re (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (norm_valid),
      .in_a      (x_q.re),
      .in_b      (x_q.re),
      .out_valid (square_valid),
      .out_result(square_re)
  );

  // The real square carries the valid
  /* verilator lint_off PINCONNECTEMPTY */
  msv_fp_mul u_square_im (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (norm_valid),
      .in_a      (x_q.im),
      .in_b      (x_q.im),
      .out_valid (),
      .out_result(square_im)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  msv_fp_add u_norm_add (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (square_valid),
      .in_sub    (1'b0),
      .in_a      (square_re),
      .in_b      (square_im),
      .out_valid (norm_out_valid),
      .out_result(norm_out)
  );

  // Operands of the first multiply-add
  msv_cfp32_t first_acc;
  msv_cfp32_t first_a;
  msv_cfp32_t first_b;
  logic       first_conj;
  logic       first_sub;

  always_comb begin
    first_acc  = CFP32_ZERO;
    first_a    = first_row;
    first_b    = u_q;
    first_conj = 1'b0;
    first_sub  = 1'b0;
    unique case (first_op)
      HH_OP_MATVEC: begin
        first_a = first_row;
        first_b = u_q;
      end
      HH_OP_CORR: begin
        first_a    = p_q;
        first_b    = u_q;
        first_conj = 1'b1;
      end
      HH_OP_W: begin
        first_acc = p_q;
        first_a   = u_q;
        first_b   = '{re: first_kk, im: FP32_ZERO};
        first_sub = 1'b1;
      end
      HH_OP_UPDATE: begin
        first_acc  = first_row;
        first_a    = first_u_row;
        first_b    = w_q;
        first_conj = 1'b1;
        first_sub  = 1'b1;
      end
      default: ;
    endcase
  end

  // The op travels beside the multiply-add so w knows its result
  hh_op_e [LAT_CMAC-1:0] first_op_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_op_pipe <= {LAT_CMAC{HH_OP_NONE}};
    end else begin
      first_op_pipe <= {first_op_pipe[LAT_CMAC-2:0], first_valid ? first_op : HH_OP_NONE};
    end
  end

  msv_fp_cmac u_first (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (first_valid),
      .in_acc    (first_acc),
      .in_a      (first_a),
      .in_b      (first_b),
      .in_conj_b (first_conj),
      .in_sub    (first_sub),
      .out_valid (first_out_valid),
      .out_result(first_out)
  );

  assign w_load = first_out_valid && (first_op_pipe[LAT_CMAC-1] == HH_OP_W);

  msv_fp_cmac u_second (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (second_valid),
      .in_acc    (first_out),
      .in_a      (second_w_row),
      .in_b      (u_q),
      .in_conj_b (1'b1),
      .in_sub    (1'b1),
      .out_valid (second_out_valid),
      .out_result(second_out)
  );

endmodule
