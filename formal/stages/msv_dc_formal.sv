// Formal harness of the stage 3 sequencers: each engine hands its job on exactly lat_dc after
// the start
module msv_dc_formal
  import msv_pkg::*;
  import msv_sched_pkg::*;
  import msv_dc_pkg::*;
(
    input logic                        clk,
    input logic                        hh_dc_start,
    input msv_job_t                    hh_dc_job,
    input logic                        hh_dc_wr_valid,
    input logic                        hh_dc_wr_bank,
    input logic                        hh_dc_wr_offdiag,
    input logic       [    KIDX_W-1:0] hh_dc_wr_index,
    input msv_fp32_t                   hh_dc_wr_data,
    input logic                        back_dc_rd_valid,
    input logic                        back_dc_rd_engine,
    input logic                        back_dc_rd_bank,
    input logic                        back_dc_rd_lambda,
    input logic       [    KIDX_W-1:0] back_dc_rd_row
);

  localparam int unsigned ENGINES = 2;
  localparam int unsigned COUNT_W = 13;
  localparam int unsigned LEVEL_MAX = $clog2(K_MAX);

  // Table latencies by K and iters, constants for the solver
  typedef logic [K_MAX:1][ITERS_MAX:1][COUNT_W-1:0] lat_table_t;

  function automatic lat_table_t lat_table();
    lat_table_t table_value;
    table_value = '0;
    for (int unsigned k = 1; k <= K_MAX; k++) begin
      for (int unsigned iters = 1; iters <= ITERS_MAX; iters++) begin
        table_value[k][iters] = COUNT_W'(lat_dc(k, iters));
      end
    end
    return table_value;
  endfunction

  localparam lat_table_t LAT_TABLE = lat_table();

  // Cycles of one merge level
  function automatic int unsigned level_cycles(input int unsigned level, input int unsigned iters);
    int unsigned block;
    block = 1 << level;
    return 7 * block + 105 + 22 * level + iters * (block + 48) + ((block * block) >> 2);
  endfunction

  // First cycle of the sequencer's phase after the start, one less than the harness count.
  // Every block size is a constant in its own branch, so the solver sees no multiplier.
  function automatic logic [COUNT_W-1:0] phase_start(
      input logic [K_W-1:0] k, input logic [ITERS_W-1:0] iters, input dc_phase_e phase,
      input logic [LEVEL_W-1:0] level, input logic [LEVEL_W-1:0] levels,
      input logic [ITERS_W-1:0] iter);
    logic [COUNT_W-1:0] at;
    logic [COUNT_W-1:0] result;
    at = COUNT_W'(k) + COUNT_W'(5);
    result = '0;
    for (int unsigned l = 1; l <= LEVEL_MAX; l++) begin
      logic [COUNT_W-1:0] block;
      logic [COUNT_W-1:0] origin;
      logic [COUNT_W-1:0] zhat;
      block = COUNT_W'(1 << l);
      origin = at + block + COUNT_W'(7 + 17 * l);
      zhat = origin + block + COUNT_W'(28) + COUNT_W'(iters) * COUNT_W'((1 << l) + 48);
      if (LEVEL_W'(l) == level) begin
        case (phase)
          PH_SORT: result = at;
          PH_TOL: result = at + block + COUNT_W'(2);
          PH_DEFL: result = at + block + COUNT_W'(7);
          PH_ORIGIN: result = origin;
          PH_ITER:
          result = origin + block + COUNT_W'(28) + COUNT_W'(iter) * COUNT_W'((1 << l) + 48);
          PH_ZHAT: result = zhat;
          PH_VEC: result = zhat + block + COUNT_W'(28);
          PH_UNDO: result = zhat + COUNT_W'(3) * block + COUNT_W'(64);
          PH_MMUL: result = zhat + COUNT_W'(5) * block + COUNT_W'(62 + 5 * l);
          default: ;
        endcase
      end
      if (LEVEL_W'(l) <= levels) begin
        at = at + COUNT_W'(7 * (1 << l) + 105 + 22 * l + ((1 << (2 * l)) >> 2))
            + COUNT_W'(iters) * COUNT_W'((1 << l) + 48);
      end
    end
    if (phase == PH_OUT) result = at;
    return result;
  endfunction

  // Undo cycles of the tree levels above tree, at merge level level
  function automatic logic [COUNT_W-1:0] undo_before(input logic [LEVEL_W-1:0] level,
                                                     input logic [LEVEL_W-1:0] tree);
    logic [COUNT_W-1:0] cycles;
    cycles = '0;
    for (int unsigned l = 1; l <= LEVEL_MAX; l++) begin
      for (int unsigned above = 1; above < l; above++) begin
        if ((LEVEL_W'(l) == level) && (LEVEL_W'(above) > tree)) begin
          cycles = cycles + COUNT_W'(((1 << l) >> above) + 5);
        end
      end
    end
    return cycles;
  endfunction

  logic rst_n;
  logic init_q = 1'b1;
  msv_fp32_row_t dc_back_rd_data;
  logic dc_back_start;
  msv_job_t dc_back_job;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  msv_dc u_dc (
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

  // Cycles since the start of the job on each engine
  logic [ENGINES-1:0] busy_q;
  logic [ENGINES-1:0][COUNT_W-1:0] count_q;
  logic [ENGINES-1:0][COUNT_W-1:0] latency_q;
  logic [ENGINES-1:0] due;
  logic [ENGINES-1:0] engine_start;

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_track
    assign engine_start[engine] = hh_dc_start && (job_engine(hh_dc_job) == 1'(engine));
    assign due[engine] = busy_q[engine] && (count_q[engine] == latency_q[engine]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        busy_q[engine] <= 1'b0;
        count_q[engine] <= '0;
        latency_q[engine] <= '0;
      end else if (engine_start[engine]) begin
        busy_q[engine] <= 1'b1;
        count_q[engine] <= COUNT_W'(1);
        latency_q[engine] <= LAT_TABLE[hh_dc_job.k][hh_dc_job.iters];
      end else begin
        if (due[engine]) busy_q[engine] <= 1'b0;
        if (busy_q[engine] && (count_q[engine] != '1)) count_q[engine] <= count_q[engine] + 1'b1;
      end
    end
  end

  // msv_cmd starts a job only with parameters in range and only on a free engine, or in the
  // cycle the engine hands its job on. Admission keeps msv_back to one job at a time, so the
  // two engines never hand on in the same cycle.
  always_comb begin
    if (!rst_n) assume (!hh_dc_start);
    if (hh_dc_start) begin
      assume ((hh_dc_job.k >= K_W'(1)) && (32'(hh_dc_job.k) <= K_MAX)
          && (hh_dc_job.iters >= ITERS_W'(1)) && (32'(hh_dc_job.m) >= 32'(hh_dc_job.k))
          && (32'(hh_dc_job.m) <= M_MAX) && (hh_dc_job.t >= K_W'(1))
          && (hh_dc_job.t <= hh_dc_job.k));
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (engine_start[engine]) begin
          assume (!busy_q[engine] || due[engine]);
          assume (!busy_q[1-engine] || (latency_q[1-engine] - count_q[1-engine]
              != LAT_TABLE[hh_dc_job.k][hh_dc_job.iters]));
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (due[engine]) assert (dc_back_start && (job_engine(dc_back_job) == 1'(engine)));
      end
      if (dc_back_start) assert (|due);
      if (&busy_q) assert (latency_q[0] - count_q[0] != latency_q[1] - count_q[1]);
    end
  end

  // Sequencer state against the count, so that the proof is inductive. The job is the
  // sequencer's own copy.
  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_state
    dc_phase_e phase;
    logic [STEP_W-1:0] step;
    logic [STEP_W-1:0] sub;
    logic [LEVEL_W-1:0] tree;
    logic [LEVEL_W-1:0] level;
    logic [LEVEL_W-1:0] levels;
    logic [K_W-1:0] job_k;
    logic [ITERS_W-1:0] iters;
    logic [ITERS_W-1:0] iter;
    logic done;
    logic job_engine_bit;
    logic [STEP_W-1:0] block;

    assign phase = u_dc.g_engine[engine].u_engine.u_seq.phase_q;
    assign step = u_dc.g_engine[engine].u_engine.u_seq.step_q;
    assign sub = u_dc.g_engine[engine].u_engine.u_seq.sub_q;
    assign tree = u_dc.g_engine[engine].u_engine.u_seq.tree_q;
    assign level = u_dc.g_engine[engine].u_engine.u_seq.level_q;
    assign levels = u_dc.g_engine[engine].u_engine.u_seq.levels_q;
    assign job_k = u_dc.g_engine[engine].u_engine.u_seq.k_q;
    assign iters = u_dc.g_engine[engine].u_engine.u_seq.iters_q;
    assign iter = u_dc.g_engine[engine].u_engine.u_seq.iter_q;
    assign done = u_dc.g_engine[engine].u_engine.u_seq.done_q;
    assign job_engine_bit = u_dc.g_engine[engine].u_engine.job_q.seq[0];
    assign block = STEP_W'(1) << level;

    always_comb begin
      if (rst_n) begin
        assert (phase <= PH_OUT);
        if (!busy_q[engine]) assert ((phase == PH_IDLE) && !done);
        if (done) assert (due[engine]);
        if (busy_q[engine]) begin
          assert ((job_k >= K_W'(1)) && (32'(job_k) <= K_MAX) && (iters >= ITERS_W'(1)));
          assert ((levels == job_levels(job_k)) && (job_engine_bit == 1'(engine)));
          assert (latency_q[engine] == LAT_TABLE[job_k][iters]);
          assert (count_q[engine] <= latency_q[engine]);
        end
        if (phase == PH_IDLE) assert (!busy_q[engine] || done);
        if (phase != PH_IDLE) begin
          assert (busy_q[engine]);
          assert (count_q[engine] == phase_start(job_k, iters, phase, level, levels, iter)
              + COUNT_W'(step) + 1'b1);
        end
        if ((phase != PH_IDLE) && (phase != PH_LOAD) && (phase != PH_OUT)) begin
          assert ((level >= LEVEL_W'(1)) && (level <= levels));
        end
        if (phase == PH_LOAD) assert ((level == LEVEL_W'(1)) && (step <= STEP_W'(job_k) + 3'd4));
        if (phase == PH_SORT) assert (step <= block + 1'b1);
        if (phase == PH_TOL) assert (step <= STEP_W'(4));
        if (phase == PH_DEFL) begin
          assert ((tree < level) && (sub < STEP_W'(17)));
          assert (step == STEP_W'(tree) * STEP_W'(17) + sub);
        end
        if ((phase == PH_ORIGIN) || (phase == PH_ZHAT)) assert (step <= block + STEP_W'(27));
        if (phase == PH_ITER) assert ((step <= block + STEP_W'(47)) && (iter < iters));
        if (phase == PH_VEC) assert (step <= (block << 1) + STEP_W'(35));
        if (phase == PH_UNDO) begin
          assert ((tree < level) && (sub < (block >> tree) + STEP_W'(5)));
          assert (COUNT_W'(step) == undo_before(level, tree) + COUNT_W'(sub));
        end
        if (phase == PH_MMUL) assert (step <= ((block * block) >> 2) + STEP_W'(7));
        if (phase == PH_OUT) assert (step <= (STEP_W'(job_k) << 1) + STEP_W'(3));
        if ((phase != PH_ITER) && (phase != PH_IDLE)) assert (iter == '0);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (dc_back_start && (dc_back_job.seq[0] == 1'b1));
      cover (dc_back_start && hh_dc_start);
    end
  end

endmodule
