// Flop FIFO for the burst queues of msv_dma
module msv_dma_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push_valid,
    input  logic [          WIDTH-1:0] push_data,
    input  logic                       pop_valid,
    output logic [          WIDTH-1:0] head_data,
    output logic                       empty,
    output logic                       full,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [WIDTH-1:0] mem_data[DEPTH];
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;

  // Pointers wrap at DEPTH, which must be a power of two
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (push_valid) wr_ptr <= wr_ptr + PTR_W'(1);
      if (pop_valid) rd_ptr <= rd_ptr + PTR_W'(1);
      if (push_valid != pop_valid) begin
        count <= push_valid ? count + COUNT_W'(1) : count - COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid) mem_data[wr_ptr] <= push_data;
  end

  assign head_data = mem_data[rd_ptr];
  assign empty = (count == '0);
  assign full = (count == COUNT_W'(DEPTH));

  // Elaboration guard
  if ((1 << PTR_W) != DEPTH) begin : g_depth_check
    $error("msv_dma_fifo DEPTH must be a power of two");
  end

endmodule
