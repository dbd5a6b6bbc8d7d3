// Merge lane RAM checker: Q reads stay in the lane's child, no read during a write
module msv_dcvec_ram_chk
  import msv_pkg::*;
  import msv_dc_pkg::*;
#(
    parameter int unsigned Q_ADDR_W = KIDX_W + 1
) (
    input logic                    clk,
    input dc_ctrl_t                ctrl,
    input logic     [     K_W-1:0] base,
    input logic     [   POS_W-1:0] offset,
    input logic     [     K_W-1:0] half,
    input logic                    q_wr_en,
    input logic     [Q_ADDR_W-1:0] q_wr_addr,
    input logic                    q_rd_en,
    input logic     [Q_ADDR_W-1:0] q_rd_addr,
    input logic                    u_wr_en,
    input logic     [  KIDX_W-1:0] u_wr_addr,
    input logic                    u_rd_en_a,
    input logic     [  KIDX_W-1:0] u_rd_addr_a,
    input logic                    u_rd_en_b,
    input logic     [  KIDX_W-1:0] u_rd_addr_b
);

  logic [K_W-1:0] child_base;
  logic [KIDX_W-1:0] child_row;
  logic merge_read;

  logic unused_ctrl;
  assign unused_ctrl = ^{ctrl.step, ctrl.sub, ctrl.tree, ctrl.level, ctrl.k, ctrl.last};

  // Row of the read in the lane's own child block
  assign child_base  = base + ((K_W'(offset) < half) ? '0 : half);
  assign child_row   = q_rd_addr[KIDX_W-1:0] - KIDX_W'(child_base);
  assign merge_read  = q_rd_en && ((ctrl.phase == PH_SORT) || (ctrl.phase == PH_MMUL));

  // A child column holds only the child's rows, and the other rows of the bank are stale.
  // The row is taken modulo K_MAX like the RAM address, so a sum that wraps is caught too,
  // which the range check of the RAM wrapper cannot see.
  a_q_read_in_child :
  assert property (@(posedge clk) merge_read |-> (K_W'(child_row) < half))
  else
    $error(
        "%m: Q read of row %0d, child from row %0d with %0d rows",
        q_rd_addr[KIDX_W-1:0],
        child_base,
        half
    );

  // The result must not depend on the read-during-write behaviour of the macros
  a_q_no_collision :
  assert property (@(posedge clk) !(q_wr_en && q_rd_en && (q_wr_addr == q_rd_addr)))
  else $error("%m: Q read and write of address %0d in one cycle", q_rd_addr);

  a_u_no_collision_a :
  assert property (@(posedge clk) !(u_wr_en && u_rd_en_a && (u_wr_addr == u_rd_addr_a)))
  else $error("%m: U copy a read and write of row %0d in one cycle", u_rd_addr_a);

  a_u_no_collision_b :
  assert property (@(posedge clk) !(u_wr_en && u_rd_en_b && (u_wr_addr == u_rd_addr_b)))
  else $error("%m: U copy b read and write of row %0d in one cycle", u_rd_addr_b);

endmodule

bind msv_dcvec_ram msv_dcvec_ram_chk u_dcvec_ram_chk (
    .clk        (clk),
    .ctrl       (ctrl),
    .base       (base),
    .offset     (offset),
    .half       (half),
    .q_wr_en    (q_wr_en),
    .q_wr_addr  (q_wr_addr),
    .q_rd_en    (q_rd_en),
    .q_rd_addr  (q_rd_addr),
    .u_wr_en    (u_wr_en),
    .u_wr_addr  (u_wr_addr),
    .u_rd_en_a  (u_rd_en_a),
    .u_rd_addr_a(u_rd_addr_a),
    .u_rd_en_b  (u_rd_en),
    .u_rd_addr_b(u_rd_addr_b)
);
