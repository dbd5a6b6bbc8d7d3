// Merge datapath of one D&C engine: sort, deflation, vectors and merge multiply
//
// Lane i keeps the eigenvalue and the eigenvector column (in its Q RAM) of its
// current block. At each level the block's lanes sort their poles, deflate
// small weights and close poles on a fixed-depth tree, and after the secular
// solve rebuild the rank-one vector, form and normalize the eigenvectors in
// their U RAMs, undo the rotations and multiply into the child columns. Cross-
// lane data moves on one bus per block, one position a cycle.
module msv_dcvec
  import msv_pkg::*;
  import msv_dc_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    output dc_vec_req_t                ops_req      [      K_MAX],
    input  dc_vec_res_t                ops_res      [      K_MAX],
    input  dc_ctrl_t                   ctrl,
    input  dc_ahead_t                  ahead,
    input  logic                       start,
    input  msv_fp32_t                  t_diag,
    input  msv_fp32_t                  t_offdiag,
    input  msv_fp32_t                  root_tau     [      K_MAX],
    input  msv_fp32_t                  root_org     [      K_MAX],
    output msv_fp32_t                  pole         [      K_MAX],
    output msv_fp32_t                  weight_z     [      K_MAX],
    output logic                       live         [LIVE_GROUPS][K_MAX],
    output msv_fp32_t                  rho          [      K_MAX],
    output logic                       t_rd_valid,
    output logic          [KIDX_W-1:0] t_rd_index,
    output logic          [   K_W-1:0] defl_count,
    output logic                       out_wr_valid,
    output logic                       out_wr_lambda,
    output logic          [KIDX_W-1:0] out_wr_row,
    output msv_fp32_row_t              out_wr_data
);

  // Cross-lane views
  msv_fp32_t                   lam        [K_MAX];
  msv_fp32_t                   offdiag    [K_MAX];
  msv_fp32_t                   z_source   [K_MAX];
  logic      [      POS_W-1:0] rank       [K_MAX];
  dc_rot_t                     rotation   [K_MAX];
  msv_fp32_t                   zh         [K_MAX];
  msv_fp32_t                   q_rd_data  [K_MAX];
  logic                        lane_dead  [K_MAX];
  logic      [LIVE_GROUPS-1:0] lane_live  [K_MAX];

  logic      [     KIDX_W-1:0] load_index;

  // T copy, index 0 in the start cycle
  assign load_index = start ? '0 : KIDX_W'(ctrl.step + STEP_W'(1));
  assign t_rd_valid = start ||
      ((ctrl.phase == PH_LOAD) && (ctrl.step + STEP_W'(1) < STEP_W'(ctrl.k)));
  assign t_rd_index = load_index;

  for (genvar index = 0; index < K_MAX; index++) begin : g_lane
    msv_dcvec_lane u_lane (
        .clk          (clk),
        .rst_n        (rst_n),
        .ops_req      (ops_req[index]),
        .ops_res      (ops_res[index]),
        .lane         (KIDX_W'(index)),
        .ctrl         (ctrl),
        .ahead        (ahead),
        .start        (start),
        .t_diag       (t_diag),
        .t_offdiag    (t_offdiag),
        .root_tau     (root_tau),
        .root_org     (root_org),
        .lam          (lam),
        .offdiag      (offdiag),
        .z_source     (z_source),
        .rank         (rank),
        .rotation     (rotation),
        .zh           (zh),
        .q_rd_data    (q_rd_data),
        .pole         (pole),
        .weight_z     (weight_z),
        .live         (live[index/LIVE_GROUP_LANES]),
        .lane_lam     (lam[index]),
        .lane_offdiag (offdiag[index]),
        .lane_z_source(z_source[index]),
        .lane_rank    (rank[index]),
        .lane_rotation(rotation[index]),
        .lane_zh      (zh[index]),
        .lane_q_rd    (q_rd_data[index]),
        .lane_pole    (pole[index]),
        .lane_weight_z(weight_z[index]),
        .lane_live    (lane_live[index]),
        .lane_dead    (lane_dead[index]),
        .lane_rho     (rho[index])
    );
  end

  // Live flags of each lane group, from that group's copy in every lane
  always_comb begin
    for (int group = 0; group < LIVE_GROUPS; group++) begin
      for (int lane = 0; lane < K_MAX; lane++) live[group][lane] = lane_live[lane][group];
    end
  end

  // Deflations of this level
  always_comb begin
    defl_count = '0;
    for (int lane = 0; lane < K_MAX; lane++) defl_count += K_W'(lane_dead[lane]);
  end

  // Result rows, column rank[i] takes lane i
  always_comb begin
    out_wr_valid  = 1'b0;
    out_wr_lambda = 1'b0;
    out_wr_row    = '0;
    out_wr_data   = '0;
    if (ctrl.phase == PH_OUT) begin
      if (ctrl.step == STEP_W'(ctrl.k)) begin
        out_wr_valid  = 1'b1;
        out_wr_lambda = 1'b1;
        for (int lane = 0; lane < K_MAX; lane++) begin
          if (lane < int'(ctrl.k)) out_wr_data[rank[lane]] = lam[lane];
        end
      end
      if ((ctrl.step > STEP_W'(ctrl.k)) && (ctrl.step <= STEP_W'(ctrl.k) << 1)) begin
        out_wr_valid = 1'b1;
        out_wr_row   = KIDX_W'(ctrl.step - STEP_W'(ctrl.k) - STEP_W'(1));
        for (int lane = 0; lane < K_MAX; lane++) begin
          if (lane < int'(ctrl.k)) out_wr_data[rank[lane]] = q_rd_data[lane];
        end
      end
    end
  end

endmodule
