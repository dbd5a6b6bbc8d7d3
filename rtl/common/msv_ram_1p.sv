// Single-port RAM wrapper
module msv_ram_1p #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 256,
    // Largest array kept in flops in synthesis
    parameter int unsigned FLOP_MAX_BITS = 4096
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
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
    msv_ram_1p_tiled #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_tiled (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end else begin : g_flop
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata <= mem[addr];
      end
    end
  end

endmodule
