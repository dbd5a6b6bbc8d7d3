// D&C stage testbench: bit-exact against the listing reference, float64 accuracy and exact latency
module tb_dc;
  import msv_pkg::*;
  import msv_sched_pkg::*;

  import "DPI-C" function int dc_tb_case_kinds();
  import "DPI-C" function void dc_tb_make_case(
    input int slot,
    input int kind,
    input int k,
    input int seed
  );
  import "DPI-C" function int dc_tb_get_t(
    input int slot,
    input int index,
    input int offdiag
  );
  import "DPI-C" function int dc_tb_run_ref(
    input int slot,
    input int k,
    input int kmax,
    input int iters
  );
  import "DPI-C" function int dc_tb_ref_lambda(
    input int slot,
    input int i
  );
  import "DPI-C" function int dc_tb_ref_q(
    input int slot,
    input int kmax,
    input int r,
    input int c
  );
  import "DPI-C" function void dc_tb_set_got(
    input int slot,
    input int kmax,
    input int lambda,
    input int r,
    input int c,
    input int value
  );
  import "DPI-C" function void dc_tb_numeric(
    input  int  slot,
    input  int  k,
    input  int  kmax,
    output real eig,
    output real orth,
    output real resid
  );

  localparam int SEED_CASES = 20261220;
  localparam real ACCURACY_LIMIT = 1e-4;
  localparam int WATCHDOG_CYCLES = 1_000_000;

  string case_names[8] = '{
      "random",
      "zero",
      "diagonal",
      "equal diagonal",
      "equal blocks",
      "identity",
      "close poles",
      "graded"
  };

  logic clk;
  logic rst_n;
  longint cycle;

  logic hh_dc_start;
  msv_job_t hh_dc_job;
  logic hh_dc_wr_valid;
  logic hh_dc_wr_bank;
  logic hh_dc_wr_offdiag;
  logic [KIDX_W-1:0] hh_dc_wr_index;
  msv_fp32_t hh_dc_wr_data;
  logic back_dc_rd_valid;
  logic back_dc_rd_engine;
  logic back_dc_rd_bank;
  logic back_dc_rd_lambda;
  logic [KIDX_W-1:0] back_dc_rd_row;
  msv_fp32_row_t dc_back_rd_data;
  logic dc_back_start;
  msv_job_t dc_back_job;

  msv_dc u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .hh_dc_start      (hh_dc_start),
      .hh_dc_job        (hh_dc_job),
      .hh_dc_wr_valid   (hh_dc_wr_valid),
      .hh_dc_wr_bank    (hh_dc_wr_bank),
      .hh_dc_wr_offdiag (hh_dc_wr_offdiag),
      .hh_dc_wr_index   (hh_dc_wr_index),
      .hh_dc_wr_data    (hh_dc_wr_data),
      .back_dc_rd_valid (back_dc_rd_valid),
      .back_dc_rd_engine(back_dc_rd_engine),
      .back_dc_rd_bank  (back_dc_rd_bank),
      .back_dc_rd_lambda(back_dc_rd_lambda),
      .back_dc_rd_row   (back_dc_rd_row),
      .dc_back_rd_data  (dc_back_rd_data),
      .dc_back_start    (dc_back_start),
      .dc_back_job      (dc_back_job)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  always_ff @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // Scoreboard state per admission sequence number
  typedef struct {
    string  name;
    int     kind;
    int     k;
    int     iters;
    longint start_cycle;
    int     ref_ndefl;
    bit     report;
  } job_info_t;

  job_info_t jobs[int];
  int finished[$];
  int passed = 0;
  int failed = 0;
  int issued = 0;
  int checked = 0;
  longint engine_free[2] = '{0, 0};
  longint engine_finish[2] = '{-1, -1};
  real worst_eig = 0.0;
  real worst_orth = 0.0;
  real worst_resid = 0.0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endfunction

  // Finish of a job: latency and context
  always @(posedge clk) begin
    if (rst_n && dc_back_start) begin
      int seq;
      seq = int'(dc_back_job.seq);
      if (!jobs.exists(seq)) begin
        check(1'b0, $sformatf("finish of unknown job seq %0d", seq));
      end else begin
        longint expected;
        expected = jobs[seq].start_cycle + longint'(lat_dc(jobs[seq].k, jobs[seq].iters));
        check(cycle == expected, $sformatf(
              "%s k=%0d iters=%0d finish at %0d, lat_dc gives %0d",
              jobs[seq].name,
              jobs[seq].k,
              jobs[seq].iters,
              cycle,
              expected
              ));
        check(int'(dc_back_job.k) == jobs[seq].k && int'(dc_back_job.iters) == jobs[seq].iters,
              $sformatf("%s context changed", jobs[seq].name));
        check(int'(dc_back_job.ndefl) == jobs[seq].ref_ndefl, $sformatf(
              "%s k=%0d ndefl %0d, reference %0d",
              jobs[seq].name,
              jobs[seq].k,
              dc_back_job.ndefl,
              jobs[seq].ref_ndefl
              ));
        if (jobs[seq].report) report_levels(seq);
        finished.push_back(seq);
      end
    end
  end

  // Per-level cycles of each engine
  longint phase_cycles[2][8][16];
  msv_dc_pkg::dc_ctrl_t engine_ctrl[2];
  assign engine_ctrl[0] = u_dut.g_engine[0].u_engine.ctrl;
  assign engine_ctrl[1] = u_dut.g_engine[1].u_engine.ctrl;

  always @(posedge clk) begin
    for (int engine = 0; engine < 2; engine++) begin
      if (engine_ctrl[engine].phase == msv_dc_pkg::PH_LOAD && engine_ctrl[engine].step == 0) begin
        for (int l = 0; l < 8; l++) for (int p = 0; p < 16; p++) phase_cycles[engine][l][p] = 0;
      end
      if (engine_ctrl[engine].phase != msv_dc_pkg::PH_IDLE) begin
        phase_cycles[engine][engine_ctrl[engine].level][int'(engine_ctrl[engine].phase)]++;
      end
    end
  end

  task automatic report_levels(input int seq);
    int levels;
    int engine;
    string budget;
    engine = seq % 2;
    levels = int'(clog2_small(jobs[seq].k));
    budget = (jobs[seq].k == 16) ? ", stage budget about 2850" : (jobs[seq].k == 32) ? ", stage budget about 4300" : "";
    $display("Cycles of k=%0d iters=%0d: lat_dc %0d%s", jobs[seq].k, jobs[seq].iters, lat_dc(
             jobs[seq].k, jobs[seq].iters), budget);
    for (int l = 1; l <= levels; l++) begin
      longint total;
      longint iter;
      total = 0;
      for (int p = 2; p <= int'(msv_dc_pkg::PH_MMUL); p++) total += phase_cycles[engine][l][p];
      iter = phase_cycles[engine][l][int'(msv_dc_pkg::PH_ITER)] / jobs[seq].iters;
      $display("  level %0d (L = %0d): %0d cycles, %0d per secular iteration (budget about %0d)",
               l, 1 << l, total, iter, 50 + (1 << l));
    end
  endtask

  // Read back one finished job and compare
  task automatic read_job(input int seq);
    msv_fp32_t got_lambda[K_MAX];
    msv_fp32_t got_q[K_MAX][K_MAX];
    msv_job_t job;
    int k;
    int mismatches;
    real eig;
    real orth;
    real resid;
    job.seq = SEQ_W'(seq);
    k = jobs[seq].k;
    for (int n = 0; n < K_MAX + 3; n++) begin
      @(negedge clk);
      if (n >= 2) begin
        for (int c = 0; c < K_MAX; c++) begin
          if (n == 2) got_lambda[c] = dc_back_rd_data[c];
          else got_q[n-3][c] = dc_back_rd_data[c];
        end
      end
      back_dc_rd_valid  = n < K_MAX + 1;
      back_dc_rd_engine = job_engine(job);
      back_dc_rd_bank   = job_dc_bank(job);
      back_dc_rd_lambda = n == 0;
      back_dc_rd_row    = KIDX_W'((n > 0) ? n - 1 : 0);
    end
    back_dc_rd_valid = 1'b0;

    mismatches = 0;
    for (int c = 0; c < K_MAX; c++) begin
      int expected;
      expected = (c < k) ? dc_tb_ref_lambda(seq, c) : 0;
      if (got_lambda[c] != msv_fp32_t'(expected)) begin
        if (mismatches < 4) $display("  Lambda[%0d] %h, reference %h", c, got_lambda[c], expected);
        mismatches++;
      end
      dc_tb_set_got(seq, K_MAX, 1, 0, c, int'(got_lambda[c]));
    end
    for (int r = 0; r < K_MAX; r++) begin
      for (int c = 0; c < K_MAX; c++) begin
        int expected;
        expected = (r < k && c < k) ? dc_tb_ref_q(seq, K_MAX, r, c) : 0;
        if (got_q[r][c] != msv_fp32_t'(expected)) begin
          if (mismatches < 4)
            $display("  Q_D[%0d][%0d] %h, reference %h", r, c, got_q[r][c], expected);
          mismatches++;
        end
        dc_tb_set_got(seq, K_MAX, 0, r, c, int'(got_q[r][c]));
      end
    end
    check(mismatches == 0, $sformatf(
          "%s k=%0d iters=%0d: %0d words differ from the reference",
          jobs[seq].name,
          k,
          jobs[seq].iters,
          mismatches
          ));

    // Accuracy needs converged roots, so only jobs of 10 or more iterations
    if (jobs[seq].iters >= 10) begin
      dc_tb_numeric(seq, k, K_MAX, eig, orth, resid);
      if (eig > worst_eig) worst_eig = eig;
      if (orth > worst_orth) worst_orth = orth;
      if (resid > worst_resid) worst_resid = resid;
      check(eig < ACCURACY_LIMIT && orth < ACCURACY_LIMIT && resid < ACCURACY_LIMIT, $sformatf(
            "%s k=%0d accuracy: eigenvalues %.2e, orthogonality %.2e, residual %.2e",
            jobs[seq].name,
            k,
            eig,
            orth,
            resid
            ));
    end
    checked++;
  endtask

  initial begin : reader
    forever begin
      @(negedge clk);
      while (finished.size() > 0) read_job(finished.pop_front());
    end
  end

  // Write T of a job and start it on its engine
  task automatic issue(input string name, input int kind, input int k, input int iters,
                       input bit report, input int min_gap);
    msv_job_t job;
    int seq;
    int engine;
    seq = issued % 256;
    job = '0;
    job.seq = SEQ_W'(seq);
    job.k = K_W'(k);
    job.t = K_W'(k);
    job.m = M_W'(k);
    job.iters = ITERS_W'(iters);
    job.slot = SLOT_W'(seq);
    engine = int'(job_engine(job));

    dc_tb_make_case(seq, kind, k, SEED_CASES + issued);
    jobs[seq] = '{
        name: name,
        kind: kind,
        k: k,
        iters: iters,
        start_cycle: 0,
        ref_ndefl: dc_tb_run_ref(seq, k, K_MAX, iters),
        report: report
    };

    // The T bank of this job was last read at the start two jobs ago
    for (int i = 0; i < 2 * k - 1; i++) begin
      @(negedge clk);
      hh_dc_wr_valid   = 1'b1;
      hh_dc_wr_bank    = job_bank(job);
      hh_dc_wr_offdiag = i >= k;
      hh_dc_wr_index   = KIDX_W'((i >= k) ? i - k : i);
      hh_dc_wr_data    = msv_fp32_t'(dc_tb_get_t(seq, (i >= k) ? i - k : i, i >= k));
    end
    @(negedge clk);
    hh_dc_wr_valid = 1'b0;
    repeat (min_gap) @(negedge clk);

    // Engine free, and never a finish in the same cycle as the other engine
    while (cycle < engine_free[engine] || cycle + longint'(lat_dc(
        k, iters
    )) == engine_finish[1-engine]) begin
      @(negedge clk);
    end
    hh_dc_start = 1'b1;
    hh_dc_job = job;
    jobs[seq].start_cycle = cycle;
    engine_free[engine] = cycle + longint'(lat_dc(k, iters));
    engine_finish[engine] = engine_free[engine];
    @(negedge clk);
    hh_dc_start = 1'b0;
    issued++;
  endtask

  initial begin : driver
    int kinds;
    rst_n = 1'b0;
    hh_dc_start = 1'b0;
    hh_dc_job = '0;
    hh_dc_wr_valid = 1'b0;
    hh_dc_wr_bank = 1'b0;
    hh_dc_wr_offdiag = 1'b0;
    hh_dc_wr_index = '0;
    hh_dc_wr_data = '0;
    back_dc_rd_valid = 1'b0;
    back_dc_rd_engine = 1'b0;
    back_dc_rd_bank = 1'b0;
    back_dc_rd_lambda = 1'b0;
    back_dc_rd_row = '0;
    kinds = dc_tb_case_kinds();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // Bring-up sizes first
    for (int k = 1; k <= 4 && k <= K_MAX; k++) issue("random", 0, k, 10, 1'b0, 0);

    // Budget report, one job at a time
    for (int k = 4; k <= K_MAX; k *= 4) begin
      wait (engine_free[0] <= cycle && engine_free[1] <= cycle);
      issue("random", 0, k, 10, 1'b1, 0);
      wait (engine_free[0] <= cycle && engine_free[1] <= cycle);
      repeat (K_MAX * 3 + 10) @(negedge clk);
      if (k * 2 == K_MAX) begin
        issue("random", 0, K_MAX, 10, 1'b1, 0);
        wait (engine_free[0] <= cycle && engine_free[1] <= cycle);
        repeat (K_MAX * 3 + 10) @(negedge clk);
      end
    end

    // Every size, overlapped on both engines
    for (int k = 1; k <= K_MAX; k++) issue("random", 0, k, 10, 1'b0, 0);

    // Degenerate inputs
    for (int kind = 1; kind < kinds; kind++) begin
      for (int size = 0; size < 4; size++) begin
        int k;
        k = (size == 0) ? 4 : (size == 1) ? 9 : (size == 2) ? 16 : 32;
        if (k <= K_MAX) issue(case_names[kind], kind, k, 10, 1'b0, 0);
      end
    end

    // Iteration counts
    for (int iters = 1; iters <= 31; iters += 5)
    issue("random", 0, (K_MAX < 8) ? K_MAX : 8, iters, 1'b0, 0);
    issue("random", 0, K_MAX, 31, 1'b0, 0);

    wait (checked == issued);
    repeat (10) @(negedge clk);
    $display("accuracy worst: eigenvalues %.2e, orthogonality %.2e, residual %.2e (limit %.0e)",
             worst_eig, worst_orth, worst_resid, ACCURACY_LIMIT);
    $display("%0d jobs, %0d passed, %0d failed", issued, passed, failed);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Cycle watchdog
  initial begin
    wait (cycle > WATCHDOG_CYCLES);
    $display("FAIL watchdog at cycle %0d, %0d of %0d jobs checked", cycle, checked, issued);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
