// AXI4 read side: descriptor fetches and channel bursts share AR round-robin, with at most
// AXI_MAX_READS bursts in flight. Read data is routed by ID, descriptors are assembled from
// their two beats, and channel beats are written into the channel buffer at the row and part
// that travelled with their burst.
module msv_dma_rd
  import msv_pkg::*;
  import msv_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Read address
    output logic [AXI_ID_W-1:0] axi_arid,
    output logic [  ADDR_W-1:0] axi_araddr,
    output logic [         7:0] axi_arlen,
    output logic                axi_arvalid,
    input  logic                axi_arready,

    // Read data
    input  logic [  AXI_ID_W-1:0] axi_rid,
    input  logic [AXI_DATA_W-1:0] axi_rdata,
    input  logic [           1:0] axi_rresp,
    input  logic                  axi_rlast,
    input  logic                  axi_rvalid,
    output logic                  axi_rready,

    // Descriptor fetch
    input  msv_desc_req_t cmd_dma_desc_req,
    input  logic          cmd_dma_desc_req_valid,
    output logic          dma_cmd_desc_req_ready,
    output msv_desc_rsp_t dma_cmd_desc_rsp,
    output logic          dma_cmd_desc_rsp_valid,

    // Channel bursts from the prefetch queue
    input  logic                          pfq_rd_valid,
    input  logic           [  ADDR_W-1:0] pfq_rd_addr,
    input  logic           [         7:0] pfq_rd_len,
    input  msv_dma_rinfo_t                pfq_rd_info,
    output logic                          rd_pfq_grant,
    output logic                          rd_pfq_done_valid,
    output logic           [PF_IDX_W-1:0] rd_pfq_done_entry,
    output logic                          rd_pfq_done_error,

    // Channel buffer write
    output logic                   dma_chbuf_wr_valid,
    output logic [CHBUF_ROW_W-1:0] dma_chbuf_wr_row,
    output logic [ ROW_PART_W-1:0] dma_chbuf_wr_part,
    output logic [ AXI_DATA_W-1:0] dma_chbuf_wr_data,

    // Bus errors
    output logic        rd_buserr_valid,
    output msv_buserr_t rd_buserr
);

  localparam int unsigned INFO_W = $bits(msv_dma_rinfo_t);
  localparam int unsigned FIFO_COUNT_W = $clog2(AXI_MAX_READS + 1);
  localparam logic [7:0] DESC_LEN = 8'd1;

  logic                               intake_on;

  // Descriptor request buffer
  logic                               desc_buf_valid;
  msv_desc_req_t                      desc_buf;
  logic                               desc_take;
  logic                               desc_grant;

  // AR arbitration
  logic                               ar_load;
  logic                               ar_free;
  logic                               last_grant_desc;
  logic           [OUTSTANDING_W-1:0] reads_inflight;
  logic                               read_room;
  logic                               r_fire;
  logic                               r_last_fire;

  // Per-ID bookkeeping
  logic           [ADDR_W+RING_W-1:0] desc_head;
  logic                               desc_ring_empty;
  logic                               desc_ring_full;
  /* verilator lint_off UNUSEDSIGNAL */  // levels are not needed, only full and empty
  logic           [ FIFO_COUNT_W-1:0] desc_ring_count;
  msv_dma_rinfo_t                     chan_info_head;
  logic           [ADDR_W+INFO_W-1:0] chan_info_bits;
  logic                               chan_info_empty;
  logic                               chan_info_full;
  logic           [ FIFO_COUNT_W-1:0] chan_info_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Read data state
  logic                               desc_beat;
  logic           [   AXI_DATA_W-1:0] desc_low_data;
  logic                               desc_error;
  logic           [   ROW_PART_W-1:0] chan_beat;
  logic                               chan_error;
  logic                               r_desc;
  logic                               r_chan;

  assign ar_free   = !axi_arvalid || axi_arready;
  assign read_room = reads_inflight < OUTSTANDING_W'(AXI_MAX_READS);

  // Intake closed in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_on <= 1'b0;
    end else begin
      intake_on <= 1'b1;
    end
  end

  // Descriptor intake
  assign dma_cmd_desc_req_ready = intake_on && !desc_buf_valid;
  assign desc_take = cmd_dma_desc_req_valid && dma_cmd_desc_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_buf_valid <= 1'b0;
    end else if (desc_take) begin
      desc_buf_valid <= 1'b1;
    end else if (desc_grant) begin
      desc_buf_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_take) desc_buf <= cmd_dma_desc_req;
  end

  // Round-robin between descriptors and channel rows
  always_comb begin
    desc_grant   = 1'b0;
    rd_pfq_grant = 1'b0;
    if (ar_free && read_room) begin
      if (desc_buf_valid && !desc_ring_full && (!pfq_rd_valid || chan_info_full || !last_grant_desc)) begin
        desc_grant = 1'b1;
      end else if (pfq_rd_valid && !chan_info_full) begin
        rd_pfq_grant = 1'b1;
      end
    end
  end
  assign ar_load = desc_grant || rd_pfq_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_arvalid     <= 1'b0;
      last_grant_desc <= 1'b0;
    end else begin
      if (ar_load) begin
        axi_arvalid     <= 1'b1;
        last_grant_desc <= desc_grant;
      end else if (axi_arready) begin
        axi_arvalid <= 1'b0;
      end
    end
  end

  // AR payload, reset so that the port is known from reset on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_arid   <= '0;
      axi_araddr <= '0;
      axi_arlen  <= '0;
    end else if (ar_load) begin
      axi_arid   <= desc_grant ? ID_DESC : ID_CHAN;
      axi_araddr <= desc_grant ? desc_buf.addr : pfq_rd_addr;
      axi_arlen  <= desc_grant ? DESC_LEN : pfq_rd_len;
    end
  end

  // Bursts in flight, counted from AR load to the last beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_inflight <= '0;
    end else if (ar_load != r_last_fire) begin
      reads_inflight <= ar_load ? reads_inflight + OUTSTANDING_W'(1)
                                : reads_inflight - OUTSTANDING_W'(1);
    end
  end

  msv_dma_fifo #(
      .WIDTH(ADDR_W + RING_W),
      .DEPTH(AXI_MAX_READS)
  ) u_desc_ring_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(desc_grant),
      .push_data ({desc_buf.addr, desc_buf.ring}),
      .pop_valid (r_desc && axi_rlast),
      .head_data (desc_head),
      .empty     (desc_ring_empty),
      .full      (desc_ring_full),
      .count     (desc_ring_count)
  );

  msv_dma_fifo #(
      .WIDTH(ADDR_W + INFO_W),
      .DEPTH(AXI_MAX_READS)
  ) u_chan_info_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rd_pfq_grant),
      .push_data ({pfq_rd_addr, pfq_rd_info}),
      .pop_valid (r_chan && axi_rlast),
      .head_data (chan_info_bits),
      .empty     (chan_info_empty),
      .full      (chan_info_full),
      .count     (chan_info_count)
  );
  assign chan_info_head = msv_dma_rinfo_t'(chan_info_bits[INFO_W-1:0]);

  // Read data routing by ID
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_rready <= 1'b0;
    end else begin
      axi_rready <= 1'b1;
    end
  end

  assign r_fire = axi_rvalid && axi_rready;
  assign r_last_fire = r_fire && axi_rlast;
  assign r_desc = r_fire && (axi_rid == ID_DESC) && !desc_ring_empty;
  assign r_chan = r_fire && (axi_rid == ID_CHAN) && !chan_info_empty;

  // Descriptor beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_beat              <= 1'b0;
      desc_error             <= 1'b0;
      dma_cmd_desc_rsp_valid <= 1'b0;
    end else begin
      dma_cmd_desc_rsp_valid <= r_desc && axi_rlast;
      if (r_desc) begin
        desc_beat  <= !axi_rlast;
        desc_error <= axi_rlast ? 1'b0 : (desc_error || (axi_rresp != RESP_OKAY));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_desc && !axi_rlast) desc_low_data <= axi_rdata;
    if (r_desc && axi_rlast) begin
      dma_cmd_desc_rsp.ring      <= desc_head[RING_W-1:0];
      dma_cmd_desc_rsp.bus_error <= desc_error || (axi_rresp != RESP_OKAY) || !desc_beat;
      dma_cmd_desc_rsp.desc      <= msv_desc_t'({axi_rdata, desc_low_data});
    end
  end

  // Channel beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_beat          <= '0;
      chan_error         <= 1'b0;
      dma_chbuf_wr_valid <= 1'b0;
      rd_pfq_done_valid  <= 1'b0;
    end else begin
      dma_chbuf_wr_valid <= r_chan && (axi_rresp == RESP_OKAY);
      rd_pfq_done_valid  <= r_chan && axi_rlast;
      if (r_chan) begin
        chan_beat  <= axi_rlast ? '0 : chan_beat + ROW_PART_W'(1);
        chan_error <= axi_rlast ? 1'b0 : (chan_error || (axi_rresp != RESP_OKAY));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_chan) begin
      dma_chbuf_wr_row  <= chan_info_head.row;
      dma_chbuf_wr_part <= chan_info_head.part + chan_beat;
      dma_chbuf_wr_data <= axi_rdata;
      rd_pfq_done_entry <= chan_info_head.entry;
      rd_pfq_done_error <= chan_error || (axi_rresp != RESP_OKAY);
    end
  end

  // Bus errors, first failing beat of each burst
  logic desc_first_error;
  logic chan_first_error;

  assign desc_first_error = r_desc && (axi_rresp != RESP_OKAY) && !desc_error;
  assign chan_first_error = r_chan && (axi_rresp != RESP_OKAY) && !chan_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_buserr_valid <= 1'b0;
    end else begin
      rd_buserr_valid <= desc_first_error || chan_first_error;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_first_error) begin
      rd_buserr.addr   <= desc_head[ADDR_W+RING_W-1:RING_W];
      rd_buserr.source <= BUSERR_SRC_DESC;
      rd_buserr.ring   <= desc_head[RING_W-1:0];
      rd_buserr.resp   <= axi_rresp;
    end else if (chan_first_error) begin
      rd_buserr.addr   <= chan_info_bits[ADDR_W+INFO_W-1:INFO_W];
      rd_buserr.source <= BUSERR_SRC_CHANNEL;
      rd_buserr.ring   <= chan_info_head.ring;
      rd_buserr.resp   <= axi_rresp;
    end
  end

endmodule
