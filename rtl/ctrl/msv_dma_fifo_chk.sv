// Burst queue checker for msv_dma_fifo
module msv_dma_fifo_chk #(
    parameter int unsigned DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push_valid,
    input logic                       pop_valid,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  // The assertions are disabled by the reset level, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid |-> ((32'(count) < DEPTH) || pop_valid))
  else $error("%m: push into a full queue");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> (count != '0))
  else $error("%m: pop from an empty queue");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH)
  else $error("%m: level %0d above depth", count);
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind msv_dma_fifo msv_dma_fifo_chk #(
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .pop_valid (pop_valid),
    .count     (count)
);
