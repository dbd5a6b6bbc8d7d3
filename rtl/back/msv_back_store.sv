// Y matrix in one small RAM per lane, stored skewed.
// Entry (r, i), row r of original column i, sits in lane (r + i) mod LANES at word i, so a
// whole Q_D row can be written in one cycle and a whole column read in one cycle. Both ports
// go through a rotator, and a column read comes out aligned to the rows as well as raw.
module msv_back_store
  import msv_pkg::*;
(
    input  logic                    clk,
    input  logic                    wr_valid,
    input  logic                    wr_row_load,
    input  logic       [KIDX_W-1:0] wr_addr,
    input  logic       [KIDX_W-1:0] wr_shift,
    input  logic       [ LANES-1:0] wr_lane_en,
    input  msv_cfp32_t [ LANES-1:0] wr_data,
    input  logic                    rd_valid,
    input  logic       [KIDX_W-1:0] rd_addr,
    input  logic       [KIDX_W-1:0] rd_shift,
    output msv_cfp32_t [ LANES-1:0] rd_raw,
    output msv_cfp32_t [ LANES-1:0] rd_rows
);

  localparam int unsigned WORD_W = $bits(msv_cfp32_t);

  // A rotate keeps one half of the doubled vector
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [2*LANES-1:0] wr_en_double;
  logic       [  LANES-1:0] wr_en_lane;
  msv_cfp32_t [2*LANES-1:0] wr_data_double;
  msv_cfp32_t [  LANES-1:0] wr_data_lane;
  msv_cfp32_t [2*LANES-1:0] rd_data_double;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [ KIDX_W-1:0] wr_addr_lane   [LANES];

  // Write rotate, lane L takes entry (L - shift) mod LANES
  assign wr_en_double   = {wr_lane_en, wr_lane_en} << wr_shift;
  assign wr_en_lane     = wr_en_double[2*LANES-1:LANES];
  assign wr_data_double = {wr_data, wr_data} << (WORD_W * wr_shift);
  assign wr_data_lane   = wr_data_double[2*LANES-1:LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // A row load writes one column word per lane, a column write one word per row
    assign wr_addr_lane[lane] = wr_row_load ? KIDX_W'(lane) - wr_shift : wr_addr;

    // Small lane RAMs go to register-file macros too, because together they hold 64 kbit
    msv_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(K_MAX),
        .FLOP_MAX_BITS(0)
    ) u_ram (
        .clk    (clk),
        .wr_en  (wr_valid && wr_en_lane[lane]),
        .wr_addr(wr_addr_lane[lane]),
        .wr_data(wr_data_lane[lane]),
        .rd_en  (rd_valid),
        .rd_addr(rd_addr),
        .rd_data(rd_raw[lane])
    );
  end

  // Read rotate, row r comes from lane (r + shift) mod LANES
  assign rd_data_double = {rd_raw, rd_raw} >> (WORD_W * rd_shift);
  assign rd_rows        = rd_data_double[LANES-1:0];

endmodule
