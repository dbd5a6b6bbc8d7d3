// One lane slice of a D&C engine at K_MAX 32 for timing the synthesized lanes and their operator set together
module msv_dc_slice (
    input           clk,
    input           rst_n,
    input  [   4:0] lane,
    input  [  40:0] ctrl,
    input  [  39:0] ahead,
    input           start,
    input  [  31:0] t_diag,
    input  [  31:0] t_offdiag,
    input  [1023:0] pole,
    input  [1023:0] weight_z,
    input  [  31:0] live,
    input  [  31:0] rho,
    input  [1023:0] weight,
    input  [1023:0] root_tau,
    input  [1023:0] root_org,
    input  [1023:0] lam,
    input  [1023:0] offdiag,
    input  [1023:0] z_source,
    input  [ 159:0] rank,
    input  [2335:0] rotation,
    input  [1023:0] zh,
    input  [1023:0] q_rd_data,
    output [  31:0] sec_weight,
    output [  31:0] sec_tau,
    output [  31:0] sec_org,
    output [  31:0] vec_lam,
    output [  31:0] vec_offdiag,
    output [  31:0] vec_z_source,
    output [   4:0] vec_rank,
    output [  72:0] vec_rotation,
    output [  31:0] vec_zh,
    output [  31:0] vec_q_rd,
    output [  31:0] vec_pole,
    output [  31:0] vec_weight_z,
    output [   7:0] vec_live,
    output          vec_dead,
    output [  31:0] vec_rho
);

  wire [659:0] sec_req;
  wire [319:0] sec_res;
  wire [527:0] vec_req;
  wire [255:0] vec_res;

  msv_dcsec_lane u_sec (
      .clk        (clk),
      .rst_n      (rst_n),
      .ops_req    (sec_req),
      .ops_res    (sec_res),
      .lane       (lane),
      .ctrl       (ctrl),
      .ahead      (ahead),
      .pole       (pole),
      .weight_z   (weight_z),
      .live       (live),
      .rho        (rho),
      .weight     (weight),
      .lane_weight(sec_weight),
      .lane_tau   (sec_tau),
      .lane_org   (sec_org)
  );

  msv_dcvec_lane u_vec (
      .clk          (clk),
      .rst_n        (rst_n),
      .ops_req      (vec_req),
      .ops_res      (vec_res),
      .lane         (lane),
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
      .live         (live),
      .lane_lam     (vec_lam),
      .lane_offdiag (vec_offdiag),
      .lane_z_source(vec_z_source),
      .lane_rank    (vec_rank),
      .lane_rotation(vec_rotation),
      .lane_zh      (vec_zh),
      .lane_q_rd    (vec_q_rd),
      .lane_pole    (vec_pole),
      .lane_weight_z(vec_weight_z),
      .lane_live    (vec_live),
      .lane_dead    (vec_dead),
      .lane_rho     (vec_rho)
  );

  msv_dc_lane_ops u_ops (
      .clk    (clk),
      .rst_n  (rst_n),
      .ctrl   (ctrl),
      .sec_req(sec_req),
      .vec_req(vec_req),
      .sec_res(sec_res),
      .vec_res(vec_res)
  );

endmodule
