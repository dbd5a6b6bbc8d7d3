// Double-buffered tridiagonal T between msv_hh and the D&C engines
module msv_dc_tbuf
  import msv_pkg::*;
(
    input  logic                   clk,
    input  logic                   hh_dc_wr_valid,
    input  logic                   hh_dc_wr_bank,
    input  logic                   hh_dc_wr_offdiag,
    input  logic      [KIDX_W-1:0] hh_dc_wr_index,
    input  msv_fp32_t              hh_dc_wr_data,
    input  logic                   engine_rd_valid,
    input  logic                   engine_rd_bank,
    input  logic      [KIDX_W-1:0] engine_rd_index,
    output msv_fp32_t              tbuf_diag,
    output msv_fp32_t              tbuf_offdiag
);

  localparam int unsigned DEPTH = 2 * K_MAX;
  localparam int unsigned RAM_ADDR_W = $clog2(DEPTH);

  logic [RAM_ADDR_W-1:0] wr_addr;
  logic [RAM_ADDR_W-1:0] rd_addr;

  assign wr_addr = {hh_dc_wr_bank, hh_dc_wr_index};
  assign rd_addr = {engine_rd_bank, engine_rd_index};

  // Diagonal
  msv_ram_1r1w #(
      .WIDTH(32),
      .DEPTH(DEPTH)
  ) u_diag (
      .clk    (clk),
      .wr_en  (hh_dc_wr_valid && !hh_dc_wr_offdiag),
      .wr_addr(wr_addr),
      .wr_data(hh_dc_wr_data),
      .rd_en  (engine_rd_valid),
      .rd_addr(rd_addr),
      .rd_data(tbuf_diag)
  );

  // Off-diagonal
  msv_ram_1r1w #(
      .WIDTH(32),
      .DEPTH(DEPTH)
  ) u_offdiag (
      .clk    (clk),
      .wr_en  (hh_dc_wr_valid && hh_dc_wr_offdiag),
      .wr_addr(wr_addr),
      .wr_data(hh_dc_wr_data),
      .rd_en  (engine_rd_valid),
      .rd_addr(rd_addr),
      .rd_data(tbuf_offdiag)
  );

endmodule
