// Formal harness of the stage 2 sequencer: the hand-off comes exactly lat_hh after the start
module msv_hh_formal
  import msv_pkg::*;
  import msv_sched_pkg::*;
  import msv_hh_pkg::*;
(
    input logic                    clk,
    input logic                    gram_hh_start,
    input msv_job_t                gram_hh_job,
    input logic                    gram_hh_wr_valid,
    input logic                    gram_hh_wr_bank,
    input logic       [KIDX_W-1:0] gram_hh_wr_row,
    input logic       [KIDX_W-1:0] gram_hh_wr_col,
    input msv_cfp32_t              gram_hh_wr_data
);

  localparam int unsigned COUNT_W = 10;

  // Table latencies by K, constants for the solver
  typedef logic [K_MAX:1][COUNT_W-1:0] lat_table_t;

  function automatic lat_table_t lat_table();
    lat_table_t table_value;
    for (int unsigned k = 1; k <= K_MAX; k++) table_value[k] = COUNT_W'(lat_hh(k));
    return table_value;
  endfunction

  localparam lat_table_t LAT_TABLE = lat_table();

  // Cycles from the start to the first cycle of step s, by K and s
  typedef logic [K_MAX:1][K_MAX-1:0][COUNT_W-1:0] step_table_t;

  function automatic step_table_t step_table();
    step_table_t table_value;
    table_value = '0;
    for (int unsigned k = 1; k <= K_MAX; k++) begin
      int unsigned cycles;
      cycles = 4;
      for (int unsigned step = 0; step < K_MAX; step++) begin
        table_value[k][step] = COUNT_W'(cycles);
        if (step + 1 < k) cycles += STEP_BASE + k - 1 - step;
      end
    end
    return table_value;
  endfunction

  localparam step_table_t STEP_TABLE = step_table();

  logic rst_n;
  logic init_q = 1'b1;
  logic hh_dc_wr_valid;
  logic hh_dc_wr_bank;
  logic hh_dc_wr_offdiag;
  logic [KIDX_W-1:0] hh_dc_wr_index;
  msv_fp32_t hh_dc_wr_data;
  logic hh_refl_wr_valid;
  logic [1:0] hh_refl_wr_slot;
  logic [REFL_ADDR_W-1:0] hh_refl_wr_addr;
  msv_cfp32_t hh_refl_wr_data;
  logic hh_dc_start;
  msv_job_t hh_dc_job;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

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

  // Cycles since the start of the job in the stage
  logic busy_q;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] latency_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      count_q <= '0;
      latency_q <= '0;
    end else if (gram_hh_start) begin
      busy_q <= 1'b1;
      count_q <= COUNT_W'(1);
      latency_q <= LAT_TABLE[gram_hh_job.k];
    end else begin
      if (hh_dc_start) busy_q <= 1'b0;
      if (busy_q && (count_q != '1)) count_q <= count_q + 1'b1;
    end
  end

  // msv_cmd starts a job only with parameters in range and only on a free stage, or in the
  // cycle the stage hands its job on
  always_comb begin
    if (!rst_n) assume (!gram_hh_start);
    if (gram_hh_start) begin
      assume ((gram_hh_job.k >= K_W'(1)) && (32'(gram_hh_job.k) <= K_MAX)
          && (32'(gram_hh_job.m) >= 32'(gram_hh_job.k)) && (32'(gram_hh_job.m) <= M_MAX)
          && (gram_hh_job.t >= K_W'(1)) && (gram_hh_job.t <= gram_hh_job.k));
      assume (!busy_q || hh_dc_start);
    end
  end

  always_comb begin
    if (rst_n) begin
      if (hh_dc_start) assert (busy_q && (count_q == latency_q));
      if (busy_q && (count_q == latency_q)) assert (hh_dc_start);
    end
  end

  // Sequencer state against the count, so that the proof is inductive. The job is the
  // sequencer's own copy.
  logic [1:0] state;
  logic [1:0] prologue;
  logic [K_W-1:0] job_k;
  logic [KIDX_W-1:0] step;
  logic [STEP_W-1:0] cycle;
  logic [STEP_W-1:0] step_end;

  assign state = u_hh.state_q;
  assign prologue = u_hh.prologue_q;
  assign job_k = u_hh.job_q.k;
  assign step = u_hh.step_q;
  assign cycle = u_hh.cycle_q;
  assign step_end = STEP_W'(STEP_BASE) + STEP_W'(job_k) - STEP_W'(step) - STEP_W'(2);

  always_comb begin
    if (rst_n) begin
      assert (state != 2'd3);
      if (!busy_q) assert ((state == 2'd0) && !hh_dc_start);
      if (busy_q) begin
        assert ((job_k >= K_W'(1)) && (32'(job_k) <= K_MAX));
        assert (latency_q == LAT_TABLE[job_k]);
        assert (count_q <= latency_q);
      end
      if (state == 2'd0) assert (!busy_q || hh_dc_start);
      if (state == 2'd1) assert (busy_q && (prologue <= 2'd2) && (count_q == 10'(prologue) + 1'b1));
      if (state == 2'd2) begin
        assert (busy_q && (job_k >= K_W'(2)) && (K_W'(step) + K_W'(2) <= job_k));
        assert (cycle <= step_end);
        assert (count_q == STEP_TABLE[job_k][step] + COUNT_W'(cycle));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (hh_dc_start && (hh_dc_job.k >= K_W'(2)));
      cover (hh_dc_start && gram_hh_start);
    end
  end

endmodule
