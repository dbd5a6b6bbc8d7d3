// D&C lane decode checker: the geometry registered a cycle early is that of the current state
module msv_dc_decode_chk
  import msv_pkg::*;
  import msv_dc_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic     [KIDX_W-1:0] lane,
    input dc_ctrl_t              ctrl,
    input logic     [STEP_W-1:0] block,
    input logic     [   K_W-1:0] base,
    input logic     [ POS_W-1:0] offset,
    input logic     [   K_W-1:0] size,
    input logic                  active
);

  logic [K_W-1:0] expected_base;
  logic [POS_W-1:0] expected_offset;
  logic [K_W-1:0] expected_size;
  logic [K_W-1:0] expected_half;
  logic expected_merged;
  logic expected_active;

  logic unused_fields;
  assign unused_fields = ^{ctrl.phase, ctrl.step, ctrl.sub, ctrl.tree, ctrl.last, expected_half,
                           expected_merged};

  msv_dc_geom u_geom (
      .lane  (lane),
      .level (ctrl.level),
      .k     (ctrl.k),
      .base  (expected_base),
      .offset(expected_offset),
      .size  (expected_size),
      .half  (expected_half),
      .merged(expected_merged),
      .active(expected_active)
  );

  a_geometry :
  assert property (@(posedge clk) disable iff (!rst_n)
      (block == (STEP_W'(1) << ctrl.level)) && (base == expected_base) &&
      (offset == expected_offset) && (size == expected_size) && (active == expected_active))
  else
    $error(
        "%m: lane geometry at level %0d k %0d is block %0d base %0d size %0d, expected %0d %0d %0d",
        ctrl.level,
        ctrl.k,
        block,
        base,
        size,
        STEP_W'(1) << ctrl.level,
        expected_base,
        expected_size
    );

endmodule

bind msv_dcsec_lane msv_dc_decode_chk u_dc_decode_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .lane  (lane),
    .ctrl  (ctrl),
    .block (block),
    .base  (base),
    .offset(offset),
    .size  (size),
    .active(active)
);

bind msv_dcvec_lane msv_dc_decode_chk u_dc_decode_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .lane  (lane),
    .ctrl  (ctrl),
    .block (block),
    .base  (base),
    .offset(offset),
    .size  (size),
    .active(active)
);
