// The solver half of one D&C lane slice at K_MAX 32: msv_dcsec_lane and the lane's operator set, merge requests off
module msv_dcsec_slice (
    input           clk,
    input           rst_n,
    input  [   4:0] lane,
    input  [  40:0] ctrl,
    input  [  39:0] ahead,
    input  [1023:0] pole,
    input  [1023:0] weight_z,
    input  [  31:0] live,
    input  [  31:0] rho,
    input  [1023:0] weight,
    output [  31:0] sec_weight,
    output [  31:0] sec_tau,
    output [  31:0] sec_org,
    output [ 255:0] vec_res
);

  wire [659:0] sec_req;
  wire [319:0] sec_res;
  wire [527:0] vec_req = 528'd0;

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
