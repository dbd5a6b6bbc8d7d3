// One operator port of the FPU testbench: reads vectors, drives, checks
module tb_fpu_lane #(
    parameter string       NAME  = "op",
    parameter string       FILE  = "op.hex",
    parameter int unsigned LAT   = 2,
    parameter int unsigned IN_W  = 64,
    parameter int unsigned OUT_W = 32,
    // vectors driven with random idle cycles before the back-to-back run
    parameter int unsigned GAPPY = 2000
) (
    input  logic               clk,
    input  logic               rst_n,
    input  longint             cycle,
    output logic               in_valid,
    output logic   [ IN_W-1:0] in_data,
    input  logic               out_valid,
    input  logic   [OUT_W-1:0] out_data,
    input  logic               reset_phase,
    output int                 passed,
    output int                 failed,
    output logic               vectors_done,
    output logic               done
);

  logic [IN_W-1:0] stimulus[$];
  logic [OUT_W-1:0] expected[$];
  logic [OUT_W-1:0] pending[$];
  logic [IN_W-1:0] pending_in[$];
  longint issued_at[$];
  int latency_errors;
  int order_errors;
  int shown;
  logic [OUT_W-1:0] drive_expected;
  int reset_drops;
  bit driving_done;

  // Vector file
  initial begin
    int fd;
    int status;
    logic [IN_W-1:0] word_in;
    logic [OUT_W-1:0] word_out;
    fd = $fopen(FILE, "r");
    if (fd == 0) $fatal(1, "%s: cannot open %s", NAME, FILE);
    while (!$feof(
        fd
    )) begin
      status = $fscanf(fd, "%h %h\n", word_in, word_out);
      if (status == 2) begin
        stimulus.push_back(word_in);
        expected.push_back(word_out);
      end else if (status != -1) begin
        $fatal(1, "%s: unparsed line after %0d vectors", NAME, stimulus.size());
      end
    end
    $fclose(fd);
    if (stimulus.size() == 0) $fatal(1, "%s: no vectors", NAME);
  end

  // Driver, gaps first, then one operation every cycle
  initial begin
    in_valid = 1'b0;
    in_data = '0;
    driving_done = 1'b0;
    @(posedge rst_n);
    repeat (3) @(negedge clk);
    for (int i = 0; i < stimulus.size(); i++) begin
      if (i < int'(GAPPY)) begin
        while ($urandom_range(
            3
        ) == 0) begin
          in_valid = 1'b0;
          for (int bit_index = 0; bit_index < int'(IN_W); bit_index += 32) begin
            in_data[bit_index+:32] = $urandom;
          end
          @(negedge clk);
        end
      end
      in_valid = 1'b1;
      in_data = stimulus[i];
      drive_expected = expected[i];
      @(negedge clk);
    end
    in_valid = 1'b0;
    repeat (LAT + 2) @(negedge clk);
    vectors_done = 1'b1;

    // Back-to-back traffic through the reset pulses of the top level
    wait (reset_phase);
    for (int i = 0; reset_phase; i++) begin
      in_valid = 1'b1;
      in_data = stimulus[i%stimulus.size()];
      drive_expected = expected[i%stimulus.size()];
      @(negedge clk);
    end
    in_valid = 1'b0;
    driving_done = 1'b1;
  end

  // Results in flight are lost in a reset
  always @(negedge rst_n) begin
    reset_drops += pending.size();
    pending.delete();
    pending_in.delete();
    issued_at.delete();
  end

  // Monitor
  always @(posedge clk) begin
    if (!rst_n && out_valid) begin
      failed++;
      order_errors++;
      $display("%s: out_valid in reset at cycle %0d", NAME, cycle);
    end
    if (rst_n) begin
      if (out_valid) begin
        if (pending.size() == 0) begin
          failed++;
          order_errors++;
          $display("%s: result without an operation at cycle %0d", NAME, cycle);
        end else begin
          logic [OUT_W-1:0] want;
          logic [IN_W-1:0] operands;
          longint issue;
          want = pending.pop_front();
          operands = pending_in.pop_front();
          issue = issued_at.pop_front();
          if (cycle - issue != longint'(LAT)) begin
            latency_errors++;
            failed++;
          end else if (out_data !== want) begin
            failed++;
            if (shown < 10) begin
              shown++;
              $display("%s: in %h expected %h got %h", NAME, operands, want, out_data);
            end
          end else begin
            passed++;
          end
        end
      end
      if (in_valid) begin
        pending.push_back(drive_expected);
        pending_in.push_back(in_data);
        issued_at.push_back(cycle);
      end
    end
  end

  initial begin
    passed = 0;
    failed = 0;
    reset_drops = 0;
    latency_errors = 0;
    order_errors = 0;
    shown = 0;
    done = 1'b0;
    wait (driving_done);
    repeat (LAT + 4) @(posedge clk);
    if (pending.size() != 0) begin
      $display("%s: %0d results never arrived", NAME, pending.size());
      failed += pending.size();
    end
    if (passed + failed < stimulus.size()) begin
      $display("%s: %0d vectors driven, %0d checked", NAME, stimulus.size(), passed + failed);
      failed++;
    end
    if (reset_drops == 0) begin
      $display("%s: no operation was in flight at a reset", NAME);
      failed++;
    end
    $display("%-6s %7d passed, %0d failed (%0d latency errors, %0d unexpected results)", NAME,
             passed, failed, latency_errors, order_errors);
    done = 1'b1;
  end

endmodule
