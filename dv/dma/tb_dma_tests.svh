// Checks, drivers, monitors and the test sequence of tb_dma

localparam int unsigned WATCHDOG = 400000;
localparam int unsigned ROW_BEATS_MAX = (K_MAX + 7) / 8;

int unsigned passed = 0;
int unsigned failed = 0;
longint unsigned cycle = 0;

// Responses seen
msv_desc_rsp_t desc_rsps[$];
msv_pf_rsp_t pf_rsps[$];
msv_exp_rsp_t exp_rsps[$];
msv_rec_rsp_t rec_rsps[$];
msv_buserr_t buserr_rpts[$];

// Channel buffer model and the rows each prefetch may write
logic [AXI_DATA_W-1:0] chbuf[CHBUF_ROWS][ROW_BEATS_MAX];
int chbuf_owner[CHBUF_ROWS];
addr_t owner_addr[JOB_SLOTS];
longint unsigned owner_stride[JOB_SLOTS];
int unsigned owner_granule[JOB_SLOTS];
int unsigned owner_k[JOB_SLOTS];
int unsigned chbuf_writes = 0;
int unsigned chbuf_bad = 0;

// Export buffer shadow, and reads forbidden after an abort
logic [63:0] xshadow[3][2][U_WORDS];
bit xread_forbidden[3][2];
int unsigned xread_bad = 0;

// Expected export bytes, and those that must be written even when other exports overrun
logic [7:0] expect_bytes[addr_t];
bit must_bytes[addr_t];
bit put_required = 0;

// Bus error reports of both directions in one cycle
int unsigned buserr_pairs = 0;

function automatic void check(bit ok, string what);
  if (ok) begin
    passed++;
  end else begin
    failed++;
    $display("FAIL @%0d: %s", cycle, what);
  end
endfunction

always @(posedge clk) begin
  cycle++;
  if (cycle > WATCHDOG) begin
    failed++;
    $display("FAIL: cycle watchdog at %0d", cycle);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end
end

