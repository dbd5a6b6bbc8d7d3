// AXI4 master and request port checker for msv_dma
module msv_dma_chk
  import msv_pkg::*;
  import msv_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [AXI_ID_W-1:0] axi_awid,
    input logic [  ADDR_W-1:0] axi_awaddr,
    input logic [         7:0] axi_awlen,
    input logic [         2:0] axi_awsize,
    input logic [         1:0] axi_awburst,
    input logic                axi_awvalid,
    input logic                axi_awready,

    input logic [AXI_DATA_W-1:0] axi_wdata,
    input logic [AXI_STRB_W-1:0] axi_wstrb,
    input logic                  axi_wlast,
    input logic                  axi_wvalid,
    input logic                  axi_wready,

    input logic axi_bvalid,
    input logic axi_bready,

    input logic [AXI_ID_W-1:0] axi_arid,
    input logic [  ADDR_W-1:0] axi_araddr,
    input logic [         7:0] axi_arlen,
    input logic [         2:0] axi_arsize,
    input logic [         1:0] axi_arburst,
    input logic                axi_arvalid,
    input logic                axi_arready,

    input logic axi_rlast,
    input logic axi_rvalid,
    input logic axi_rready,

    input msv_desc_req_t cmd_dma_desc_req,
    input logic          cmd_dma_desc_req_valid,
    input logic          dma_cmd_desc_req_ready,
    input msv_pf_req_t   cmd_dma_pf_req,
    input logic          cmd_dma_pf_req_valid,
    input logic          dma_cmd_pf_req_ready,
    input msv_exp_req_t  cmd_dma_exp_req,
    input logic          cmd_dma_exp_req_valid,
    input logic          dma_cmd_exp_req_ready,
    input msv_rec_req_t  cmd_dma_rec_req,
    input logic          cmd_dma_rec_req_valid,
    input logic          dma_cmd_rec_req_ready,

    input logic dma_xbuf_rd_valid,
    input logic dma_chbuf_wr_valid,

    // Export entries and their buffer reads
    input logic            [   WR_BANKS-1:0] exp_abort_banks,
    input logic            [  EXP_IDX_W-1:0] alloc_idx,
    input logic                              entry_valid     [EXP_ENTRIES],
    input logic                              entry_aborted   [EXP_ENTRIES],
    input logic                              entry_issued    [EXP_ENTRIES],
    input logic            [EXP_ENTRIES-1:0] entry_has_burst,
    input logic                              wsched_wr_valid,
    // Only the record, entry, kind and bank fields of the bursts are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input msv_dma_wburst_t                   wsched_wr_burst,
    input logic                              wq_pop,
    input msv_dma_wburst_t                   wq_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input msv_export_e                       dma_xbuf_rd_kind,
    input logic                              dma_xbuf_rd_bank,

    // Tracker shares
    input logic [      WR_SHARE_W-1:0] bank_inflight        [   WR_BANKS],
    input logic [      WR_SHARE_W-1:0] record_inflight,
    input logic [WR_OUTSTANDING_W-1:0] entry_inflight       [EXP_ENTRIES],
    input logic [WR_OUTSTANDING_W-1:0] btrack_count,
    input logic                        wr_wsched_done_valid,
    input logic                        wr_wsched_record_done,

    input logic       dma_cmd_rd_buserr_valid,
    input logic [1:0] dma_cmd_rd_buserr_resp,
    input logic       dma_cmd_wr_buserr_valid,
    input logic [1:0] dma_cmd_wr_buserr_resp
);

  int unsigned reads_open;
  int unsigned writes_open;
  int unsigned w_beats;
  int unsigned aw_lens[$];
  int unsigned w_lens[$];

  // Idle outputs in reset. The checker samples the reset level on purpose.
  /* verilator lint_off SYNCASYNCNET */
  always @(posedge clk) begin
    if (!rst_n) begin
      a_reset_idle :
      assert (!axi_arvalid && !axi_awvalid && !axi_wvalid && !axi_rready && !axi_bready &&
              !dma_cmd_desc_req_ready && !dma_cmd_pf_req_ready && !dma_cmd_exp_req_ready &&
              !dma_cmd_rec_req_ready && !dma_xbuf_rd_valid && !dma_chbuf_wr_valid)
      else $error("%m: a VALID or READY output is high in reset");
    end
  end
  /* verilator lint_on SYNCASYNCNET */

  // Bus error reports, each after a beat or response of its own direction
  a_rd_buserr_not_okay :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_cmd_rd_buserr_valid |-> (dma_cmd_rd_buserr_resp != 2'b00))
  else $error("%m: read bus error report with an OKAY response");

  a_wr_buserr_not_okay :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_cmd_wr_buserr_valid |-> (dma_cmd_wr_buserr_resp != 2'b00))
  else $error("%m: write bus error report with an OKAY response");

  a_rd_buserr_after_beat :
  assert property (@(posedge clk) disable iff (!rst_n) dma_cmd_rd_buserr_valid |-> $past(
      axi_rvalid && axi_rready
  ))
  else $error("%m: read bus error report without a read beat before it");

  a_wr_buserr_after_response :
  assert property (@(posedge clk) disable iff (!rst_n) dma_cmd_wr_buserr_valid |-> $past(
      axi_bvalid && axi_bready
  ))
  else $error("%m: write bus error report without a write response before it");

  // Export bank ownership. A bank belongs to the export of it that was accepted last, from its
  // acceptance until an abort of that bank. Every beat read from a bank must be read for its
  // owner, and an export is accepted only when no earlier export of its bank has beats left to
  // read, unless that one was aborted.
  localparam int unsigned KINDS = 3;
  localparam int unsigned WQ_BURSTS_MAX = 4;

  logic [EXP_IDX_W-1:0] bank_owner[KINDS][2];
  logic bank_released[KINDS][2];
  msv_export_e entry_kind[EXP_ENTRIES];
  logic entry_bank[EXP_ENTRIES];
  logic [2:0] entry_queued[EXP_ENTRIES];
  logic [EXP_ENTRIES-1:0] entry_reading;
  logic [EXP_ENTRIES-1:0] entry_same_bank;
  logic exp_accept;

  assign exp_accept = cmd_dma_exp_req_valid && dma_cmd_exp_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < KINDS; k++) begin
        for (int b = 0; b < 2; b++) begin
          bank_owner[k][b] <= '0;
          bank_released[k][b] <= 1'b1;
        end
      end
      for (int e = 0; e < EXP_ENTRIES; e++) begin
        entry_kind[e]   <= EXPORT_GRAM;
        entry_bank[e]   <= 1'b0;
        entry_queued[e] <= '0;
      end
    end else begin
      for (int k = 0; k < KINDS; k++) begin
        for (int b = 0; b < 2; b++) begin
          if (exp_abort_banks[export_bank(msv_export_e'(k), 1'(b))]) bank_released[k][b] <= 1'b1;
        end
      end
      if (exp_accept) begin
        bank_owner[int'(cmd_dma_exp_req.kind)][cmd_dma_exp_req.bank] <= alloc_idx;
        bank_released[int'(cmd_dma_exp_req.kind)][cmd_dma_exp_req.bank] <= 1'b0;
        entry_kind[alloc_idx] <= cmd_dma_exp_req.kind;
        entry_bank[alloc_idx] <= cmd_dma_exp_req.bank;
      end
      for (int e = 0; e < EXP_ENTRIES; e++) begin
        entry_queued[e] <= entry_queued[e]
            + 3'(wsched_wr_valid && !wsched_wr_burst.record && (wsched_wr_burst.entry == EXP_IDX_W'(e)))
            - 3'(wq_pop && !wq_head.record && (wq_head.entry == EXP_IDX_W'(e)));
      end
    end
  end

  always_comb begin
    for (int e = 0; e < EXP_ENTRIES; e++) begin
      entry_reading[e] = entry_valid[e] && !entry_aborted[e] &&
          (!entry_issued[e] || (entry_queued[e] != '0));
      entry_same_bank[e] = (entry_kind[e] == cmd_dma_exp_req.kind) &&
          (entry_bank[e] == cmd_dma_exp_req.bank);
    end
  end

  a_xbuf_read_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_xbuf_rd_valid |-> !wq_head.record && (wq_head.kind == dma_xbuf_rd_kind) &&
      (wq_head.bank == dma_xbuf_rd_bank) &&
      (bank_owner[int'(dma_xbuf_rd_kind)][dma_xbuf_rd_bank] == wq_head.entry) &&
      !bank_released[int'(dma_xbuf_rd_kind)][dma_xbuf_rd_bank] &&
      !exp_abort_banks[export_bank(
      dma_xbuf_rd_kind, dma_xbuf_rd_bank
  )])
  else
    $error(
        "%m: entry %0d reads export %0d bank %0d, which belongs to entry %0d%s",
        wq_head.entry,
        dma_xbuf_rd_kind,
        dma_xbuf_rd_bank,
        bank_owner[int'(dma_xbuf_rd_kind)][dma_xbuf_rd_bank],
        bank_released[int'(dma_xbuf_rd_kind)][dma_xbuf_rd_bank] ? " and was aborted" : ""
    );

  a_exp_bank_handover :
  assert property (@(posedge clk) disable iff (!rst_n)
      exp_accept |-> ((entry_reading & entry_same_bank) == '0))
  else
    $error(
        "%m: export %0d bank %0d accepted while an earlier export of the bank still reads",
        cmd_dma_exp_req.kind,
        cmd_dma_exp_req.bank
    );

  for (genvar e = 0; e < EXP_ENTRIES; e++) begin : g_entry_queued
    a_entry_queued_range :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(entry_queued[e]) <= WQ_BURSTS_MAX)
    else $error("%m: entry %0d burst count wrapped", e);
  end

  // An export joins the round in the cycle after it is taken, whatever its first segment, and
  // keeps a burst to send until its last one is granted
  for (genvar e = 0; e < EXP_ENTRIES; e++) begin : g_entry_burst
    a_entry_has_burst :
    assert property (@(posedge clk) disable iff (!rst_n)
        (entry_valid[e] && !entry_issued[e] && !entry_aborted[e]) |-> entry_has_burst[e])
    else $error("%m: open export entry %0d has no burst to send", e);
  end

  // Tracker shares. A burst holds its requester's share from its grant until its response has
  // been passed back to the scheduler, one cycle after it left the tracker, or until its export
  // is aborted. The shares in use and the bursts of aborted entries are the tracker entries
  // plus the responses on their way.
  logic [WR_OUTSTANDING_W-1:0] shares_used;
  logic [WR_OUTSTANDING_W-1:0] bank_entries[WR_BANKS];

  always_comb begin
    shares_used = WR_OUTSTANDING_W'(record_inflight);
    for (int e = 0; e < EXP_ENTRIES; e++) begin
      if (entry_valid[e] && entry_aborted[e]) shares_used = shares_used + entry_inflight[e];
    end
    for (int b = 0; b < WR_BANKS; b++) begin
      shares_used = shares_used + WR_OUTSTANDING_W'(bank_inflight[b]);
      bank_entries[b] = '0;
      for (int e = 0; e < EXP_ENTRIES; e++) begin
        logic open;
        open = entry_valid[e] && !entry_aborted[e];
        if (open && (export_bank(entry_kind[e], entry_bank[e]) == WR_BANK_W'(b))) begin
          bank_entries[b] = bank_entries[b] + entry_inflight[e];
        end
      end
    end
  end

  for (genvar b = 0; b < WR_BANKS; b++) begin : g_bank_share
    a_bank_share :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(bank_inflight[b]) <= WR_BANK_SHARE)
    else $error("%m: export bank %0d holds %0d write bursts", b, bank_inflight[b]);

    a_bank_entries :
    assert property (@(posedge clk) disable iff (!rst_n)
        WR_OUTSTANDING_W'(bank_inflight[b]) == bank_entries[b])
    else
      $error(
          "%m: export bank %0d counts %0d write bursts, its entries %0d",
          b,
          bank_inflight[b],
          bank_entries[b]
      );
  end

  a_record_share :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(record_inflight) <= WR_RECORD_SHARE)
  else $error("%m: the records hold %0d write bursts", record_inflight);

  a_share_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      shares_used == btrack_count + WR_OUTSTANDING_W'(wr_wsched_done_valid) +
      WR_OUTSTANDING_W'(wr_wsched_record_done))
  else
    $error("%m: %0d tracker shares in use against %0d tracker entries", shares_used, btrack_count);

  // Response ready outside reset
  a_ready_high :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> (axi_rready && axi_bready))
  else $error("%m: rready or bready low outside reset");

  // VALID held until READY, payload stable
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (axi_arvalid && !axi_arready) |=> (axi_arvalid && $stable(
      {axi_arid, axi_araddr, axi_arlen}
  )))
  else $error("%m: AR changed before its handshake");

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (axi_awvalid && !axi_awready) |=> (axi_awvalid && $stable(
      {axi_awid, axi_awaddr, axi_awlen}
  )))
  else $error("%m: AW changed before its handshake");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (axi_wvalid && !axi_wready) |=> (axi_wvalid && $stable(
      {axi_wdata, axi_wstrb, axi_wlast}
  )))
  else $error("%m: W changed before its handshake");

  // Burst shape
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid |-> ((axi_arsize == 3'd5) && (axi_arburst == 2'b01) && (axi_araddr[4:0] == '0) &&
                       (32'(axi_araddr[11:0]) + (32'(axi_arlen) + 1) * AXI_BEAT_BYTES <= PAGE_BYTES)))
  else $error("%m: AR burst %h len %0d is misaligned or crosses 4 KB", axi_araddr, axi_arlen);

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_awvalid |-> ((axi_awsize == 3'd5) && (axi_awburst == 2'b01) && (axi_awaddr[4:0] == '0) &&
                       (axi_awlen < 8'(AXI_WR_BURST_MAX)) && (axi_awid == '0) &&
                       (32'(axi_awaddr[11:0]) + (32'(axi_awlen) + 1) * AXI_BEAT_BYTES <= PAGE_BYTES)))
  else $error("%m: AW burst %h len %0d is out of shape", axi_awaddr, axi_awlen);

  a_arlen_by_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid |-> (((axi_arid == AXI_ID_W'(0)) && (axi_arlen == 8'd1)) ||
                       ((axi_arid == AXI_ID_W'(1)) && (32'(axi_arlen) < ROW_PARTS))))
  else $error("%m: AR ID %0d with length %0d", axi_arid, axi_arlen);

  // Bursts in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open  <= 0;
      writes_open <= 0;
    end else begin
      reads_open <= reads_open + 32'(axi_arvalid && axi_arready) -
          32'(axi_rvalid && axi_rready && axi_rlast);
      writes_open <= writes_open + 32'(axi_awvalid && axi_awready) - 32'(axi_bvalid && axi_bready);
    end
  end

  a_reads_max :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open <= AXI_MAX_READS)
  else $error("%m: %0d read bursts outstanding", reads_open);

  a_writes_max :
  assert property (@(posedge clk) disable iff (!rst_n) writes_open <= AXI_MAX_WRITES)
  else $error("%m: %0d write bursts outstanding", writes_open);

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) (axi_rvalid && axi_rlast) |-> (reads_open != 0))
  else $error("%m: read data without an open burst");

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) axi_bvalid |-> (writes_open != 0 ||
      (axi_awvalid && axi_awready)))
  else $error("%m: write response without an open burst");

  // WLAST against AWLEN, in burst order whichever of AW and W comes first. The queues are
  // simulation bookkeeping, updated in place.
  /* verilator lint_off BLKSEQ */
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beats = 0;
      aw_lens.delete();
      w_lens.delete();
    end else begin
      if (axi_awvalid && axi_awready) aw_lens.push_back(32'(axi_awlen) + 1);
      if (axi_wvalid && axi_wready) begin
        w_beats = w_beats + 1;
        if (axi_wlast) begin
          w_lens.push_back(w_beats);
          w_beats = 0;
        end
      end
      while ((aw_lens.size() != 0) && (w_lens.size() != 0)) begin
        a_wlast_len :
        assert (aw_lens[0] == w_lens[0])
        else $error("%m: burst of %0d beats has WLAST after %0d", aw_lens[0], w_lens[0]);
        void'(aw_lens.pop_front());
        void'(w_lens.pop_front());
      end
      if (aw_lens.size() != 0) begin
        a_wlast_early :
        assert (w_beats < aw_lens[0])
        else $error("%m: WLAST missing on beat %0d", w_beats);
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // Requests from msv_cmd held until taken
  a_desc_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cmd_dma_desc_req_valid && !dma_cmd_desc_req_ready) |=>
      (cmd_dma_desc_req_valid && $stable(
      cmd_dma_desc_req
  )))
  else $error("%m: descriptor request dropped before ready");

  a_pf_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cmd_dma_pf_req_valid && !dma_cmd_pf_req_ready) |=>
      (cmd_dma_pf_req_valid && $stable(
      cmd_dma_pf_req
  )))
  else $error("%m: prefetch request dropped before ready");

  a_exp_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cmd_dma_exp_req_valid && !dma_cmd_exp_req_ready) |=>
      (cmd_dma_exp_req_valid && $stable(
      cmd_dma_exp_req
  )))
  else $error("%m: export request dropped before ready");

  a_rec_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cmd_dma_rec_req_valid && !dma_cmd_rec_req_ready) |=>
      (cmd_dma_rec_req_valid && $stable(
      cmd_dma_rec_req
  )))
  else $error("%m: record request dropped before ready");

  // Request contents the walkers rely on
  a_pf_req_dims :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_dma_pf_req_valid |-> ((cmd_dma_pf_req.m != '0) && (cmd_dma_pf_req.k != '0) &&
                                (cmd_dma_pf_req.in_addr[4:0] == '0)))
  else $error("%m: prefetch request with zero rows or layers, or misaligned");

  a_exp_req_dims :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_dma_exp_req_valid |-> ((cmd_dma_exp_req.t != '0) && (cmd_dma_exp_req.addr[4:0] == '0)))
  else $error("%m: export request with T = 0, or misaligned");

  a_rec_req_align :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_dma_rec_req_valid |-> (cmd_dma_rec_req.addr[5:0] == '0))
  else $error("%m: record address not 64-byte aligned");

endmodule

bind msv_dma msv_dma_chk u_dma_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .axi_awid               (axi_awid),
    .axi_awaddr             (axi_awaddr),
    .axi_awlen              (axi_awlen),
    .axi_awsize             (axi_awsize),
    .axi_awburst            (axi_awburst),
    .axi_awvalid            (axi_awvalid),
    .axi_awready            (axi_awready),
    .axi_wdata              (axi_wdata),
    .axi_wstrb              (axi_wstrb),
    .axi_wlast              (axi_wlast),
    .axi_wvalid             (axi_wvalid),
    .axi_wready             (axi_wready),
    .axi_bvalid             (axi_bvalid),
    .axi_bready             (axi_bready),
    .axi_arid               (axi_arid),
    .axi_araddr             (axi_araddr),
    .axi_arlen              (axi_arlen),
    .axi_arsize             (axi_arsize),
    .axi_arburst            (axi_arburst),
    .axi_arvalid            (axi_arvalid),
    .axi_arready            (axi_arready),
    .axi_rlast              (axi_rlast),
    .axi_rvalid             (axi_rvalid),
    .axi_rready             (axi_rready),
    .cmd_dma_desc_req       (cmd_dma_desc_req),
    .cmd_dma_desc_req_valid (cmd_dma_desc_req_valid),
    .dma_cmd_desc_req_ready (dma_cmd_desc_req_ready),
    .cmd_dma_pf_req         (cmd_dma_pf_req),
    .cmd_dma_pf_req_valid   (cmd_dma_pf_req_valid),
    .dma_cmd_pf_req_ready   (dma_cmd_pf_req_ready),
    .cmd_dma_exp_req        (cmd_dma_exp_req),
    .cmd_dma_exp_req_valid  (cmd_dma_exp_req_valid),
    .dma_cmd_exp_req_ready  (dma_cmd_exp_req_ready),
    .cmd_dma_rec_req        (cmd_dma_rec_req),
    .cmd_dma_rec_req_valid  (cmd_dma_rec_req_valid),
    .dma_cmd_rec_req_ready  (dma_cmd_rec_req_ready),
    .dma_xbuf_rd_valid      (dma_xbuf_rd_valid),
    .dma_chbuf_wr_valid     (dma_chbuf_wr_valid),
    .exp_abort_banks        (cmd_dma_exp_abort_banks),
    .alloc_idx              (u_wsched.alloc_idx),
    .entry_valid            (u_wsched.entry_valid),
    .entry_aborted          (u_wsched.entry_aborted),
    .entry_issued           (u_wsched.entry_issued),
    .entry_has_burst        (u_wsched.entry_has_burst),
    .wsched_wr_valid        (wsched_wr_valid),
    .wsched_wr_burst        (wsched_wr_burst),
    .wq_pop                 (u_wr.beat_go && u_wr.beat_last),
    .wq_head                (u_wr.wq_head),
    .dma_xbuf_rd_kind       (dma_xbuf_rd_kind),
    .dma_xbuf_rd_bank       (dma_xbuf_rd_bank),
    .bank_inflight          (u_wsched.bank_inflight),
    .record_inflight        (u_wsched.record_inflight),
    .entry_inflight         (u_wsched.entry_inflight),
    .btrack_count           (u_wr.btrack_count),
    .wr_wsched_done_valid   (wr_wsched_done_valid),
    .wr_wsched_record_done  (dma_cmd_rec_rsp_valid),
    .dma_cmd_rd_buserr_valid(dma_cmd_rd_buserr_valid),
    .dma_cmd_rd_buserr_resp (dma_cmd_rd_buserr.resp),
    .dma_cmd_wr_buserr_valid(dma_cmd_wr_buserr_valid),
    .dma_cmd_wr_buserr_resp (dma_cmd_wr_buserr.resp)
);
