// FPU operator testbench against SoftFloat vectors
module tb_fpu
  import msv_pkg::*;
;

  localparam int unsigned OPS = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint cycle = 0;
  int passed[OPS];
  int failed[OPS];
  logic [OPS-1:0] done;
  logic [OPS-1:0] vectors_done;
  logic reset_phase = 1'b0;
  string vector_dir;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Reset at start, then two pulses under traffic once the vectors are done
  initial begin
    #0.2 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait (&vectors_done);
    reset_phase = 1'b1;
    repeat (12) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    #0.5 rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (20) @(negedge clk);
    reset_phase = 1'b0;
  end

  // add and subtract
  logic add_in_valid;
  logic [64:0] add_in_data;
  logic add_out_valid;
  msv_fp32_t add_out_result;

  tb_fpu_lane #(
      .NAME ("add"),
      .FILE ("build/fpu/vectors/add.hex"),
      .LAT  (LAT_ADD),
      .IN_W (65),
      .OUT_W(32)
  ) u_add_lane (
      .clk         (clk),
      .rst_n       (rst_n),
      .cycle       (cycle),
      .in_valid    (add_in_valid),
      .in_data     (add_in_data),
      .out_valid   (add_out_valid),
      .out_data    (add_out_result),
      .passed      (passed[0]),
      .failed      (failed[0]),
      .reset_phase (reset_phase),
      .vectors_done(vectors_done[0]),
      .done        (done[0])
  );

  msv_fp_add u_add (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (add_in_valid),
      .in_sub    (add_in_data[64]),
      .in_a      (add_in_data[63:32]),
      .in_b      (add_in_data[31:0]),
      .out_valid (add_out_valid),
      .out_result(add_out_result)
  );

  // mul
  logic mul_in_valid;
  logic [63:0] mul_in_data;
  logic mul_out_valid;
  logic [31:0] mul_out_data;

  tb_fpu_lane #(
      .NAME ("mul"),
      .FILE ("build/fpu/vectors/mul.hex"),
      .LAT  (LAT_MUL),
      .IN_W (64),
      .OUT_W(32)
  ) u_mul_lane (
      .clk         (clk),
      .rst_n       (rst_n),
      .cycle       (cycle),
      .in_valid    (mul_in_valid),
      .in_data     (mul_in_data),
      .out_valid   (mul_out_valid),
      .out_data    (mul_out_data),
      .passed      (passed[1]),
      .failed      (failed[1]),
      .reset_phase (reset_phase),
      .vectors_done(vectors_done[1]),
      .done        (done[1])
  );

  msv_fp_mul u_mul (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (mul_in_valid),
      .in_a      (mul_in_data[63:32]),
      .in_b      (mul_in_data[31:0]),
      .out_valid (mul_out_valid),
      .out_result(mul_out_data)
  );

  // cmac
  logic cmac_in_valid;
  logic [193:0] cmac_in_data;
  logic cmac_out_valid;
  logic [63:0] cmac_out_data;

  tb_fpu_lane #(
      .NAME ("cmac"),
      .FILE ("build/fpu/vectors/cmac.hex"),
      .LAT  (LAT_CMAC),
      .IN_W (194),
      .OUT_W(64)
  ) u_cmac_lane (
      .clk         (clk),
      .rst_n       (rst_n),
      .cycle       (cycle),
      .in_valid    (cmac_in_valid),
      .in_data     (cmac_in_data),
      .out_valid   (cmac_out_valid),
      .out_data    (cmac_out_data),
      .passed      (passed[2]),
      .failed      (failed[2]),
      .reset_phase (reset_phase),
      .vectors_done(vectors_done[2]),
      .done        (done[2])
  );

  msv_fp_cmac u_cmac (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (cmac_in_valid),
      .in_acc    (cmac_in_data[191:128]),
      .in_a      (cmac_in_data[127:64]),
      .in_b      (cmac_in_data[63:0]),
      .in_conj_b (cmac_in_data[193]),
      .in_sub    (cmac_in_data[192]),
      .out_valid (cmac_out_valid),
      .out_result(cmac_out_data)
  );

  // div
  logic div_in_valid;
  logic [63:0] div_in_data;
  logic div_out_valid;
  logic [31:0] div_out_data;

  tb_fpu_lane #(
      .NAME ("div"),
      .FILE ("build/fpu/vectors/div.hex"),
      .LAT  (LAT_DIV),
      .IN_W (64),
      .OUT_W(32)
  ) u_div_lane (
      .clk         (clk),
      .rst_n       (rst_n),
      .cycle       (cycle),
      .in_valid    (div_in_valid),
      .in_data     (div_in_data),
      .out_valid   (div_out_valid),
      .out_data    (div_out_data),
      .passed      (passed[3]),
      .failed      (failed[3]),
      .reset_phase (reset_phase),
      .vectors_done(vectors_done[3]),
      .done        (done[3])
  );

  msv_fp_div u_div (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (div_in_valid),
      .in_a      (div_in_data[63:32]),
      .in_b      (div_in_data[31:0]),
      .out_valid (div_out_valid),
      .out_result(div_out_data)
  );

  // recip
  logic recip_in_valid;
  logic [31:0] recip_in_data;
  logic recip_out_valid;
  logic [31:0] recip_out_data;

  tb_fpu_lane #(
      .NAME ("recip"),
      .FILE ("build/fpu/vectors/recip.hex"),
      .LAT  (LAT_RECIP),
      .IN_W (32),
      .OUT_W(32)
  ) u_recip_lane (
      .clk         (clk),
      .rst_n       (rst_n),
      .cycle       (cycle),
      .in_valid    (recip_in_valid),
      .in_data     (recip_in_data),
      .out_valid   (recip_out_valid),
      .out_data    (recip_out_data),
      .passed      (passed[4]),
      .failed      (failed[4]),
      .reset_phase (reset_phase),
      .vectors_done(vectors_done[4]),
      .done        (done[4])
  );

  msv_fp_recip u_recip (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (recip_in_valid),
      .in_a      (recip_in_data),
      .out_valid (recip_out_valid),
      .out_result(recip_out_data)
  );

  // sqrt
  logic sqrt_in_valid;
  logic [31:0] sqrt_in_data;
  logic sqrt_out_valid;
  logic [31:0] sqrt_out_data;

  tb_fpu_lane #(
      .NAME ("sqrt"),
      .FILE ("build/fpu/vectors/sqrt.hex"),
      .LAT  (LAT_SQRT),
      .IN_W (32),
      .OUT_W(32)
  ) u_sqrt_lane (
      .clk         (clk),
      .rst_n       (rst_n),
      .cycle       (cycle),
      .in_valid    (sqrt_in_valid),
      .in_data     (sqrt_in_data),
      .out_valid   (sqrt_out_valid),
      .out_data    (sqrt_out_data),
      .passed      (passed[5]),
      .failed      (failed[5]),
      .reset_phase (reset_phase),
      .vectors_done(vectors_done[5]),
      .done        (done[5])
  );

  msv_fp_sqrt u_sqrt (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (sqrt_in_valid),
      .in_a      (sqrt_in_data),
      .out_valid (sqrt_out_valid),
      .out_result(sqrt_out_data)
  );

  // i2f
  logic i2f_in_valid;
  logic [39:0] i2f_in_data;
  logic i2f_out_valid;
  logic [31:0] i2f_out_data;

  tb_fpu_lane #(
      .NAME ("i2f"),
      .FILE ("build/fpu/vectors/i2f.hex"),
      .LAT  (LAT_I2F),
      .IN_W (40),
      .OUT_W(32)
  ) u_i2f_lane (
      .clk         (clk),
      .rst_n       (rst_n),
      .cycle       (cycle),
      .in_valid    (i2f_in_valid),
      .in_data     (i2f_in_data),
      .out_valid   (i2f_out_valid),
      .out_data    (i2f_out_data),
      .passed      (passed[6]),
      .failed      (failed[6]),
      .reset_phase (reset_phase),
      .vectors_done(vectors_done[6]),
      .done        (done[6])
  );

  msv_fp_i2f u_i2f (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (i2f_in_valid),
      .in_a      (i2f_in_data),
      .out_valid (i2f_out_valid),
      .out_result(i2f_out_data)
  );

  // f2i16
  logic f2i16_in_valid;
  logic [39:0] f2i16_in_data;
  logic f2i16_out_valid;
  logic [15:0] f2i16_out_data;

  tb_fpu_lane #(
      .NAME ("f2i16"),
      .FILE ("build/fpu/vectors/f2i16.hex"),
      .LAT  (LAT_F2I),
      .IN_W (40),
      .OUT_W(16)
  ) u_f2i16_lane (
      .clk         (clk),
      .rst_n       (rst_n),
      .cycle       (cycle),
      .in_valid    (f2i16_in_valid),
      .in_data     (f2i16_in_data),
      .out_valid   (f2i16_out_valid),
      .out_data    (f2i16_out_data),
      .passed      (passed[7]),
      .failed      (failed[7]),
      .reset_phase (reset_phase),
      .vectors_done(vectors_done[7]),
      .done        (done[7])
  );

  msv_fp_f2i16 u_f2i16 (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (f2i16_in_valid),
      .in_a      (f2i16_in_data[31:0]),
      .in_shift  (f2i16_in_data[39:32]),
      .out_valid (f2i16_out_valid),
      .out_result(f2i16_out_data)
  );

  initial begin
    int total_passed;
    int total_failed;
    wait (rst_n);
    wait (&done);
    total_passed = 0;
    total_failed = 0;
    for (int i = 0; i < OPS; i++) begin
      total_passed += passed[i];
      total_failed += failed[i];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "FPU test failed");
    $finish;
  end

endmodule
