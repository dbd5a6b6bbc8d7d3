// Channel buffer.
// Eight granules of GRANULE_ROWS rows, each granule its own set of ROW_PARTS one-port RAMs,
// so the DMA and the two readers can work in different granules in the same cycle. A DMA beat
// writes one part of one row, because the macros have no write mask. A read returns the whole
// row two cycles later, one cycle in the RAM and one in the reader's output register.
module msv_chbuf
  import msv_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         dma_chbuf_wr_valid,
    input  logic       [CHBUF_ROW_W-1:0] dma_chbuf_wr_row,
    input  logic       [ ROW_PART_W-1:0] dma_chbuf_wr_part,
    input  logic       [ AXI_DATA_W-1:0] dma_chbuf_wr_data,
    input  logic                         gram_chbuf_rd_valid,
    input  logic       [CHBUF_ROW_W-1:0] gram_chbuf_rd_row,
    output msv_h_row_t                   chbuf_gram_rd_data,
    input  logic                         ub_chbuf_rd_valid,
    input  logic       [CHBUF_ROW_W-1:0] ub_chbuf_rd_row,
    output msv_h_row_t                   chbuf_ub_rd_data
);

  localparam int unsigned OFFSET_W = $clog2(GRANULE_ROWS);
  localparam int unsigned PART_BITS = AXI_DATA_W;
  localparam int unsigned ROW_BITS = ROW_PARTS * PART_BITS;

  typedef logic [GRANULE_W-1:0] granule_t;
  typedef logic [OFFSET_W-1:0] offset_t;

  granule_t dma_granule;
  granule_t gram_granule;
  granule_t ub_granule;

  logic gram_rd_valid_s1;
  logic ub_rd_valid_s1;
  granule_t gram_granule_s1;
  granule_t ub_granule_s1;

  logic [GRANULES-1:0][ROW_BITS-1:0] granule_rdata;
  // Below K_MAX 8 a row fills only the low samples of its beat
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ROW_BITS-1:0] gram_rdata_s1;
  logic [ROW_BITS-1:0] ub_rdata_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  msv_h_row_t gram_rdata_s2;
  msv_h_row_t ub_rdata_s2;

  assign dma_granule  = dma_chbuf_wr_row[CHBUF_ROW_W-1-:GRANULE_W];
  assign gram_granule = gram_chbuf_rd_row[CHBUF_ROW_W-1-:GRANULE_W];
  assign ub_granule   = ub_chbuf_rd_row[CHBUF_ROW_W-1-:GRANULE_W];

  // Granule arrays
  for (genvar granule = 0; granule < GRANULES; granule++) begin : g_granule
    logic    dma_hit;
    logic    gram_hit;
    logic    ub_hit;
    offset_t offset;

    assign dma_hit  = dma_chbuf_wr_valid && (dma_granule == granule_t'(granule));
    assign gram_hit = gram_chbuf_rd_valid && (gram_granule == granule_t'(granule));
    assign ub_hit   = ub_chbuf_rd_valid && (ub_granule == granule_t'(granule));

    // Fixed priority only settles a collision that admission rules out and the checker flags
    always_comb begin
      if (dma_hit) offset = dma_chbuf_wr_row[OFFSET_W-1:0];
      else if (gram_hit) offset = gram_chbuf_rd_row[OFFSET_W-1:0];
      else offset = ub_chbuf_rd_row[OFFSET_W-1:0];
    end

    for (genvar part = 0; part < ROW_PARTS; part++) begin : g_part
      logic part_wr;
      logic part_en;

      assign part_wr = dma_hit && (dma_chbuf_wr_part == ROW_PART_W'(part));
      assign part_en = part_wr || (!dma_hit && (gram_hit || ub_hit));

      msv_ram_1p #(
          .WIDTH(PART_BITS),
          .DEPTH(GRANULE_ROWS)
      ) u_ram (
          .clk  (clk),
          .en   (part_en),
          .we   (part_wr),
          .addr (offset),
          .wdata(dma_chbuf_wr_data),
          .rdata(granule_rdata[granule][part*PART_BITS+:PART_BITS])
      );
    end
  end

  // Read tracking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_rd_valid_s1 <= 1'b0;
      ub_rd_valid_s1   <= 1'b0;
    end else begin
      gram_rd_valid_s1 <= gram_chbuf_rd_valid;
      ub_rd_valid_s1   <= ub_chbuf_rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (gram_chbuf_rd_valid) gram_granule_s1 <= gram_granule;
    if (ub_chbuf_rd_valid) ub_granule_s1 <= ub_granule;
  end

  // Output registers
  assign gram_rdata_s1 = granule_rdata[gram_granule_s1];
  assign ub_rdata_s1   = granule_rdata[ub_granule_s1];

  always_ff @(posedge clk) begin
    if (gram_rd_valid_s1) gram_rdata_s2 <= msv_h_row_t'(gram_rdata_s1[K_MAX*32-1:0]);
    if (ub_rd_valid_s1) ub_rdata_s2 <= msv_h_row_t'(ub_rdata_s1[K_MAX*32-1:0]);
  end

  assign chbuf_gram_rd_data = gram_rdata_s2;
  assign chbuf_ub_rd_data   = ub_rdata_s2;

endmodule
