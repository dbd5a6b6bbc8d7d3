// Householder stage unit testbench
module tb_hh;
  import msv_pkg::*;
  import msv_sched_pkg::*;

  import "DPI-C" function void hh_ref_set_b(
    input int row,
    input int col,
    input int unsigned re,
    input int unsigned im
  );
  import "DPI-C" function void hh_ref_run(input int k);
  import "DPI-C" function int unsigned hh_ref_d(input int index);
  import "DPI-C" function int unsigned hh_ref_e(input int index);
  import "DPI-C" function int unsigned hh_ref_slot_re(input int word);
  import "DPI-C" function int unsigned hh_ref_slot_im(input int word);
  import "DPI-C" function int hh_ref_slot_written(input int word);
  import "DPI-C" function int unsigned msv_fp_i2f(input longint a);

  `include "msv_model_dpi.svh"

  localparam int unsigned SLOT_SPAN = 1 << REFL_ADDR_W;
  localparam int unsigned MAX_JOBS = 256;
  localparam int unsigned WATCHDOG = 4000;

  typedef enum {
    CASE_RANDOM,
    CASE_ZERO,
    CASE_RANK_DEFICIENT,
    CASE_ZERO_LEAD,
    CASE_ZERO_MIDWAY,
    CASE_ZERO_FIRST_COLUMN,
    CASE_SATURATED,
    CASE_REPEATED_COLUMNS
  } case_kind_e;

  logic                         clk;
  logic                         rst_n;

  logic                         gram_hh_start;
  msv_job_t                     gram_hh_job;
  logic                         gram_hh_wr_valid;
  logic                         gram_hh_wr_bank;
  logic       [     KIDX_W-1:0] gram_hh_wr_row;
  logic       [     KIDX_W-1:0] gram_hh_wr_col;
  msv_cfp32_t                   gram_hh_wr_data;

  logic                         hh_dc_wr_valid;
  logic                         hh_dc_wr_bank;
  logic                         hh_dc_wr_offdiag;
  logic       [     KIDX_W-1:0] hh_dc_wr_index;
  msv_fp32_t                    hh_dc_wr_data;
  logic                         hh_refl_wr_valid;
  logic       [            1:0] hh_refl_wr_slot;
  logic       [REFL_ADDR_W-1:0] hh_refl_wr_addr;
  msv_cfp32_t                   hh_refl_wr_data;
  logic                         hh_dc_start;
  msv_job_t                     hh_dc_job;

  logic                         back_refl_rd_valid;
  logic       [            1:0] back_refl_rd_slot;
  logic       [REFL_ADDR_W-1:0] back_refl_rd_addr;
  msv_cfp32_t                   refl_back_rd_data;

  msv_hh u_hh (
      .clk             (clk),
      .rst_n           (rst_n),
      .gram_hh_start   (gram_hh_start),
      .gram_hh_job     (gram_hh_job),
      .gram_hh_wr_valid(gram_hh_wr_valid),
      .gram_hh_wr_bank (gram_hh_wr_bank),
      .gram_hh_wr_row  (gram_hh_wr_row),
      .gram_hh_wr_col  (gram_hh_wr_col),
      .gram_hh_wr_data (gram_hh_wr_data),
      .hh_dc_wr_valid  (hh_dc_wr_valid),
      .hh_dc_wr_bank   (hh_dc_wr_bank),
      .hh_dc_wr_offdiag(hh_dc_wr_offdiag),
      .hh_dc_wr_index  (hh_dc_wr_index),
      .hh_dc_wr_data   (hh_dc_wr_data),
      .hh_refl_wr_valid(hh_refl_wr_valid),
      .hh_refl_wr_slot (hh_refl_wr_slot),
      .hh_refl_wr_addr (hh_refl_wr_addr),
      .hh_refl_wr_data (hh_refl_wr_data),
      .hh_dc_start     (hh_dc_start),
      .hh_dc_job       (hh_dc_job)
  );

  msv_reflstore u_reflstore (
      .clk               (clk),
      .rst_n             (rst_n),
      .hh_refl_wr_valid  (hh_refl_wr_valid),
      .hh_refl_wr_slot   (hh_refl_wr_slot),
      .hh_refl_wr_addr   (hh_refl_wr_addr),
      .hh_refl_wr_data   (hh_refl_wr_data),
      .back_refl_rd_valid(back_refl_rd_valid),
      .back_refl_rd_slot (back_refl_rd_slot),
      .back_refl_rd_addr (back_refl_rd_addr),
      .refl_back_rd_data (refl_back_rd_data)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // The checkers without a reset start after the first edge under reset. A flop with an
  // asynchronous reset that starts from a random value takes the reset only at an edge in
  // simulation, and rst_n is low from time zero, so the state sampled at that edge is random.
  initial begin
    $assertoff;
    repeat (2) @(posedge clk);
    @(negedge clk);
    $asserton;
  end

  // Checks
  int unsigned passed;
  int unsigned failed;
  int          dump_file;

  // Agreement with the transaction model is counted on its own
  int unsigned model_passed;
  int unsigned model_failed;

  function automatic void check_model(input bit ok, input string what);
    if (ok) begin
      model_passed++;
    end else begin
      model_failed++;
      if (model_failed <= 20) $display("MODEL MISMATCH %s", what);
    end
  endfunction

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) $display("FAIL %s", what);
    end
  endfunction

  // Jobs
  int unsigned job_k      [MAX_JOBS];
  case_kind_e  job_kind   [MAX_JOBS];
  msv_cfp32_t  job_b      [MAX_JOBS] [K_MAX][K_MAX];
  int unsigned job_count;
  int unsigned seed_state;

  function automatic int unsigned next_random();
    seed_state = seed_state * 32'd1664525 + 32'd1013904223;
    return seed_state;
  endfunction

  function automatic shortint random_sample();
    int unsigned draw;
    draw = next_random();
    return shortint'(draw[31:16]);
  endfunction

  // Exact Gram matrix of an int16 channel, converted once
  function automatic void make_job(input int unsigned k, input case_kind_e kind);
    msv_cint16_t channel[M_MAX][K_MAX];
    int unsigned rows;
    int unsigned job;
    int unsigned split;
    job = job_count;
    job_count++;
    job_k[job] = k;
    job_kind[job] = kind;
    rows = k + (next_random() % (M_MAX - k + 1));
    if (rows > 64) rows = 64;
    if (rows < k) rows = k;
    split = (k + 1) / 2;
    for (int m = 0; m < M_MAX; m++) begin
      for (int c = 0; c < K_MAX; c++) begin
        channel[m][c] = '{re: random_sample(), im: random_sample()};
      end
    end
    unique case (kind)
      CASE_ZERO: begin
        for (int m = 0; m < M_MAX; m++) begin
          for (int c = 0; c < K_MAX; c++) channel[m][c] = '0;
        end
      end
      CASE_RANK_DEFICIENT: rows = (k > 1) ? k / 2 : 1;
      CASE_ZERO_LEAD: begin
        // Column 1 lives on rows that column 0 does not use
        for (int m = 0; m < M_MAX; m++) begin
          if (m % 2 == 0) channel[m][1] = '0;
          else channel[m][0] = '0;
        end
      end
      CASE_ZERO_MIDWAY: begin
        // Block diagonal Gram matrix, the column below the first block is zero
        for (int m = 0; m < M_MAX; m++) begin
          for (int c = 0; c < K_MAX; c++) begin
            if ((c < split) == (m % 2 == 1)) channel[m][c] = '0;
          end
        end
      end
      CASE_ZERO_FIRST_COLUMN: begin
        for (int m = 0; m < M_MAX; m++) channel[m][0] = '0;
      end
      CASE_SATURATED: begin
        for (int m = 0; m < M_MAX; m++) begin
          for (int c = 0; c < K_MAX; c++) channel[m][c] = {16'h8000, 16'h8000};
        end
      end
      CASE_REPEATED_COLUMNS: begin
        for (int m = 0; m < M_MAX; m++) begin
          for (int c = 2; c < K_MAX; c++) channel[m][c] = channel[m][c%2];
        end
      end
      default: ;
    endcase
    for (int r = 0; r < K_MAX; r++) begin
      for (int c = 0; c < K_MAX; c++) begin
        longint acc_re;
        longint acc_im;
        acc_re = 0;
        acc_im = 0;
        for (int m = 0; m < int'(rows); m++) begin
          acc_re += longint'(channel[m][r].re) * channel[m][c].re +
              longint'(channel[m][r].im) * channel[m][c].im;
          acc_im += longint'(channel[m][r].re) * channel[m][c].im -
              longint'(channel[m][r].im) * channel[m][c].re;
        end
        job_b[job][r][c] = '{re: msv_fp_i2f(acc_re), im: msv_fp_i2f(acc_im)};
      end
    end
  endfunction

  // Gram-side writes of one job, upper triangle in a shuffled order
  bit input_ready[MAX_JOBS];

  task automatic write_input(input int unsigned job);
    int unsigned entry_row[$];
    int unsigned entry_col[$];
    int unsigned k;
    k = job_k[job];
    for (int r = 0; r < int'(k); r++) begin
      for (int c = r; c < int'(k); c++) begin
        entry_row.push_back(r);
        entry_col.push_back(c);
      end
    end
    for (int n = entry_row.size() - 1; n > 0; n--) begin
      int unsigned pick;
      int unsigned keep;
      pick = next_random() % (n + 1);
      keep = entry_row[n];
      entry_row[n] = entry_row[pick];
      entry_row[pick] = keep;
      keep = entry_col[n];
      entry_col[n] = entry_col[pick];
      entry_col[pick] = keep;
    end
    foreach (entry_row[n]) begin
      gram_hh_wr_valid <= 1'b1;
      gram_hh_wr_bank  <= job[0];
      gram_hh_wr_row   <= KIDX_W'(entry_row[n]);
      gram_hh_wr_col   <= KIDX_W'(entry_col[n]);
      gram_hh_wr_data  <= job_b[job][entry_row[n]][entry_col[n]];
      @(negedge clk);
    end
    gram_hh_wr_valid <= 1'b0;
    input_ready[job] = 1'b1;
  endtask

  // Monitor of the stage outputs
  msv_fp32_t   seen_d        [    K_MAX];
  msv_fp32_t   seen_e        [    K_MAX];
  bit          seen_d_set    [    K_MAX];
  bit          seen_e_set    [    K_MAX];
  msv_cfp32_t  seen_slot     [SLOT_SPAN];
  bit          seen_written  [SLOT_SPAN];
  int unsigned seen_t_writes;
  int unsigned cycle;
  int unsigned current_job;
  bit          job_running;

  bit          in_reset;

  // Special cases reached inside the stage
  int unsigned zero_columns;
  int unsigned zero_leads;

  always @(negedge clk) begin
    if (rst_n && u_hh.u_scalar.lead_u_valid && u_hh.u_scalar.zero_q) zero_columns++;
    if (rst_n && u_hh.u_scalar.phase_valid && u_hh.u_scalar.magnitude_zero_q &&
        !u_hh.u_scalar.zero_q) begin
      zero_leads++;
    end
  end

  // The outputs are watched from the first edge under reset on, because the random state
  // before it can show a write at the falling edge of time zero
  bit monitor_on = 1'b0;

  initial begin
    @(posedge clk);
    monitor_on = 1'b1;
  end

  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (in_reset) begin
      check(!hh_dc_wr_valid && !hh_refl_wr_valid && !hh_dc_start, "output during reset");
    end
    if (monitor_on && hh_dc_wr_valid) begin
      seen_t_writes++;
      check(hh_dc_wr_bank == current_job[0], $sformatf("job %0d T write bank", current_job));
      if (hh_dc_wr_offdiag) begin
        check(!seen_e_set[hh_dc_wr_index], $sformatf(
              "job %0d e[%0d] written twice", current_job, hh_dc_wr_index));
        seen_e[hh_dc_wr_index] = hh_dc_wr_data;
        seen_e_set[hh_dc_wr_index] = 1'b1;
      end else begin
        check(!seen_d_set[hh_dc_wr_index], $sformatf(
              "job %0d d[%0d] written twice", current_job, hh_dc_wr_index));
        seen_d[hh_dc_wr_index] = hh_dc_wr_data;
        seen_d_set[hh_dc_wr_index] = 1'b1;
      end
    end
    if (monitor_on && hh_refl_wr_valid) begin
      check(hh_refl_wr_slot == current_job[1:0], $sformatf("job %0d reflector slot", current_job));
      seen_slot[hh_refl_wr_addr] = hh_refl_wr_data;
      seen_written[hh_refl_wr_addr] = 1'b1;
    end
  end

  // Read-back of a finished slot through the msv_back port, while later jobs run
  typedef struct {
    int unsigned job;
    int unsigned word[$];
    msv_cfp32_t  value[$];
  } readback_t;

  readback_t   readback_queue[$];
  int unsigned readback_done;

  initial begin
    back_refl_rd_valid = 1'b0;
    back_refl_rd_slot  = '0;
    back_refl_rd_addr  = '0;
    readback_done      = 0;
    forever begin
      readback_t item;
      wait (readback_queue.size() != 0);
      item = readback_queue.pop_front();
      foreach (item.word[n]) begin
        back_refl_rd_valid <= 1'b1;
        back_refl_rd_slot  <= item.job[1:0];
        back_refl_rd_addr  <= REFL_ADDR_W'(item.word[n]);
        @(negedge clk);
        back_refl_rd_valid <= 1'b0;
        @(negedge clk);
        check(refl_back_rd_data == item.value[n], $sformatf(
              "job %0d read-back word %0d: %h expected %h",
              item.job,
              item.word[n],
              refl_back_rd_data,
              item.value[n]
              ));
      end
      readback_done++;
    end
  end

  // Compare one finished job against the transaction model
  int model_gram[K_MAX*(K_MAX+1)];
  int model_tdiag[K_MAX];
  int model_toff[K_MAX];
  int model_refl[K_MAX*(K_MAX+3)];

  function automatic void check_against_model(input int unsigned job);
    int unsigned k;
    int status;
    int word;
    k = job_k[job];
    word = 0;
    for (int r = 0; r < int'(k); r++) begin
      for (int c = r; c < int'(k); c++) begin
        model_gram[word]   = job_b[job][r][c].re;
        model_gram[word+1] = job_b[job][r][c].im;
        word += 2;
      end
    end
    status = msv_model_stage_hh(int'(k), model_gram, model_tdiag, model_toff, model_refl);
    check_model(status == MSV_MODEL_OK, $sformatf("job %0d model status %0d", job, status));
    for (int n = 0; n < int'(k); n++) begin
      check_model(seen_d[n] == model_tdiag[n], $sformatf(
                  "job %0d K=%0d d[%0d] %h, model %h", job, k, n, seen_d[n], model_tdiag[n]));
    end
    for (int n = 0; n + 1 < int'(k); n++) begin
      check_model(seen_e[n] == model_toff[n], $sformatf(
                  "job %0d K=%0d e[%0d] %h, model %h", job, k, n, seen_e[n], model_toff[n]));
    end
    for (int n = 0; n < int'(k * (k + 3) / 2); n++) begin
      bit expected;
      msv_cfp32_t value;
      expected = msv_model_refl_written(int'(k), n) != 0;
      value = '{re: model_refl[2*n], im: model_refl[2*n+1]};
      if (expected || seen_written[n]) begin
        check_model(expected && seen_written[n] && (seen_slot[n] == value), $sformatf(
                    "job %0d K=%0d slot word %0d: written %0d/%0d, %h, model %h",
                    job,
                    k,
                    n,
                    seen_written[n],
                    expected,
                    seen_slot[n],
                    value
                    ));
      end
    end
  endfunction

  // Compare one finished job against the unit reference
  function automatic void check_job(input int unsigned job);
    int unsigned k;
    readback_t   item;
    k = job_k[job];
    for (int r = 0; r < int'(k); r++) begin
      for (int c = r; c < int'(k); c++) begin
        hh_ref_set_b(r, c, job_b[job][r][c].re, job_b[job][r][c].im);
      end
    end
    hh_ref_run(int'(k));
    check_against_model(job);

    check(seen_t_writes == 2 * k - 1, $sformatf("job %0d T write count %0d", job, seen_t_writes));
    for (int n = 0; n < int'(k); n++) begin
      check(seen_d_set[n] && (seen_d[n] == hh_ref_d(n)), $sformatf(
            "job %0d K=%0d d[%0d] %h expected %h", job, k, n, seen_d[n], hh_ref_d(n)));
    end
    for (int n = 0; n + 1 < int'(k); n++) begin
      check(seen_e_set[n] && (seen_e[n] == hh_ref_e(n)), $sformatf(
            "job %0d K=%0d e[%0d] %h expected %h", job, k, n, seen_e[n], hh_ref_e(n)));
      check(!seen_e[n][31], $sformatf("job %0d e[%0d] negative", job, n));
    end

    item.job = job;
    for (int word = 0; word < int'(SLOT_SPAN); word++) begin
      bit expected;
      expected = (word < int'(REFL_SLOT_WORDS)) && (hh_ref_slot_written(word) != 0);
      if (expected || seen_written[word]) begin
        msv_cfp32_t value;
        value = '{re: hh_ref_slot_re(word), im: hh_ref_slot_im(word)};
        check(expected && seen_written[word] && (seen_slot[word] == value), $sformatf(
              "job %0d K=%0d slot word %0d: written %0d/%0d, %h expected %h",
              job,
              k,
              word,
              seen_written[word],
              expected,
              seen_slot[word],
              value
              ));
        if (expected) begin
          item.word.push_back(word);
          item.value.push_back(value);
        end
      end
    end
    readback_queue.push_back(item);

    // Values for the NumPy check
    $fdisplay(dump_file, "job %0d %0d %0d", job, k, job_kind[job]);
    for (int r = 0; r < int'(k); r++) begin
      for (int c = r; c < int'(k); c++) begin
        $fdisplay(dump_file, "b %0d %0d %h %h", r, c, job_b[job][r][c].re, job_b[job][r][c].im);
      end
    end
    for (int n = 0; n < int'(k); n++) $fdisplay(dump_file, "d %0d %h", n, seen_d[n]);
    for (int n = 0; n + 1 < int'(k); n++) $fdisplay(dump_file, "e %0d %h", n, seen_e[n]);
    for (int word = 0; word < int'(SLOT_SPAN); word++) begin
      if (seen_written[word]) begin
        $fdisplay(dump_file, "w %0d %h %h", word, seen_slot[word].re, seen_slot[word].im);
      end
    end
    $fdisplay(dump_file, "end");
  endfunction

  function automatic void clear_seen();
    seen_d_set = '{default: 1'b0};
    seen_e_set = '{default: 1'b0};
    seen_written = '{default: 1'b0};
    seen_t_writes = 0;
  endfunction

  // Sequence
  int unsigned measured[K_MAX+1];

  initial begin
    string dump_name;
    seed_state = 32'h4d53_5648;
    passed = 0;
    failed = 0;
    cycle = 0;
    job_count = 0;
    rst_n = 1'b0;
    gram_hh_start = 1'b0;
    gram_hh_job = '0;
    gram_hh_wr_valid = 1'b0;
    gram_hh_wr_bank = 1'b0;
    gram_hh_wr_row = '0;
    gram_hh_wr_col = '0;
    gram_hh_wr_data = '0;
    input_ready = '{default: 1'b0};
    if (!$value$plusargs("dump=%s", dump_name)) dump_name = "hh_values.txt";
    check(msv_model_set_build(M_MAX, K_MAX) == MSV_MODEL_OK, "model build parameters");
    dump_file = $fopen(dump_name, "w");

    // Every size with random channels, then the degenerate ones
    for (int k = 1; k <= int'(K_MAX); k++) begin
      make_job(k, CASE_RANDOM);
      make_job(K_MAX + 1 - k, CASE_RANDOM);
    end
    for (int k = 1; k <= int'(K_MAX); k = k * 2 + 1) begin
      for (int kind = int'(CASE_ZERO); kind <= int'(CASE_REPEATED_COLUMNS); kind++) begin
        make_job(k, case_kind_e'(kind));
      end
    end
    for (int kind = int'(CASE_ZERO); kind <= int'(CASE_REPEATED_COLUMNS); kind++) begin
      make_job(K_MAX, case_kind_e'(kind));
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    write_input(0);
    for (int job = 0; job < int'(job_count); job++) begin
      msv_job_t job_context;
      int unsigned waited;

      // The slot is reused four jobs later
      wait ((readback_done + 3 >= job) && input_ready[job]);
      job_context = '0;
      job_context.seq = SEQ_W'(job);
      job_context.k = K_W'(job_k[job]);
      job_context.m = M_W'(job_k[job]);
      job_context.t = K_W'(1);
      job_context.iters = ITERS_W'(10);
      current_job = job;
      clear_seen();
      gram_hh_start <= 1'b1;
      gram_hh_job   <= job_context;
      @(negedge clk);
      gram_hh_start <= 1'b0;
      gram_hh_job   <= '0;
      if (job + 1 < int'(job_count)) begin
        fork
          write_input(job + 1);
        join_none
      end

      waited = 1;
      while (!hh_dc_start && (waited < WATCHDOG)) begin
        @(negedge clk);
        waited++;
      end
      check(hh_dc_start, $sformatf("job %0d K=%0d watchdog, no output pulse", job, job_k[job]));
      check(waited == lat_hh(job_k[job]), $sformatf(
            "job %0d K=%0d latency %0d expected %0d", job, job_k[job], waited, lat_hh(job_k[job])));
      check(hh_dc_job.seq == SEQ_W'(job), $sformatf("job %0d job_context", job));
      measured[job_k[job]] = waited;
      check_job(job);
    end
    wait (readback_done == job_count);
    repeat (4) @(negedge clk);

    // Reset in the middle of a job, then a start in the first cycle after it
    begin
      int unsigned aborted;
      int unsigned restarted;
      int unsigned waited;
      msv_job_t    job_context;
      aborted = job_count;
      make_job(K_MAX, CASE_RANDOM);
      restarted = job_count;
      make_job(K_MAX, CASE_RANDOM);
      write_input(aborted);
      write_input(restarted);
      job_context = '0;
      job_context.seq = SEQ_W'(aborted);
      job_context.k = K_W'(K_MAX);
      current_job = aborted;
      clear_seen();
      gram_hh_start <= 1'b1;
      gram_hh_job   <= job_context;
      @(negedge clk);
      gram_hh_start <= 1'b0;
      repeat (lat_hh(K_MAX) / 2) @(negedge clk);
      rst_n = 1'b0;
      in_reset = 1'b1;
      repeat (3) @(negedge clk);
      in_reset = 1'b0;
      rst_n = 1'b1;
      job_context.seq = SEQ_W'(restarted);
      current_job = restarted;
      clear_seen();
      gram_hh_start <= 1'b1;
      gram_hh_job   <= job_context;
      @(negedge clk);
      gram_hh_start <= 1'b0;
      waited = 1;
      while (!hh_dc_start && (waited < WATCHDOG)) begin
        @(negedge clk);
        waited++;
      end
      check(waited == lat_hh(K_MAX), $sformatf(
            "start after reset: latency %0d expected %0d", waited, lat_hh(K_MAX)));
      check_job(restarted);
      wait (readback_done == job_count - 1);
      repeat (4) @(negedge clk);
    end
    $fclose(dump_file);

    for (int k = 1; k <= int'(K_MAX); k++) begin
      if ((k == 4) || (k == 8) || (k == 16) || (k == 32)) begin
        $display("K=%0d latency %0d cycles, %0d steps", k, measured[k], k - 1);
      end
    end
    $display("hh rtl: %0d jobs, %0d zero columns, %0d zero leading elements with x not zero",
             job_count, zero_columns, zero_leads);
    check(zero_columns > 0, "no step met a zero column");
    check(zero_leads > 0, "no step met a zero leading element");
    $display("hh model agreement: %0d passed, %0d failed", model_passed, model_failed);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
