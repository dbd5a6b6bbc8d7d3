// msv_gram with msv_chbuf: every entry against exact integer sums, latency against lat_gram
module tb_chan_gram;
  import msv_pkg::*;
  import msv_sched_pkg::*;

  `include "msv_model_dpi.svh"

  localparam int SEED_GRAM = 1001;
  localparam int RANDOM_JOBS = 40;

  logic clk;
  logic rst_n;

  logic dma_chbuf_wr_valid;
  logic [CHBUF_ROW_W-1:0] dma_chbuf_wr_row;
  logic [ROW_PART_W-1:0] dma_chbuf_wr_part;
  logic [AXI_DATA_W-1:0] dma_chbuf_wr_data;
  logic gram_chbuf_rd_valid;
  logic [CHBUF_ROW_W-1:0] gram_chbuf_rd_row;
  msv_h_row_t chbuf_gram_rd_data;
  msv_h_row_t chbuf_ub_rd_data;

  logic cmd_gram_start;
  msv_job_t cmd_gram_job;
  logic gram_hh_wr_valid;
  logic gram_hh_wr_bank;
  logic [KIDX_W-1:0] gram_hh_wr_row;
  logic [KIDX_W-1:0] gram_hh_wr_col;
  msv_cfp32_t gram_hh_wr_data;
  logic gram_xbuf_wr_valid;
  logic gram_xbuf_wr_bank;
  logic [GRAM_XADDR_W-1:0] gram_xbuf_wr_addr;
  logic [63:0] gram_xbuf_wr_data;
  logic gram_hh_start;
  msv_job_t gram_hh_job;

  `include "chan_tb_h.svh"

