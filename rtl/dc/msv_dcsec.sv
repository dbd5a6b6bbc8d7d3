// Secular-equation solver of one D&C engine, one root per lane
//
// After deflation every live position owns one root of its merge. We sum the
// weights, pick the origin and the bracket from one evaluation at the middle
// of the root's interval, and then run exactly iters middle-way iterations.
// Every evaluation streams the block's poles over the lane bus, one a cycle,
// through subtract, reciprocal and multiply into parity-split sums, and the
// quadratic step follows on a fixed chain, so every lane takes the same time.
module msv_dcsec
  import msv_pkg::*;
  import msv_dc_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    output dc_sec_req_t ops_req [      K_MAX],
    input  dc_sec_res_t ops_res [      K_MAX],
    input  dc_ctrl_t    ctrl,
    input  dc_ahead_t   ahead,
    input  msv_fp32_t   pole    [      K_MAX],
    input  msv_fp32_t   weight_z[      K_MAX],
    input  logic        live    [LIVE_GROUPS][K_MAX],
    input  msv_fp32_t   rho     [      K_MAX],
    output msv_fp32_t   root_tau[      K_MAX],
    output msv_fp32_t   root_org[      K_MAX]
);

  msv_fp32_t weight[K_MAX];

  for (genvar index = 0; index < K_MAX; index++) begin : g_lane
    msv_dcsec_lane u_lane (
        .clk        (clk),
        .rst_n      (rst_n),
        .ops_req    (ops_req[index]),
        .ops_res    (ops_res[index]),
        .lane       (KIDX_W'(index)),
        .ctrl       (ctrl),
        .ahead      (ahead),
        .pole       (pole),
        .weight_z   (weight_z),
        .live       (live[index/LIVE_GROUP_LANES]),
        .rho        (rho[index]),
        .weight     (weight),
        .lane_weight(weight[index]),
        .lane_tau   (root_tau[index]),
        .lane_org   (root_org[index])
    );
  end

endmodule
