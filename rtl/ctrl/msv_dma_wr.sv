// AXI4 write side: write addresses, write data and write responses of the scheduled bursts.
// Write data is read from the export buffer one beat a cycle (or taken from the record slot)
// and reaches W through a short queue, one cycle behind the buffer read. Beats of an export
// that was aborted are sent with WSTRB low and no buffer read. Write responses are matched to
// their bursts in issue order, since every write uses one ID.
module msv_dma_wr
  import msv_pkg::*;
  import msv_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Write address
    output logic [ADDR_W-1:0] axi_awaddr,
    output logic [       7:0] axi_awlen,
    output logic              axi_awvalid,
    input  logic              axi_awready,

    // Write data
    output logic [AXI_DATA_W-1:0] axi_wdata,
    output logic [AXI_STRB_W-1:0] axi_wstrb,
    output logic                  axi_wlast,
    output logic                  axi_wvalid,
    input  logic                  axi_wready,

    // Write response
    input  logic [1:0] axi_bresp,
    input  logic       axi_bvalid,
    output logic       axi_bready,

    // Bursts from the scheduler
    output logic                               wr_wsched_room,
    input  logic                               wsched_wr_valid,
    input  msv_dma_wburst_t                    wsched_wr_burst,
    input  logic            [AXI_DATA_W*2-1:0] wsched_wr_record,
    input  logic            [ EXP_ENTRIES-1:0] wsched_wr_stop,
    output logic                               wr_wsched_record_sent,
    output logic                               wr_wsched_done_valid,
    output logic            [   EXP_IDX_W-1:0] wr_wsched_done_entry,
    output logic                               wr_wsched_done_error,

    // Record responses
    output msv_rec_rsp_t dma_cmd_rec_rsp,
    output logic         dma_cmd_rec_rsp_valid,

    // Export buffer reads
    output logic                         dma_xbuf_rd_valid,
    output msv_export_e                  dma_xbuf_rd_kind,
    output logic                         dma_xbuf_rd_bank,
    output logic        [   XBEAT_W-1:0] dma_xbuf_rd_beat,
    input  logic        [AXI_DATA_W-1:0] xgram_dma_rd_data,
    input  logic        [AXI_DATA_W-1:0] xsv_dma_rd_data,
    input  logic        [AXI_DATA_W-1:0] xu_dma_rd_data,

    // Bus errors
    output logic        wr_buserr_valid,
    output msv_buserr_t wr_buserr
);

  localparam int unsigned AW_DEPTH = 4;
  localparam int unsigned WQ_DEPTH = 2;
  localparam int unsigned WOUT_DEPTH = 4;
  localparam int unsigned BTRACK_DEPTH = AXI_MAX_WRITES;
  localparam int unsigned WQ_COUNT_W = $clog2(WQ_DEPTH + 1);
  localparam int unsigned AW_W = ADDR_W + WLEN_W;
  localparam int unsigned WBURST_W = $bits(msv_dma_wburst_t);
  localparam int unsigned BTRACK_W = $bits(msv_dma_btrack_t);
  localparam int unsigned WOUT_W = AXI_DATA_W + AXI_STRB_W + 1;

  // Queue heads and levels
  /* verilator lint_off UNUSEDSIGNAL */  // the W path needs only some burst fields and levels
  logic            [                  AW_W-1:0] aw_head;
  logic                                         aw_empty;
  logic                                         aw_full;
  logic            [    $clog2(AW_DEPTH+1)-1:0] aw_count;
  logic            [              WBURST_W-1:0] wq_bits;
  msv_dma_wburst_t                              wq_head;
  logic                                         wq_empty;
  logic                                         wq_full;
  logic            [            WQ_COUNT_W-1:0] wq_count;
  logic            [                WOUT_W-1:0] wout_head;
  logic                                         wout_empty;
  logic                                         wout_full;
  logic            [  $clog2(WOUT_DEPTH+1)-1:0] wout_count;
  logic            [              BTRACK_W-1:0] btrack_bits;
  msv_dma_btrack_t                              btrack_head;
  logic                                         btrack_empty;
  logic                                         btrack_full;
  logic            [$clog2(BTRACK_DEPTH+1)-1:0] btrack_count;
  msv_dma_btrack_t                              btrack_push;
  /* verilator lint_on UNUSEDSIGNAL */

  // Beat issue, stage 0
  logic            [                WLEN_W-1:0] beat_idx;
  logic                                         beat_go;
  logic                                         beat_last;
  logic                                         beat_stop;
  logic                                         beat_read;
  logic            [            AXI_STRB_W-1:0] beat_strb;

  // Buffer data, stage 1
  logic                                         data_valid_s1;
  logic                                         data_read_s1;
  msv_export_e                                  data_kind_s1;
  logic            [            AXI_STRB_W-1:0] data_strb_s1;
  logic                                         data_last_s1;
  logic            [            AXI_DATA_W-1:0] data_direct_s1;
  logic            [            AXI_DATA_W-1:0] data_s1;

  logic                                         wq_head_ending;
  logic                                         b_fire;

  // Next burst granted only once the burst ahead of it is on its last beat, so W runs without a
  // gap and a new export never waits behind bursts granted before it was ready. A deeper queue
  // lets one requester get two bursts ahead of a waiting one, beyond the turn the drain bound
  // counts.
  assign wq_head_ending = (wq_count == WQ_COUNT_W'(1)) && (beat_idx == wq_head.len);
  assign wr_wsched_room = !aw_full && !btrack_full && (wq_empty || wq_head_ending);

  // Write address queue
  msv_dma_fifo #(
      .WIDTH(AW_W),
      .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wsched_wr_valid),
      .push_data ({wsched_wr_burst.addr, wsched_wr_burst.len}),
      .pop_valid (axi_awvalid && axi_awready),
      .head_data (aw_head),
      .empty     (aw_empty),
      .full      (aw_full),
      .count     (aw_count)
  );

  // The queue storage is not reset, so the payloads are held at zero while no beat is offered
  assign axi_awvalid = !aw_empty;
  assign axi_awaddr  = aw_empty ? '0 : aw_head[AW_W-1:WLEN_W];
  assign axi_awlen   = aw_empty ? '0 : 8'(aw_head[WLEN_W-1:0]);

  // Write data bursts
  msv_dma_fifo #(
      .WIDTH(WBURST_W),
      .DEPTH(WQ_DEPTH)
  ) u_wq_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wsched_wr_valid),
      .push_data (wsched_wr_burst),
      .pop_valid (beat_go && beat_last),
      .head_data (wq_bits),
      .empty     (wq_empty),
      .full      (wq_full),
      .count     (wq_count)
  );
  assign wq_head   = msv_dma_wburst_t'(wq_bits);

  // Beat issue, one a cycle while the output queue has room
  assign beat_go   = !wq_empty && ((32'(wout_count) + 32'(data_valid_s1)) < WOUT_DEPTH);
  assign beat_last = (beat_idx == wq_head.len);
  assign beat_stop = !wq_head.record && wsched_wr_stop[wq_head.entry];
  assign beat_read = beat_go && !wq_head.record && !beat_stop;

  always_comb begin
    beat_strb = '1;
    if (beat_stop) begin
      beat_strb = '0;
    end else if (beat_last) begin
      beat_strb = strb_low(wq_head.last_bytes);
    end
  end

  assign dma_xbuf_rd_valid = beat_read;
  assign dma_xbuf_rd_kind = wq_head.kind;
  assign dma_xbuf_rd_bank = wq_head.bank;
  assign dma_xbuf_rd_beat = wq_head.xbeat + XBEAT_W'(beat_idx);
  assign wr_wsched_record_sent = beat_go && beat_last && wq_head.record;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_idx      <= '0;
      data_valid_s1 <= 1'b0;
    end else begin
      data_valid_s1 <= beat_go;
      if (beat_go) beat_idx <= beat_last ? '0 : beat_idx + WLEN_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (beat_go) begin
      data_read_s1   <= beat_read;
      data_kind_s1   <= wq_head.kind;
      data_strb_s1   <= beat_strb;
      data_last_s1   <= beat_last;
      data_direct_s1 <= wq_head.record ? wsched_wr_record[beat_idx[0]*AXI_DATA_W+:AXI_DATA_W] : '0;
    end
  end

  always_comb begin
    data_s1 = data_direct_s1;
    if (data_read_s1) begin
      unique case (data_kind_s1)
        EXPORT_GRAM: data_s1 = xgram_dma_rd_data;
        EXPORT_SV: data_s1 = xsv_dma_rd_data;
        default: data_s1 = xu_dma_rd_data;
      endcase
    end
  end

  // Write data queue to W
  msv_dma_fifo #(
      .WIDTH(WOUT_W),
      .DEPTH(WOUT_DEPTH)
  ) u_wout_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(data_valid_s1),
      .push_data ({data_s1, data_strb_s1, data_last_s1}),
      .pop_valid (axi_wvalid && axi_wready),
      .head_data (wout_head),
      .empty     (wout_empty),
      .full      (wout_full),
      .count     (wout_count)
  );

  assign axi_wvalid = !wout_empty;
  assign axi_wdata = wout_empty ? '0 : wout_head[WOUT_W-1-:AXI_DATA_W];
  assign axi_wstrb = wout_empty ? '0 : wout_head[AXI_STRB_W:1];
  assign axi_wlast = !wout_empty && wout_head[0];

  // Response tracking
  assign btrack_push.record = wsched_wr_burst.record;
  assign btrack_push.ring = wsched_wr_burst.ring;
  assign btrack_push.entry = wsched_wr_burst.entry;
  assign btrack_push.addr = wsched_wr_burst.addr;

  msv_dma_fifo #(
      .WIDTH(BTRACK_W),
      .DEPTH(BTRACK_DEPTH)
  ) u_btrack_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wsched_wr_valid),
      .push_data (btrack_push),
      .pop_valid (b_fire),
      .head_data (btrack_bits),
      .empty     (btrack_empty),
      .full      (btrack_full),
      .count     (btrack_count)
  );
  assign btrack_head = msv_dma_btrack_t'(btrack_bits);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_bready <= 1'b0;
    end else begin
      axi_bready <= 1'b1;
    end
  end

  assign b_fire = axi_bvalid && axi_bready && !btrack_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_cmd_rec_rsp_valid <= 1'b0;
      wr_wsched_done_valid  <= 1'b0;
    end else begin
      dma_cmd_rec_rsp_valid <= b_fire && btrack_head.record;
      wr_wsched_done_valid  <= b_fire && !btrack_head.record;
    end
  end

  always_ff @(posedge clk) begin
    if (b_fire) begin
      dma_cmd_rec_rsp.ring      <= btrack_head.ring;
      dma_cmd_rec_rsp.bus_error <= axi_bresp != RESP_OKAY;
      wr_wsched_done_entry      <= btrack_head.entry;
      wr_wsched_done_error      <= axi_bresp != RESP_OKAY;
    end
  end

  // Bus errors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_buserr_valid <= 1'b0;
    end else begin
      wr_buserr_valid <= b_fire && (axi_bresp != RESP_OKAY);
    end
  end

  always_ff @(posedge clk) begin
    if (b_fire) begin
      wr_buserr.addr   <= btrack_head.addr;
      wr_buserr.source <= btrack_head.record ? BUSERR_SRC_RECORD : BUSERR_SRC_EXPORT;
      wr_buserr.ring   <= btrack_head.ring;
      wr_buserr.resp   <= axi_bresp;
    end
  end

endmodule