msv_chbuf u_chbuf (
      .clk                (clk),
      .rst_n              (rst_n),
      .dma_chbuf_wr_valid (dma_chbuf_wr_valid),
      .dma_chbuf_wr_row   (dma_chbuf_wr_row),
      .dma_chbuf_wr_part  (dma_chbuf_wr_part),
      .dma_chbuf_wr_data  (dma_chbuf_wr_data),
      .gram_chbuf_rd_valid(gram_chbuf_rd_valid),
      .gram_chbuf_rd_row  (gram_chbuf_rd_row),
      .chbuf_gram_rd_data (chbuf_gram_rd_data),
      .ub_chbuf_rd_valid  (1'b0),
      .ub_chbuf_rd_row    ('0),
      .chbuf_ub_rd_data   (chbuf_ub_rd_data)
  );

  msv_gram u_gram (
      .clk                (clk),
      .rst_n              (rst_n),
      .cmd_gram_start     (cmd_gram_start),
      .cmd_gram_job       (cmd_gram_job),
      .gram_chbuf_rd_valid(gram_chbuf_rd_valid),
      .gram_chbuf_rd_row  (gram_chbuf_rd_row),
      .chbuf_gram_rd_data (chbuf_gram_rd_data),
      .gram_hh_wr_valid   (gram_hh_wr_valid),
      .gram_hh_wr_bank    (gram_hh_wr_bank),
      .gram_hh_wr_row     (gram_hh_wr_row),
      .gram_hh_wr_col     (gram_hh_wr_col),
      .gram_hh_wr_data    (gram_hh_wr_data),
      .gram_xbuf_wr_valid (gram_xbuf_wr_valid),
      .gram_xbuf_wr_bank  (gram_xbuf_wr_bank),
      .gram_xbuf_wr_addr  (gram_xbuf_wr_addr),
      .gram_xbuf_wr_data  (gram_xbuf_wr_data),
      .gram_hh_start      (gram_hh_start),
      .gram_hh_job        (gram_hh_job)
  );

  typedef struct {
    int m;
    int k;
    int granule;
    int seq;
    bit want_gram;
    h_pattern_e pattern;
  } job_t;

  job_t jobs[$];
  h_matrix_t channels[$];

  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  longint start_cycle;
  int running = -1;
  int finished = 0;
  int back_to_back = 0;

  // Entries seen for the running job
  msv_cfp32_t hh_seen[K_MAX][K_MAX];
  int hh_count[K_MAX][K_MAX];
  logic [63:0] xbuf_seen[GRAM_WORDS];
  int xbuf_count[GRAM_WORDS];
  int bank_errors;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endfunction

  // Exact sum rounded once to FP32, nearest even
  function automatic msv_fp32_t to_fp32(input longint value);
    logic sign;
    logic [63:0] magnitude;
    logic [63:0] mantissa;
    logic [63:0] rest;
    logic [63:0] half;
    int top;
    int shift;
    if (value == 0) return FP32_ZERO;
    sign = (value < 0);
    magnitude = sign ? 64'(-value) : 64'(value);
    top = 0;
    for (int bit_index = 0; bit_index < 64; bit_index++) begin
      if (magnitude[bit_index]) top = bit_index;
    end
    shift = (top > 23) ? top - 23 : 0;
    mantissa = magnitude >> shift;
    if (shift > 0) begin
      rest = magnitude & ((64'd1 << shift) - 1);
      half = 64'd1 << (shift - 1);
      if (rest > half || (rest == half && mantissa[0])) mantissa++;
      if (mantissa[24]) begin
        mantissa = mantissa >> 1;
        top++;
      end
    end else begin
      mantissa = magnitude << (23 - top);
    end
    return {sign, 8'(top + 127), mantissa[22:0]};
  endfunction

  task automatic check_job(input int index);
    job_t job;
    int mismatches;
    int model_mismatches;
    int model_status;
    int h_words[M_MAX*K_MAX];
    int model_gram[K_MAX*(K_MAX+1)];
    int word;
    string tag;

    job = jobs[index];
    tag = $sformatf("job %0d (M=%0d K=%0d %s)", index, job.m, job.k, pattern_name(job.pattern));
    mismatches = 0;
    model_mismatches = 0;

    for (int row = 0; row < job.m; row++) begin
      for (int col = 0; col < job.k; col++) h_words[row*job.k+col] = channels[index][row][col];
    end
    model_status = msv_model_stage_gram(job.m, job.k, h_words, model_gram);
    check(model_status == MSV_MODEL_OK, {tag, ": model stage_gram call"});

    word = 0;
    for (int r = 0; r < job.k; r++) begin
      for (int c = r; c < job.k; c++) begin
        longint sum_re;
        longint sum_im;
        msv_cfp32_t want;
        sum_re = 0;
        sum_im = 0;
        for (int row = 0; row < job.m; row++) begin
          msv_cint16_t left;
          msv_cint16_t right;
          left  = channels[index][row][r];
          right = channels[index][row][c];
          sum_re += longint'(left.re) * longint'(right.re) + longint'(left.im) * longint'(right.im);
          sum_im += longint'(left.re) * longint'(right.im) - longint'(left.im) * longint'(right.re);
        end
        want.re = to_fp32(sum_re);
        want.im = to_fp32(sum_im);

        if (hh_count[r][c] != 1 || hh_seen[r][c] != want
            || xbuf_count[word] != (job.want_gram ? 1 : 0)
            || (job.want_gram && xbuf_seen[word] != 64'(want))) begin
          if (mismatches < 4) begin
            $display(
                "  %s B[%0d][%0d]: want %08x %08x, Householder %0d x %08x %08x, export %0d x %016x",
                tag, r, c, want.re, want.im, hh_count[r][c], hh_seen[r][c].re, hh_seen[r][c].im,
                xbuf_count[word], xbuf_seen[word]);
          end
          mismatches++;
        end
        if (model_status == MSV_MODEL_OK && (model_gram[2*word] != want.re
                                             || model_gram[2*word+1] != want.im)) begin
          model_mismatches++;
        end
        word++;
      end
    end
    check(mismatches == 0, $sformatf("%s: %0d entries wrong or not written once", tag, mismatches));
    check(model_mismatches == 0, $sformatf(
          "%s: integer reference and C model differ on %0d entries", tag, model_mismatches));
    check(bank_errors == 0, $sformatf("%s: %0d writes to the wrong bank", tag, bank_errors));
    check(cycle - start_cycle == longint'(lat_gram(job.m, job.k)), $sformatf(
          "%s: hand-off after %0d cycles, lat_gram %0d",
          tag,
          cycle - start_cycle,
          lat_gram(
              job.m, job.k
          )
          ));
    if ((job.m == 64 && job.k == 16) || (job.m == 32 && job.k == 32)) begin
      $display("measured M=%0d K=%0d: %0d cycles", job.m, job.k, cycle - start_cycle);
    end
  endtask

  // Clock and monitor
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (gram_hh_wr_valid) begin
        hh_seen[gram_hh_wr_row][gram_hh_wr_col] = gram_hh_wr_data;
        hh_count[gram_hh_wr_row][gram_hh_wr_col]++;
        if (gram_hh_wr_bank != jobs[running].seq[0]) bank_errors++;
      end
      if (gram_xbuf_wr_valid) begin
        if (int'(gram_xbuf_wr_addr) < GRAM_WORDS) begin
          xbuf_seen[gram_xbuf_wr_addr] = gram_xbuf_wr_data;
          xbuf_count[gram_xbuf_wr_addr]++;
        end
        if (gram_xbuf_wr_bank != jobs[running].seq[0]) bank_errors++;
      end
      if (gram_hh_start) begin
        check(running >= 0, "hand-off without a running job");
        if (running >= 0) begin
          check(gram_hh_job.seq == SEQ_W'(jobs[running].seq), "hand-off job context");
          check_job(running);
        end
        finished++;
        running = -1;
      end
      if (cmd_gram_start) begin
        if (gram_hh_start) back_to_back++;
        running = int'(cmd_gram_job.seq);
        start_cycle = cycle;
        bank_errors = 0;
        foreach (hh_count[r, c]) hh_count[r][c] = 0;
        foreach (xbuf_count[w]) xbuf_count[w] = 0;
      end
    end
  end

  // Job list: edge sizes first, then random sizes and patterns
  task automatic add_job(input int m, input int k, input h_pattern_e pattern);
    job_t job;
    h_matrix_t h;
    if (k > K_MAX) k = K_MAX;
    if (m > M_MAX) m = M_MAX;
    if (m < k) m = k;
    job.m = m;
    job.k = k;
    job.pattern = pattern;
    job.seq = jobs.size();
    job.want_gram = (jobs.size() % 5) != 3;
    job.granule = 0;
    make_channel(m, k, pattern, h);
    jobs.push_back(job);
    channels.push_back(h);
  endtask

  // Start pulse for one cycle from the current negedge
  task automatic start_job(input int index);
    cmd_gram_start <= 1'b1;
    cmd_gram_job <= '0;
    cmd_gram_job.m <= M_W'(jobs[index].m);
    cmd_gram_job.k <= K_W'(jobs[index].k);
    cmd_gram_job.t <= K_W'(1);
    cmd_gram_job.seq <= SEQ_W'(jobs[index].seq);
    cmd_gram_job.granule <= GRANULE_W'(jobs[index].granule);
    cmd_gram_job.out_mask <= jobs[index].want_gram ? 4'b1111 : 4'b0111;
    @(negedge clk);
    cmd_gram_start <= 1'b0;
  endtask

  initial begin
    int next;
    int granule;
    int last;

    void'($urandom(SEED_GRAM));
    rst_n = 1'b0;
    cmd_gram_start = 1'b0;
    cmd_gram_job = '0;
    dma_chbuf_wr_valid = 1'b0;
    dma_chbuf_wr_row = '0;
    dma_chbuf_wr_part = '0;
    dma_chbuf_wr_data = '0;

    add_job(64, 16, H_RANDOM);
    add_job(32, 32, H_RANDOM);
    add_job(1, 1, H_RANDOM);
    add_job(M_MAX, K_MAX, H_ALL_MIN);
    add_job(M_MAX, K_MAX, H_EXTREMES);
    add_job(K_MAX, K_MAX, H_ZERO);
    add_job(M_MAX, 1, H_ALL_MIN);
    add_job(2, 2, H_MIN_COLUMNS);
    add_job(M_MAX, K_MAX, H_MIN_COLUMNS);
    add_job(M_MAX / 2, K_MAX / 2 + 1, H_RANK_DEFICIENT);
    add_job(K_MAX - 1, K_MAX - 1, H_SMALL);
    for (int pattern = 0; pattern < H_PATTERNS; pattern++) begin
      add_job(M_MAX, K_MAX, h_pattern_e'(pattern));
    end
    for (int index = 0; index < RANDOM_JOBS; index++) begin
      int k;
      int m;
      k = int'($urandom_range(K_MAX, 1));
      m = int'($urandom_range(M_MAX, k));
      add_job(m, k, h_pattern_e'($urandom_range(H_PATTERNS - 1)));
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Batches that fit in the buffer, loaded first and then run back to back
    next = 0;
    granule = 5;
    while (next < jobs.size()) begin
      int first;
      int used;
      first = next;
      used  = 0;
      while (next < jobs.size() && used + granules_of(
          jobs[next].m
      ) <= GRANULES) begin
        jobs[next].granule = granule % GRANULES;
        dma_load(jobs[next].m, jobs[next].granule, channels[next]);
        granule += granules_of(jobs[next].m);
        used += granules_of(jobs[next].m);
        next++;
      end
      for (int index = first; index < next; index++) begin
        @(negedge clk);
        while (running >= 0 && !gram_hh_start) @(negedge clk);
        start_job(index);
      end
      while (running >= 0) @(negedge clk);
    end
    check(finished == jobs.size(), $sformatf("%0d of %0d jobs handed off", finished, jobs.size()));

    // Reset in the middle of a job, then the same job again from the first cycle after reset
    last = jobs.size() - 1;
    start_job(last);
    repeat (lat_gram(jobs[last].m, jobs[last].k) / 2) @(negedge clk);
    rst_n   = 1'b0;
    running = -1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    start_job(last);
    while (running >= 0) @(negedge clk);
    check(finished == jobs.size() + 1, "job after a reset in mid-job handed off once");
    check(back_to_back > 0, $sformatf(
          "%0d starts in the cycle of the previous done pulse", back_to_back));
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Cycle watchdog
  initial begin
    #50_000_000;
    $display("FAIL watchdog");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
