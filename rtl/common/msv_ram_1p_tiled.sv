// Single-port RAM built from ASAP7 fakeram7 macros
//
// The array is tiled in width and depth from one macro size, picked from
// the depth. A depth bank is chosen by the upper address bits, and the read
// data is held outside the macros because they may drive their output on
// write cycles.
module msv_ram_1p_tiled #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 256
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  // Macro size
  localparam int unsigned MACRO_DEPTH = (DEPTH <= 64) ? 64 :
                                        (DEPTH <= 128) ? 128 :
                                        (DEPTH > 256 && WIDTH <= 39) ? 2048 : 256;
  localparam int unsigned MACRO_WIDTH = (MACRO_DEPTH == 64) ? 256 :
                                        (MACRO_DEPTH == 128) ? 64 :
                                        (MACRO_DEPTH == 2048) ? 39 :
                                        (WIDTH > 64) ? 256 : 32;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

  logic [MACRO_ADDR_W-1:0] macro_addr;
  logic [BANK_W-1:0] bank;
  logic [PADDED_W-1:0] macro_wdata;
  logic [PADDED_W-1:0] bank_rdata[BANKS];
  logic [BANK_W-1:0] read_bank_q;
  logic read_done_q;
  logic [WIDTH-1:0] hold_q;

  // Address split
  if (ADDR_W > MACRO_ADDR_W) begin : g_bank_addr
    assign macro_addr = addr[MACRO_ADDR_W-1:0];
    assign bank = BANK_W'(addr[ADDR_W-1:MACRO_ADDR_W]);
  end else begin : g_single_addr
    assign macro_addr = MACRO_ADDR_W'(addr);
    assign bank = '0;
  end

  assign macro_wdata = PADDED_W'(wdata);

  // Macro array
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic bank_ce;

    assign bank_ce = en && (bank == BANK_W'(b));

    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      logic [MACRO_WIDTH-1:0] cell_wdata;
      logic [MACRO_WIDTH-1:0] cell_rdata;

      assign cell_wdata = macro_wdata[c*MACRO_WIDTH+:MACRO_WIDTH];
      assign bank_rdata[b][c*MACRO_WIDTH+:MACRO_WIDTH] = cell_rdata;

      if (MACRO_DEPTH == 64) begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (bank_ce),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (cell_wdata),
            .rd_out (cell_rdata)
        );
      end else if (MACRO_DEPTH == 128) begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (bank_ce),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (cell_wdata),
            .rd_out (cell_rdata)
        );
      end else if (MACRO_DEPTH == 2048) begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (bank_ce),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (cell_wdata),
            .rd_out (cell_rdata)
        );
      end else if (MACRO_WIDTH == 256) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (bank_ce),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (cell_wdata),
            .rd_out (cell_rdata)
        );
      end else begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (bank_ce),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (cell_wdata),
            .rd_out (cell_rdata)
        );
      end
    end
  end

  // Read select and hold
  always_ff @(posedge clk) begin
    read_done_q <= en && !we;
  end

  always_ff @(posedge clk) begin
    if (en && !we) begin
      read_bank_q <= bank;
    end
  end

  always_ff @(posedge clk) begin
    hold_q <= rdata;
  end

  assign rdata = read_done_q ? bank_rdata[read_bank_q][WIDTH-1:0] : hold_q;

endmodule
