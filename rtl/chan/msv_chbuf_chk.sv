// Channel buffer checker
module msv_chbuf_chk
  import msv_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   dma_chbuf_wr_valid,
    input logic [CHBUF_ROW_W-1:0] dma_chbuf_wr_row,
    input logic [ ROW_PART_W-1:0] dma_chbuf_wr_part,
    input logic                   gram_chbuf_rd_valid,
    input logic [CHBUF_ROW_W-1:0] gram_chbuf_rd_row,
    input logic                   ub_chbuf_rd_valid,
    input logic [CHBUF_ROW_W-1:0] ub_chbuf_rd_row
);

  logic [GRANULE_W-1:0] dma_granule;
  logic [GRANULE_W-1:0] gram_granule;
  logic [GRANULE_W-1:0] ub_granule;

  assign dma_granule  = dma_chbuf_wr_row[CHBUF_ROW_W-1-:GRANULE_W];
  assign gram_granule = gram_chbuf_rd_row[CHBUF_ROW_W-1-:GRANULE_W];
  assign ub_granule   = ub_chbuf_rd_row[CHBUF_ROW_W-1-:GRANULE_W];

  // Known controls
  a_valids_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {dma_chbuf_wr_valid, gram_chbuf_rd_valid, ub_chbuf_rd_valid}
  ))
  else $error("%m: channel buffer request valid is unknown");

  a_dma_known :
  assert property (@(posedge clk) disable iff (!rst_n) dma_chbuf_wr_valid |-> !$isunknown(
      {dma_chbuf_wr_row, dma_chbuf_wr_part}
  ))
  else $error("%m: DMA write row or part is unknown");

  a_gram_row_known :
  assert property (@(posedge clk) disable iff (!rst_n) gram_chbuf_rd_valid |-> !$isunknown(
      gram_chbuf_rd_row
  ))
  else $error("%m: Gram read row is unknown");

  a_ub_row_known :
  assert property (@(posedge clk) disable iff (!rst_n) ub_chbuf_rd_valid |-> !$isunknown(
      ub_chbuf_rd_row
  ))
  else $error("%m: U builder read row is unknown");

  a_part_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_chbuf_wr_valid |-> (32'(dma_chbuf_wr_part) < ROW_PARTS))
  else $error("%m: DMA write part %0d out of range", dma_chbuf_wr_part);

  // One agent per granule
  a_dma_gram_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dma_chbuf_wr_valid && gram_chbuf_rd_valid) |-> (dma_granule != gram_granule))
  else $error("%m: DMA and msv_gram both in granule %0d", dma_granule);

  a_dma_ub_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dma_chbuf_wr_valid && ub_chbuf_rd_valid) |-> (dma_granule != ub_granule))
  else $error("%m: DMA and msv_ubuild both in granule %0d", dma_granule);

  a_gram_ub_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    (gram_chbuf_rd_valid && ub_chbuf_rd_valid) |-> (gram_granule != ub_granule))
  else $error("%m: msv_gram and msv_ubuild both in granule %0d", gram_granule);

endmodule

bind msv_chbuf msv_chbuf_chk u_chbuf_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .dma_chbuf_wr_valid (dma_chbuf_wr_valid),
    .dma_chbuf_wr_row   (dma_chbuf_wr_row),
    .dma_chbuf_wr_part  (dma_chbuf_wr_part),
    .gram_chbuf_rd_valid(gram_chbuf_rd_valid),
    .gram_chbuf_rd_row  (gram_chbuf_rd_row),
    .ub_chbuf_rd_valid  (ub_chbuf_rd_valid),
    .ub_chbuf_rd_row    (ub_chbuf_rd_row)
);
