// Stage 3, divide-and-conquer eigen-decomposition of T on two engines
//
// The stage owns the double-buffered T that msv_hh writes and hands every job
// to the engine job_engine(job), which copies T at its start. Each engine
// writes Lambda and Q_D into its own double-buffered banks, which msv_back
// reads through the two-cycle read port. Engine timing never depends on the
// data or on the other engine.
module msv_dc
  import msv_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       hh_dc_start,
    input  msv_job_t                   hh_dc_job,
    input  logic                       hh_dc_wr_valid,
    input  logic                       hh_dc_wr_bank,
    input  logic                       hh_dc_wr_offdiag,
    input  logic          [KIDX_W-1:0] hh_dc_wr_index,
    input  msv_fp32_t                  hh_dc_wr_data,
    input  logic                       back_dc_rd_valid,
    input  logic                       back_dc_rd_engine,
    input  logic                       back_dc_rd_bank,
    input  logic                       back_dc_rd_lambda,
    input  logic          [KIDX_W-1:0] back_dc_rd_row,
    output msv_fp32_row_t              dc_back_rd_data,
    output logic                       dc_back_start,
    output msv_job_t                   dc_back_job
);

  localparam int unsigned ENGINES = 2;

  logic                       engine_start   [ENGINES];
  logic                       engine_done    [ENGINES];
  msv_job_t                   engine_done_job[ENGINES];
  logic                       engine_t_valid [ENGINES];
  logic                       engine_t_bank  [ENGINES];
  logic          [KIDX_W-1:0] engine_t_index [ENGINES];
  msv_fp32_row_t              engine_rd_data [ENGINES];

  msv_fp32_t                  tbuf_diag      [ENGINES];
  msv_fp32_t                  tbuf_offdiag   [ENGINES];

  logic                       rd_engine_q;
  logic                       rd_valid_q;
  msv_fp32_row_t              rd_data_q;

  // Engines, each with its own copy of T
  //
  // A job's T bank and its engine are both the low bit of its sequence number,
  // so engine e only ever reads bank e. Each engine gets the writes of its own
  // bank and a read port of its own, because the next job can start loading on
  // the other engine while a long job is still loading.
  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    assign engine_start[engine] = hh_dc_start && (job_engine(hh_dc_job) == 1'(engine));

    msv_dc_tbuf u_tbuf (
        .clk             (clk),
        .hh_dc_wr_valid  (hh_dc_wr_valid && (hh_dc_wr_bank == 1'(engine))),
        .hh_dc_wr_bank   (hh_dc_wr_bank),
        .hh_dc_wr_offdiag(hh_dc_wr_offdiag),
        .hh_dc_wr_index  (hh_dc_wr_index),
        .hh_dc_wr_data   (hh_dc_wr_data),
        .engine_rd_valid (engine_t_valid[engine]),
        .engine_rd_bank  (engine_t_bank[engine]),
        .engine_rd_index (engine_t_index[engine]),
        .tbuf_diag       (tbuf_diag[engine]),
        .tbuf_offdiag    (tbuf_offdiag[engine])
    );

    msv_dc_engine u_engine (
        .clk           (clk),
        .rst_n         (rst_n),
        .start         (engine_start[engine]),
        .start_job     (hh_dc_job),
        .t_rd_valid    (engine_t_valid[engine]),
        .t_rd_bank     (engine_t_bank[engine]),
        .t_rd_index    (engine_t_index[engine]),
        .t_diag        (tbuf_diag[engine]),
        .t_offdiag     (tbuf_offdiag[engine]),
        .back_rd_valid (back_dc_rd_valid && (back_dc_rd_engine == 1'(engine))),
        .back_rd_bank  (back_dc_rd_bank),
        .back_rd_lambda(back_dc_rd_lambda),
        .back_rd_row   (back_dc_rd_row),
        .back_rd_data  (engine_rd_data[engine]),
        .done          (engine_done[engine]),
        .done_job      (engine_done_job[engine])
    );
  end

  // Hand-off to msv_back
  assign dc_back_start = engine_done[0] || engine_done[1];
  assign dc_back_job   = engine_done[1] ? engine_done_job[1] : engine_done_job[0];

  // Read port, two cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_engine_q <= 1'b0;
      rd_valid_q  <= 1'b0;
    end else begin
      rd_valid_q <= back_dc_rd_valid;
      if (back_dc_rd_valid) rd_engine_q <= back_dc_rd_engine;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid_q) rd_data_q <= engine_rd_data[rd_engine_q];
  end

  assign dc_back_rd_data = rd_data_q;

endmodule
