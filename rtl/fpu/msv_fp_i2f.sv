// Signed 40-bit integer to FP32, two stages
module msv_fp_i2f
  import msv_pkg::*;
  import msv_fp_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    input  logic signed [39:0] in_a,
    output logic               out_valid,
    output msv_fp32_t          out_result
);

  localparam int unsigned INT_W = 40;
  localparam int unsigned LZC_W = 6;

  typedef struct packed {
    logic             sign;
    logic [INT_W-1:0] magnitude;
    logic [LZC_W-1:0] lead_zeros;
  } i2f_stage_t;

  i2f_stage_t stage_d;
  i2f_stage_t stage_s1;
  logic valid_s1;

  logic [INT_W-1:0] normalized;
  msv_fp_exp_t exp;
  msv_fp32_t result;

  // Magnitude and leading zeros
  always_comb begin
    stage_d.sign = in_a[INT_W-1];
    stage_d.magnitude = stage_d.sign ? INT_W'(-in_a) : INT_W'(in_a);
    stage_d.lead_zeros = lzc40(stage_d.magnitude);
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      stage_s1 <= stage_d;
    end
  end

  // Normalize and round
  always_comb begin
    normalized = stage_s1.magnitude << stage_s1.lead_zeros;
    exp = msv_fp_exp_t'(EXP_BIAS + INT_W - 1) - msv_fp_exp_t'(stage_s1.lead_zeros);
    if (stage_s1.magnitude == '0) begin
      result = FP32_ZERO;
    end else begin
      result = fp_round(
        stage_s1.sign,
        exp,
        normalized[INT_W-1-:MANT_W],
        normalized[INT_W-1-MANT_W],
        |normalized[INT_W-2-MANT_W:0]
      );
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      out_result <= result;
    end
  end

  // Valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      valid_s1  <= in_valid;
      out_valid <= valid_s1;
    end
  end

endmodule
