// D&C stage testbench: bit-exact against the reference model, exact latency and float64 accuracy
module tb_dc;
  import msv_pkg::*;
  import msv_sched_pkg::*;

  `include "msv_model_dpi.svh"

  import "DPI-C" function void dc_tb_make_case(
    input int slot,
    input int kind,
    input int k,
    input int seed,
    input int param
  );
  import "DPI-C" function int dc_tb_get_t(
    input int slot,
    input int index,
    input int offdiag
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
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int LEVELS_MAX = 5;

  // Kinds of dc_tb_dpi.c
  typedef enum int {
    RANDOM,
    ZERO,
    DIAGONAL,
    EQUAL_DIAG,
    EQUAL_BLOCKS,
    IDENTITY,
    CLOSE,
    GRADED,
    GRADED_PATH,
    ZERO_LEVEL,
    SCALED_IDENTITY
  } kind_e;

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
    kind_e  kind;
    int     k;
    int     iters;
    longint start_cycle;
    int     ndefl;
    bit     report;
    int     lambda[K_MAX];
    int     qd[K_MAX*K_MAX];
  } job_info_t;

  job_info_t jobs[int];
  int finished[$];
  int passed = 0;
  int failed = 0;
  int prepared = 0;
  int issued = 0;
  int checked = 0;
  longint engine_free[2] = '{0, 0};
  longint engine_finish[2] = '{-1, -1};
  longint load_end[2] = '{0, 0};
  longint last_start = -100_000;
  int rotations_seen[LEVELS_MAX+1][LEVELS_MAX];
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

  // Finish of a job: latency, context and deflations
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
        check(int'(dc_back_job.ndefl) == jobs[seq].ndefl, $sformatf(
              "%s k=%0d ndefl %0d, model %0d",
              jobs[seq].name,
              jobs[seq].k,
              dc_back_job.ndefl,
              jobs[seq].ndefl
              ));
        if (jobs[seq].report) report_levels(seq);
        finished.push_back(seq);
      end
    end
  end

  // Per-level cycles of each engine, for the budget report only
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
      for (int p = int'(msv_dc_pkg::PH_SORT); p <= int'(msv_dc_pkg::PH_MMUL); p++) begin
        total += phase_cycles[engine][l][p];
      end
      iter = phase_cycles[engine][l][int'(msv_dc_pkg::PH_ITER)] / jobs[seq].iters;
      $display("  level %0d (L = %0d): %0d cycles, %0d per secular iteration (budget about %0d)",
               l, 1 << l, total, iter, 50 + (1 << l));
    end
  endtask

  // Lanes of the merged blocks of one level, from the split tree of the listing
  function automatic int merged_lanes(input int k, input int level);
    int lanes;
    int size;
    lanes = 0;
    size  = 1 << level;
    for (int start = 0; start < k; start += size) begin
      if (start + size / 2 < k) lanes += (start + size < k) ? size : k - start;
    end
    return lanes;
  endfunction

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

    // Model arrays are dense for the job's K, the bank is K_MAX wide with zero padding
    mismatches = 0;
    for (int c = 0; c < K_MAX; c++) begin
      int expected;
      expected = (c < k) ? jobs[seq].lambda[c] : 0;
      if (got_lambda[c] != msv_fp32_t'(expected)) begin
        if (mismatches < 4) $display("  Lambda[%0d] %h, model %h", c, got_lambda[c], expected);
        mismatches++;
      end
      dc_tb_set_got(seq, K_MAX, 1, 0, c, int'(got_lambda[c]));
    end
    for (int r = 0; r < K_MAX; r++) begin
      for (int c = 0; c < K_MAX; c++) begin
        int expected;
        expected = (r < k && c < k) ? jobs[seq].qd[r*k+c] : 0;
        if (got_q[r][c] != msv_fp32_t'(expected)) begin
          if (mismatches < 4) $display("  Q_D[%0d][%0d] %h, model %h", r, c, got_q[r][c], expected);
          mismatches++;
        end
        dc_tb_set_got(seq, K_MAX, 0, r, c, int'(got_q[r][c]));
      end
    end
    check(mismatches == 0, $sformatf(
          "%s k=%0d iters=%0d: %0d words differ from the model",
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

  // Make the T of the next job, run the model on it and write T into its bank.
  // The engine copies T in its load phase (k + 6 cycles), so a bank is written
  // again only after the job two back has loaded.
  task automatic prepare(input string name, input kind_e kind, input int k, input int iters,
                         input int param, output int seq);
    int tdiag[K_MAX];
    int toff[K_MAX];
    int lambda[K_MAX];
    int qd[K_MAX*K_MAX];
    int ndefl;
    int status;
    int bank;
    seq  = prepared % 256;
    bank = seq % 2;

    dc_tb_make_case(seq, int'(kind), k, SEED_CASES + prepared, param);
    for (int i = 0; i < K_MAX; i++) begin
      tdiag[i] = (i < k) ? dc_tb_get_t(seq, i, 0) : 0;
      toff[i]  = (i < k - 1) ? dc_tb_get_t(seq, i, 1) : 0;
    end
    status = msv_model_stage_dc(k, iters, tdiag, toff, lambda, qd, ndefl);
    check(status == MSV_MODEL_OK, $sformatf("%s k=%0d: model status %0d", name, k, status));

    jobs[seq] = '{
        name: name,
        kind: kind,
        k: k,
        iters: iters,
        start_cycle: -1,
        ndefl: ndefl,
        report: 1'b0,
        lambda: lambda,
        qd: qd
    };
    model_case_checks(seq, param);

    while (issued + 1 < prepared || cycle < load_end[bank]) @(negedge clk);
    for (int i = 0; i < 2 * k - 1; i++) begin
      @(negedge clk);
      hh_dc_wr_valid   = 1'b1;
      hh_dc_wr_bank    = 1'(bank);
      hh_dc_wr_offdiag = i >= k;
      hh_dc_wr_index   = KIDX_W'((i >= k) ? i - k : i);
      hh_dc_wr_data    = msv_fp32_t'((i >= k) ? toff[i-k] : tdiag[i]);
    end
    @(negedge clk);
    hh_dc_wr_valid = 1'b0;
    prepared++;
  endtask

  // What the model must show for the constructed kinds, so that no case passes vacuously
  function automatic void model_case_checks(input int seq, input int param);
    int k;
    int levels;
    k = jobs[seq].k;
    levels = int'(clog2_small(k));
    for (int l = 1; l <= levels; l++) begin
      for (int t = 0; t < l; t++) begin
        if (msv_model_dc_rotations(l, t) > 0) rotations_seen[l][t]++;
      end
    end
    case (jobs[seq].kind)
      ZERO, DIAGONAL, IDENTITY, SCALED_IDENTITY: begin
        for (int l = 1; l <= levels; l++) begin
          check(msv_model_dc_deflations(l) == merged_lanes(k, l), $sformatf(
                "%s k=%0d level %0d: model deflates %0d of %0d lanes, a zero coupling deflates all",
                jobs[seq].name,
                k,
                l,
                msv_model_dc_deflations(l),
                merged_lanes(k, l)
                ));
        end
      end
      ZERO_LEVEL: begin
        if (param <= levels) begin
          check(msv_model_dc_deflations(param) == merged_lanes(k, param), $sformatf(
                "%s k=%0d level %0d: model deflates %0d of %0d lanes",
                jobs[seq].name,
                k,
                param,
                msv_model_dc_deflations(param),
                merged_lanes(k, param)
                ));
        end
      end
      GRADED_PATH: begin
        for (int l = 1; l <= levels; l++) begin
          int count;
          count = 0;
          for (int t = 0; t < l; t++) count += msv_model_dc_rotations(l, t);
          check(count > 0, $sformatf(
                "%s k=%0d level %0d: the model rotates no close poles", jobs[seq].name, k, l));
        end
      end
      default: ;
    endcase
  endfunction

  // Start a prepared job on its engine, no earlier than the schedule allows: the
  // engine must have finished its previous job, and msv_hh needs lat_hh(k) cycles
  // after the previous start before it hands on the next job. With exact set the
  // start must come in the first such cycle.
  task automatic launch(input int seq, input bit exact);
    msv_job_t job;
    int engine;
    int k;
    int iters;
    longint earliest;
    k = jobs[seq].k;
    iters = jobs[seq].iters;
    job = '0;
    job.seq = SEQ_W'(seq);
    job.k = K_W'(k);
    job.t = K_W'(k);
    job.m = M_W'(k);
    job.iters = ITERS_W'(iters);
    job.slot = SLOT_W'(seq);
    engine = int'(job_engine(job));

    // Never a finish in the same cycle as the other engine's, which share dc_back_start
    earliest = (cycle > engine_free[engine]) ? cycle : engine_free[engine];
    if (earliest < last_start + longint'(lat_hh(k))) earliest = last_start + longint'(lat_hh(k));
    while (cycle < earliest || cycle + longint'(lat_dc(k, iters)) == engine_finish[1-engine]) begin
      @(negedge clk);
    end
    if (exact) begin
      check(cycle == earliest, $sformatf(
            "%s k=%0d start at %0d, its engine is free at %0d", jobs[seq].name, k, cycle, earliest));
    end
    hh_dc_start = 1'b1;
    hh_dc_job = job;
    jobs[seq].start_cycle = cycle;
    last_start = cycle;
    engine_free[engine] = cycle + longint'(lat_dc(k, iters));
    engine_finish[engine] = engine_free[engine];
    load_end[job_bank(job)] = cycle + longint'(k + 6);
    @(negedge clk);
    hh_dc_start = 1'b0;
    issued++;
  endtask

  task automatic issue(input string name, input kind_e kind, input int k, input int iters,
                       input int param = 0, input bit report = 1'b0);
    int seq;
    prepare(name, kind, k, iters, param, seq);
    jobs[seq].report = report;
    launch(seq, 1'b0);
  endtask

  task automatic drain();
    wait (checked == issued && engine_free[0] <= cycle && engine_free[1] <= cycle);
    repeat (K_MAX * 3 + 10) @(negedge clk);
  endtask

  // Test groups

  task automatic test_sizes();
    int sizes[7] = '{1, 2, 3, 5, 13, 27, K_MAX};
    int mid[3] = '{6, 7, 8};
    for (int k = 1; k <= 4 && k <= K_MAX; k++) issue("random", RANDOM, k, 10);

    // Budget report, one job at a time
    for (int k = 4; k <= K_MAX; k *= 4) begin
      drain();
      issue("random", RANDOM, k, 10, 0, 1'b1);
      drain();
      if (k * 2 == K_MAX) begin
        issue("random", RANDOM, K_MAX, 10, 0, 1'b1);
        drain();
      end
    end

    foreach (sizes[i]) if (sizes[i] <= K_MAX) issue("random", RANDOM, sizes[i], 10);
    foreach (mid[i]) if (mid[i] <= K_MAX) issue("random", RANDOM, mid[i], 10);
    for (int kind = int'(ZERO); kind <= int'(GRADED); kind++) begin
      issue("degenerate", kind_e'(kind), (K_MAX > 9) ? 9 : K_MAX, 10);
      issue("degenerate", kind_e'(kind), K_MAX, 10);
    end
  endtask

  task automatic test_every_size();
    for (int k = 1; k <= K_MAX; k++) issue("random", RANDOM, k, 10);
  endtask

  task automatic test_iters();
    int sizes[4] = '{2, 5, 8, K_MAX};
    foreach (sizes[i]) begin
      issue("random", RANDOM, sizes[i], 1);
      issue("random", RANDOM, sizes[i], 31);
    end
    issue("close poles", GRADED_PATH, K_MAX, 1, 21);
    issue("close poles", GRADED_PATH, K_MAX, 31, 21);
    for (int iters = 1; iters <= 31; iters += 5) issue("random", RANDOM, (K_MAX < 8) ? K_MAX : 8, iters);
  endtask

  task automatic test_close();
    int sizes[6] = '{2, 3, 5, 13, 27, K_MAX};
    int levels;
    levels = int'(clog2_small(K_MAX));
    foreach (sizes[i]) begin
      if (sizes[i] <= K_MAX) begin
        issue("close poles", GRADED_PATH, sizes[i], 10, 21);
        issue("close poles", GRADED_PATH, sizes[i], 10, 22);
      end
    end
    for (int k = 4; k < K_MAX; k *= 2) issue("close poles", GRADED_PATH, k, 10, 21);
    for (int k = 6; k <= K_MAX; k += 9) issue("close poles", GRADED_PATH, k, 10, 21);
    issue("equal diagonal", EQUAL_DIAG, K_MAX, 10);
    issue("equal blocks", EQUAL_BLOCKS, K_MAX, 10);
    issue("close", CLOSE, K_MAX, 10);
    drain();

    // Every tree step of every level rotated in at least one job
    for (int l = 1; l <= levels; l++) begin
      for (int t = 0; t < l; t++) begin
        $display("close-pole rotations at level %0d tree step %0d: %0d jobs", l, t, rotations_seen[l][t]);
        check(rotations_seen[l][t] > 0, $sformatf("no job rotates at level %0d tree step %0d", l, t));
      end
    end
  endtask

  task automatic test_deflate();
    int sizes[8] = '{2, 3, 4, 5, 8, 13, 16, 27};
    foreach (sizes[i]) begin
      if (sizes[i] < K_MAX) begin
        issue("zero", ZERO, sizes[i], 10);
        issue("diagonal", DIAGONAL, sizes[i], 10);
      end
    end
    issue("zero", ZERO, K_MAX, 10);
    issue("diagonal", DIAGONAL, K_MAX, 10);
    issue("identity", IDENTITY, K_MAX, 10);
    issue("scaled identity", SCALED_IDENTITY, K_MAX, 10, 20);
    issue("scaled identity", SCALED_IDENTITY, K_MAX - 1, 31, -20);
    for (int l = 1; (1 << (l - 1)) < K_MAX; l++) begin
      issue("zero level", ZERO_LEVEL, K_MAX, 10, l);
      if (K_MAX > 5) issue("zero level", ZERO_LEVEL, K_MAX - 5, 10, l);
    end
  endtask

  // Alternate engines with every start at the earliest cycle of the schedule
  task automatic test_back_to_back();
    int sizes[8];
    int seq[8];
    sizes = '{K_MAX, 2, K_MAX, (K_MAX > 5) ? K_MAX - 5 : K_MAX, 3, 2, K_MAX, 3};
    drain();
    prepare("back to back", RANDOM, sizes[0], 10, 0, seq[0]);
    prepare("back to back", GRADED_PATH, sizes[1], 10, 21, seq[1]);
    launch(seq[0], 1'b1);
    launch(seq[1], 1'b1);
    for (int j = 2; j < 8; j++) begin
      prepare("back to back", (j % 3 == 0) ? GRADED_PATH : RANDOM, sizes[j], (j == 5) ? 31 : 10, 21,
              seq[j]);
      launch(seq[j], 1'b1);
    end
  endtask

  // A K = 1 job needs only lat_hh(1) = 4 cycles in msv_hh, so it can reach the
  // stage while the other engine is still loading the T of the job before
  task automatic test_short_after_long();
    int seq[4];
    drain();
    prepare("short after long", RANDOM, K_MAX, 10, 0, seq[0]);
    prepare("short after long", RANDOM, 1, 10, 0, seq[1]);
    launch(seq[0], 1'b1);
    launch(seq[1], 1'b1);
    drain();
    prepare("short after short", RANDOM, 1, 1, 0, seq[2]);
    prepare("short after short", RANDOM, 1, 31, 0, seq[3]);
    launch(seq[2], 1'b1);
    launch(seq[3], 1'b1);
  endtask

  initial begin : driver
    string test;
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
    void'(msv_model_set_build(M_MAX, K_MAX));
    if (!$value$plusargs("TEST=%s", test)) test = "sizes";
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    case (test)
      "sizes": test_sizes();
      "every-size": test_every_size();
      "iters": test_iters();
      "close": test_close();
      "deflate": test_deflate();
      "back-to-back": test_back_to_back();
      "short-after-long": test_short_after_long();
      default: check(1'b0, $sformatf("unknown test %s", test));
    endcase

    wait (checked == issued);
    repeat (10) @(negedge clk);
    $display("test %s: %0d jobs, accuracy worst: eigenvalues %.2e, orthogonality %.2e, residual %.2e (limit %.0e)",
             test, issued, worst_eig, worst_orth, worst_resid, ACCURACY_LIMIT);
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
