// One-read one-write RAM built from ASAP7 fakeregfile macros
//
// The array is tiled in width and depth from one macro size, picked from
// the depth. The write mask of the macros is tied to all ones, and the
// read data is held outside them between reads.
module msv_ram_1r1w_tiled #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 256
) (
    input  logic                     clk,
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data,
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data
);

  // Macro size
  localparam int unsigned MACRO_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam int unsigned MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

  logic [MACRO_ADDR_W-1:0] macro_wr_addr;
  logic [MACRO_ADDR_W-1:0] macro_rd_addr;
  logic [BANK_W-1:0] wr_bank;
  logic [BANK_W-1:0] rd_bank;
  logic [PADDED_W-1:0] macro_wr_data;
  logic [PADDED_W-1:0] bank_rd_data[BANKS];
  logic [BANK_W-1:0] read_bank_q;
  logic read_done_q;
  logic [WIDTH-1:0] hold_q;

  // Address split
  if (ADDR_W > MACRO_ADDR_W) begin : g_bank_addr
    assign macro_wr_addr = wr_addr[MACRO_ADDR_W-1:0];
    assign macro_rd_addr = rd_addr[MACRO_ADDR_W-1:0];
    assign wr_bank = BANK_W'(wr_addr[ADDR_W-1:MACRO_ADDR_W]);
    assign rd_bank = BANK_W'(rd_addr[ADDR_W-1:MACRO_ADDR_W]);
  end else begin : g_single_addr
    assign macro_wr_addr = MACRO_ADDR_W'(wr_addr);
    assign macro_rd_addr = MACRO_ADDR_W'(rd_addr);
    assign wr_bank = '0;
    assign rd_bank = '0;
  end

  assign macro_wr_data = PADDED_W'(wr_data);

  // Macro array
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic bank_wen;
    logic bank_ren;

    assign bank_wen = wr_en && (wr_bank == BANK_W'(b));
    assign bank_ren = rd_en && (rd_bank == BANK_W'(b));

    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      logic [MACRO_WIDTH-1:0] cell_wr_data;
      logic [MACRO_WIDTH-1:0] cell_rd_data;

      assign cell_wr_data = macro_wr_data[c*MACRO_WIDTH+:MACRO_WIDTH];
      assign bank_rd_data[b][c*MACRO_WIDTH+:MACRO_WIDTH] = cell_rd_data;

      if (MACRO_DEPTH == 32) begin : g_32x46
        fakeregfile_32x46 u_macro (
            .wclk     (clk),
            .rclk     (clk),
            .wen_in   (bank_wen),
            .waddr_in (macro_wr_addr),
            .wdata_in (cell_wr_data),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .ren_in   (bank_ren),
            .raddr_in (macro_rd_addr),
            .rdata_out(cell_rd_data)
        );
      end else if (MACRO_DEPTH == 64) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .wclk     (clk),
            .rclk     (clk),
            .wen_in   (bank_wen),
            .waddr_in (macro_wr_addr),
            .wdata_in (cell_wr_data),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .ren_in   (bank_ren),
            .raddr_in (macro_rd_addr),
            .rdata_out(cell_rd_data)
        );
      end else begin : g_128x64
        fakeregfile_128x64 u_macro (
            .wclk     (clk),
            .rclk     (clk),
            .wen_in   (bank_wen),
            .waddr_in (macro_wr_addr),
            .wdata_in (cell_wr_data),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .ren_in   (bank_ren),
            .raddr_in (macro_rd_addr),
            .rdata_out(cell_rd_data)
        );
      end
    end
  end

  // Read select and hold
  always_ff @(posedge clk) begin
    read_done_q <= rd_en;
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      read_bank_q <= rd_bank;
    end
  end

  always_ff @(posedge clk) begin
    hold_q <= rd_data;
  end

  assign rd_data = read_done_q ? bank_rd_data[read_bank_q][WIDTH-1:0] : hold_q;

endmodule
