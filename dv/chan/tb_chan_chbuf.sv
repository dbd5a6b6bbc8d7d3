// msv_chbuf: DMA writes and both readers in different granules every cycle, against a shadow copy
module tb_chan_chbuf;
  import msv_pkg::*;

  localparam int SEED_CHBUF = 3003;
  localparam int TRAFFIC_CYCLES = 20000;
  localparam int OFFSET_W = $clog2(GRANULE_ROWS);

  logic clk;
  logic rst_n;

  logic dma_chbuf_wr_valid;
  logic [CHBUF_ROW_W-1:0] dma_chbuf_wr_row;
  logic [ROW_PART_W-1:0] dma_chbuf_wr_part;
  logic [AXI_DATA_W-1:0] dma_chbuf_wr_data;
  logic gram_chbuf_rd_valid;
  logic [CHBUF_ROW_W-1:0] gram_chbuf_rd_row;
  msv_h_row_t chbuf_gram_rd_data;
  logic ub_chbuf_rd_valid;
  logic [CHBUF_ROW_W-1:0] ub_chbuf_rd_row;
  msv_h_row_t chbuf_ub_rd_data;

  msv_chbuf u_chbuf (
      .clk                (clk),
      .rst_n              (rst_n),
      .dma_chbuf_wr_valid (dma_chbuf_wr_valid),
      .dma_chbuf_wr_row   (dma_chbuf_wr_row),
      .dma_chbuf_wr_part  (dma_chbuf_wr_part),
      .dma_chbuf_wr_data  (dma_chbuf_wr_data),
      .gram_chbuf_rd_valid(gram_chbuf_rd_valid),
      .gram_chbuf_rd_row  (gram_chbuf_rd_row),
      .chbuf_gram_rd_data (chbuf_gram_rd_data),
      .ub_chbuf_rd_valid  (ub_chbuf_rd_valid),
      .ub_chbuf_rd_row    (ub_chbuf_rd_row),
      .chbuf_ub_rd_data   (chbuf_ub_rd_data)
  );

  logic [ROW_PARTS*AXI_DATA_W-1:0] shadow[CHBUF_ROWS];

  // Expected read data, CHBUF_RD_LAT cycles deep
  logic [CHBUF_RD_LAT:1] gram_pending;
  logic [CHBUF_RD_LAT:1] ub_pending;
  msv_h_row_t gram_expected[CHBUF_RD_LAT+1];
  msv_h_row_t ub_expected[CHBUF_RD_LAT+1];

  int passed = 0;
  int failed = 0;
  int gram_reads = 0;
  int ub_reads = 0;
  int gram_errors = 0;
  int ub_errors = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endfunction

  function automatic logic [AXI_DATA_W-1:0] random_beat();
    logic [AXI_DATA_W-1:0] beat;
    for (int word = 0; word < AXI_DATA_W / 32; word++) beat[32*word+:32] = $urandom();
    return beat;
  endfunction

  function automatic logic [CHBUF_ROW_W-1:0] row_in(input int granule);
    return CHBUF_ROW_W'(granule * int'(GRANULE_ROWS) + int'($urandom_range(GRANULE_ROWS - 1)));
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Reads checked CHBUF_RD_LAT cycles after they were issued
  always @(posedge clk) begin
    if (rst_n) begin
      if (gram_pending[CHBUF_RD_LAT]) begin
        gram_reads++;
        if (chbuf_gram_rd_data != gram_expected[CHBUF_RD_LAT]) gram_errors++;
      end
      if (ub_pending[CHBUF_RD_LAT]) begin
        ub_reads++;
        if (chbuf_ub_rd_data != ub_expected[CHBUF_RD_LAT]) ub_errors++;
      end
      for (int stage = CHBUF_RD_LAT; stage > 1; stage--) begin
        gram_pending[stage] = gram_pending[stage-1];
        ub_pending[stage] = ub_pending[stage-1];
        gram_expected[stage] = gram_expected[stage-1];
        ub_expected[stage] = ub_expected[stage-1];
      end
      gram_pending[1] = gram_chbuf_rd_valid;
      ub_pending[1] = ub_chbuf_rd_valid;
      gram_expected[1] = msv_h_row_t'(shadow[gram_chbuf_rd_row][K_MAX*32-1:0]);
      ub_expected[1] = msv_h_row_t'(shadow[ub_chbuf_rd_row][K_MAX*32-1:0]);
      if (dma_chbuf_wr_valid) begin
        shadow[dma_chbuf_wr_row][dma_chbuf_wr_part*AXI_DATA_W+:AXI_DATA_W] = dma_chbuf_wr_data;
      end
    end else begin
      gram_pending = '0;
      ub_pending   = '0;
    end
  end

  initial begin
    int order[GRANULES];

    void'($urandom(SEED_CHBUF));
    rst_n = 1'b0;
    dma_chbuf_wr_valid = 1'b0;
    dma_chbuf_wr_row = '0;
    dma_chbuf_wr_part = '0;
    dma_chbuf_wr_data = '0;
    gram_chbuf_rd_valid = 1'b0;
    gram_chbuf_rd_row = '0;
    ub_chbuf_rd_valid = 1'b0;
    ub_chbuf_rd_row = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Every row once, so that every later read is defined
    for (int row = 0; row < CHBUF_ROWS; row++) begin
      for (int part = 0; part < ROW_PARTS; part++) begin
        dma_chbuf_wr_valid <= 1'b1;
        dma_chbuf_wr_row   <= CHBUF_ROW_W'(row);
        dma_chbuf_wr_part  <= ROW_PART_W'(part);
        dma_chbuf_wr_data  <= random_beat();
        @(negedge clk);
      end
    end

    // Three agents in three different granules, each present about three cycles in four
    for (int step = 0; step < TRAFFIC_CYCLES; step++) begin
      for (int granule = 0; granule < GRANULES; granule++) order[granule] = granule;
      order.shuffle();
      dma_chbuf_wr_valid <= ($urandom_range(3) != 0);
      dma_chbuf_wr_row <= row_in(order[0]);
      dma_chbuf_wr_part <= ROW_PART_W'($urandom_range(ROW_PARTS - 1));
      dma_chbuf_wr_data <= random_beat();
      gram_chbuf_rd_valid <= ($urandom_range(3) != 0);
      gram_chbuf_rd_row <= row_in(order[1]);
      ub_chbuf_rd_valid <= ($urandom_range(3) != 0);
      ub_chbuf_rd_row <= row_in(order[2]);
      @(negedge clk);
    end
    dma_chbuf_wr_valid  <= 1'b0;
    gram_chbuf_rd_valid <= 1'b0;
    ub_chbuf_rd_valid   <= 1'b0;
    repeat (4) @(negedge clk);

    check(gram_reads > TRAFFIC_CYCLES / 2, $sformatf("%0d Gram reads checked", gram_reads));
    check(ub_reads > TRAFFIC_CYCLES / 2, $sformatf("%0d U builder reads checked", ub_reads));
    check(gram_errors == 0, $sformatf("%0d Gram reads returned wrong data", gram_errors));
    check(ub_errors == 0, $sformatf("%0d U builder reads returned wrong data", ub_errors));
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
