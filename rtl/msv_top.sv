// Massa-SVD top level.
// Jobs arrive as descriptors through msv_cmd, their channels land in msv_chbuf through
// msv_dma, and the five compute stages run them as a pipeline started by msv_cmd on the
// release cycle. Each stage hands the job to the next with a start pulse and a job context,
// and the exports are drained by msv_dma from the three export buffers.
module msv_top
  import msv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic [  APB_ADDR_W-1:0] apb_paddr,
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic [  APB_DATA_W-1:0] apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] apb_pstrb,
    input  logic [             2:0] apb_pprot,
    output logic [  APB_DATA_W-1:0] apb_prdata,
    output logic                    apb_pready,
    output logic                    apb_pslverr,

    // AXI4 master, write address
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

    // AXI4 master, write data
    output logic [AXI_DATA_W-1:0] axi_wdata,
    output logic [AXI_STRB_W-1:0] axi_wstrb,
    output logic                  axi_wlast,
    output logic                  axi_wvalid,
    input  logic                  axi_wready,

    // AXI4 master, write response
    input  logic [AXI_ID_W-1:0] axi_bid,
    input  logic [         1:0] axi_bresp,
    input  logic                axi_bvalid,
    output logic                axi_bready,

    // AXI4 master, read address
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

    // AXI4 master, read data
    input  logic [  AXI_ID_W-1:0] axi_rid,
    input  logic [AXI_DATA_W-1:0] axi_rdata,
    input  logic [           1:0] axi_rresp,
    input  logic                  axi_rlast,
    input  logic                  axi_rvalid,
    output logic                  axi_rready,

    // Time
    input logic [CYCLE_W-1:0] timebase,
    input logic               slot_strobe,

    output logic irq
);

  // Supported builds
  if (!((K_MAX == 4) || (K_MAX == 8) || (K_MAX == 16) || (K_MAX == 32))
      || !((M_MAX == 32) || (M_MAX == 64) || (M_MAX == 128))) begin : g_build_check
    $fatal(1, "msv_top: K_MAX %0d, M_MAX %0d is not a supported build", K_MAX, M_MAX);
  end

  logic                                           rst_n_sync;

  // Control plane
  msv_ctrl_pkg::msv_regs_cfg_t                    regs_cmd_cfg;
  msv_ctrl_pkg::msv_cmd_stat_t                    cmd_regs_stat;

  msv_desc_req_t                                  cmd_dma_desc_req;
  logic                                           cmd_dma_desc_req_valid;
  logic                                           dma_cmd_desc_req_ready;
  msv_desc_rsp_t                                  dma_cmd_desc_rsp;
  logic                                           dma_cmd_desc_rsp_valid;

  msv_pf_req_t                                    cmd_dma_pf_req;
  logic                                           cmd_dma_pf_req_valid;
  logic                                           dma_cmd_pf_req_ready;
  logic                                           cmd_dma_pf_cancel_valid;
  logic                        [      SLOT_W-1:0] cmd_dma_pf_cancel_slot;
  msv_pf_rsp_t                                    dma_cmd_pf_rsp;
  logic                                           dma_cmd_pf_rsp_valid;

  msv_exp_req_t                                   cmd_dma_exp_req;
  logic                                           cmd_dma_exp_req_valid;
  logic                                           dma_cmd_exp_req_ready;
  logic                        [EXPORT_BANKS-1:0] cmd_dma_exp_abort_banks;
  msv_exp_rsp_t                                   dma_cmd_exp_rsp;
  logic                                           dma_cmd_exp_rsp_valid;

  msv_rec_req_t                                   cmd_dma_rec_req;
  logic                                           cmd_dma_rec_req_valid;
  logic                                           dma_cmd_rec_req_ready;
  msv_rec_rsp_t                                   dma_cmd_rec_rsp;
  logic                                           dma_cmd_rec_rsp_valid;
  logic                                           dma_cmd_rd_buserr_valid;
  msv_buserr_t                                    dma_cmd_rd_buserr;
  logic                                           dma_cmd_wr_buserr_valid;
  msv_buserr_t                                    dma_cmd_wr_buserr;

  // Channel buffer ports
  logic                                           dma_chbuf_wr_valid;
  logic                        [ CHBUF_ROW_W-1:0] dma_chbuf_wr_row;
  logic                        [  ROW_PART_W-1:0] dma_chbuf_wr_part;
  logic                        [  AXI_DATA_W-1:0] dma_chbuf_wr_data;
  logic                                           gram_chbuf_rd_valid;
  logic                        [ CHBUF_ROW_W-1:0] gram_chbuf_rd_row;
  msv_h_row_t                                     chbuf_gram_rd_data;
  logic                                           ub_chbuf_rd_valid;
  logic                        [ CHBUF_ROW_W-1:0] ub_chbuf_rd_row;
  msv_h_row_t                                     chbuf_ub_rd_data;

  // Stage hand-offs
  logic                                           cmd_gram_start;
  msv_job_t                                       cmd_gram_job;
  logic                                           gram_hh_start;
  msv_job_t                                       gram_hh_job;
  logic                                           hh_dc_start;
  msv_job_t                                       hh_dc_job;
  logic                                           dc_back_start;
  msv_job_t                                       dc_back_job;
  logic                                           back_ub_start;
  msv_job_t                                       back_ub_job;
  logic                                           ub_cmd_done;
  msv_job_t                                       ub_cmd_job;

  // Gram to Householder buffer
  logic                                           gram_hh_wr_valid;
  logic                                           gram_hh_wr_bank;
  logic                        [      KIDX_W-1:0] gram_hh_wr_row;
  logic                        [      KIDX_W-1:0] gram_hh_wr_col;
  msv_cfp32_t                                     gram_hh_wr_data;

  // Householder to D&C tridiagonal buffer
  logic                                           hh_dc_wr_valid;
  logic                                           hh_dc_wr_bank;
  logic                                           hh_dc_wr_offdiag;
  logic                        [      KIDX_W-1:0] hh_dc_wr_index;
  msv_fp32_t                                      hh_dc_wr_data;

  // Reflector store
  logic                                           hh_refl_wr_valid;
  logic                        [             1:0] hh_refl_wr_slot;
  logic                        [ REFL_ADDR_W-1:0] hh_refl_wr_addr;
  msv_cfp32_t                                     hh_refl_wr_data;
  logic                                           back_refl_rd_valid;
  logic                        [             1:0] back_refl_rd_slot;
  logic                        [ REFL_ADDR_W-1:0] back_refl_rd_addr;
  msv_cfp32_t                                     refl_back_rd_data;

  // D&C output banks
  logic                                           back_dc_rd_valid;
  logic                                           back_dc_rd_engine;
  logic                                           back_dc_rd_bank;
  logic                                           back_dc_rd_lambda;
  logic                        [      KIDX_W-1:0] back_dc_rd_row;
  msv_fp32_row_t                                  dc_back_rd_data;

  // Back to U builder buffer
  logic                                           back_ub_wr_valid;
  logic                                           back_ub_wr_bank;
  logic                                           back_ub_wr_sigma;
  logic                        [      KIDX_W-1:0] back_ub_wr_row;
  logic                        [      KIDX_W-1:0] back_ub_wr_col;
  msv_cfp32_t                  [             3:0] back_ub_wr_data;
  logic                        [             3:0] back_ub_wr_word_en;

  // Export buffers
  logic                                           gram_xbuf_wr_valid;
  logic                                           gram_xbuf_wr_bank;
  logic                        [GRAM_XADDR_W-1:0] gram_xbuf_wr_addr;
  logic                        [            63:0] gram_xbuf_wr_data;
  logic                                           back_xbuf_wr_valid;
  logic                                           back_xbuf_wr_bank;
  logic                        [  SV_XADDR_W-1:0] back_xbuf_wr_addr;
  logic                        [  AXI_DATA_W-1:0] back_xbuf_wr_data;
  logic                        [             3:0] back_xbuf_wr_word_en;
  logic                                           ub_xbuf_wr_valid;
  logic                                           ub_xbuf_wr_bank;
  logic                        [   U_XADDR_W-1:0] ub_xbuf_wr_addr;
  logic                        [  AXI_DATA_W-1:0] ub_xbuf_wr_data;
  logic                        [             3:0] ub_xbuf_wr_word_en;

  logic                                           dma_xbuf_rd_valid;
  msv_export_e                                    dma_xbuf_rd_kind;
  logic                                           dma_xbuf_rd_bank;
  logic                        [     XBEAT_W-1:0] dma_xbuf_rd_beat;
  logic                        [  AXI_DATA_W-1:0] xgram_dma_rd_data;
  logic                        [  AXI_DATA_W-1:0] xsv_dma_rd_data;
  logic                        [  AXI_DATA_W-1:0] xu_dma_rd_data;

  // Reset
  msv_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_sync)
  );

  // Registers and interrupt
  msv_regs u_regs (
      .clk          (clk),
      .rst_n        (rst_n_sync),
      .apb_paddr    (apb_paddr),
      .apb_psel     (apb_psel),
      .apb_penable  (apb_penable),
      .apb_pwrite   (apb_pwrite),
      .apb_pwdata   (apb_pwdata),
      .apb_pstrb    (apb_pstrb),
      .apb_pprot    (apb_pprot),
      .apb_prdata   (apb_prdata),
      .apb_pready   (apb_pready),
      .apb_pslverr  (apb_pslverr),
      .regs_cmd_cfg (regs_cmd_cfg),
      .cmd_regs_stat(cmd_regs_stat),
      .irq          (irq)
  );

  // Job life cycle
  msv_cmd u_cmd (
      .clk                    (clk),
      .rst_n                  (rst_n_sync),
      .timebase               (timebase),
      .slot_strobe            (slot_strobe),
      .regs_cmd_cfg           (regs_cmd_cfg),
      .cmd_regs_stat          (cmd_regs_stat),
      .cmd_dma_desc_req       (cmd_dma_desc_req),
      .cmd_dma_desc_req_valid (cmd_dma_desc_req_valid),
      .dma_cmd_desc_req_ready (dma_cmd_desc_req_ready),
      .dma_cmd_desc_rsp       (dma_cmd_desc_rsp),
      .dma_cmd_desc_rsp_valid (dma_cmd_desc_rsp_valid),
      .cmd_dma_pf_req         (cmd_dma_pf_req),
      .cmd_dma_pf_req_valid   (cmd_dma_pf_req_valid),
      .dma_cmd_pf_req_ready   (dma_cmd_pf_req_ready),
      .cmd_dma_pf_cancel_valid(cmd_dma_pf_cancel_valid),
      .cmd_dma_pf_cancel_slot (cmd_dma_pf_cancel_slot),
      .dma_cmd_pf_rsp         (dma_cmd_pf_rsp),
      .dma_cmd_pf_rsp_valid   (dma_cmd_pf_rsp_valid),
      .cmd_dma_exp_req        (cmd_dma_exp_req),
      .cmd_dma_exp_req_valid  (cmd_dma_exp_req_valid),
      .dma_cmd_exp_req_ready  (dma_cmd_exp_req_ready),
      .cmd_dma_exp_abort_banks(cmd_dma_exp_abort_banks),
      .dma_cmd_exp_rsp        (dma_cmd_exp_rsp),
      .dma_cmd_exp_rsp_valid  (dma_cmd_exp_rsp_valid),
      .cmd_dma_rec_req        (cmd_dma_rec_req),
      .cmd_dma_rec_req_valid  (cmd_dma_rec_req_valid),
      .dma_cmd_rec_req_ready  (dma_cmd_rec_req_ready),
      .dma_cmd_rec_rsp        (dma_cmd_rec_rsp),
      .dma_cmd_rec_rsp_valid  (dma_cmd_rec_rsp_valid),
      .dma_cmd_rd_buserr_valid(dma_cmd_rd_buserr_valid),
      .dma_cmd_rd_buserr      (dma_cmd_rd_buserr),
      .dma_cmd_wr_buserr_valid(dma_cmd_wr_buserr_valid),
      .dma_cmd_wr_buserr      (dma_cmd_wr_buserr),
      .cmd_gram_start         (cmd_gram_start),
      .cmd_gram_job           (cmd_gram_job),
      .gram_hh_start          (gram_hh_start),
      .gram_hh_job            (gram_hh_job),
      .hh_dc_start            (hh_dc_start),
      .hh_dc_job              (hh_dc_job),
      .dc_back_start          (dc_back_start),
      .dc_back_job            (dc_back_job),
      .back_ub_start          (back_ub_start),
      .back_ub_job            (back_ub_job),
      .ub_cmd_done            (ub_cmd_done),
      .ub_cmd_job             (ub_cmd_job)
  );

  // AXI4 master
  msv_dma u_dma (
      .clk                    (clk),
      .rst_n                  (rst_n_sync),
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
      .cmd_dma_desc_req       (cmd_dma_desc_req),
      .cmd_dma_desc_req_valid (cmd_dma_desc_req_valid),
      .dma_cmd_desc_req_ready (dma_cmd_desc_req_ready),
      .dma_cmd_desc_rsp       (dma_cmd_desc_rsp),
      .dma_cmd_desc_rsp_valid (dma_cmd_desc_rsp_valid),
      .cmd_dma_pf_req         (cmd_dma_pf_req),
      .cmd_dma_pf_req_valid   (cmd_dma_pf_req_valid),
      .dma_cmd_pf_req_ready   (dma_cmd_pf_req_ready),
      .cmd_dma_pf_cancel_valid(cmd_dma_pf_cancel_valid),
      .cmd_dma_pf_cancel_slot (cmd_dma_pf_cancel_slot),
      .dma_cmd_pf_rsp         (dma_cmd_pf_rsp),
      .dma_cmd_pf_rsp_valid   (dma_cmd_pf_rsp_valid),
      .cmd_dma_exp_req        (cmd_dma_exp_req),
      .cmd_dma_exp_req_valid  (cmd_dma_exp_req_valid),
      .dma_cmd_exp_req_ready  (dma_cmd_exp_req_ready),
      .cmd_dma_exp_abort_banks(cmd_dma_exp_abort_banks),
      .dma_cmd_exp_rsp        (dma_cmd_exp_rsp),
      .dma_cmd_exp_rsp_valid  (dma_cmd_exp_rsp_valid),
      .cmd_dma_rec_req        (cmd_dma_rec_req),
      .cmd_dma_rec_req_valid  (cmd_dma_rec_req_valid),
      .dma_cmd_rec_req_ready  (dma_cmd_rec_req_ready),
      .dma_cmd_rec_rsp        (dma_cmd_rec_rsp),
      .dma_cmd_rec_rsp_valid  (dma_cmd_rec_rsp_valid),
      .dma_chbuf_wr_valid     (dma_chbuf_wr_valid),
      .dma_chbuf_wr_row       (dma_chbuf_wr_row),
      .dma_chbuf_wr_part      (dma_chbuf_wr_part),
      .dma_chbuf_wr_data      (dma_chbuf_wr_data),
      .dma_xbuf_rd_valid      (dma_xbuf_rd_valid),
      .dma_xbuf_rd_kind       (dma_xbuf_rd_kind),
      .dma_xbuf_rd_bank       (dma_xbuf_rd_bank),
      .dma_xbuf_rd_beat       (dma_xbuf_rd_beat),
      .xgram_dma_rd_data      (xgram_dma_rd_data),
      .xsv_dma_rd_data        (xsv_dma_rd_data),
      .xu_dma_rd_data         (xu_dma_rd_data),
      .dma_cmd_rd_buserr_valid(dma_cmd_rd_buserr_valid),
      .dma_cmd_rd_buserr      (dma_cmd_rd_buserr),
      .dma_cmd_wr_buserr_valid(dma_cmd_wr_buserr_valid),
      .dma_cmd_wr_buserr      (dma_cmd_wr_buserr)
  );

  // Channel buffer
  msv_chbuf u_chbuf (
      .clk                (clk),
      .rst_n              (rst_n_sync),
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

  // Stage 1, Gram matrix
  msv_gram u_gram (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .cmd_gram_start     (cmd_gram_start),
      .cmd_gram_job       (cmd_gram_job),
      .gram_chbuf_rd_valid(gram_chbuf_rd_valid),
      .gram_chbuf_rd_row  (gram_chbuf_rd_row),
      .chbuf_gram_rd_data (chbuf_gram_rd_data),
      .gram_hh_wr_valid   (gram_hh_wr_valid),
      .gram_hh_wr_bank    (gram_hh_wr_bank),
      .gram_hh_wr_row     (gram_hh_wr_row),
      .gram_hh_wr_col     (gram_hh_wr_col),
      .gram_hh_wr_data    (gram_hh_wr_data),
      .gram_xbuf_wr_valid (gram_xbuf_wr_valid),
      .gram_xbuf_wr_bank  (gram_xbuf_wr_bank),
      .gram_xbuf_wr_addr  (gram_xbuf_wr_addr),
      .gram_xbuf_wr_data  (gram_xbuf_wr_data),
      .gram_hh_start      (gram_hh_start),
      .gram_hh_job        (gram_hh_job)
  );

  // Stage 2, Householder tridiagonalization
  msv_hh u_hh (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .gram_hh_start   (gram_hh_start),
      .gram_hh_job     (gram_hh_job),
      .gram_hh_wr_valid(gram_hh_wr_valid),
      .gram_hh_wr_bank (gram_hh_wr_bank),
      .gram_hh_wr_row  (gram_hh_wr_row),
      .gram_hh_wr_col  (gram_hh_wr_col),
      .gram_hh_wr_data (gram_hh_wr_data),
      .hh_dc_wr_valid  (hh_dc_wr_valid),
      .hh_dc_wr_bank   (hh_dc_wr_bank),
      .hh_dc_wr_offdiag(hh_dc_wr_offdiag),
      .hh_dc_wr_index  (hh_dc_wr_index),
      .hh_dc_wr_data   (hh_dc_wr_data),
      .hh_refl_wr_valid(hh_refl_wr_valid),
      .hh_refl_wr_slot (hh_refl_wr_slot),
      .hh_refl_wr_addr (hh_refl_wr_addr),
      .hh_refl_wr_data (hh_refl_wr_data),
      .hh_dc_start     (hh_dc_start),
      .hh_dc_job       (hh_dc_job)
  );

  // Reflector store, four job slots
  msv_reflstore u_reflstore (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .hh_refl_wr_valid  (hh_refl_wr_valid),
      .hh_refl_wr_slot   (hh_refl_wr_slot),
      .hh_refl_wr_addr   (hh_refl_wr_addr),
      .hh_refl_wr_data   (hh_refl_wr_data),
      .back_refl_rd_valid(back_refl_rd_valid),
      .back_refl_rd_slot (back_refl_rd_slot),
      .back_refl_rd_addr (back_refl_rd_addr),
      .refl_back_rd_data (refl_back_rd_data)
  );

  // Stage 3, divide and conquer on two engines
  msv_dc u_dc (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .hh_dc_start      (hh_dc_start),
      .hh_dc_job        (hh_dc_job),
      .hh_dc_wr_valid   (hh_dc_wr_valid),
      .hh_dc_wr_bank    (hh_dc_wr_bank),
      .hh_dc_wr_offdiag (hh_dc_wr_offdiag),
      .hh_dc_wr_index   (hh_dc_wr_index),
      .hh_dc_wr_data    (hh_dc_wr_data),
      .back_dc_rd_valid (back_dc_rd_valid),
      .back_dc_rd_engine(back_dc_rd_engine),
      .back_dc_rd_bank  (back_dc_rd_bank),
      .back_dc_rd_lambda(back_dc_rd_lambda),
      .back_dc_rd_row   (back_dc_rd_row),
      .dc_back_rd_data  (dc_back_rd_data),
      .dc_back_start    (dc_back_start),
      .dc_back_job      (dc_back_job)
  );

  // Stage 4, back transformation
  msv_back u_back (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .dc_back_start       (dc_back_start),
      .dc_back_job         (dc_back_job),
      .back_dc_rd_valid    (back_dc_rd_valid),
      .back_dc_rd_engine   (back_dc_rd_engine),
      .back_dc_rd_bank     (back_dc_rd_bank),
      .back_dc_rd_lambda   (back_dc_rd_lambda),
      .back_dc_rd_row      (back_dc_rd_row),
      .dc_back_rd_data     (dc_back_rd_data),
      .back_refl_rd_valid  (back_refl_rd_valid),
      .back_refl_rd_slot   (back_refl_rd_slot),
      .back_refl_rd_addr   (back_refl_rd_addr),
      .refl_back_rd_data   (refl_back_rd_data),
      .back_ub_wr_valid    (back_ub_wr_valid),
      .back_ub_wr_bank     (back_ub_wr_bank),
      .back_ub_wr_sigma    (back_ub_wr_sigma),
      .back_ub_wr_row      (back_ub_wr_row),
      .back_ub_wr_col      (back_ub_wr_col),
      .back_ub_wr_data     (back_ub_wr_data),
      .back_ub_wr_word_en  (back_ub_wr_word_en),
      .back_xbuf_wr_valid  (back_xbuf_wr_valid),
      .back_xbuf_wr_bank   (back_xbuf_wr_bank),
      .back_xbuf_wr_addr   (back_xbuf_wr_addr),
      .back_xbuf_wr_data   (back_xbuf_wr_data),
      .back_xbuf_wr_word_en(back_xbuf_wr_word_en),
      .back_ub_start       (back_ub_start),
      .back_ub_job         (back_ub_job)
  );

  // Stage 5, U builder
  msv_ubuild u_ubuild (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .back_ub_start     (back_ub_start),
      .back_ub_job       (back_ub_job),
      .back_ub_wr_valid  (back_ub_wr_valid),
      .back_ub_wr_bank   (back_ub_wr_bank),
      .back_ub_wr_sigma  (back_ub_wr_sigma),
      .back_ub_wr_row    (back_ub_wr_row),
      .back_ub_wr_col    (back_ub_wr_col),
      .back_ub_wr_data   (back_ub_wr_data),
      .back_ub_wr_word_en(back_ub_wr_word_en),
      .ub_chbuf_rd_valid (ub_chbuf_rd_valid),
      .ub_chbuf_rd_row   (ub_chbuf_rd_row),
      .chbuf_ub_rd_data  (chbuf_ub_rd_data),
      .ub_xbuf_wr_valid  (ub_xbuf_wr_valid),
      .ub_xbuf_wr_bank   (ub_xbuf_wr_bank),
      .ub_xbuf_wr_addr   (ub_xbuf_wr_addr),
      .ub_xbuf_wr_data   (ub_xbuf_wr_data),
      .ub_xbuf_wr_word_en(ub_xbuf_wr_word_en),
      .ub_cmd_done       (ub_cmd_done),
      .ub_cmd_job        (ub_cmd_job)
  );

  // Export buffers
  msv_xbuf #(
      .WORDS(GRAM_WORDS)
  ) u_xbuf_gram (
      .clk     (clk),
      .rst_n   (rst_n_sync),
      .wr_valid(gram_xbuf_wr_valid),
      .wr_bank (gram_xbuf_wr_bank),
      .wr_addr (gram_xbuf_wr_addr),
      .wr_data (gram_xbuf_wr_data),
      .rd_valid(dma_xbuf_rd_valid && (dma_xbuf_rd_kind == EXPORT_GRAM)),
      .rd_bank (dma_xbuf_rd_bank),
      .rd_beat (dma_xbuf_rd_beat[$clog2((GRAM_WORDS+3)/4)-1:0]),
      .rd_data (xgram_dma_rd_data)
  );

  msv_xbuf #(
      .WORDS   (SV_WORDS),
      .WR_WORDS(4)
  ) u_xbuf_sv (
      .clk       (clk),
      .rst_n     (rst_n_sync),
      .wr_valid  (back_xbuf_wr_valid),
      .wr_bank   (back_xbuf_wr_bank),
      .wr_addr   (back_xbuf_wr_addr),
      .wr_data   (back_xbuf_wr_data),
      .wr_word_en(back_xbuf_wr_word_en),
      .rd_valid  (dma_xbuf_rd_valid && (dma_xbuf_rd_kind == EXPORT_SV)),
      .rd_bank   (dma_xbuf_rd_bank),
      .rd_beat   (dma_xbuf_rd_beat[$clog2((SV_WORDS+3)/4)-1:0]),
      .rd_data   (xsv_dma_rd_data)
  );

  msv_xbuf #(
      .WORDS   (U_WORDS),
      .WR_WORDS(4)
  ) u_xbuf_u (
      .clk       (clk),
      .rst_n     (rst_n_sync),
      .wr_valid  (ub_xbuf_wr_valid),
      .wr_bank   (ub_xbuf_wr_bank),
      .wr_addr   (ub_xbuf_wr_addr),
      .wr_data   (ub_xbuf_wr_data),
      .wr_word_en(ub_xbuf_wr_word_en),
      .rd_valid  (dma_xbuf_rd_valid && (dma_xbuf_rd_kind == EXPORT_U)),
      .rd_bank   (dma_xbuf_rd_bank),
      .rd_beat   (dma_xbuf_rd_beat[$clog2((U_WORDS+3)/4)-1:0]),
      .rd_data   (xu_dma_rd_data)
  );

endmodule
