// AXI4 master of the block. Reads fetch descriptors and prefetch channel rows into the channel
// buffer, writes drain the export buffers and post completion records. The read side and the
// write side run independently, each a burst per cycle at most, and neither waits for a
// response before issuing the next burst.
module msv_dma
  import msv_pkg::*;
  import msv_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4 write address
    output logic [AXI_ID_W-1:0] axi_awid,
    output logic [  ADDR_W-1:0] axi_awaddr,
    output logic [         7:0] axi_awlen,
    output logic [         2:0] axi_awsize,
    output logic [         1:0] axi_awburst,
    output logic                axi_awlock,
    output logic [         3:0] axi_awcache,
    output logic [         2:0] axi_awprot,
    output logic [         3:0] axi_awqos,
    output logic                axi_awvalid,
    input  logic                axi_awready,

    // AXI4 write data
    output logic [AXI_DATA_W-1:0] axi_wdata,
    output logic [AXI_STRB_W-1:0] axi_wstrb,
    output logic                  axi_wlast,
    output logic                  axi_wvalid,
    input  logic                  axi_wready,

    // AXI4 write response
    /* verilator lint_off UNUSEDSIGNAL */  // every write uses one ID, responses match in order
    input  logic [AXI_ID_W-1:0] axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [         1:0] axi_bresp,
    input  logic                axi_bvalid,
    output logic                axi_bready,

    // AXI4 read address
    output logic [AXI_ID_W-1:0] axi_arid,
    output logic [  ADDR_W-1:0] axi_araddr,
    output logic [         7:0] axi_arlen,
    output logic [         2:0] axi_arsize,
    output logic [         1:0] axi_arburst,
    output logic                axi_arlock,
    output logic [         3:0] axi_arcache,
    output logic [         2:0] axi_arprot,
    output logic [         3:0] axi_arqos,
    output logic                axi_arvalid,
    input  logic                axi_arready,

    // AXI4 read data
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

    // Channel prefetch
    input  msv_pf_req_t              cmd_dma_pf_req,
    input  logic                     cmd_dma_pf_req_valid,
    output logic                     dma_cmd_pf_req_ready,
    input  logic                     cmd_dma_pf_cancel_valid,
    input  logic        [SLOT_W-1:0] cmd_dma_pf_cancel_slot,
    output msv_pf_rsp_t              dma_cmd_pf_rsp,
    output logic                     dma_cmd_pf_rsp_valid,

    // Exports
    input  msv_exp_req_t                cmd_dma_exp_req,
    input  logic                        cmd_dma_exp_req_valid,
    output logic                        dma_cmd_exp_req_ready,
    input  logic         [WR_BANKS-1:0] cmd_dma_exp_abort_banks,
    output msv_exp_rsp_t                dma_cmd_exp_rsp,
    output logic                        dma_cmd_exp_rsp_valid,

    // Records
    input  msv_rec_req_t cmd_dma_rec_req,
    input  logic         cmd_dma_rec_req_valid,
    output logic         dma_cmd_rec_req_ready,
    output msv_rec_rsp_t dma_cmd_rec_rsp,
    output logic         dma_cmd_rec_rsp_valid,

    // Channel buffer write
    output logic                   dma_chbuf_wr_valid,
    output logic [CHBUF_ROW_W-1:0] dma_chbuf_wr_row,
    output logic [ ROW_PART_W-1:0] dma_chbuf_wr_part,
    output logic [ AXI_DATA_W-1:0] dma_chbuf_wr_data,

    // Export buffer read
    output logic                         dma_xbuf_rd_valid,
    output msv_export_e                  dma_xbuf_rd_kind,
    output logic                         dma_xbuf_rd_bank,
    output logic        [   XBEAT_W-1:0] dma_xbuf_rd_beat,
    input  logic        [AXI_DATA_W-1:0] xgram_dma_rd_data,
    input  logic        [AXI_DATA_W-1:0] xsv_dma_rd_data,
    input  logic        [AXI_DATA_W-1:0] xu_dma_rd_data,

    // Bus errors, one report port per direction
    output logic        dma_cmd_rd_buserr_valid,
    output msv_buserr_t dma_cmd_rd_buserr,
    output logic        dma_cmd_wr_buserr_valid,
    output msv_buserr_t dma_cmd_wr_buserr
);

  // Fixed burst attributes
  localparam logic [2:0] AXSIZE_32B = 3'd5;
  localparam logic [1:0] AXBURST_INCR = 2'b01;
  localparam logic [3:0] AXCACHE_MODIFIABLE = 4'b0011;

  logic                               pfq_rd_valid;
  logic            [      ADDR_W-1:0] pfq_rd_addr;
  logic            [             7:0] pfq_rd_len;
  msv_dma_rinfo_t                     pfq_rd_info;
  logic                               rd_pfq_grant;
  logic                               rd_pfq_done_valid;
  logic            [    PF_IDX_W-1:0] rd_pfq_done_entry;
  logic                               rd_pfq_done_error;

  logic                               wr_wsched_room;
  logic                               wsched_wr_valid;
  msv_dma_wburst_t                    wsched_wr_burst;
  logic            [AXI_DATA_W*2-1:0] wsched_wr_record;
  logic            [ EXP_ENTRIES-1:0] wsched_wr_stop;
  logic                               wr_wsched_record_sent;
  logic                               wr_wsched_done_valid;
  logic            [   EXP_IDX_W-1:0] wr_wsched_done_entry;
  logic                               wr_wsched_done_error;

  assign axi_awid = ID_WRITE;
  assign axi_awsize = AXSIZE_32B;
  assign axi_awburst = AXBURST_INCR;
  assign axi_awlock = 1'b0;
  assign axi_awcache = AXCACHE_MODIFIABLE;
  assign axi_awprot = 3'b000;
  assign axi_awqos = 4'd0;
  assign axi_arsize = AXSIZE_32B;
  assign axi_arburst = AXBURST_INCR;
  assign axi_arlock = 1'b0;
  assign axi_arcache = AXCACHE_MODIFIABLE;
  assign axi_arprot = 3'b000;
  assign axi_arqos = 4'd0;

  // Channel prefetch queue
  msv_dma_pfq u_pfq (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cmd_dma_pf_req         (cmd_dma_pf_req),
      .cmd_dma_pf_req_valid   (cmd_dma_pf_req_valid),
      .dma_cmd_pf_req_ready   (dma_cmd_pf_req_ready),
      .cmd_dma_pf_cancel_valid(cmd_dma_pf_cancel_valid),
      .cmd_dma_pf_cancel_slot (cmd_dma_pf_cancel_slot),
      .dma_cmd_pf_rsp         (dma_cmd_pf_rsp),
      .dma_cmd_pf_rsp_valid   (dma_cmd_pf_rsp_valid),
      .pfq_rd_valid           (pfq_rd_valid),
      .pfq_rd_addr            (pfq_rd_addr),
      .pfq_rd_len             (pfq_rd_len),
      .pfq_rd_info            (pfq_rd_info),
      .rd_pfq_grant           (rd_pfq_grant),
      .rd_pfq_done_valid      (rd_pfq_done_valid),
      .rd_pfq_done_entry      (rd_pfq_done_entry),
      .rd_pfq_done_error      (rd_pfq_done_error)
  );

  // Read side
  msv_dma_rd u_rd (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .axi_arid              (axi_arid),
      .axi_araddr            (axi_araddr),
      .axi_arlen             (axi_arlen),
      .axi_arvalid           (axi_arvalid),
      .axi_arready           (axi_arready),
      .axi_rid               (axi_rid),
      .axi_rdata             (axi_rdata),
      .axi_rresp             (axi_rresp),
      .axi_rlast             (axi_rlast),
      .axi_rvalid            (axi_rvalid),
      .axi_rready            (axi_rready),
      .cmd_dma_desc_req      (cmd_dma_desc_req),
      .cmd_dma_desc_req_valid(cmd_dma_desc_req_valid),
      .dma_cmd_desc_req_ready(dma_cmd_desc_req_ready),
      .dma_cmd_desc_rsp      (dma_cmd_desc_rsp),
      .dma_cmd_desc_rsp_valid(dma_cmd_desc_rsp_valid),
      .pfq_rd_valid          (pfq_rd_valid),
      .pfq_rd_addr           (pfq_rd_addr),
      .pfq_rd_len            (pfq_rd_len),
      .pfq_rd_info           (pfq_rd_info),
      .rd_pfq_grant          (rd_pfq_grant),
      .rd_pfq_done_valid     (rd_pfq_done_valid),
      .rd_pfq_done_entry     (rd_pfq_done_entry),
      .rd_pfq_done_error     (rd_pfq_done_error),
      .dma_chbuf_wr_valid    (dma_chbuf_wr_valid),
      .dma_chbuf_wr_row      (dma_chbuf_wr_row),
      .dma_chbuf_wr_part     (dma_chbuf_wr_part),
      .dma_chbuf_wr_data     (dma_chbuf_wr_data),
      .rd_buserr_valid       (dma_cmd_rd_buserr_valid),
      .rd_buserr             (dma_cmd_rd_buserr)
  );

  // Write scheduling
  msv_dma_wsched u_wsched (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cmd_dma_exp_req      (cmd_dma_exp_req),
      .cmd_dma_exp_req_valid(cmd_dma_exp_req_valid),
      .dma_cmd_exp_req_ready(dma_cmd_exp_req_ready),
      .exp_abort_banks      (cmd_dma_exp_abort_banks),
      .dma_cmd_exp_rsp      (dma_cmd_exp_rsp),
      .dma_cmd_exp_rsp_valid(dma_cmd_exp_rsp_valid),
      .cmd_dma_rec_req      (cmd_dma_rec_req),
      .cmd_dma_rec_req_valid(cmd_dma_rec_req_valid),
      .dma_cmd_rec_req_ready(dma_cmd_rec_req_ready),
      .wr_wsched_room       (wr_wsched_room),
      .wsched_wr_valid      (wsched_wr_valid),
      .wsched_wr_burst      (wsched_wr_burst),
      .wsched_wr_record     (wsched_wr_record),
      .wsched_wr_stop       (wsched_wr_stop),
      .wr_wsched_record_sent(wr_wsched_record_sent),
      .wr_wsched_done_valid (wr_wsched_done_valid),
      .wr_wsched_done_entry (wr_wsched_done_entry),
      .wr_wsched_done_error (wr_wsched_done_error),
      .wr_wsched_record_done(dma_cmd_rec_rsp_valid)
  );

  // Write side
  msv_dma_wr u_wr (
      .clk                  (clk),
      .rst_n                (rst_n),
      .axi_awaddr           (axi_awaddr),
      .axi_awlen            (axi_awlen),
      .axi_awvalid          (axi_awvalid),
      .axi_awready          (axi_awready),
      .axi_wdata            (axi_wdata),
      .axi_wstrb            (axi_wstrb),
      .axi_wlast            (axi_wlast),
      .axi_wvalid           (axi_wvalid),
      .axi_wready           (axi_wready),
      .axi_bresp            (axi_bresp),
      .axi_bvalid           (axi_bvalid),
      .axi_bready           (axi_bready),
      .wr_wsched_room       (wr_wsched_room),
      .wsched_wr_valid      (wsched_wr_valid),
      .wsched_wr_burst      (wsched_wr_burst),
      .wsched_wr_record     (wsched_wr_record),
      .wsched_wr_stop       (wsched_wr_stop),
      .wr_wsched_record_sent(wr_wsched_record_sent),
      .wr_wsched_done_valid (wr_wsched_done_valid),
      .wr_wsched_done_entry (wr_wsched_done_entry),
      .wr_wsched_done_error (wr_wsched_done_error),
      .dma_cmd_rec_rsp      (dma_cmd_rec_rsp),
      .dma_cmd_rec_rsp_valid(dma_cmd_rec_rsp_valid),
      .dma_xbuf_rd_valid    (dma_xbuf_rd_valid),
      .dma_xbuf_rd_kind     (dma_xbuf_rd_kind),
      .dma_xbuf_rd_bank     (dma_xbuf_rd_bank),
      .dma_xbuf_rd_beat     (dma_xbuf_rd_beat),
      .xgram_dma_rd_data    (xgram_dma_rd_data),
      .xsv_dma_rd_data      (xsv_dma_rd_data),
      .xu_dma_rd_data       (xu_dma_rd_data),
      .wr_buserr_valid      (dma_cmd_wr_buserr_valid),
      .wr_buserr            (dma_cmd_wr_buserr)
  );

endmodule
