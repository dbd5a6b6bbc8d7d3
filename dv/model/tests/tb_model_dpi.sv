// DPI layer of the transaction model: schedule against msv_sched_pkg, Gram against integer sums
module tb_model_dpi;
  import msv_sched_pkg::*;

  `include "msv_model_dpi.svh"

  localparam int M_TOP = 128;
  localparam int K_TOP = 32;
  localparam int M_BUILD = msv_pkg::M_MAX;
  localparam int K_BUILD = msv_pkg::K_MAX;
  localparam int SEED_DPI_GRAM = 7;

  int passed = 0;
  int failed = 0;

  int h[M_TOP*K_TOP];
  int gram[K_TOP*(K_TOP+1)];
  int sigma[K_TOP];
  int inv_sigma[K_TOP];
  int v[2*K_TOP*K_TOP];
  int u[2*M_TOP*K_TOP];
  int u_scale[K_TOP];

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endfunction

  // Schedule table, every stage and the total
  task automatic check_schedule();
    int mismatches = 0;
    int points = 0;
    for (int k = 1; k <= K_BUILD; k++) begin
      for (int m = k; m <= M_BUILD; m += (m < 40) ? 1 : 7) begin
        for (int t = 1; t <= k; t += (k > 8) ? 3 : 1) begin
          for (int iters = 1; iters <= 31; iters += 5) begin
            int want[6];
            want[0] = lat_total(m, k, t, iters);
            want[1] = lat_gram(m, k);
            want[2] = lat_hh(k);
            want[3] = lat_dc(k, iters);
            want[4] = lat_back(k, t);
            want[5] = lat_ub(m, k, t);
            for (int stage = 0; stage <= 5; stage++) begin
              points++;
              if (msv_model_latency(m, k, t, iters, stage) != want[stage]) begin
                if (mismatches < 5) begin
                  $display(
                      "schedule M=%0d K=%0d T=%0d iters=%0d stage %0d: package %0d, model %0d", m,
                      k, t, iters, stage, want[stage], msv_model_latency(m, k, t, iters, stage));
                end
                mismatches++;
              end
            end
          end
        end
      end
    end
    $display("schedule: %0d points, %0d mismatches", points, mismatches);
    check(mismatches == 0 && points > 0, "schedule table against msv_sched_pkg");
  endtask

  function automatic int fill_sample(input int mode);
    case (mode)
      0: return $urandom();
      1: return 32'h8000_8000;
      2: return 0;
      default: return {16'h7fff, 16'h8000};
    endcase
  endfunction

  // Integer to FP32 with round to nearest even, in integer arithmetic
  function automatic logic [31:0] int_to_fp32(input longint value);
    logic sign;
    logic [63:0] magnitude;
    int msb;
    int drop;
    int position;
    logic [63:0] kept;
    logic [63:0] rest;
    logic [63:0] half;
    if (value == 0) return 32'h0;
    sign = value < 0;
    magnitude = sign ? 64'(-value) : 64'(value);
    msb = 0;
    for (int bit_index = 0; bit_index < 64; bit_index++) begin
      if (magnitude[bit_index]) msb = bit_index;
    end
    drop = (msb > 23) ? msb - 23 : 0;
    kept = magnitude >> drop;
    rest = magnitude - (kept << drop);
    half = (drop > 0) ? (64'd1 << (drop - 1)) : 64'd0;
    if (drop > 0 && (rest > half || (rest == half && kept[0]))) kept = kept + 1;
    if (kept[24]) begin
      kept = kept >> 1;
      drop++;
    end
    position = (msb > 23) ? 23 : msb;
    kept = kept << (23 - position);
    return {sign, 8'(127 + position + drop), kept[22:0]};
  endfunction

  // Gram entries against longint sums converted once
  task automatic check_gram(input int m, input int k, input int mode);
    int status;
    int mismatches = 0;
    int word = 0;
    for (int i = 0; i < m * k; i++) h[i] = fill_sample(mode);
    status = msv_model_stage_gram(m, k, h, gram);
    check(status == MSV_MODEL_OK, $sformatf("gram status %0d at M=%0d K=%0d", status, m, k));
    for (int row = 0; row < k; row++) begin
      for (int col = row; col < k; col++) begin
        longint sum_re = 0;
        longint sum_im = 0;
        for (int antenna = 0; antenna < m; antenna++) begin
          longint left_re = longint'($signed(h[antenna*k+row][15:0]));
          longint left_im = longint'($signed(h[antenna*k+row][31:16]));
          longint right_re = longint'($signed(h[antenna*k+col][15:0]));
          longint right_im = longint'($signed(h[antenna*k+col][31:16]));
          sum_re += left_re * right_re + left_im * right_im;
          sum_im += left_re * right_im - left_im * right_re;
        end
        if (gram[2*word] != int_to_fp32(sum_re) || gram[2*word+1] != int_to_fp32(sum_im)) begin
          mismatches++;
        end
        word++;
      end
    end
    check(mismatches == 0, $sformatf(
          "gram M=%0d K=%0d fill %0d: %0d entries differ", m, k, mode, mismatches));
  endtask

  // U of an identity V with 1/σ = 1 is H itself, and zero where 1/σ is zero
  task automatic check_ub_identity(input int m, input int k, input int t);
    int status;
    int mismatches = 0;
    for (int i = 0; i < m * k; i++) h[i] = $urandom();
    for (int column = 0; column < t; column++) begin
      for (int row = 0; row < k; row++) begin
        v[2*(column*k+row)]   = (row == column) ? 32'h3f80_0000 : 32'h0;
        v[2*(column*k+row)+1] = 32'h0;
      end
      inv_sigma[column] = (column == t - 1 && t > 1) ? 32'h0 : 32'h3f80_0000;
    end
    status = msv_model_stage_ub(m, k, t, 0, h, v, inv_sigma, u, u_scale);
    check(status == MSV_MODEL_OK, $sformatf("ub status %0d", status));
    for (int column = 0; column < t; column++) begin
      for (int row = 0; row < m; row++) begin
        bit truncated = inv_sigma[column] == 0;
        logic [31:0] want_re = truncated ? 32'h0 : int_to_fp32(
            longint'($signed(h[row*k+column][15:0]))
        );
        logic [31:0] want_im = truncated ? 32'h0 : int_to_fp32(
            longint'($signed(h[row*k+column][31:16]))
        );
        if (u[2*(column*m+row)] != want_re || u[2*(column*m+row)+1] != want_im) mismatches++;
      end
      if (u_scale[column] != 0) mismatches++;
    end
    check(mismatches == 0, $sformatf(
          "ub identity M=%0d K=%0d T=%0d: %0d entries differ", m, k, t, mismatches));

    // Same columns in int16: the shift puts the largest part in [2^14, 2^15)
    mismatches = 0;
    status = msv_model_stage_ub(m, k, t, 1, h, v, inv_sigma, u, u_scale);
    check(status == MSV_MODEL_OK, $sformatf("ub int16 status %0d", status));
    for (int column = 0; column < t; column++) begin
      int largest = 0;
      int shift;
      for (int row = 0; row < m; row++) begin
        largest = max_magnitude(largest, h[row*k+column][15:0]);
        largest = max_magnitude(largest, h[row*k+column][31:16]);
      end
      if (inv_sigma[column] == 0 || largest == 0) shift = 0;
      else shift = 14 - $clog2(largest + 1) + 1;
      if (u_scale[column] != shift) mismatches++;
      for (int row = 0; row < m; row++) begin
        if (inv_sigma[column] == 0) begin
          if (u[2*(column*m+row)] != 0 || u[2*(column*m+row)+1] != 0) mismatches++;
        end else begin
          if (u[2*(column*m+row)] != scaled_int16(h[row*k+column][15:0], shift)) mismatches++;
          if (u[2*(column*m+row)+1] != scaled_int16(h[row*k+column][31:16], shift)) mismatches++;
        end
      end
    end
    check(mismatches == 0, $sformatf(
          "ub int16 identity M=%0d K=%0d T=%0d: %0d entries differ", m, k, t, mismatches));
  endtask

  function automatic int max_magnitude(input int largest, input logic signed [15:0] part);
    int magnitude = (part < 0) ? -int'(part) : int'(part);
    return (magnitude > largest) ? magnitude : largest;
  endfunction

  // part x 2^shift, rounded to nearest even and saturated
  function automatic int scaled_int16(input logic signed [15:0] part, input int shift);
    longint value = longint'(part);
    longint rounded;
    longint rest;
    if (shift >= 0) begin
      rounded = value <<< shift;
    end else begin
      rounded = value >>> -shift;
      rest = value - (rounded <<< -shift);
      if (rest > (64'sd1 <<< (-shift - 1)) || (rest == (64'sd1 <<< (-shift - 1)) && rounded[0]))
        rounded = rounded + 1;
    end
    if (rounded > 32767) rounded = 32767;
    if (rounded < -32768) rounded = -32768;
    return int'(rounded);
  endfunction

  int tdiag[K_TOP];
  int toff[K_TOP];
  int refl[K_TOP*(K_TOP+3)];
  int lambda[K_TOP];
  int qd[K_TOP*K_TOP];
  int stage_gram[K_TOP*(K_TOP+1)];
  int stage_sigma[K_TOP];
  int stage_inv_sigma[K_TOP];
  int stage_v[2*K_TOP*K_TOP];
  int stage_u[2*M_TOP*K_TOP];
  int stage_u_scale[K_TOP];

  task automatic check_job_by_stages(input int m, input int k, input int t, input int iters);
    int status;
    int rank;
    int ndefl;
    int stage_rank;
    int stage_ndefl;
    int mismatches = 0;
    string job_name = $sformatf("M=%0d K=%0d T=%0d iters=%0d", m, k, t, iters);
    for (int i = 0; i < m * k; i++) h[i] = $urandom();
    status = msv_model_job(m, k, t, iters, 32'h3c23_d70a, 0, h, gram, sigma, inv_sigma, v, u,
                           u_scale, rank, ndefl);
    check(status == MSV_MODEL_OK, $sformatf("job %s status %0d", job_name, status));

    status = msv_model_stage_gram(m, k, h, stage_gram);
    if (status == MSV_MODEL_OK) status = msv_model_stage_hh(k, stage_gram, tdiag, toff, refl);
    if (status == MSV_MODEL_OK)
      status = msv_model_stage_dc(k, iters, tdiag, toff, lambda, qd, stage_ndefl);
    if (status == MSV_MODEL_OK) begin
      status = msv_model_stage_back(k, t, 32'h3c23_d70a, lambda, qd, refl, stage_sigma,
                                    stage_inv_sigma, stage_v, stage_rank);
    end
    if (status == MSV_MODEL_OK) begin
      status = msv_model_stage_ub(m, k, t, 0, h, stage_v, stage_inv_sigma, stage_u, stage_u_scale);
    end
    check(status == MSV_MODEL_OK, $sformatf("stages %s status %0d", job_name, status));

    for (int i = 0; i < k * (k + 1); i++) mismatches += int'(gram[i] != stage_gram[i]);
    for (int i = 0; i < t; i++) begin
      mismatches += int'(sigma[i] != stage_sigma[i]);
      mismatches += int'(inv_sigma[i] != stage_inv_sigma[i]);
      mismatches += int'(u_scale[i] != stage_u_scale[i]);
    end
    for (int i = 0; i < 2 * k * t; i++) mismatches += int'(v[i] != stage_v[i]);
    for (int i = 0; i < 2 * m * t; i++) mismatches += int'(u[i] != stage_u[i]);
    check(mismatches == 0 && rank == stage_rank && ndefl == stage_ndefl, $sformatf(
          "job %s equals its stages (%0d words differ, rank %0d/%0d, ndefl %0d/%0d)",
          job_name,
          mismatches,
          rank,
          stage_rank,
          ndefl,
          stage_ndefl
          ));
    check(rank >= 1 && rank <= t, $sformatf("job %s rank %0d in range", job_name, rank));
  endtask

  initial begin
    void'($urandom(SEED_DPI_GRAM));
    check(msv_model_set_build(msv_pkg::M_MAX, msv_pkg::K_MAX) == MSV_MODEL_OK, "build parameters");
    check_schedule();

    check_gram(M_BUILD, K_BUILD, 0);
    check_gram(M_BUILD / 2, K_BUILD / 2, 0);
    check_gram(5, 3, 0);
    check_gram(1, 1, 0);
    check_gram(M_BUILD, K_BUILD, 1);
    check_gram(K_BUILD, K_BUILD, 2);
    check_gram(17, 7, 3);

    check_ub_identity(M_BUILD / 2, K_BUILD / 2, K_BUILD / 2);
    check_ub_identity(K_BUILD, K_BUILD, 5);
    check_ub_identity(7, 1, 1);

    // Reflector slot words written for K = 3: all but word 6
    begin
      int written = 0;
      for (int word = 0; word < 12; word++) written += msv_model_refl_written(3, word);
      check(written == 8 && msv_model_refl_written(3, 6) == 0, "reflector words written for K = 3");
    end

    // Argument checks
    check(msv_model_stage_gram(3, 4, h, gram) == MSV_MODEL_BAD_ARGS, "gram rejects M < K");
    check(msv_model_latency(64, 16, 16, 10, 9) == -1, "latency rejects a bad stage number");

    // Whole job against the stages called one by one
    check_job_by_stages(M_BUILD / 2, K_BUILD / 2, K_BUILD / 2, 10);
    check_job_by_stages(K_BUILD, K_BUILD, K_BUILD / 2, 4);
    check_job_by_stages(3, 1, 1, 1);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "model DPI test failed");
    $finish;
  end
endmodule