// Monitors
always @(posedge clk) begin
  if (rst_n) begin
    if (desc_rsp_valid) desc_rsps.push_back(desc_rsp);
    if (pf_rsp_valid) pf_rsps.push_back(pf_rsp);
    if (exp_rsp_valid) exp_rsps.push_back(exp_rsp);
    if (rec_rsp_valid) rec_rsps.push_back(rec_rsp);
    // A read and a write report of one cycle are logged read first
    if (rd_buserr_valid) buserr_rpts.push_back(rd_buserr);
    if (wr_buserr_valid) buserr_rpts.push_back(wr_buserr);
    if (rd_buserr_valid && wr_buserr_valid) buserr_pairs++;
    if (chbuf_wr_valid) begin
      int owner;
      logic [AXI_DATA_W-1:0] want;
      addr_t a;
      chbuf_writes++;
      owner = chbuf_owner[chbuf_wr_row];
      if (owner < 0 || int'(chbuf_wr_part) * 8 >= int'(owner_k[owner])) begin
        chbuf_bad++;
        $display("FAIL @%0d: channel write to row %0d part %0d outside any prefetch", cycle,
                 chbuf_wr_row, chbuf_wr_part);
      end else begin
        int unsigned m;
        m = (int'(chbuf_wr_row) - int'(owner_granule[owner]) * GRANULE_ROWS + CHBUF_ROWS) % CHBUF_ROWS;
        a = owner_addr[owner] + owner_stride[owner] * m + 32 * chbuf_wr_part;
        for (int unsigned i = 0; i < 32; i++) want[8*i+:8] = u_mem.read_byte(a + i);
        if (want != chbuf_wr_data) begin
          chbuf_bad++;
          $display("FAIL @%0d: channel row %0d part %0d data differs from memory at %h", cycle,
                   chbuf_wr_row, chbuf_wr_part, a);
        end
      end
      chbuf[chbuf_wr_row][chbuf_wr_part] <= chbuf_wr_data;
    end
    if (xbuf_rd_valid && xread_forbidden[int'(xbuf_rd_kind)][xbuf_rd_bank]) begin
      xread_bad++;
      $display("FAIL @%0d: export buffer read of kind %0d bank %0d after its abort", cycle,
               xbuf_rd_kind, xbuf_rd_bank);
    end
  end
end

// Reservation ends of several export banks. Each bank writes to its own region (0x20 plus kind
// times two plus bank in address bits 39:32) and answers on the slot of the same number. We log
// the last write response of every bank, its abort and its export response, in cycles counted
// at the clock edge that samples them.
localparam int unsigned END_BASE = 'h20;
localparam int unsigned END_BANKS = msv_dma_pkg::WR_BANKS;

bit end_on = 0;
longint unsigned end_clock = 0;
int unsigned end_aw_bank[$];
longint unsigned end_b_last[END_BANKS];
bit end_b_seen[END_BANKS];
longint unsigned end_abort_cycle[END_BANKS];
longint unsigned end_rsp_cycle[END_BANKS];
msv_exp_rsp_t end_rsp[END_BANKS];
int unsigned end_rsp_count[END_BANKS];

always @(posedge clk) begin
  if (rst_n && end_on) begin
    if (axi_awvalid && axi_awready) end_aw_bank.push_back(int'(axi_awaddr[39:32]) - END_BASE);
    if (axi_bvalid && axi_bready && end_aw_bank.size() != 0) begin
      int unsigned b;
      b = end_aw_bank.pop_front();
      if (b < END_BANKS) begin
        end_b_last[b] = end_clock;
        end_b_seen[b] = 1;
      end
    end
    for (int unsigned b = 0; b < END_BANKS; b++) begin
      if (exp_abort_banks[b]) end_abort_cycle[b] = end_clock;
    end
    if (exp_rsp_valid && exp_rsp.slot < END_BANKS) begin
      end_rsp_cycle[exp_rsp.slot] = end_clock;
      end_rsp[exp_rsp.slot] = exp_rsp;
      end_rsp_count[exp_rsp.slot]++;
    end
    end_clock++;
  end
end

// Write port share. Every export bank writes to its own 4 GB region (stream 0 to 5 is kind
// times two plus bank, as its tracker share) and records to region 6. A burst of an export is
// next in its export from the export request or from the last beat of the export's previous
// burst, and its wait runs from there to its own last beat. A bank that holds its whole share
// may go on two cycles after the response of its oldest burst, so its turn runs from the later
// of the two. A burst must end within 86 cycles of its bank joining the round (one cycle after
// the request, or the rejoin), or within 82 cycles of the previous burst's last beat, and burst
// j of an export within E(j) of the join while its responses come within WRITE_ALLOW of their
// last beat (interface specification, section Exports).
localparam int unsigned SHARE_STREAMS = 7;
localparam int unsigned SHARE_REC = 6;
localparam int unsigned SHARE_BASE = 'h10;
localparam int unsigned SHARE_WAIT_MAX = 112;
localparam int unsigned SHARE_JOIN_TURN = 102;
localparam int unsigned SHARE_NEXT_TURN = 98;
localparam int unsigned SHARE_RESPONSE_MAX = 448;
// Longest turns that can occur, with bursts of the SIGMA and V banks at 8 beats at most
localparam int unsigned SHARE_JOIN_REACH = 86;
localparam int unsigned SHARE_NEXT_REACH = 82;
localparam int unsigned SHARE_FREE_DELAY = 2;

bit share_on = 0;
longint unsigned share_cycle = 0;
longint unsigned share_next[SHARE_STREAMS];
int unsigned share_aw_stream[$];
int unsigned share_wait_max[SHARE_STREAMS];
int unsigned share_turn_max[SHARE_STREAMS];
bit share_next_join[SHARE_STREAMS];
bit share_stalled = 0;
int unsigned share_bursts[SHARE_STREAMS];
int unsigned share_late = 0;
int unsigned share_beat = 0;
int unsigned share_gap = 0;
int unsigned share_gap_max = 0;
int unsigned share_spacing_max = 0;
longint unsigned share_prev_first = 0;
bit share_seen_first = 0;
int unsigned share_idle = 0;
int unsigned share_busy = 0;
longint unsigned share_ready_sum = 0;
int unsigned share_all_ready = 0;

// Responses per stream, share use and export spans
int unsigned share_b_stream[$];
longint unsigned share_b_last[$];
longint unsigned share_b_cycle[SHARE_STREAMS][$];
int unsigned share_open[SHARE_STREAMS];
int unsigned share_open_max[SHARE_STREAMS];
int unsigned share_over = 0;
int unsigned share_resp_min = 0;
int unsigned share_resp_max = 0;
longint unsigned share_exp_start[SHARE_REC];
int unsigned share_exp_bursts[SHARE_REC];
int unsigned share_exports = 0;
// Per export burst: bursts of its export so far and cycles since its request
int unsigned share_span_index[$];
int unsigned share_span_cycles[$];
int unsigned share_span_stream[$];
// Per export: bursts, cycles from request to response
int unsigned share_export_bursts[$];
int unsigned share_export_cycles[$];

// Reservation ends of the share exports, formed as msv_cmd forms them. The producer finished
// two cycles before the request was taken, F = finish + D with the drain bound
// D = 112 × N + WRITE_ALLOW + floor((N - 1) / 5) × max(0, WRITE_ALLOW - 448), and an export
// that has not answered by F is aborted in F. A stopped export must end at the later of F and
// the response of its last issued burst, and that burst's last beat leaves by F + 20.
localparam int unsigned SHARE_REQUEST_DELAY = 2;
localparam int unsigned SHARE_STOP_BEATS = 20;

int unsigned share_allow = 256;
longint unsigned share_exp_end[SHARE_REC];
bit share_exp_open[SHARE_REC];
bit share_exp_aborted[SHARE_REC];
longint unsigned share_exp_b_last[SHARE_REC];
bit share_exp_b_seen[SHARE_REC];
int unsigned share_aborts = 0;
int unsigned share_end_bad = 0;
int share_stop_late_max = 0;

// Bursts of an export, from its segments as the interface specification cuts them
function automatic int unsigned segment_bursts(addr_t a, int unsigned beats);
  int unsigned n;
  n = 0;
  while (beats != 0) begin
    int unsigned c;
    c = (4096 - int'(a % 4096)) / 32;
    if (c > 16) c = 16;
    if (c > beats) c = beats;
    a += 32 * c;
    beats -= c;
    n++;
  end
  return n;
endfunction

function automatic int unsigned spec_bursts(msv_exp_req_t r);
  int unsigned n;
  int unsigned k;
  int unsigned m;
  int unsigned t;
  k = int'(r.k);
  m = int'(r.m);
  t = int'(r.t);
  n = 0;
  case (r.kind)
    EXPORT_GRAM: n = segment_bursts(r.addr, (k * (k + 1) + 7) / 8);
    EXPORT_SV: begin
      if (r.want_sigma) n += segment_bursts(r.addr, (t + 3) / 4);
      if (r.want_v) begin
        for (int unsigned c = 0; c < t; c++) begin
          n += segment_bursts(r.addr + 256 + 32 * ((k + 3) / 4) * c, (k + 3) / 4);
        end
      end
    end
    default: begin
      if (r.u_int16) begin
        n = segment_bursts(r.addr, 1);
        for (int unsigned c = 0; c < t; c++) begin
          n += segment_bursts(r.addr + 32 + longint'(r.pitch) * c, (m + 7) / 8);
        end
      end else begin
        for (int unsigned c = 0; c < t; c++) begin
          n += segment_bursts(r.addr + longint'(r.pitch) * c, (m + 3) / 4);
        end
      end
    end
  endcase
  return n;
endfunction

// msv_cmd's abort of every share export still open at its reservation end, in that cycle
always @(negedge clk) begin
  if (rst_n && share_on) begin
    logic [msv_dma_pkg::WR_BANKS-1:0] banks;
    banks = '0;
    for (int unsigned s = 0; s < SHARE_REC; s++) begin
      if (share_exp_open[s] && !share_exp_aborted[s] && share_cycle + 1 == share_exp_end[s] &&
          !(exp_rsp_valid && exp_rsp.slot == SLOT_W'(s))) begin
        banks[s] = 1'b1;
        share_exp_aborted[s] = 1;
        share_aborts++;
        xread_forbidden[s/2][s%2] = 1;
      end
    end
    exp_abort_banks = banks;
  end
end

function automatic int unsigned share_stream(logic [ADDR_W-1:0] a);
  return int'(a[39:32]) - SHARE_BASE;
endfunction

function automatic int unsigned share_of(int unsigned s);
  return (s == SHARE_REC) ? msv_dma_pkg::WR_RECORD_SHARE : msv_dma_pkg::WR_BANK_SHARE;
endfunction

always @(posedge clk) begin
  if (rst_n && share_on) begin
    int unsigned ready;
    bit queued;
    share_cycle++;
    if (exp_req_valid && exp_req_ready) begin
      int unsigned s;
      s = share_stream(exp_req.addr);
      share_next[s] = share_cycle;
      share_next_join[s] = 1;
      share_exp_start[s] = share_cycle;
      share_exp_bursts[s] = 0;
      share_exp_end[s] = share_cycle - SHARE_REQUEST_DELAY +
          share_drain(spec_bursts(exp_req), share_allow);
      share_exp_open[s] = 1;
      share_exp_aborted[s] = 0;
      share_exp_b_seen[s] = 0;
    end
    if (rec_req_valid && rec_req_ready) begin
      share_next[SHARE_REC] = share_cycle;
      share_next_join[SHARE_REC] = 1;
    end
    if (axi_awvalid && axi_awready) begin
      int unsigned s;
      s = share_stream(axi_awaddr);
      share_aw_stream.push_back(s);
      share_open[s]++;
      if (share_open[s] > share_open_max[s]) share_open_max[s] = share_open[s];
      if (share_open[s] > share_of(s)) begin
        share_over++;
        $display("FAIL @%0d: stream %0d has %0d write bursts outstanding", cycle, s,
                 share_open[s]);
      end
    end
    if (axi_bvalid && axi_bready) begin
      int unsigned s;
      int unsigned r;
      s = share_b_stream.pop_front();
      r = int'(share_cycle - share_b_last.pop_front());
      if (share_resp_min == 0 || r < share_resp_min) share_resp_min = r;
      if (r > share_resp_max) share_resp_max = r;
      share_b_cycle[s].push_back(share_cycle);
      share_open[s]--;
      if (s < SHARE_REC) begin
        share_exp_b_last[s] = share_cycle;
        share_exp_b_seen[s] = 1;
      end
    end
    if (exp_rsp_valid && exp_rsp.slot < SHARE_REC) begin
      int unsigned s;
      longint unsigned f;
      s = int'(exp_rsp.slot);
      f = share_exp_end[s];
      share_export_bursts.push_back(share_exp_bursts[s]);
      share_export_cycles.push_back(int'(share_cycle - share_exp_start[s]));
      share_exp_open[s] = 0;
      if (share_exp_aborted[s]) begin
        longint unsigned want;
        longint unsigned seen;
        // The end msv_cmd takes: F for a stopped export, else its last response three cycles back
        want = (share_exp_b_seen[s] && share_exp_b_last[s] > f) ? share_exp_b_last[s] : f;
        seen = exp_rsp.stopped ? f : share_cycle - 3;
        if (seen < f) seen = f;
        if (!exp_rsp.overrun || seen != want ||
            (!exp_rsp.stopped && !(share_exp_b_seen[s] && share_exp_b_last[s] + 3 == share_cycle)))
        begin
          share_end_bad++;
          $display("FAIL @%0d: stream %0d stopped at F ends at F + %0d, its last response at F + %0d, overrun %0d",
                   cycle, s, seen - f, want - f, exp_rsp.overrun);
        end
        if (int'(want - f) > share_stop_late_max) share_stop_late_max = int'(want - f);
      end else if (share_cycle > f || exp_rsp.overrun) begin
        share_end_bad++;
        $display("FAIL @%0d: stream %0d answered %0d cycles after its reservation end, overrun %0d",
                 cycle, s, share_cycle - f, exp_rsp.overrun);
      end
    end

    // Ready requesters, and W cycles without a beat while a burst is ready or queued
    ready = $countones(u_dma.u_wsched.req);
    queued = !u_dma.u_wr.wq_empty || u_dma.u_wr.data_valid_s1 || !u_dma.u_wr.wout_empty;
    share_ready_sum += longint'(ready);
    if (ready == SHARE_STREAMS) share_all_ready++;
    if (axi_wvalid && axi_wready) begin
      if (share_gap > share_gap_max) share_gap_max = share_gap;
      share_gap = 0;
    end
    if (ready != 0 || queued) begin
      share_busy++;
      if (!(axi_wvalid && axi_wready)) begin
        share_idle++;
        share_gap++;
      end
    end else begin
      share_gap = 0;
    end

    if (axi_wvalid && axi_wready) begin
      if (share_beat == 0) begin
        if (share_seen_first && share_cycle - share_prev_first > share_spacing_max) begin
          share_spacing_max = int'(share_cycle - share_prev_first);
        end
        share_prev_first = share_cycle;
        share_seen_first = 1;
      end
      share_beat++;
      if (axi_wlast) begin
        int unsigned s;
        int unsigned n;
        int unsigned wait_cycles;
        int unsigned turn;
        int unsigned turn_max;
        bit rejoin;
        longint unsigned from;
        s = share_aw_stream.pop_front();
        share_b_stream.push_back(s);
        share_b_last.push_back(share_cycle);

        // The turn starts when the burst is next and its bank has a share free
        n = share_bursts[s];
        from = share_next[s];
        rejoin = 0;
        if (n >= share_of(s) && share_b_cycle[s].size() > n - share_of(s) &&
            share_b_cycle[s][n-share_of(s)] + SHARE_FREE_DELAY >= from) begin
          from = share_b_cycle[s][n-share_of(s)] + SHARE_FREE_DELAY;
          rejoin = 1;
        end
        wait_cycles = int'(share_cycle - share_next[s]);
        turn = int'(share_cycle - from);
        if (rejoin) begin
          turn_max = SHARE_JOIN_REACH;
        end else if (share_next_join[s]) begin
          turn_max = SHARE_JOIN_REACH + 1;
        end else begin
          turn_max = SHARE_NEXT_REACH;
        end
        share_next_join[s] = 0;
        share_next[s] = share_cycle;
        share_bursts[s]++;
        if (wait_cycles > share_wait_max[s]) share_wait_max[s] = wait_cycles;
        if (turn > share_turn_max[s]) share_turn_max[s] = turn;
        if (s != SHARE_REC && turn > turn_max && !share_stalled) begin
          share_late++;
          $display("FAIL @%0d: stream %0d burst %0d took %0d cycles, %0d allowed", cycle, s, n,
                   turn, turn_max);
        end
        if (s != SHARE_REC) begin
          share_exp_bursts[s]++;
          share_span_index.push_back(share_exp_bursts[s]);
          share_span_cycles.push_back(int'(share_cycle - share_exp_start[s]));
          share_span_stream.push_back(s);
        end
        share_beat = 0;
      end
    end
  end
end

// Bound E(j) on the last beat of burst j from the join with responses within L cycles,
// E(5k + r) = 98 × r + 4 + (max(L, 448) + 104) × k
function automatic int share_span_bound(int unsigned j, int unsigned latency);
  int unsigned k;
  int unsigned r;
  int unsigned round;
  k = (j - 1) / 5;
  r = j - 5 * k;
  round = ((latency > SHARE_RESPONSE_MAX) ? latency : SHARE_RESPONSE_MAX) + SHARE_FREE_DELAY +
      SHARE_JOIN_TURN;
  return int'(SHARE_NEXT_TURN * r + SHARE_JOIN_TURN - SHARE_NEXT_TURN + round * k);
endfunction

// Drain bound of an export of n bursts
function automatic longint unsigned share_drain(int unsigned n, int unsigned allow);
  longint unsigned excess;
  excess = (allow > SHARE_RESPONSE_MAX) ? longint'(allow - SHARE_RESPONSE_MAX) : 0;
  return longint'(SHARE_WAIT_MAX * n + allow) + longint'((n == 0) ? 0 : (n - 1) / 5) * excess;
endfunction

// Longest excess of the export spans over their bounds, for response latency r. Burst j must
// end within E(j) of the join, one cycle after the request, and the export must answer within
// its last burst's bound plus r and the three cycles from the response.
function automatic void share_excess(int unsigned r, output int burst_over, output int export_over);
  burst_over  = -1000000;
  export_over = -1000000;
  foreach (share_span_index[i]) begin
    int over;
    over = int'(share_span_cycles[i]) - 1 - share_span_bound(share_span_index[i], r);
    if (over > burst_over) burst_over = over;
  end
  foreach (share_export_bursts[i]) begin
    int over;
    over = int'(share_export_cycles[i]) - 1 - share_span_bound(share_export_bursts[i], r) -
        int'(r) - 3;
    if (over > export_over) export_over = over;
  end
endfunction

task automatic wait_cycles(int unsigned n);
  repeat (n) @(negedge clk);
endtask

// Request drivers. Inputs change at the falling edge and READY is sampled there, so the
// handshake is taken at the following rising edge.
task automatic hold_until(ref logic ready);
  #1;
  while (!ready) begin
    @(negedge clk);
    #1;
  end
  @(negedge clk);
endtask

task automatic send_desc(int unsigned ring, addr_t a);
  @(negedge clk);
  desc_req.ring  = RING_W'(ring);
  desc_req.addr  = a;
  desc_req_valid = 1'b1;
  hold_until(desc_req_ready);
  desc_req_valid = 1'b0;
endtask

task automatic send_pf(int unsigned slot, addr_t a, longint unsigned stride, int unsigned m,
                       int unsigned k, int unsigned granule, int unsigned ring = 0);
  @(negedge clk);
  pf_req.slot = SLOT_W'(slot);
  pf_req.ring = RING_W'(ring);
  pf_req.in_addr = a;
  pf_req.in_stride = 32'(stride);
  pf_req.m = M_W'(m);
  pf_req.k = K_W'(k);
  pf_req.granule = GRANULE_W'(granule);
  pf_req_valid = 1'b1;
  hold_until(pf_req_ready);
  pf_req_valid = 1'b0;
endtask

task automatic send_cancel(int unsigned slot);
  @(negedge clk);
  pf_cancel_slot  = SLOT_W'(slot);
  pf_cancel_valid = 1'b1;
  @(negedge clk);
  pf_cancel_valid = 1'b0;
endtask

task automatic send_exp(msv_exp_req_t r);
  @(negedge clk);
  exp_req = r;
  exp_req_valid = 1'b1;
  hold_until(exp_req_ready);
  exp_req_valid = 1'b0;
  // The bank belongs to this export from here on
  xread_forbidden[int'(r.kind)][r.bank] = 0;
endtask

task automatic send_abort(msv_export_e kind, bit bank);
  @(negedge clk);
  exp_abort_banks = msv_dma_pkg::WR_BANKS'(1) << export_bank(kind, bank);
  // No read of the bank from the abort cycle on
  xread_forbidden[int'(kind)][bank] = 1;
  @(negedge clk);
  exp_abort_banks = '0;
endtask

task automatic send_rec(int unsigned ring, addr_t a, msv_record_t rec);
  @(negedge clk);
  rec_req.ring   = RING_W'(ring);
  rec_req.addr   = a;
  rec_req.record = rec;
  rec_req_valid  = 1'b1;
  hold_until(rec_req_ready);
  rec_req_valid = 1'b0;
endtask

typedef enum {
  RSP_DESC,
  RSP_PF,
  RSP_EXP,
  RSP_REC
} rsp_e;

function automatic int unsigned rsp_count(rsp_e which);
  case (which)
    RSP_DESC: return desc_rsps.size();
    RSP_PF:   return pf_rsps.size();
    RSP_EXP:  return exp_rsps.size();
    default:  return rec_rsps.size();
  endcase
endfunction

task automatic wait_count(rsp_e which, int unsigned want, string what);
  int unsigned n;
  n = 0;
  while (rsp_count(
      which
  ) < want && n < 50000) begin
    @(negedge clk);
    n++;
  end
  // Let any late extra response show up
  repeat (20) @(negedge clk);
  check(rsp_count(which) == want, $sformatf("%s: %0d of %0d responses", what, rsp_count(which), want
        ));
endtask

// Bus error reports against the bursts that the memory failed. A test injects one error, so
// exactly one failing burst is expected, at want_addr unless want_addr is all ones.
task automatic check_buserr(string what, logic [1:0] source, int unsigned ring, addr_t want_addr);
  repeat (10) @(negedge clk);
  check(u_mem.fail_log.size() == 1, $sformatf(
        "%s: %0d failing bursts, want 1", what, u_mem.fail_log.size()));
  check(buserr_rpts.size() == u_mem.fail_log.size(), $sformatf(
        "%s: %0d bus error reports for %0d failing bursts",
        what,
        buserr_rpts.size(),
        u_mem.fail_log.size()
        ));
  if (u_mem.fail_log.size() != 0 && want_addr != '1) begin
    check(u_mem.fail_log[0].addr == want_addr, $sformatf(
          "%s: failing burst at %h, want %h", what, u_mem.fail_log[0].addr, want_addr));
  end
  foreach (buserr_rpts[i]) begin
    if (i < u_mem.fail_log.size()) begin
      check(
          buserr_rpts[i].addr == ADDR_W'(u_mem.fail_log[i].addr), $sformatf(
          "%s: bus error address %h, burst at %h", what, buserr_rpts[i].addr, u_mem.fail_log[i].addr
          ));
      check(
          buserr_rpts[i].resp == u_mem.fail_log[i].resp, $sformatf(
          "%s: bus error response %0d, want %0d", what, buserr_rpts[i].resp, u_mem.fail_log[i].resp
          ));
      check(buserr_rpts[i].source == source, $sformatf(
            "%s: bus error source %0d, want %0d", what, buserr_rpts[i].source, source));
      check(buserr_rpts[i].ring == RING_W'(ring), $sformatf(
            "%s: bus error ring %0d, want %0d", what, buserr_rpts[i].ring, ring));
    end
  end
  buserr_rpts.delete();
  u_mem.fail_log.delete();
endtask

// Error response of the next injected error, SLVERR or DECERR
task automatic pick_err_resp();
  u_mem.err_resp = $urandom_range(1) ? 2'b11 : 2'b10;
  buserr_rpts.delete();
  u_mem.fail_log.delete();
endtask

// Fill one export buffer bank with random words, one a cycle
task automatic fill_xbuf(int unsigned kind, bit bank, int unsigned words);
  for (int unsigned w = 0; w < words; w++) begin
    logic [63:0] d;
    d = {$urandom, $urandom};
    @(negedge clk);
    xshadow[kind][bank][w] = d;
    xwr_bank = bank;
    xwr_valid[kind] = 1'b1;
    xwr_addr = 16'(w);
    xwr_data = d;
  end
  @(negedge clk);
  xwr_valid[kind] = 1'b0;
endtask

// Expected bytes of an export, from the address table of the interface specification
function automatic void put_bytes(addr_t a, logic [63:0] v, int unsigned n);
  for (int unsigned i = 0; i < n; i++) begin
    expect_bytes[a+i] = v[8*i+:8];
    if (put_required) must_bytes[a+i] = 1;
  end
endfunction

function automatic void expect_export(msv_exp_req_t r);
  int unsigned kind;
  int unsigned k;
  int unsigned m;
  int unsigned t;
  kind = int'(r.kind);
  k = int'(r.k);
  m = int'(r.m);
  t = int'(r.t);
  case (r.kind)
    EXPORT_GRAM: begin
      for (int unsigned row = 0; row < k; row++) begin
        for (int unsigned col = row; col < k; col++) begin
          int unsigned idx;
          idx = row * k - (row * (row - 1)) / 2 + col - row;
          if (row == 0) idx = col;
          put_bytes(r.addr + 8 * idx, xshadow[kind][r.bank][idx], 8);
        end
      end
    end
    EXPORT_SV: begin
      int unsigned kb;
      kb = (k + 3) / 4;
      if (r.want_sigma) begin
        for (int unsigned i = 0; i < t; i++) put_bytes(r.addr + 8 * i, xshadow[kind][r.bank][i], 8);
      end
      if (r.want_v) begin
        for (int unsigned c = 0; c < t; c++) begin
          for (int unsigned row = 0; row < k; row++) begin
            put_bytes(r.addr + 256 + 32 * kb * c + 8 * row, xshadow[kind][r.bank][32+c*kb*4+row],
                      8);
          end
        end
      end
    end
    default: begin
      if (!r.u_int16) begin
        int unsigned mb;
        mb = (m + 3) / 4;
        for (int unsigned c = 0; c < t; c++) begin
          for (int unsigned row = 0; row < m; row++) begin
            put_bytes(r.addr + longint'(r.pitch) * c + 8 * row, xshadow[kind][r.bank][c*mb*4+row],
                      8);
          end
        end
      end else begin
        int unsigned mb;
        mb = (m + 7) / 8;
        for (int unsigned c = 0; c < t; c++) begin
          logic [63:0] sw;
          sw = xshadow[kind][r.bank][U_WORDS-4+c/8];
          put_bytes(r.addr + c, 64'(sw[8*(c%8)+:8]), 1);
          for (int unsigned row = 0; row < m; row++) begin
            logic [63:0] w;
            w = xshadow[kind][r.bank][c*mb*4+row/2];
            put_bytes(r.addr + 32 + longint'(r.pitch) * c + 4 * row, 64'(w[32*(row%2)+:32]), 4);
          end
        end
      end
    end
  endcase
endfunction

// Every expected byte written with its value, and nothing else written
function automatic void check_written(string what, bit all_required);
  int unsigned missing;
  int unsigned wrong;
  int unsigned extra;
  missing = 0;
  wrong   = 0;
  extra   = 0;
  foreach (expect_bytes[a]) begin
    if (!u_mem.written.exists(a)) begin
      if (all_required || must_bytes.exists(a)) missing++;
    end else if (u_mem.mem[a] !== expect_bytes[a]) begin
      wrong++;
      if (wrong < 4)
        $display("  %s: byte %h is %h, want %h", what, a, u_mem.mem[a], expect_bytes[a]);
    end
  end
  foreach (u_mem.written[a]) begin
    if (!expect_bytes.exists(a)) begin
      extra++;
      if (extra < 4) $display("  %s: byte %h written outside the export", what, a);
    end
  end
  check(missing == 0, $sformatf("%s: %0d expected bytes not written", what, missing));
  check(wrong == 0, $sformatf("%s: %0d bytes with the wrong value", what, wrong));
  check(extra == 0, $sformatf("%s: %0d padding or stray bytes written", what, extra));
endfunction

function automatic void clear_written();
  u_mem.written.delete();
  expect_bytes.delete();
  must_bytes.delete();
endfunction

function automatic void own_rows(int unsigned slot, addr_t a, longint unsigned stride,
                                 int unsigned m, int unsigned k, int unsigned granule);
  owner_addr[slot] = a;
  owner_stride[slot] = stride;
  owner_granule[slot] = granule;
  owner_k[slot] = k;
  for (int unsigned i = 0; i < m; i++)
  chbuf_owner[(granule*GRANULE_ROWS+i)%CHBUF_ROWS] = int'(slot);
endfunction

function automatic void free_rows();
  foreach (chbuf_owner[i]) chbuf_owner[i] = -1;
endfunction

// Channel rows in the channel buffer equal memory
function automatic void check_rows(string what, int unsigned slot, int unsigned m);
  int unsigned bad;
  bad = 0;
  for (int unsigned i = 0; i < m; i++) begin
    for (int unsigned p = 0; p < (owner_k[slot] + 7) / 8; p++) begin
      logic [AXI_DATA_W-1:0] want;
      addr_t a;
      a = owner_addr[slot] + owner_stride[slot] * i + 32 * p;
      for (int unsigned b = 0; b < 32; b++) want[8*b+:8] = u_mem.read_byte(a + b);
      if (chbuf[(owner_granule[slot]*GRANULE_ROWS+i)%CHBUF_ROWS][p] !== want) bad++;
    end
  end
  check(bad == 0, $sformatf("%s: %0d channel beats differ from memory", what, bad));
endfunction

// Read bursts a row walk needs, with the 4 KB split
function automatic int unsigned row_bursts(addr_t a, longint unsigned stride, int unsigned m,
                                           int unsigned k);
  int unsigned n;
  n = 0;
  for (int unsigned i = 0; i < m; i++) begin
    addr_t r;
    r = a + stride * i;
    n += ((r % 4096) + 32 * ((k + 7) / 8) > 4096) ? 2 : 1;
  end
  return n;
endfunction

function automatic addr_t rand_addr(int unsigned align);
  addr_t a;
  a = {32'h1, $urandom};
  return a - (a % align);
endfunction

function automatic void mem_config(int unsigned ready_pct, int unsigned valid_pct,
                                   int unsigned lat_min, int unsigned lat_max);
  u_mem.ar_ready_pct = ready_pct;
  u_mem.aw_ready_pct = ready_pct;
  u_mem.w_ready_pct = ready_pct;
  u_mem.r_valid_pct = valid_pct;
  u_mem.b_valid_pct = valid_pct;
  u_mem.lat_min = lat_min;
  u_mem.lat_max = lat_max;
  u_mem.b_lat_min = lat_min;
  u_mem.b_lat_max = lat_max;
endfunction

`include "tb_dma_seq.svh"
