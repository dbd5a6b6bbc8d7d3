// msv_dma and msv_xbuf unit testbench
module tb_dma;
  import msv_pkg::*;

  typedef longint unsigned addr_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // AXI4
  logic [AXI_ID_W-1:0] axi_awid;
  logic [ADDR_W-1:0] axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic axi_awlock;
  logic [3:0] axi_awcache;
  logic [2:0] axi_awprot;
  logic [3:0] axi_awqos;
  logic axi_awvalid;
  logic axi_awready;
  logic [AXI_DATA_W-1:0] axi_wdata;
  logic [AXI_STRB_W-1:0] axi_wstrb;
  logic axi_wlast;
  logic axi_wvalid;
  logic axi_wready;
  logic [AXI_ID_W-1:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_bvalid;
  logic axi_bready;
  logic [AXI_ID_W-1:0] axi_arid;
  logic [ADDR_W-1:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic axi_arlock;
  logic [3:0] axi_arcache;
  logic [2:0] axi_arprot;
  logic [3:0] axi_arqos;
  logic axi_arvalid;
  logic axi_arready;
  logic [AXI_ID_W-1:0] axi_rid;
  logic [AXI_DATA_W-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic axi_rvalid;
  logic axi_rready;

  // msv_cmd side
  msv_desc_req_t desc_req;
  logic desc_req_valid = 1'b0;
  logic desc_req_ready;
  msv_desc_rsp_t desc_rsp;
  logic desc_rsp_valid;
  msv_pf_req_t pf_req;
  logic pf_req_valid = 1'b0;
  logic pf_req_ready;
  logic pf_cancel_valid = 1'b0;
  logic [SLOT_W-1:0] pf_cancel_slot;
  msv_pf_rsp_t pf_rsp;
  logic pf_rsp_valid;
  msv_exp_req_t exp_req;
  logic exp_req_valid = 1'b0;
  logic exp_req_ready;
  logic [msv_dma_pkg::WR_BANKS-1:0] exp_abort_banks = '0;
  msv_exp_rsp_t exp_rsp;
  logic exp_rsp_valid;
  msv_rec_req_t rec_req;
  logic rec_req_valid = 1'b0;
  logic rec_req_ready;
  msv_rec_rsp_t rec_rsp;
  logic rec_rsp_valid;

  // Buffers
  logic chbuf_wr_valid;
  logic [CHBUF_ROW_W-1:0] chbuf_wr_row;
  logic [ROW_PART_W-1:0] chbuf_wr_part;
  logic [AXI_DATA_W-1:0] chbuf_wr_data;
  logic xbuf_rd_valid;
  msv_export_e xbuf_rd_kind;
  logic xbuf_rd_bank;
  logic [XBEAT_W-1:0] xbuf_rd_beat;
  logic [AXI_DATA_W-1:0] xgram_rd_data;
  logic [AXI_DATA_W-1:0] xsv_rd_data;
  logic [AXI_DATA_W-1:0] xu_rd_data;
  logic xwr_valid[3];
  logic xwr_bank;
  logic [15:0] xwr_addr;
  logic [63:0] xwr_data;
  logic rd_buserr_valid;
  msv_buserr_t rd_buserr;
  logic wr_buserr_valid;
  msv_buserr_t wr_buserr;

  msv_dma u_dma (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .axi_awid               (axi_awid),
      .axi_awaddr             (axi_awaddr),
      .axi_awlen              (axi_awlen),
      .axi_awsize             (axi_awsize),
      .axi_awburst            (axi_awburst),
      .axi_awlock             (axi_awlock),
      .axi_awcache            (axi_awcache),
      .axi_awprot             (axi_awprot),
      .axi_awqos              (axi_awqos),
      .axi_awvalid            (axi_awvalid),
      .axi_awready            (axi_awready),
      .axi_wdata              (axi_wdata),
      .axi_wstrb              (axi_wstrb),
      .axi_wlast              (axi_wlast),
      .axi_wvalid             (axi_wvalid),
      .axi_wready             (axi_wready),
      .axi_bid                (axi_bid),
      .axi_bresp              (axi_bresp),
      .axi_bvalid             (axi_bvalid),
      .axi_bready             (axi_bready),
      .axi_arid               (axi_arid),
      .axi_araddr             (axi_araddr),
      .axi_arlen              (axi_arlen),
      .axi_arsize             (axi_arsize),
      .axi_arburst            (axi_arburst),
      .axi_arlock             (axi_arlock),
      .axi_arcache            (axi_arcache),
      .axi_arprot             (axi_arprot),
      .axi_arqos              (axi_arqos),
      .axi_arvalid            (axi_arvalid),
      .axi_arready            (axi_arready),
      .axi_rid                (axi_rid),
      .axi_rdata              (axi_rdata),
      .axi_rresp              (axi_rresp),
      .axi_rlast              (axi_rlast),
      .axi_rvalid             (axi_rvalid),
      .axi_rready             (axi_rready),
      .cmd_dma_desc_req       (desc_req),
      .cmd_dma_desc_req_valid (desc_req_valid),
      .dma_cmd_desc_req_ready (desc_req_ready),
      .dma_cmd_desc_rsp       (desc_rsp),
      .dma_cmd_desc_rsp_valid (desc_rsp_valid),
      .cmd_dma_pf_req         (pf_req),
      .cmd_dma_pf_req_valid   (pf_req_valid),
      .dma_cmd_pf_req_ready   (pf_req_ready),
      .cmd_dma_pf_cancel_valid(pf_cancel_valid),
      .cmd_dma_pf_cancel_slot (pf_cancel_slot),
      .dma_cmd_pf_rsp         (pf_rsp),
      .dma_cmd_pf_rsp_valid   (pf_rsp_valid),
      .cmd_dma_exp_req        (exp_req),
      .cmd_dma_exp_req_valid  (exp_req_valid),
      .dma_cmd_exp_req_ready  (exp_req_ready),
      .cmd_dma_exp_abort_banks(exp_abort_banks),
      .dma_cmd_exp_rsp        (exp_rsp),
      .dma_cmd_exp_rsp_valid  (exp_rsp_valid),
      .cmd_dma_rec_req        (rec_req),
      .cmd_dma_rec_req_valid  (rec_req_valid),
      .dma_cmd_rec_req_ready  (rec_req_ready),
      .dma_cmd_rec_rsp        (rec_rsp),
      .dma_cmd_rec_rsp_valid  (rec_rsp_valid),
      .dma_chbuf_wr_valid     (chbuf_wr_valid),
      .dma_chbuf_wr_row       (chbuf_wr_row),
      .dma_chbuf_wr_part      (chbuf_wr_part),
      .dma_chbuf_wr_data      (chbuf_wr_data),
      .dma_xbuf_rd_valid      (xbuf_rd_valid),
      .dma_xbuf_rd_kind       (xbuf_rd_kind),
      .dma_xbuf_rd_bank       (xbuf_rd_bank),
      .dma_xbuf_rd_beat       (xbuf_rd_beat),
      .xgram_dma_rd_data      (xgram_rd_data),
      .xsv_dma_rd_data        (xsv_rd_data),
      .xu_dma_rd_data         (xu_rd_data),
      .dma_cmd_rd_buserr_valid(rd_buserr_valid),
      .dma_cmd_rd_buserr      (rd_buserr),
      .dma_cmd_wr_buserr_valid(wr_buserr_valid),
      .dma_cmd_wr_buserr      (wr_buserr)
  );

  // Export buffers connected as in msv_top
  msv_xbuf #(
      .WORDS(GRAM_WORDS)
  ) u_xbuf_gram (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(xwr_valid[0]),
      .wr_bank (xwr_bank),
      .wr_addr (xwr_addr[$clog2(GRAM_WORDS)-1:0]),
      .wr_data (xwr_data),
      .rd_valid(xbuf_rd_valid && (xbuf_rd_kind == EXPORT_GRAM)),
      .rd_bank (xbuf_rd_bank),
      .rd_beat (xbuf_rd_beat[$clog2((GRAM_WORDS+3)/4)-1:0]),
      .rd_data (xgram_rd_data)
  );

  msv_xbuf #(
      .WORDS(SV_WORDS)
  ) u_xbuf_sv (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(xwr_valid[1]),
      .wr_bank (xwr_bank),
      .wr_addr (xwr_addr[$clog2(SV_WORDS)-1:0]),
      .wr_data (xwr_data),
      .rd_valid(xbuf_rd_valid && (xbuf_rd_kind == EXPORT_SV)),
      .rd_bank (xbuf_rd_bank),
      .rd_beat (xbuf_rd_beat[$clog2((SV_WORDS+3)/4)-1:0]),
      .rd_data (xsv_rd_data)
  );

  msv_xbuf #(
      .WORDS(U_WORDS)
  ) u_xbuf_u (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(xwr_valid[2]),
      .wr_bank (xwr_bank),
      .wr_addr (xwr_addr[$clog2(U_WORDS)-1:0]),
      .wr_data (xwr_data),
      .rd_valid(xbuf_rd_valid && (xbuf_rd_kind == EXPORT_U)),
      .rd_bank (xbuf_rd_bank),
      .rd_beat (xbuf_rd_beat[$clog2((U_WORDS+3)/4)-1:0]),
      .rd_data (xu_rd_data)
  );

  dma_tb_mem u_mem (
      .clk        (clk),
      .rst_n      (rst_n),
      .axi_awid   (axi_awid),
      .axi_awaddr (axi_awaddr),
      .axi_awlen  (axi_awlen),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata  (axi_wdata),
      .axi_wstrb  (axi_wstrb),
      .axi_wlast  (axi_wlast),
      .axi_wvalid (axi_wvalid),
      .axi_wready (axi_wready),
      .axi_bid    (axi_bid),
      .axi_bresp  (axi_bresp),
      .axi_bvalid (axi_bvalid),
      .axi_bready (axi_bready),
      .axi_arid   (axi_arid),
      .axi_araddr (axi_araddr),
      .axi_arlen  (axi_arlen),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_rid    (axi_rid),
      .axi_rdata  (axi_rdata),
      .axi_rresp  (axi_rresp),
      .axi_rlast  (axi_rlast),
      .axi_rvalid (axi_rvalid),
      .axi_rready (axi_rready)
  );

  `include "tb_dma_tests.svh"

endmodule
