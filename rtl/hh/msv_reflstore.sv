// Reflector store, a ring of REFL_SLOTS job slots in one 1R1W array.
// Each slot takes a power-of-two stride of words, so the array address is the slot
// number above the word address.
module msv_reflstore
  import msv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Writes from msv_hh
    input logic                         hh_refl_wr_valid,
    input logic       [            1:0] hh_refl_wr_slot,
    input logic       [REFL_ADDR_W-1:0] hh_refl_wr_addr,
    input msv_cfp32_t                   hh_refl_wr_data,

    // Reads from msv_back, REFL_RD_LAT cycles
    input  logic                         back_refl_rd_valid,
    input  logic       [            1:0] back_refl_rd_slot,
    input  logic       [REFL_ADDR_W-1:0] back_refl_rd_addr,
    output msv_cfp32_t                   refl_back_rd_data
);

  localparam int unsigned SLOT_STRIDE = 1 << REFL_ADDR_W;
  localparam int unsigned STORE_DEPTH = REFL_SLOTS * SLOT_STRIDE;
  localparam int unsigned STORE_ADDR_W = $clog2(STORE_DEPTH);

  logic [STORE_ADDR_W-1:0] store_wr_addr;
  logic [STORE_ADDR_W-1:0] store_rd_addr;

  assign store_wr_addr = {hh_refl_wr_slot, hh_refl_wr_addr};
  assign store_rd_addr = {back_refl_rd_slot, back_refl_rd_addr};

  msv_ram_1r1w #(
      .WIDTH($bits(msv_cfp32_t)),
      .DEPTH(STORE_DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (hh_refl_wr_valid),
      .wr_addr(store_wr_addr),
      .wr_data(hh_refl_wr_data),
      .rd_en  (back_refl_rd_valid),
      .rd_addr(store_rd_addr),
      .rd_data(refl_back_rd_data)
  );

  // Reset is unused by the array
  logic unused_rst_n;
  assign unused_rst_n = rst_n;

endmodule
