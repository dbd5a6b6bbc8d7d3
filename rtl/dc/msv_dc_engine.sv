// One D&C engine: sequencer, merge datapath, secular solver and result banks
//
// The engine copies T on its start pulse, runs the fixed phase schedule of the
// job and writes Lambda and Q_D into the output bank job_dc_bank(job). It
// pulses done exactly lat_dc(k, iters) cycles after the start, with the
// number of deflations in the job context.
module msv_dc_engine
  import msv_pkg::*;
  import msv_dc_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       start,
    input  msv_job_t                   start_job,
    output logic                       t_rd_valid,
    output logic                       t_rd_bank,
    output logic          [KIDX_W-1:0] t_rd_index,
    input  msv_fp32_t                  t_diag,
    input  msv_fp32_t                  t_offdiag,
    input  logic                       back_rd_valid,
    input  logic                       back_rd_bank,
    input  logic                       back_rd_lambda,
    input  logic          [KIDX_W-1:0] back_rd_row,
    output msv_fp32_row_t              back_rd_data,
    output logic                       done,
    output msv_job_t                   done_job
);

  dc_ctrl_t                    ctrl;
  dc_ahead_t                   ahead;
  logic                        seq_done;
  msv_job_t                    job_q;
  logic          [NDEFL_W-1:0] ndefl_q;

  msv_fp32_t                   pole          [      K_MAX];
  msv_fp32_t                   weight_z      [      K_MAX];
  logic                        live          [LIVE_GROUPS] [K_MAX];
  msv_fp32_t                   rho           [      K_MAX];
  msv_fp32_t                   root_tau      [      K_MAX];
  msv_fp32_t                   root_org      [      K_MAX];
  logic          [    K_W-1:0] defl_count;

  dc_sec_req_t                 sec_req       [      K_MAX];
  dc_sec_res_t                 sec_res       [      K_MAX];
  dc_vec_req_t                 vec_req       [      K_MAX];
  dc_vec_res_t                 vec_res       [      K_MAX];

  logic                        out_wr_valid;
  logic                        out_wr_lambda;
  logic          [ KIDX_W-1:0] out_wr_row;
  msv_fp32_row_t               out_wr_data;

  msv_dc_seq u_seq (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .start_k    (start_job.k),
      .start_iters(start_job.iters),
      .ctrl       (ctrl),
      .ahead      (ahead),
      .done       (seq_done)
  );

  // Job context and deflation count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q   <= '0;
      ndefl_q <= '0;
    end else begin
      if (start) begin
        job_q   <= start_job;
        ndefl_q <= '0;
      end else if ((ctrl.phase == PH_ORIGIN) && (ctrl.step == '0)) begin
        ndefl_q <= ndefl_q + NDEFL_W'(defl_count);
      end
    end
  end

  assign t_rd_bank = start ? job_bank(start_job) : job_bank(job_q);

  msv_dcvec u_dcvec (
      .clk          (clk),
      .rst_n        (rst_n),
      .ops_req      (vec_req),
      .ops_res      (vec_res),
      .ctrl         (ctrl),
      .ahead        (ahead),
      .start        (start),
      .t_diag       (t_diag),
      .t_offdiag    (t_offdiag),
      .root_tau     (root_tau),
      .root_org     (root_org),
      .pole         (pole),
      .weight_z     (weight_z),
      .live         (live),
      .rho          (rho),
      .t_rd_valid   (t_rd_valid),
      .t_rd_index   (t_rd_index),
      .defl_count   (defl_count),
      .out_wr_valid (out_wr_valid),
      .out_wr_lambda(out_wr_lambda),
      .out_wr_row   (out_wr_row),
      .out_wr_data  (out_wr_data)
  );

  msv_dcsec u_dcsec (
      .clk     (clk),
      .rst_n   (rst_n),
      .ops_req (sec_req),
      .ops_res (sec_res),
      .ctrl    (ctrl),
      .ahead   (ahead),
      .pole    (pole),
      .weight_z(weight_z),
      .live    (live),
      .rho     (rho),
      .root_tau(root_tau),
      .root_org(root_org)
  );

  // One operator set per lane for both units
  for (genvar index = 0; index < K_MAX; index++) begin : g_lane
    msv_dc_lane_ops u_ops (
        .clk    (clk),
        .rst_n  (rst_n),
        .ctrl   (ctrl),
        .sec_req(sec_req[index]),
        .vec_req(vec_req[index]),
        .sec_res(sec_res[index]),
        .vec_res(vec_res[index])
    );
  end

  msv_dc_outbank u_outbank (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid  (out_wr_valid),
      .wr_bank   (job_dc_bank(job_q)),
      .wr_lambda (out_wr_lambda),
      .wr_row    (out_wr_row),
      .wr_data   (out_wr_data),
      .wr_k_valid(out_wr_valid && out_wr_lambda),
      .wr_k      (job_q.k),
      .rd_valid  (back_rd_valid),
      .rd_bank   (back_rd_bank),
      .rd_lambda (back_rd_lambda),
      .rd_row    (back_rd_row),
      .rd_data   (back_rd_data)
  );

  // Hand-off
  always_comb begin
    done_job       = job_q;
    done_job.ndefl = ndefl_q;
  end
  assign done = seq_done;

endmodule
