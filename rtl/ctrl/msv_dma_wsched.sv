// Export table, record slot and write burst scheduler.
// Every accepted export walks a list of segments (an optional head segment for sigma or the int16
// scales, then one segment per column) and offers its next burst of at most 16 beats that stays
// inside a 4 KB page. The ready exports and the record slot are served round-robin, one burst
// per grant. Every export bank may hold WR_BANK_SHARE write bursts outstanding, counted from the
// grant, and the records WR_RECORD_SHARE, and a requester whose share is in use waits for its
// oldest response. An aborted entry gives its bank's share back at the abort, so its late
// responses never hold up the next export of the bank. An entry answers once it has issued its
// last burst, or was aborted, and every write response of its bursts has arrived. An aborted entry whose last write response came
// before the abort answers as stopped, because its end is the reservation end, which msv_cmd
// aborts in that very cycle for every bank reaching it.
module msv_dma_wsched
  import msv_pkg::*;
  import msv_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Exports from msv_cmd
    input  msv_exp_req_t                cmd_dma_exp_req,
    input  logic                        cmd_dma_exp_req_valid,
    output logic                        dma_cmd_exp_req_ready,
    input  logic         [WR_BANKS-1:0] exp_abort_banks,
    output msv_exp_rsp_t                dma_cmd_exp_rsp,
    output logic                        dma_cmd_exp_rsp_valid,

    // Records from msv_cmd
    input  msv_rec_req_t cmd_dma_rec_req,
    input  logic         cmd_dma_rec_req_valid,
    output logic         dma_cmd_rec_req_ready,

    // Bursts to the write path
    input  logic                               wr_wsched_room,
    output logic                               wsched_wr_valid,
    output msv_dma_wburst_t                    wsched_wr_burst,
    output logic            [AXI_DATA_W*2-1:0] wsched_wr_record,
    output logic            [ EXP_ENTRIES-1:0] wsched_wr_stop,
    input  logic                               wr_wsched_record_sent,

    // Write responses of export bursts
    input logic                 wr_wsched_done_valid,
    input logic [EXP_IDX_W-1:0] wr_wsched_done_entry,
    input logic                 wr_wsched_done_error,

    // Write responses of records
    input logic wr_wsched_record_done
);

  localparam int unsigned REQUESTERS = EXP_ENTRIES + 1;
  localparam int unsigned REQ_IDX_W = $clog2(REQUESTERS);
  localparam int unsigned REC_REQ = EXP_ENTRIES;
  localparam int unsigned SEG_BEATS_W = 8;
  localparam int unsigned BURST_BEATS_W = WLEN_W + 1;
  localparam int unsigned SIGMA_BEATS = SIGMA_WORDS / 4;
  localparam int unsigned SIGMA_BYTES = SIGMA_BEATS * AXI_BEAT_BYTES;

  // Export entry state
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [RING_W-1:0] ring;
    msv_export_e kind;
    logic bank;
    logic [ADDR_W-1:0] seg_addr;
    logic [XBEAT_W-1:0] seg_xbeat;
    logic [SEG_BEATS_W-1:0] seg_left;
    logic [BYTES_W-1:0] seg_last_bytes;
    logic [K_W-1:0] cols_left;
    logic [ADDR_W-1:0] col_addr;
    logic [XBEAT_W-1:0] col_xbeat;
    logic [SEG_BEATS_W-1:0] col_beats;
    logic [31:0] col_pitch;
    logic [BYTES_W-1:0] col_last_bytes;
  } exp_entry_t;

  logic                                entry_valid      [EXP_ENTRIES];
  logic                                entry_issued     [EXP_ENTRIES];
  logic                                entry_aborted    [EXP_ENTRIES];
  logic                                entry_error      [EXP_ENTRIES];
  logic                                entry_late       [EXP_ENTRIES];
  logic         [WR_OUTSTANDING_W-1:0] entry_inflight   [EXP_ENTRIES];
  exp_entry_t                          entry            [EXP_ENTRIES];

  // Per-entry next burst
  logic         [   BURST_BEATS_W-1:0] entry_burst_beats[EXP_ENTRIES];
  logic                                entry_seg_end    [EXP_ENTRIES];
  logic         [     EXP_ENTRIES-1:0] entry_abort_hit;
  logic         [     EXP_ENTRIES-1:0] entry_done;
  logic         [     EXP_ENTRIES-1:0] entry_stopped;
  logic         [     EXP_ENTRIES-1:0] entry_has_burst;

  logic                                intake_on;

  // Allocation
  logic                                alloc_any;
  logic         [       EXP_IDX_W-1:0] alloc_idx;
  logic                                accept;
  exp_entry_t                          setup;
  logic                                setup_issued;

  // Arbitration
  logic         [      REQUESTERS-1:0] req;
  logic         [      REQUESTERS-1:0] grant;
  logic         [       REQ_IDX_W-1:0] grant_idx;
  logic         [       REQ_IDX_W-1:0] last_grant;
  logic                                grant_any;

  // Records
  logic                                rec_valid;
  logic                                rec_granted;
  msv_rec_req_t                        rec;

  // Responses
  logic                                done_any;
  logic         [       EXP_IDX_W-1:0] done_idx;

  // Tracker shares
  logic         [      WR_SHARE_W-1:0] bank_inflight    [   WR_BANKS];
  logic         [      WR_SHARE_W-1:0] record_inflight;
  logic         [        WR_BANKS-1:0] bank_room;
  logic                                record_room;
  logic         [       WR_BANK_W-1:0] grant_bank;
  logic         [       WR_BANK_W-1:0] done_bank;
  logic                                done_shared;

  // Intake closed in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_on <= 1'b0;
    end else begin
      intake_on <= 1'b1;
    end
  end

  // Free entry for a new export
  always_comb begin
    alloc_any = 1'b0;
    alloc_idx = '0;
    for (int e = EXP_ENTRIES - 1; e >= 0; e--) begin
      if (!entry_valid[e]) begin
        alloc_any = 1'b1;
        alloc_idx = EXP_IDX_W'(e);
      end
    end
  end

  assign dma_cmd_exp_req_ready = intake_on && alloc_any;
  assign accept = cmd_dma_exp_req_valid && dma_cmd_exp_req_ready;

  // Segment list of a new export
  always_comb begin
    logic [K_W-1:0] kb4;
    logic [M_W-1:0] mb4;
    logic [M_W-1:0] mb8;
    logic [K_W-1:0] tb4;
    logic [2*K_W-1:0] gram_words;
    logic [2*K_W-1:0] gram_words_up;
    logic [SEG_BEATS_W-1:0] gram_beats;
    logic [31:0] col_offset;
    logic [ADDR_W-1:0] second_col_addr;
    logic first_is_column;

    kb4 = (cmd_dma_exp_req.k + K_W'(3)) >> 2;
    mb4 = (cmd_dma_exp_req.m + M_W'(3)) >> 2;
    mb8 = (cmd_dma_exp_req.m + M_W'(7)) >> 3;
    tb4 = (cmd_dma_exp_req.t + K_W'(3)) >> 2;
    gram_words = ((2*K_W)'(cmd_dma_exp_req.k) * ((2*K_W)'(cmd_dma_exp_req.k) + (2*K_W)'(1))) >> 1;
    gram_words_up = gram_words + (2 * K_W)'(3);
    gram_beats = SEG_BEATS_W'(gram_words_up >> 2);

    setup = '0;
    setup.slot = cmd_dma_exp_req.slot;
    setup.ring = cmd_dma_exp_req.ring;
    setup.kind = cmd_dma_exp_req.kind;
    setup.bank = cmd_dma_exp_req.bank;
    setup.seg_addr = cmd_dma_exp_req.addr;
    setup_issued = 1'b0;
    col_offset = '0;
    first_is_column = 1'b0;

    unique case (cmd_dma_exp_req.kind)
      EXPORT_GRAM: begin
        setup.seg_left = gram_beats;
        setup.seg_last_bytes = (gram_words[1:0] == 2'd0) ? BYTES_W'(AXI_BEAT_BYTES)
                                                          : BYTES_W'({gram_words[1:0], 3'b000});
      end
      EXPORT_SV: begin
        // Sigma is the head segment, the V columns follow at +256
        if (cmd_dma_exp_req.want_sigma) begin
          setup.seg_left = SEG_BEATS_W'(tb4);
          setup.seg_last_bytes = (cmd_dma_exp_req.t[1:0] == 2'd0) ? BYTES_W'(AXI_BEAT_BYTES)
              : BYTES_W'({cmd_dma_exp_req.t[1:0], 3'b000});
        end
        setup.cols_left = cmd_dma_exp_req.want_v ? cmd_dma_exp_req.t : '0;
        col_offset = 32'(SIGMA_BYTES);
        setup.col_xbeat = XBEAT_W'(SIGMA_BEATS);
        setup.col_beats = SEG_BEATS_W'(kb4);
        setup.col_pitch = 32'(kb4) << BEAT_SHIFT;
        setup.col_last_bytes = (cmd_dma_exp_req.k[1:0] == 2'd0) ? BYTES_W'(AXI_BEAT_BYTES)
            : BYTES_W'({cmd_dma_exp_req.k[1:0], 3'b000});
        setup_issued = !cmd_dma_exp_req.want_sigma && !cmd_dma_exp_req.want_v;
        first_is_column = !cmd_dma_exp_req.want_sigma && cmd_dma_exp_req.want_v;
      end
      default: begin
        setup.cols_left = cmd_dma_exp_req.t;
        setup.col_pitch = cmd_dma_exp_req.pitch;
        if (cmd_dma_exp_req.u_int16) begin
          // Scales first, one byte per column in the last beat of the buffer
          setup.seg_xbeat = XBEAT_W'(U_BEATS - 1);
          setup.seg_left = SEG_BEATS_W'(1);
          setup.seg_last_bytes = BYTES_W'(cmd_dma_exp_req.t);
          col_offset = 32'(AXI_BEAT_BYTES);
          setup.col_beats = SEG_BEATS_W'(mb8);
          setup.col_last_bytes = (cmd_dma_exp_req.m[2:0] == 3'd0) ? BYTES_W'(AXI_BEAT_BYTES)
              : BYTES_W'({cmd_dma_exp_req.m[2:0], 2'b00});
        end else begin
          setup.col_beats = SEG_BEATS_W'(mb4);
          setup.col_last_bytes = (cmd_dma_exp_req.m[1:0] == 2'd0) ? BYTES_W'(AXI_BEAT_BYTES)
              : BYTES_W'({cmd_dma_exp_req.m[1:0], 3'b000});
          first_is_column = 1'b1;
        end
      end
    endcase

    // Both column addresses from the request, so no adder is chained behind another
    setup.col_addr  = cmd_dma_exp_req.addr + ADDR_W'(col_offset);
    second_col_addr = cmd_dma_exp_req.addr + ADDR_W'(col_offset + setup.col_pitch);

    // An export without a head segment starts on its first column, so that it can join the
    // round in the cycle after it is taken, as one that starts with a row does
    if (first_is_column && (cmd_dma_exp_req.t != '0)) begin
      setup.seg_addr       = setup.col_addr;
      setup.seg_xbeat      = setup.col_xbeat;
      setup.seg_left       = setup.col_beats;
      setup.seg_last_bytes = setup.col_last_bytes;
      setup.cols_left      = setup.cols_left - K_W'(1);
      setup.col_addr       = second_col_addr;
      setup.col_xbeat      = setup.col_xbeat + XBEAT_W'(setup.col_beats);
    end
  end

  // Next burst of every entry
  for (genvar e = 0; e < EXP_ENTRIES; e++) begin : g_burst
    logic [PAGE_BEATS_W-1:0] to_page;
    logic [ SEG_BEATS_W-1:0] beats;
    logic [   WR_BANK_W-1:0] share_bank;
    logic                    bank_free;

    assign to_page = PAGE_BEATS_W'(PAGE_BEATS) -
        PAGE_BEATS_W'(entry[e].seg_addr[PAGE_SHIFT-1:BEAT_SHIFT]);

    always_comb begin
      beats = entry[e].seg_left;
      if (SEG_BEATS_W'(to_page) < beats) beats = SEG_BEATS_W'(to_page);
      if (SEG_BEATS_W'(AXI_WR_BURST_MAX) < beats) beats = SEG_BEATS_W'(AXI_WR_BURST_MAX);
    end

    assign entry_burst_beats[e] = BURST_BEATS_W'(beats);
    assign entry_seg_end[e] = (beats == entry[e].seg_left);
    assign share_bank = export_bank(entry[e].kind, entry[e].bank);
    assign entry_abort_hit[e] = exp_abort_banks[share_bank] && entry_valid[e] && !entry_aborted[e];
    assign bank_free = bank_room[share_bank];
    assign entry_has_burst[e] = (entry[e].seg_left != '0);
    assign req[e] = entry_valid[e] && !entry_issued[e] && !entry_aborted[e] &&
        !entry_abort_hit[e] && entry_has_burst[e] && bank_free;
    assign wsched_wr_stop[e] = entry_aborted[e] || entry_abort_hit[e];
    assign entry_done[e] = entry_valid[e] && (entry_issued[e] || entry_aborted[e]) &&
        (entry_inflight[e] == '0);
    assign entry_stopped[e] = entry_aborted[e] && !entry_late[e];
  end

  assign req[REC_REQ] = rec_valid && !rec_granted && record_room;

  // Round-robin grant, starting after the last winner
  always_comb begin
    grant_any = 1'b0;
    grant_idx = '0;
    for (int unsigned offset = 1; offset <= REQUESTERS; offset++) begin
      logic [REQ_IDX_W:0] candidate;
      candidate = (REQ_IDX_W + 1)'(last_grant) + (REQ_IDX_W + 1)'(offset);
      if (candidate >= (REQ_IDX_W + 1)'(REQUESTERS)) begin
        candidate = candidate - (REQ_IDX_W + 1)'(REQUESTERS);
      end
      if (!grant_any && req[candidate[REQ_IDX_W-1:0]] && wr_wsched_room) begin
        grant_any = 1'b1;
        grant_idx = candidate[REQ_IDX_W-1:0];
      end
    end
    grant = '0;
    if (grant_any) grant[grant_idx] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_grant <= REQ_IDX_W'(REC_REQ);
    end else if (grant_any) begin
      last_grant <= grant_idx;
    end
  end

  // Burst to the write path
  always_comb begin
    wsched_wr_valid = grant_any;
    wsched_wr_burst = '0;
    if (grant[REC_REQ]) begin
      wsched_wr_burst.record = 1'b1;
      wsched_wr_burst.ring = rec.ring;
      wsched_wr_burst.addr = rec.addr;
      wsched_wr_burst.len = WLEN_W'(1);
      wsched_wr_burst.last_bytes = BYTES_W'(AXI_BEAT_BYTES);
    end else begin
      wsched_wr_burst.ring = entry[EXP_IDX_W'(grant_idx)].ring;
      wsched_wr_burst.entry = EXP_IDX_W'(grant_idx);
      wsched_wr_burst.kind = entry[EXP_IDX_W'(grant_idx)].kind;
      wsched_wr_burst.bank = entry[EXP_IDX_W'(grant_idx)].bank;
      wsched_wr_burst.addr = entry[EXP_IDX_W'(grant_idx)].seg_addr;
      wsched_wr_burst.len = WLEN_W'(entry_burst_beats[EXP_IDX_W'(grant_idx)] - BURST_BEATS_W'(1));
      wsched_wr_burst.xbeat = entry[EXP_IDX_W'(grant_idx)].seg_xbeat;
      wsched_wr_burst.last_bytes = entry_seg_end[EXP_IDX_W'(grant_idx)] ?
          entry[EXP_IDX_W'(grant_idx)].seg_last_bytes : BYTES_W'(AXI_BEAT_BYTES);
    end
  end

  // Tracker shares, counted from the grant to the write response of each burst
  assign grant_bank = export_bank(wsched_wr_burst.kind, wsched_wr_burst.bank);
  assign done_bank = export_bank(
      entry[wr_wsched_done_entry].kind, entry[wr_wsched_done_entry].bank
  );
  assign done_shared = !entry_aborted[wr_wsched_done_entry] &&
      !entry_abort_hit[wr_wsched_done_entry];

  for (genvar b = 0; b < WR_BANKS; b++) begin : g_share
    logic bank_up;
    logic bank_down;

    assign bank_up = grant_any && !grant[REC_REQ] && (grant_bank == WR_BANK_W'(b));
    assign bank_down = wr_wsched_done_valid && done_shared && (done_bank == WR_BANK_W'(b));
    assign bank_room[b] = bank_inflight[b] < WR_SHARE_W'(WR_BANK_SHARE);

    // An abort stops every open entry of the bank, and none of them is granted in that cycle
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_inflight[b] <= '0;
      end else if (exp_abort_banks[b]) begin
        bank_inflight[b] <= '0;
      end else if (bank_up != bank_down) begin
        bank_inflight[b] <= bank_up ? bank_inflight[b] + WR_SHARE_W'(1)
                                    : bank_inflight[b] - WR_SHARE_W'(1);
      end
    end
  end

  assign record_room = record_inflight < WR_SHARE_W'(WR_RECORD_SHARE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_inflight <= '0;
    end else if (grant[REC_REQ] != wr_wsched_record_done) begin
      record_inflight <= grant[REC_REQ] ? record_inflight + WR_SHARE_W'(1)
                                        : record_inflight - WR_SHARE_W'(1);
    end
  end

  // Record slot
  assign dma_cmd_rec_req_ready = intake_on && !rec_valid;
  assign wsched_wr_record = rec.record;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid   <= 1'b0;
      rec_granted <= 1'b0;
    end else if (!rec_valid) begin
      rec_valid   <= cmd_dma_rec_req_valid && intake_on;
      rec_granted <= 1'b0;
    end else begin
      if (grant[REC_REQ]) rec_granted <= 1'b1;
      if (wr_wsched_record_sent) rec_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (dma_cmd_rec_req_ready && cmd_dma_rec_req_valid) rec <= cmd_dma_rec_req;
  end

  // Export entries
  for (genvar e = 0; e < EXP_ENTRIES; e++) begin : g_entry
    logic alloc_here;
    logic grant_here;
    logic done_here;
    logic respond_here;
    logic [SEG_BEATS_W-1:0] left_after;

    assign alloc_here = accept && (alloc_idx == e[EXP_IDX_W-1:0]);
    assign grant_here = grant[e];
    assign done_here = wr_wsched_done_valid && (wr_wsched_done_entry == e[EXP_IDX_W-1:0]);
    assign respond_here = done_any && (done_idx == e[EXP_IDX_W-1:0]);
    assign left_after = entry[e].seg_left -
        (grant_here ? SEG_BEATS_W'(entry_burst_beats[e]) : SEG_BEATS_W'(0));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_valid[e]    <= 1'b0;
        entry_issued[e]   <= 1'b0;
        entry_aborted[e]  <= 1'b0;
        entry_error[e]    <= 1'b0;
        entry_late[e]     <= 1'b0;
        entry_inflight[e] <= '0;
      end else if (alloc_here) begin
        entry_valid[e]    <= 1'b1;
        entry_issued[e]   <= setup_issued;
        entry_aborted[e]  <= 1'b0;
        entry_error[e]    <= 1'b0;
        entry_late[e]     <= 1'b0;
        entry_inflight[e] <= '0;
      end else begin
        if (respond_here) entry_valid[e] <= 1'b0;
        if (entry_abort_hit[e]) entry_aborted[e] <= 1'b1;
        if (entry_valid[e] && (left_after == '0) && (entry[e].cols_left == '0)) begin
          entry_issued[e] <= 1'b1;
        end
        if (done_here && wr_wsched_done_error) entry_error[e] <= 1'b1;
        if (done_here && (entry_aborted[e] || entry_abort_hit[e])) entry_late[e] <= 1'b1;
        if (grant_here != done_here) begin
          entry_inflight[e] <= grant_here ? entry_inflight[e] + WR_OUTSTANDING_W'(1)
                                          : entry_inflight[e] - WR_OUTSTANDING_W'(1);
        end
      end
    end

    // Segment walk
    always_ff @(posedge clk) begin
      if (alloc_here) begin
        entry[e] <= setup;
      end else if (entry_valid[e] && (left_after == '0) && (entry[e].cols_left != '0)) begin
        entry[e].seg_addr       <= entry[e].col_addr;
        entry[e].seg_xbeat      <= entry[e].col_xbeat;
        entry[e].seg_left       <= entry[e].col_beats;
        entry[e].seg_last_bytes <= entry[e].col_last_bytes;
        entry[e].cols_left      <= entry[e].cols_left - K_W'(1);
        entry[e].col_addr       <= entry[e].col_addr + ADDR_W'(entry[e].col_pitch);
        entry[e].col_xbeat      <= entry[e].col_xbeat + XBEAT_W'(entry[e].col_beats);
      end else if (grant_here) begin
        entry[e].seg_addr  <= entry[e].seg_addr + (ADDR_W'(entry_burst_beats[e]) << BEAT_SHIFT);
        entry[e].seg_xbeat <= entry[e].seg_xbeat + XBEAT_W'(entry_burst_beats[e]);
        entry[e].seg_left  <= left_after;
      end
    end
  end

  // One export response a cycle, an entry that ended on a write response first. At most one
  // such entry becomes done per cycle, so its response keeps the fixed delay that msv_cmd
  // relies on for wb_time. Stopped entries carry no time and can wait.
  always_comb begin
    done_any = 1'b0;
    done_idx = '0;
    for (int e = EXP_ENTRIES - 1; e >= 0; e--) begin
      if (entry_done[e] && entry_stopped[e]) begin
        done_any = 1'b1;
        done_idx = EXP_IDX_W'(e);
      end
    end
    for (int e = EXP_ENTRIES - 1; e >= 0; e--) begin
      if (entry_done[e] && !entry_stopped[e]) begin
        done_any = 1'b1;
        done_idx = EXP_IDX_W'(e);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_cmd_exp_rsp_valid <= 1'b0;
    end else begin
      dma_cmd_exp_rsp_valid <= done_any;
    end
  end

  always_ff @(posedge clk) begin
    if (done_any) begin
      dma_cmd_exp_rsp.slot      <= entry[done_idx].slot;
      dma_cmd_exp_rsp.kind      <= entry[done_idx].kind;
      dma_cmd_exp_rsp.bus_error <= entry_error[done_idx];
      dma_cmd_exp_rsp.overrun   <= entry_aborted[done_idx];
      dma_cmd_exp_rsp.stopped   <= entry_stopped[done_idx];
    end
  end

endmodule
