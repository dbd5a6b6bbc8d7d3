// Simple dual-port RAM wrapper, one read and one write port
module msv_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 256,
    // Largest array kept in flops in synthesis
    parameter int unsigned FLOP_MAX_BITS = 4096
) (
    input  logic                     clk,
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data,
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data
);

`ifdef SYNTHESIS
  localparam bit MACRO_BUILD = 1'b1;
`elsif MSV_RAM_MACROS
  localparam bit MACRO_BUILD = 1'b1;
`else
  localparam bit MACRO_BUILD = 1'b0;
`endif

  // Arrays above the limit go to macros
  localparam bit USE_MACROS = MACRO_BUILD && ((WIDTH * DEPTH) > FLOP_MAX_BITS);

  if (USE_MACROS) begin : g_macro
    msv_ram_1r1w_tiled #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_tiled (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );
  end else begin : g_flop
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
    end

    // Read before write, so a same-address read sees the old word
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end
  end

endmodule
