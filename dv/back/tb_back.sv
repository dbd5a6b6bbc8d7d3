// Back transformation stage unit testbench
module tb_back;
  import msv_pkg::*;
  import msv_sched_pkg::*;

  `include "msv_model_dpi.svh"

  localparam int unsigned JOBS = 120;
  localparam int unsigned WATCHDOG_MARGIN = 200;
  localparam int unsigned REFL_MAX = K_MAX * (K_MAX + 3);
  localparam real ORTHO_TOL = 1e-4;

  typedef enum {
    CASE_RANDOM,
    CASE_TIES,
    CASE_NEGATIVE,
    CASE_ZERO_NO_CUT,
    CASE_ALL_ZERO,
    CASE_STRONG_CUT
  } case_kind_e;

  typedef struct {
    msv_job_t   job;
    case_kind_e kind;
    int         k;
    int         t;
    int         lambda[K_MAX];
    int         qd[K_MAX*K_MAX];
    int         refl[REFL_MAX];
    int         sigma[K_MAX];
    int         inv_sigma[K_MAX];
    int         v[2*K_MAX*K_MAX];
    int         rank;
    int         latency;
    bit         directed;
  } job_rec_t;

  // Shapes measured first, those above K_MAX are skipped
  localparam int DIRECTED = 7;
  localparam int DIRECTED_K[DIRECTED] = '{1, 4, 8, 16, 16, 32, 32};
  localparam int DIRECTED_T[DIRECTED] = '{1, 4, 8, 8, 16, 16, 32};

  logic                            clk;
  logic                            rst_n;
  logic                            dc_back_start;
  msv_job_t                        dc_back_job;
  logic                            back_dc_rd_valid;
  logic                            back_dc_rd_engine;
  logic                            back_dc_rd_bank;
  logic                            back_dc_rd_lambda;
  logic          [     KIDX_W-1:0] back_dc_rd_row;
  msv_fp32_row_t                   dc_back_rd_data;
  logic                            back_refl_rd_valid;
  logic          [            1:0] back_refl_rd_slot;
  logic          [REFL_ADDR_W-1:0] back_refl_rd_addr;
  msv_cfp32_t                      refl_back_rd_data;
  logic                            back_ub_wr_valid;
  logic                            back_ub_wr_bank;
  logic                            back_ub_wr_sigma;
  logic          [     KIDX_W-1:0] back_ub_wr_row;
  logic          [     KIDX_W-1:0] back_ub_wr_col;
  msv_cfp32_t    [            3:0] back_ub_wr_data;
  logic          [            3:0] back_ub_wr_word_en;
  logic                            back_xbuf_wr_valid;
  logic                            back_xbuf_wr_bank;
  logic          [ SV_XADDR_W-1:0] back_xbuf_wr_addr;
  logic          [ AXI_DATA_W-1:0] back_xbuf_wr_data;
  logic          [            3:0] back_xbuf_wr_word_en;
  logic                            back_ub_start;
  msv_job_t                        back_ub_job;

  msv_back u_dut (.*);

  // Counters
  int passed;
  int failed;
  int cycle;

  function automatic void check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed <= 40) $display("FAIL %0d: %s", cycle, what);
    end
  endfunction

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // D&C output bank model, two engines of two banks, DC_RD_LAT = 2
  logic [31:0] dc_lambda[2][2][K_MAX];
  logic [31:0] dc_qd[2][2][K_MAX][K_MAX];
  msv_fp32_row_t dc_rd_q;

  always @(posedge clk) begin
    if (back_dc_rd_valid) begin
      for (int i = 0; i < K_MAX; i++) begin
        dc_rd_q[i] <= back_dc_rd_lambda ?
            dc_lambda[back_dc_rd_engine][back_dc_rd_bank][i] :
            dc_qd[back_dc_rd_engine][back_dc_rd_bank][back_dc_rd_row][i];
      end
    end
    dc_back_rd_data <= dc_rd_q;
  end

  // Reflector store model, REFL_RD_LAT = 1, unwritten words hold garbage
  logic [63:0] refl_mem[4][1 << REFL_ADDR_W];
  bit          refl_ok [4][1 << REFL_ADDR_W];

  always @(posedge clk) begin
    if (back_refl_rd_valid) begin
      refl_back_rd_data <= refl_mem[back_refl_rd_slot][back_refl_rd_addr];
      if (!refl_ok[back_refl_rd_slot][back_refl_rd_addr]) begin
        check(0, $sformatf("read of unwritten reflector word %0d", back_refl_rd_addr));
      end
    end
  end

  // Captured writes of the running job
  job_rec_t        run;
  bit              run_busy;
  logic     [63:0] ub_v       [2][   K_MAX] [K_MAX];
  bit              ub_v_seen  [2][   K_MAX] [K_MAX];
  logic     [63:0] ub_s       [2][   K_MAX];
  bit              ub_s_seen  [2][   K_MAX];
  logic     [63:0] xb         [2][SV_WORDS];
  bit              xb_seen    [2][SV_WORDS];
  int              bad_writes;
  int              bad_beats;
  int              ub_v_beats;
  int              xb_v_beats;

  // Every write is one beat of up to four words. A V beat holds rows r to r+3 of one column
  // with r a multiple of four and its enables running from word 0 up to row K-1. A singular
  // value is word 0 of row 0 to the U builder and the one enabled word of its export beat.
  function automatic bit v_enables_ok(input int row, input logic [3:0] word_en);
    for (int word = 0; word < 4; word++) begin
      if (word_en[word] != (row + word < run.k)) return 0;
    end
    return 1;
  endfunction

  always @(posedge clk) begin
    if (rst_n && back_ub_wr_valid) begin
      if (!run_busy || back_ub_wr_bank != job_bank(
              run.job
          ) || int'(back_ub_wr_col) >= run.t ||
              (!back_ub_wr_sigma && int'(back_ub_wr_row) >= run.k)) begin
        bad_writes++;
      end else if (back_ub_wr_sigma) begin
        if (back_ub_wr_row != 0 || back_ub_wr_word_en != 4'b0001) bad_beats++;
        if (ub_s_seen[back_ub_wr_bank][back_ub_wr_col]) bad_writes++;
        ub_s[back_ub_wr_bank][back_ub_wr_col] = back_ub_wr_data[0];
        ub_s_seen[back_ub_wr_bank][back_ub_wr_col] = 1;
      end else begin
        ub_v_beats++;
        if (back_ub_wr_row % 4 != 0) bad_beats++;
        if (!v_enables_ok(int'(back_ub_wr_row), back_ub_wr_word_en)) bad_beats++;
        for (int word = 0; word < 4; word++) begin
          int row;
          row = int'(back_ub_wr_row) + word;
          if (back_ub_wr_word_en[word] && row < int'(K_MAX)) begin
            if (row >= run.k || ub_v_seen[back_ub_wr_bank][row][back_ub_wr_col]) bad_writes++;
            ub_v[back_ub_wr_bank][row][back_ub_wr_col] = back_ub_wr_data[word];
            ub_v_seen[back_ub_wr_bank][row][back_ub_wr_col] = 1;
          end
        end
      end
    end
    if (rst_n && back_xbuf_wr_valid) begin
      int base;
      bit own_bank;
      base = int'(back_xbuf_wr_addr);
      own_bank = run_busy && back_xbuf_wr_bank == job_bank(run.job);
      if (!own_bank || base % 4 != 0 || back_xbuf_wr_word_en == 4'b0000) begin
        bad_writes++;
      end else begin
        if (back_ub_wr_sigma) begin
          if (!$onehot(back_xbuf_wr_word_en)) bad_beats++;
          if (!back_xbuf_wr_word_en[back_ub_wr_col%4]) bad_beats++;
          if (base != int'(back_ub_wr_col) / 4 * 4) bad_beats++;
        end else begin
          xb_v_beats++;
          if (!v_enables_ok((base - 32) % (((run.k + 3) / 4) * 4), back_xbuf_wr_word_en)) begin
            bad_beats++;
          end
        end
        for (int word = 0; word < 4; word++) begin
          if (back_xbuf_wr_word_en[word]) begin
            if (base + word >= int'(SV_WORDS) || xb_seen[back_xbuf_wr_bank][base+word])
              bad_writes++;
            else begin
              xb[back_xbuf_wr_bank][base+word] = back_xbuf_wr_data[64*word+:64];
              xb_seen[back_xbuf_wr_bank][base+word] = 1;
            end
          end
        end
      end
    end
  end

  // Inputs from the model's earlier stages
  int h[M_MAX*K_MAX];
  int gram[K_MAX*(K_MAX+1)];
  int tdiag[K_MAX];
  int toff[K_MAX];

  function automatic int rand_sample(input int scale);
    int re;
    int im;
    re = $urandom_range(2 * scale) - scale;
    im = $urandom_range(2 * scale) - scale;
    return (im << 16) | (re & 16'hffff);
  endfunction

  // Job number n sweeps K from 1 to K_MAX, T is random with T = K and T = 1 favoured
  function automatic void make_job(inout job_rec_t rec, input int seq, input int n);
    int m;
    int ndefl;
    int status;
    rec.k = 1 + (n % K_MAX);
    rec.t = $urandom_range(1, rec.k);
    if (n % 3 == 0) rec.t = rec.k;
    if (n % 5 == 1) rec.t = 1;
    rec.kind = case_kind_e'($urandom_range(0, 5));
    rec.directed = 0;
    if (n < DIRECTED && DIRECTED_K[n] <= int'(K_MAX)) begin
      rec.k = DIRECTED_K[n];
      rec.t = DIRECTED_T[n];
      rec.kind = CASE_RANDOM;
      rec.directed = 1;
    end
    m = rec.k + $urandom_range(0, M_MAX - rec.k);
    for (int i = 0; i < m * rec.k; i++) begin
      h[i] = (rec.kind == CASE_ALL_ZERO) ? 0 :
          rand_sample(($urandom_range(0, 1) != 0) ? 32767 : 300);
    end
    status = msv_model_stage_gram(m, rec.k, h, gram);
    status |= msv_model_stage_hh(rec.k, gram, tdiag, toff, rec.refl);
    status |= msv_model_stage_dc(rec.k, 6, tdiag, toff, rec.lambda, rec.qd, ndefl);
    check(status == MSV_MODEL_OK, "model input stages");

    // Eigenvalue cases on top of an orthonormal Q_D
    case (rec.kind)
      CASE_TIES: begin
        for (int i = 1; i < rec.k; i++) begin
          if ($urandom_range(0, 2) != 0) rec.lambda[i] = rec.lambda[i-1];
        end
        if ($urandom_range(0, 1) != 0) begin
          for (int i = 0; i < rec.k; i++) rec.lambda[i] = rec.lambda[0];
        end
      end
      CASE_NEGATIVE, CASE_ZERO_NO_CUT: begin
        for (int i = 0; i < rec.k; i++) begin
          case ($urandom_range(
              0, 8
          ))
            0: rec.lambda[i] = 32'h0000_0000;
            1: rec.lambda[i] = 32'h8000_0000;
            2: rec.lambda[i] = 32'h0000_0123;
            3: rec.lambda[i] = rec.lambda[i] | 32'h8000_0000;
            4: rec.lambda[i] = (rec.kind == CASE_NEGATIVE) ? 32'h7fc0_0000 : rec.lambda[i];
            5: rec.lambda[i] = (rec.kind == CASE_NEGATIVE) ? 32'hff80_0000 : rec.lambda[i];
            6: rec.lambda[i] = (rec.kind == CASE_NEGATIVE) ? 32'h7f80_0000 : rec.lambda[i];
            default: ;
          endcase
        end
        if (rec.kind == CASE_ZERO_NO_CUT) rec.lambda[$urandom_range(0, rec.k-1)] = 0;
      end
      default: ;
    endcase

    rec.job = '0;
    rec.job.seq = SEQ_W'(seq);
    rec.job.slot = SLOT_W'($urandom);
    rec.job.m = M_W'(m);
    rec.job.k = K_W'(rec.k);
    rec.job.t = K_W'(rec.t);
    rec.job.iters = 5'd6;
    rec.job.out_mask = 4'($urandom);
    rec.job.ndefl = NDEFL_W'($urandom);
    rec.job.rank = K_W'($urandom);
    case ($urandom_range(
        0, 6
    ))
      5: rec.job.trunc_frac = 32'h7fc0_0000;
      0: rec.job.trunc_frac = 32'h0000_0000;
      1: rec.job.trunc_frac = 32'h3a83_126f;
      2: rec.job.trunc_frac = 32'h3dcc_cccd;
      3: rec.job.trunc_frac = 32'h3f00_0000;
      4: rec.job.trunc_frac = 32'h3f80_0000;
      default: rec.job.trunc_frac = 32'h3c23_d70a;
    endcase
    if (rec.kind == CASE_ZERO_NO_CUT) rec.job.trunc_frac = 32'h0000_0000;
    if (rec.kind == CASE_STRONG_CUT) rec.job.trunc_frac = 32'h3f40_0000;

    status = msv_model_stage_back(
        rec.k,
        rec.t,
        rec.job.trunc_frac,
        rec.lambda,
        rec.qd,
        rec.refl,
        rec.sigma,
        rec.inv_sigma,
        rec.v,
        rec.rank
    );
    check(status == MSV_MODEL_OK, "model back stage");
    rec.latency = int'(lat_back(rec.k, rec.t));
    check(msv_model_latency(m, rec.k, rec.t, 6, 4) == rec.latency,
          "lat_back of the schedule package and of the model agree");
  endfunction

  // Place a job's inputs in its D&C bank and reflector slot
  function automatic void load_job(input job_rec_t rec);
    int engine;
    int bank;
    int slot;
    engine = int'(job_engine(rec.job));
    bank   = int'(job_dc_bank(rec.job));
    slot   = int'(job_refl_slot(rec.job));
    for (int i = 0; i < K_MAX; i++) begin
      dc_lambda[engine][bank][i] = (i < rec.k) ? rec.lambda[i] : 32'h0;
      for (int j = 0; j < K_MAX; j++) begin
        dc_qd[engine][bank][i][j] = (i < rec.k && j < rec.k) ? rec.qd[i*rec.k+j] :
            ((i >= rec.k && j >= rec.k) ? 32'h0 : 32'h0);
      end
    end
    for (int w = 0; w < (1 << REFL_ADDR_W); w++) begin
      refl_ok[slot][w] = (w < REFL_MAX / 2) && (w < rec.k * (rec.k + 3) / 2) &&
          (msv_model_refl_written(rec.k, w) != 0);
      refl_mem[slot][w] = refl_ok[slot][w] ? {rec.refl[2*w+1], rec.refl[2*w]} :
          {$urandom, $urandom};
    end
  endfunction

  // FP32 bits to real, subnormals read as zero
  function automatic real fp(input logic [31:0] bits);
    logic [10:0] exponent;
    if (bits[30:23] == 8'd0) return 0.0;
    exponent = (bits[30:23] == 8'hff) ? 11'h7ff : 11'(bits[30:23]) + 11'd896;
    return $bitstoreal({bits[31], exponent, bits[22:0], 29'd0});
  endfunction

  // Forget the writes captured in one bank
  function automatic void clear_bank(input int bank);
    for (int c = 0; c < K_MAX; c++) begin
      ub_s_seen[bank][c] = 0;
      for (int r = 0; r < K_MAX; r++) ub_v_seen[bank][r][c] = 0;
    end
    for (int w = 0; w < int'(SV_WORDS); w++) xb_seen[bank][w] = 0;
    ub_v_beats = 0;
    xb_v_beats = 0;
  endfunction

  // Compare the finished job with the model and with double arithmetic
  function automatic void check_job(input job_rec_t rec, input int measured,
                                    input msv_job_t out_job);
    int bank;
    int bad;
    int col_words;
    real worst;
    real dot_re;
    real dot_im;
    real lam_sorted[K_MAX];
    real key[K_MAX];
    bit used[K_MAX];
    bit export_on;
    bank = int'(job_bank(rec.job));
    export_on = rec.job.out_mask[OUT_SIGMA] || rec.job.out_mask[OUT_V];
    col_words = ((rec.k + 3) / 4) * 4;

    if (rec.directed) begin
      $display("measured latency K=%0d T=%0d: %0d cycles, lat_back %0d", rec.k, rec.t, measured,
               rec.latency);
    end
    check(measured == rec.latency, $sformatf(
          "latency k=%0d t=%0d measured %0d, lat_back %0d", rec.k, rec.t, measured, rec.latency));

    // Hand-off context
    check(out_job.rank == K_W'(rec.rank), $sformatf("rank %0d, model %0d", out_job.rank, rec.rank));
    begin
      msv_job_t expected;
      expected = rec.job;
      expected.rank = K_W'(rec.rank);
      check(out_job == expected, "job context passed on with rank");
    end

    // Singular values and V, bit for bit
    bad = 0;
    for (int c = 0; c < rec.t; c++) begin
      if (!ub_s_seen[bank][c] || ub_s[bank][c] != {rec.inv_sigma[c], rec.sigma[c]}) begin
        if (bad < 3)
          $display(
              "  k=%0d t=%0d col %0d sigma %h, model %h %h",
              rec.k,
              rec.t,
              c,
              ub_s[bank][c],
              rec.inv_sigma[c],
              rec.sigma[c]
          );
        bad++;
      end
    end
    check(bad == 0, $sformatf("sigma and 1/sigma, kind %s, %0d wrong", rec.kind.name(), bad));
    bad = 0;
    for (int c = 0; c < rec.t; c++) begin
      for (int r = 0; r < rec.k; r++) begin
        if (!ub_v_seen[bank][r][c] ||
            ub_v[bank][r][c] != {rec.v[2*(c*rec.k+r)+1], rec.v[2*(c*rec.k+r)]}) begin
          if (bad < 3)
            $display(
                "  k=%0d t=%0d V[%0d][%0d] %h, model %h %h",
                rec.k,
                rec.t,
                r,
                c,
                ub_v[bank][r][c],
                rec.v[2*(c*rec.k+r)+1],
                rec.v[2*(c*rec.k+r)]
            );
          bad++;
        end
      end
    end
    check(bad == 0, $sformatf(
          "V to the U builder, kind %s k=%0d t=%0d, %0d wrong", rec.kind.name(), rec.k, rec.t, bad
          ));

    // Export buffer words, and nothing else
    bad = 0;
    for (int w = 0; w < int'(SV_WORDS); w++) begin
      bit want;
      logic [63:0] value;
      want  = 0;
      value = '0;
      if (export_on && w < rec.t) begin
        want  = 1;
        value = {rec.inv_sigma[w], rec.sigma[w]};
      end
      if (export_on && w >= 32) begin
        int c;
        int r;
        c = (w - 32) / col_words;
        r = (w - 32) % col_words;
        if (c < rec.t && r < rec.k) begin
          want  = 1;
          value = {rec.v[2*(c*rec.k+r)+1], rec.v[2*(c*rec.k+r)]};
        end
      end
      if (want != xb_seen[bank][w] || (want && xb[bank][w] != value)) bad++;
    end
    check(bad == 0, $sformatf("Sigma/V export words, mask %b, %0d wrong", rec.job.out_mask, bad));

    // One beat per group of four rows of every column
    check(ub_v_beats == rec.t * ((rec.k + 3) / 4), $sformatf(
          "k=%0d t=%0d, %0d V beats to the U builder", rec.k, rec.t, ub_v_beats));
    check(
        xb_v_beats == (export_on ? rec.t * ((rec.k + 3) / 4) : 0), $sformatf(
        "k=%0d t=%0d mask %b, %0d V beats to the export", rec.k, rec.t, rec.job.out_mask, xb_v_beats
        ));

    // Orthonormal columns, in double
    worst = 0.0;
    for (int a = 0; a < rec.t; a++) begin
      for (int b = 0; b < rec.t; b++) begin
        dot_re = 0.0;
        dot_im = 0.0;
        for (int r = 0; r < rec.k; r++) begin
          real ar;
          real ai;
          real br;
          real bi;
          ar = fp(ub_v[bank][r][a][31:0]);
          ai = fp(ub_v[bank][r][a][63:32]);
          br = fp(ub_v[bank][r][b][31:0]);
          bi = fp(ub_v[bank][r][b][63:32]);
          dot_re += ar * br + ai * bi;
          dot_im += ar * bi - ai * br;
        end
        if (a == b) dot_re -= 1.0;
        if (dot_re < 0) dot_re = -dot_re;
        if (dot_im < 0) dot_im = -dot_im;
        if (dot_re > worst) worst = dot_re;
        if (dot_im > worst) worst = dot_im;
      end
    end
    check(worst < ORTHO_TOL, $sformatf(
          "V^H V - I max %g, kind %s k=%0d", worst, rec.kind.name(), rec.k));

    // Singular values against a double sort of the eigenvalues
    for (int i = 0; i < rec.k; i++) begin
      logic [31:0] bits;
      bits = rec.lambda[i];
      key[i] = (bits[30:23] == 8'hff && bits[22:0] != 0) ?
          -1.0e40 : ((bits[30:23] == 0) ? 0.0 : fp(bits));
      used[i] = 0;
    end
    bad = 0;
    for (int c = 0; c < rec.t; c++) begin
      int  best;
      real sigma_ref;
      real sigma_rtl;
      best = -1;
      for (int i = 0; i < rec.k; i++) begin
        if (!used[i] && (best < 0 || key[i] > key[best])) best = i;
      end
      used[best] = 1;
      lam_sorted[c] = key[best];
      sigma_ref = (key[best] > 0.0) ? $sqrt(key[best]) : 0.0;
      sigma_rtl = fp(ub_s[bank][c][31:0]);
      if (sigma_rtl != 0.0 && (sigma_rtl - sigma_ref > 1e-6 * sigma_ref ||
                               sigma_ref - sigma_rtl > 1e-6 * sigma_ref)) begin
        if (bad < 3) $display("  col %0d sigma %g, double %g", c, sigma_rtl, sigma_ref);
        bad++;
      end
      if (ub_s[bank][c][31:0] == 32'h0 && ub_s[bank][c][63:32] != 32'h0) begin
        if (bad < 3) $display("  col %0d truncated with 1/sigma %h", c, ub_s[bank][c][63:32]);
        bad++;
      end
      if (sigma_rtl != 0.0 && (fp(
              ub_s[bank][c][63:32]
          ) * sigma_rtl - 1.0 > 1e-6 || 1.0 - fp(
              ub_s[bank][c][63:32]
          ) * sigma_rtl > 1e-6))
        bad++;
    end
    check(bad == 0, $sformatf("sigma against a double sort and sqrt, kind %s", rec.kind.name()));

    clear_bank(bank);
  endfunction

  // Jobs, back to back or with gaps
  job_rec_t next_rec;
  int       start_cycle;
  int       seq;
  int       jobs_done;
  int       gap;
  int       watchdog;
  int       back_to_back;
  int       started;
  int       kinds        [6];

  initial begin
    int status;
    passed = 0;
    failed = 0;
    cycle = 0;
    bad_writes = 0;
    bad_beats = 0;
    ub_v_beats = 0;
    xb_v_beats = 0;
    run_busy = 0;
    dc_back_start = 1'b0;
    dc_back_job = '0;
    rst_n = 1'b0;
    status = msv_model_set_build(M_MAX, K_MAX);
    check(status == MSV_MODEL_OK, "model build parameters");
    back_to_back = 0;
    started = 0;
    for (int i = 0; i < 6; i++) kinds[i] = 0;
    for (int b = 0; b < 2; b++) begin
      for (int c = 0; c < K_MAX; c++) begin
        ub_s_seen[b][c] = 0;
        for (int r = 0; r < K_MAX; r++) ub_v_seen[b][r][c] = 0;
      end
      for (int w = 0; w < int'(SV_WORDS); w++) xb_seen[b][w] = 0;
    end
    seq = $urandom_range(0, 255);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    make_job(next_rec, seq, 0);
    load_job(next_rec);
    jobs_done = 0;
    gap = 0;
    watchdog = 0;
    while (jobs_done < JOBS) begin
      // Start when idle or in the cycle of the previous hand-off
      if (gap == 0 && (!run_busy || back_ub_start)) begin
        if (run_busy) begin
          check_job(run, cycle - start_cycle, back_ub_job);
          jobs_done++;
          back_to_back++;
        end
        if (jobs_done < JOBS) begin
          run = next_rec;
          run_busy = 1;
          dc_back_start = 1'b1;
          dc_back_job = run.job;
          start_cycle = cycle;
          watchdog = 0;
          kinds[run.kind]++;
          seq++;
          started++;
          make_job(next_rec, seq, started);
          load_job(next_rec);
          gap = ($urandom_range(0, 2) == 0) ? $urandom_range(1, 40) : 0;
        end
      end else if (run_busy && back_ub_start) begin
        check_job(run, cycle - start_cycle, back_ub_job);
        jobs_done++;
        run_busy = 0;
        dc_back_start = 1'b0;
      end else begin
        dc_back_start = 1'b0;
        if (!run_busy && gap > 0) gap--;
      end
      @(negedge clk);
      dc_back_start = 1'b0;
      watchdog++;
      if (run_busy && watchdog > run.latency + int'(WATCHDOG_MARGIN)) begin
        check(
            0, $sformatf(
            "watchdog, no hand-off %0d cycles after the start (k=%0d t=%0d)", watchdog, run.k, run.t
            ));
        break;
      end
    end
    // Reset in the middle of a job, then a job in the first cycle after the reset
    repeat (2) @(negedge clk);
    run_busy = 0;
    begin
      int reset_at;
      int handoffs;
      run = next_rec;
      run_busy = 1;
      dc_back_start = 1'b1;
      dc_back_job = run.job;
      @(negedge clk);
      dc_back_start = 1'b0;
      reset_at = $urandom_range(2, run.latency - 2);
      repeat (reset_at) @(negedge clk);
      rst_n = 1'b0;
      run_busy = 0;
      handoffs = 0;
      repeat (3) @(negedge clk);
      clear_bank(0);
      clear_bank(1);
      seq++;
      started++;
      make_job(next_rec, seq, started);
      load_job(next_rec);
      run = next_rec;
      rst_n = 1'b1;
      dc_back_start = 1'b1;
      dc_back_job = run.job;
      start_cycle = cycle;
      run_busy = 1;
      for (int n = 0; n < run.latency + int'(WATCHDOG_MARGIN); n++) begin
        @(negedge clk);
        dc_back_start = 1'b0;
        if (back_ub_start) begin
          handoffs++;
          if (handoffs == 1) check_job(run, cycle - start_cycle, back_ub_job);
          run_busy = 0;
        end
      end
      check(handoffs == 1, $sformatf(
            "%0d hand-offs for the job started as reset ended, after a reset at cycle %0d of %0d",
            handoffs,
            reset_at,
            run.latency
            ));
    end

    $display("jobs by case: random %0d, ties %0d, negative %0d, zero with fraction 0 %0d,",
             kinds[0], kinds[1], kinds[2], kinds[3]);
    $display("jobs by case: all zero %0d, strong cut %0d, %0d started back to back", kinds[4],
             kinds[5], back_to_back);
    check(bad_writes == 0, $sformatf(
          "%0d writes outside the job, its bank or its range, or twice", bad_writes));
    check(bad_beats == 0, $sformatf("%0d beats misaligned or with wrong word enables", bad_beats));
    for (int k = 4; k <= int'(K_MAX); k *= 2) begin
      $display("K_MAX %0d: lat_back(%0d, %0d) = %0d", K_MAX, k, k, lat_back(k, k));
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
