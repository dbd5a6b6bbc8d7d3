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

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [WIDTH-1:0] mem_data[DEPTH];
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [PTR_W-1:0] wr_ptr_next;
  logic [PTR_W-1:0] rd_ptr_next;

  // Pointers wrap at DEPTH
  assign wr_ptr_next = (wr_ptr == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr + PTR_W'(1);
  assign rd_ptr_next = (rd_ptr == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr + PTR_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (push_valid) wr_ptr <= wr_ptr_next;
      if (pop_valid) rd_ptr <= rd_ptr_next;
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

endmodule
