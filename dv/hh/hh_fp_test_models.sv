// Test models of the FP32 operators for the Householder unit test only.
// They call the C operator model through DPI and delay the result by the operator
// latency. The unit test uses them only when built with HH_FPU=model.
import "DPI-C" function int unsigned msv_fp_add(
  input int unsigned a,
  input int unsigned b
);
import "DPI-C" function int unsigned msv_fp_sub(
  input int unsigned a,
  input int unsigned b
);
import "DPI-C" function int unsigned msv_fp_mul(
  input int unsigned a,
  input int unsigned b
);
import "DPI-C" function int unsigned msv_fp_recip(input int unsigned a);
import "DPI-C" function int unsigned msv_fp_sqrt(input int unsigned a);
import "DPI-C" function void msv_fp_cmac_words(
  input int unsigned acc[2],
  input int unsigned a[2],
  input int unsigned b[2],
  input int conj_b,
  input int sub,
  output int unsigned y[2]
);

module msv_fp_add
  import msv_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      in_valid,
    input  logic      in_sub,
    input  msv_fp32_t in_a,
    input  msv_fp32_t in_b,
    output logic      out_valid,
    output msv_fp32_t out_result
);
  logic      [LAT_ADD-1:0] valid_pipe;
  msv_fp32_t [LAT_ADD-1:0] result_pipe;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_pipe <= '0;
    else valid_pipe <= {valid_pipe[LAT_ADD-2:0], in_valid};
  end
  always_ff @(posedge clk) begin
    result_pipe <= {
      result_pipe[LAT_ADD-2:0], in_sub ? msv_fp_sub(in_a, in_b) : msv_fp_add(in_a, in_b)
    };
  end
  assign out_valid  = valid_pipe[LAT_ADD-1];
  assign out_result = result_pipe[LAT_ADD-1];
endmodule

module msv_fp_mul
  import msv_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      in_valid,
    input  msv_fp32_t in_a,
    input  msv_fp32_t in_b,
    output logic      out_valid,
    output msv_fp32_t out_result
);
  logic      [LAT_MUL-1:0] valid_pipe;
  msv_fp32_t [LAT_MUL-1:0] result_pipe;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_pipe <= '0;
    else valid_pipe <= {valid_pipe[LAT_MUL-2:0], in_valid};
  end
  always_ff @(posedge clk) begin
    result_pipe <= {result_pipe[LAT_MUL-2:0], msv_fp_mul(in_a, in_b)};
  end
  assign out_valid  = valid_pipe[LAT_MUL-1];
  assign out_result = result_pipe[LAT_MUL-1];
endmodule

module msv_fp_recip
  import msv_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      in_valid,
    input  msv_fp32_t in_a,
    output logic      out_valid,
    output msv_fp32_t out_result
);
  logic      [LAT_RECIP-1:0] valid_pipe;
  msv_fp32_t [LAT_RECIP-1:0] result_pipe;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_pipe <= '0;
    else valid_pipe <= {valid_pipe[LAT_RECIP-2:0], in_valid};
  end
  always_ff @(posedge clk) begin
    result_pipe <= {result_pipe[LAT_RECIP-2:0], msv_fp_recip(in_a)};
  end
  assign out_valid  = valid_pipe[LAT_RECIP-1];
  assign out_result = result_pipe[LAT_RECIP-1];
endmodule

module msv_fp_sqrt
  import msv_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      in_valid,
    input  msv_fp32_t in_a,
    output logic      out_valid,
    output msv_fp32_t out_result
);
  logic      [LAT_SQRT-1:0] valid_pipe;
  msv_fp32_t [LAT_SQRT-1:0] result_pipe;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_pipe <= '0;
    else valid_pipe <= {valid_pipe[LAT_SQRT-2:0], in_valid};
  end
  always_ff @(posedge clk) begin
    result_pipe <= {result_pipe[LAT_SQRT-2:0], msv_fp_sqrt(in_a)};
  end
  assign out_valid  = valid_pipe[LAT_SQRT-1];
  assign out_result = result_pipe[LAT_SQRT-1];
endmodule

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
  logic       [LAT_CMAC-1:0] valid_pipe;
  msv_cfp32_t [LAT_CMAC-1:0] result_pipe;
  msv_cfp32_t                result_now;
  always_comb begin
    int unsigned acc_words[2];
    int unsigned a_words  [2];
    int unsigned b_words  [2];
    int unsigned y_words  [2];
    acc_words = '{in_acc.re, in_acc.im};
    a_words   = '{in_a.re, in_a.im};
    b_words   = '{in_b.re, in_b.im};
    msv_fp_cmac_words(acc_words, a_words, b_words, int'(in_conj_b), int'(in_sub), y_words);
    result_now = '{re: y_words[0], im: y_words[1]};
  end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_pipe <= '0;
    else valid_pipe <= {valid_pipe[LAT_CMAC-2:0], in_valid};
  end
  always_ff @(posedge clk) begin
    result_pipe <= {result_pipe[LAT_CMAC-2:0], result_now};
  end
  assign out_valid  = valid_pipe[LAT_CMAC-1];
  assign out_result = result_pipe[LAT_CMAC-1];
endmodule
