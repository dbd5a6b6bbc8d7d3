// RAM wrapper checkers
module msv_ram_chk #(
    parameter int unsigned DEPTH = 256
) (
    input logic                     clk,
    input logic                     wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr,
    input logic                     rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr
);

  // Known controls
  a_enables_known :
  assert property (@(posedge clk) !$isunknown({wr_en, rd_en}))
  else $error("%m: RAM enable is unknown");

  a_wr_addr_known :
  assert property (@(posedge clk) wr_en |-> !$isunknown(wr_addr))
  else $error("%m: RAM write address is unknown");

  a_rd_addr_known :
  assert property (@(posedge clk) rd_en |-> !$isunknown(rd_addr))
  else $error("%m: RAM read address is unknown");

  // Address range for depths that are not a power of two
  a_wr_addr_range :
  assert property (@(posedge clk) wr_en |-> (32'(wr_addr) < DEPTH))
  else $error("%m: RAM write address %0d out of range", wr_addr);

  a_rd_addr_range :
  assert property (@(posedge clk) rd_en |-> (32'(rd_addr) < DEPTH))
  else $error("%m: RAM read address %0d out of range", rd_addr);

  // The flop model returns the old word when an address is read and written in one cycle,
  // but the fakeram and fakeregfile macros leave that word undefined, so a collision fails.
  a_no_collision :
  assert property (@(posedge clk) !(wr_en && rd_en && (wr_addr == rd_addr)))
  else $error("%m: read and write of address %0d in one cycle", rd_addr);

endmodule

bind msv_ram_1r1w msv_ram_chk #(
    .DEPTH(DEPTH)
) u_ram_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);

bind msv_ram_1p msv_ram_chk #(
    .DEPTH(DEPTH)
) u_ram_chk (
    .clk    (clk),
    .wr_en  (en && we),
    .wr_addr(addr),
    .rd_en  (en && !we),
    .rd_addr(addr)
);
