// Test sequence of tb_dma

// Layer counts that fit every build
localparam int unsigned K_ODD = K_MAX / 2 + 1;
localparam int unsigned K_TWO_BEATS = (K_MAX < 16) ? K_MAX : 16;

task automatic reset_dut(int unsigned cycles);
  @(negedge clk);
  rst_n = 1'b0;
  desc_req_valid = 1'b0;
  pf_req_valid = 1'b0;
  pf_cancel_valid = 1'b0;
  exp_req_valid = 1'b0;
  exp_abort_banks = '0;
  rec_req_valid = 1'b0;
  foreach (xwr_valid[i]) xwr_valid[i] = 1'b0;
  repeat (cycles) @(posedge clk);
  #1;
  rst_n = 1'b1;
  desc_rsps.delete();
  pf_rsps.delete();
  exp_rsps.delete();
  rec_rsps.delete();
  buserr_rpts.delete();
  u_mem.fail_log.delete();
endtask

// Descriptors, one of them on an error range
task automatic test_desc();
  addr_t addrs[$];
  int unsigned n;
  n = 8;
  u_mem.err_lo.delete();
  u_mem.err_hi.delete();
  for (int unsigned i = 0; i < n; i++) begin
    addr_t a;
    a = rand_addr(64);
    addrs.push_back(a);
    for (int unsigned b = 0; b < 64; b++) u_mem.mem[a+b] = 8'($urandom);
  end
  u_mem.err_lo.push_back(addrs[5] + 32);
  u_mem.err_hi.push_back(addrs[5] + 33);
  pick_err_resp();
  desc_rsps.delete();
  for (int unsigned i = 0; i < n; i++) send_desc(i % 4, addrs[i]);
  for (int unsigned w = 0; w < 20000 && desc_rsps.size() < n; w++) @(negedge clk);
  check(desc_rsps.size() == n, $sformatf("descriptors: %0d of %0d responses", desc_rsps.size(), n));
  foreach (desc_rsps[i]) begin
    logic [511:0] want;
    for (int unsigned b = 0; b < 64; b++) want[8*b+:8] = u_mem.mem[addrs[i]+b];
    check(desc_rsps[i].ring == RING_W'(i % 4), $sformatf("descriptor %0d ring", i));
    check(desc_rsps[i].bus_error == (i == 5), $sformatf(
          "descriptor %0d bus error %0d", i, desc_rsps[i].bus_error));
    if (i != 5) check(desc_rsps[i].desc == want, $sformatf("descriptor %0d contents", i));
  end
  check_buserr("descriptors", 2'd0, 1, addrs[5]);
  u_mem.err_lo.delete();
  u_mem.err_hi.delete();
endtask

// Prefetches of random shape, rows placed across 4 KB pages
task automatic test_prefetch(int unsigned count, bit inject_error, int error_ring = -1);
  int unsigned slots[$];
  int unsigned ms[$];
  int unsigned bursts;
  int unsigned ar_before;
  int unsigned granule;
  int unsigned err_slot;
  int unsigned err_ring;
  addr_t err_addr;
  free_rows();
  pf_rsps.delete();
  pick_err_resp();
  ar_before = u_mem.ar_count[1];
  bursts = 0;
  granule = $urandom_range(GRANULES - 1);
  err_slot = $urandom_range(count - 1);
  for (int unsigned j = 0; j < count; j++) begin
    int unsigned m;
    int unsigned k;
    int unsigned ring;
    longint unsigned stride;
    addr_t a;
    ring = $urandom_range(RINGS - 1);
    if (inject_error && j == err_slot && error_ring >= 0) ring = error_ring;
    k = $urandom_range(K_MAX, 1);
    m = $urandom_range(GRANULE_ROWS, k);
    stride = 32 * $urandom_range(40, (k + 7) / 8);
    a = rand_addr(4096) + 4096 - 32 * $urandom_range(6, 1);
    own_rows(j, a, stride, m, k, granule);
    bursts += row_bursts(a, stride, m, k);
    if (inject_error && j == err_slot) begin
      err_addr = a + stride * (m - 1);
      err_ring = ring;
      u_mem.err_lo.push_back(err_addr);
      u_mem.err_hi.push_back(err_addr + 1);
    end
    slots.push_back(j);
    ms.push_back(m);
    send_pf(j, a, stride, m, k, granule, ring);
    granule = (granule + 1) % GRANULES;
  end
  wait_count(RSP_PF, count, "prefetch");
  foreach (pf_rsps[i]) begin
    check(pf_rsps[i].slot == SLOT_W'(slots[i]), $sformatf("prefetch response %0d in order", i));
    check(pf_rsps[i].cancelled == 1'b0, $sformatf("prefetch %0d not cancelled", i));
    check(pf_rsps[i].bus_error == (inject_error && i == err_slot), $sformatf(
          "prefetch %0d bus error %0d", i, pf_rsps[i].bus_error));
    if (!(inject_error && i == err_slot)) check_rows($sformatf("prefetch %0d", i), i, ms[i]);
  end
  check(u_mem.ar_count[1] - ar_before == bursts, $sformatf(
        "prefetch: %0d read bursts, want %0d", u_mem.ar_count[1] - ar_before, bursts));
  if (inject_error) begin
    check_buserr("prefetch", 2'd1, err_ring, err_addr);
  end else begin
    check(buserr_rpts.size() == 0, $sformatf(
          "prefetch: %0d bus error reports, want 0", buserr_rpts.size()));
  end
  u_mem.err_lo.delete();
  u_mem.err_hi.delete();
endtask

// A full channel at a beat a cycle, and 16 reads in flight on a slow memory
task automatic test_read_rate();
  longint unsigned start;
  int unsigned beats;
  addr_t a;
  free_rows();
  pf_rsps.delete();
  mem_config(100, 100, 12, 12);
  a = rand_addr(4096);
  own_rows(0, a, 32 * ROW_BEATS_MAX, M_MAX, K_MAX, 0);
  beats = M_MAX * ROW_BEATS_MAX;
  start = cycle;
  send_pf(0, a, 32 * ROW_BEATS_MAX, M_MAX, K_MAX, 0);
  wait_count(RSP_PF, 1, "read rate");
  check(cycle - start <= beats + beats / 10 + 40, $sformatf(
        "read rate: %0d beats took %0d cycles", beats, cycle - start));
  check_rows("read rate", 0, M_MAX);
  free_rows();
  pf_rsps.delete();
  mem_config(100, 100, 150, 200);
  u_mem.reads_open_max = 0;
  own_rows(1, a, 64, M_MAX, 8, 2);
  send_pf(1, a, 64, M_MAX, 8, 2);
  wait_count(RSP_PF, 1, "slow memory");
  check(u_mem.reads_open_max == AXI_MAX_READS, $sformatf(
        "outstanding reads peaked at %0d", u_mem.reads_open_max));
  check_rows("slow memory", 1, M_MAX);
endtask

// Cancel one prefetch in flight and one still queued
task automatic test_cancel();
  addr_t a[3];
  int unsigned ar_before;
  int unsigned issued_c;
  int unsigned a0_at_cancel;
  int unsigned a0_total;
  free_rows();
  pf_rsps.delete();
  mem_config(80, 90, 100, 160);
  u_mem.ar_log.delete();
  a[0] = rand_addr(4096);
  a[1] = rand_addr(4096) + 64'h1_0000_0000;
  a[2] = rand_addr(4096) + 64'h2_0000_0000;
  own_rows(2, a[0], 128, M_MAX, K_MAX, 0);
  own_rows(5, a[1], 96, M_MAX / 2, K_ODD, 4);
  own_rows(6, a[2], 64, M_MAX / 4, 8, 6);
  ar_before = u_mem.ar_count[1];
  send_pf(2, a[0], 128, M_MAX, K_MAX, 0);
  send_pf(5, a[1], 96, M_MAX / 2, K_ODD, 4);
  send_pf(6, a[2], 64, M_MAX / 4, 8, 6);
  wait_cycles(60);
  send_cancel(2);
  a0_at_cancel = 0;
  foreach (u_mem.ar_log[i]) begin
    if (u_mem.ar_log[i].addr >= a[0] && u_mem.ar_log[i].addr < a[0] + 128 * M_MAX) a0_at_cancel++;
  end
  send_cancel(6);
  wait_count(RSP_PF, 3, "cancel");
  a0_total = 0;
  foreach (u_mem.ar_log[i]) begin
    if (u_mem.ar_log[i].addr >= a[0] && u_mem.ar_log[i].addr < a[0] + 128 * M_MAX) a0_total++;
  end
  // Only the burst already on AR may still go out after the cancel
  check(a0_total <= a0_at_cancel + 1 && a0_total < M_MAX, $sformatf(
        "cancel in flight: %0d reads before the cancel, %0d in all", a0_at_cancel, a0_total));
  if (pf_rsps.size() == 3) begin
    check(pf_rsps[0].slot == 3'd2 && pf_rsps[0].cancelled && !pf_rsps[0].bus_error,
          "cancelled prefetch answers first, cancelled");
    check(pf_rsps[1].slot == 3'd5 && !pf_rsps[1].cancelled && !pf_rsps[1].bus_error,
          "prefetch behind a cancelled one completes");
    check(pf_rsps[2].slot == 3'd6 && pf_rsps[2].cancelled, "queued prefetch cancelled");
  end
  check_rows("prefetch behind a cancel", 5, M_MAX / 2);
  issued_c = 0;
  foreach (u_mem.ar_log[i]) begin
    if (u_mem.ar_log[i].addr >= a[2] && u_mem.ar_log[i].addr < a[2] + 64 * M_MAX) issued_c++;
  end
  check(issued_c == 0, $sformatf("queued cancelled prefetch issued %0d reads", issued_c));
  check(u_mem.ar_count[1] - ar_before < M_MAX + M_MAX / 2 + row_bursts(a[1], 96, M_MAX / 2, K_ODD),
        "cancel stopped the row walk");
  // Queued prefetch cancelled while the one ahead issues on a fast memory
  free_rows();
  pf_rsps.delete();
  mem_config(100, 100, 2, 6);
  u_mem.ar_log.delete();
  own_rows(1, a[0], 64, M_MAX / 2, K_TWO_BEATS, 0);
  own_rows(4, a[2], 64, M_MAX / 4, 8, 6);
  send_pf(1, a[0], 64, M_MAX / 2, K_TWO_BEATS, 0);
  send_pf(4, a[2], 64, M_MAX / 4, 8, 6);
  send_cancel(4);
  wait_count(RSP_PF, 2, "cancel of a queued prefetch");
  if (pf_rsps.size() == 2) begin
    check(pf_rsps[0].slot == 3'd1 && !pf_rsps[0].cancelled, "prefetch ahead of a cancel completes");
    check(pf_rsps[1].slot == 3'd4 && pf_rsps[1].cancelled && !pf_rsps[1].bus_error,
          "queued prefetch answers cancelled");
  end
  check_rows("prefetch ahead of a cancel", 1, M_MAX / 2);
  issued_c = 0;
  foreach (u_mem.ar_log[i]) begin
    if (u_mem.ar_log[i].addr >= a[2] && u_mem.ar_log[i].addr < a[2] + 64 * M_MAX) issued_c++;
  end
  check(issued_c == 0, $sformatf("queued cancelled prefetch issued %0d reads", issued_c));
  mem_config(100, 100, 2, 8);
endtask

// One export of a random shape
function automatic msv_exp_req_t rand_exp(msv_export_e kind, bit bank, int unsigned slot);
  msv_exp_req_t r;
  int unsigned  k;
  int unsigned  m;
  r = '0;
  k = $urandom_range(K_MAX, 1);
  m = $urandom_range(M_MAX, k);
  r.slot = SLOT_W'(slot);
  r.ring = RING_W'($urandom_range(RINGS - 1));
  r.kind = kind;
  r.bank = bank;
  r.k = K_W'(k);
  r.m = M_W'(m);
  r.t = K_W'($urandom_range(k, 1));
  r.want_sigma = 1'b1;
  r.want_v = 1'b1;
  if (kind == EXPORT_SV) begin
    case ($urandom_range(
        2
    ))
      0: r.want_sigma = 1'b0;
      1: r.want_v = 1'b0;
      default: ;
    endcase
  end
  r.u_int16 = (kind == EXPORT_U) && $urandom_range(1);
  r.pitch = 32 * ($urandom_range(8, 0) + (r.u_int16 ? (m + 7) / 8 : (m + 3) / 4));
  r.addr = rand_addr(32) + 64'(slot) * 64'h1_0000_0000;
  // Land some exports just below a page boundary
  if ($urandom_range(1)) r.addr = (r.addr | 64'hfff) - 64'h1f - 64'(32 * $urandom_range(5));
  return r;
endfunction

task automatic test_exports(int unsigned rounds, bit inject_error, int error_ring = -1);
  for (int unsigned round = 0; round < rounds; round++) begin
    msv_exp_req_t reqs[3];
    bit bank;
    int unsigned err_kind;
    clear_written();
    exp_rsps.delete();
    pick_err_resp();
    bank = 1'($urandom_range(1));
    err_kind = $urandom_range(2);
    fill_xbuf(0, bank, GRAM_WORDS);
    fill_xbuf(1, bank, SV_WORDS);
    fill_xbuf(2, bank, U_WORDS);
    for (int unsigned kind = 0; kind < 3; kind++) begin
      reqs[kind] = rand_exp(msv_export_e'(kind), bank, kind + 1);
      expect_export(reqs[kind]);
    end
    if (inject_error && error_ring >= 0) reqs[err_kind].ring = RING_W'(error_ring);
    if (inject_error) begin
      addr_t first;
      first = '1;
      foreach (expect_bytes[a])
      if (a >= reqs[err_kind].addr && a < reqs[err_kind].addr + 64'h1000_0000 && a < first)
        first = a;
      u_mem.err_lo.push_back(first);
      u_mem.err_hi.push_back(first + 1);
    end
    send_exp(reqs[2]);
    send_exp(reqs[0]);
    send_exp(reqs[1]);
    wait_count(RSP_EXP, 3, "exports");
    foreach (exp_rsps[i]) begin
      int unsigned kind;
      kind = int'(exp_rsps[i].kind);
      check(exp_rsps[i].slot == SLOT_W'(kind + 1), $sformatf("export response %0d slot", i));
      check(!exp_rsps[i].overrun, $sformatf("export %0d no overrun", kind));
      check(exp_rsps[i].bus_error == (inject_error && kind == err_kind), $sformatf(
            "export kind %0d bus error %0d", kind, exp_rsps[i].bus_error));
    end
    if (inject_error) begin
      check_buserr($sformatf("export kind %0d", err_kind), 2'd2, reqs[err_kind].ring, '1);
    end else begin
      check(buserr_rpts.size() == 0, $sformatf(
            "exports: %0d bus error reports, want 0", buserr_rpts.size()));
    end
    check_written($sformatf(
                  "exports round %0d (K %0d M %0d T %0d int16 %0d sigma %0d v %0d)",
                  round,
                  reqs[0].k,
                  reqs[2].m,
                  reqs[2].t,
                  reqs[2].u_int16,
                  reqs[1].want_sigma,
                  reqs[1].want_v
                  ), 1);
    u_mem.err_lo.delete();
    u_mem.err_hi.delete();
  end
endtask

// A full FP32 U export at a beat a cycle
task automatic test_write_rate();
  msv_exp_req_t r;
  longint unsigned start;
  int unsigned beats;
  clear_written();
  exp_rsps.delete();
  mem_config(100, 100, 4, 4);
  fill_xbuf(2, 1'b0, U_WORDS);
  r = '0;
  r.slot = 3'd4;
  r.kind = EXPORT_U;
  r.m = M_W'(M_MAX);
  r.k = K_W'(K_MAX);
  r.t = K_W'(K_MAX);
  r.pitch = 32'(8 * M_MAX);
  r.addr = rand_addr(4096);
  expect_export(r);
  beats = K_MAX * M_MAX / 4;
  start = cycle;
  send_exp(r);
  wait_count(RSP_EXP, 1, "write rate");
  check(cycle - start <= beats + beats / 10 + 40, $sformatf(
        "write rate: %0d beats took %0d cycles", beats, cycle - start));
  check_written("write rate", 1);
  mem_config(100, 100, 2, 8);
endtask

// A short export and a record are not held behind a large export
task automatic test_fairness();
  msv_exp_req_t big;
  msv_exp_req_t short_exp;
  msv_record_t rec;
  addr_t raddr;
  bit short_first;
  bit rec_first;
  bit big_done;
  clear_written();
  exp_rsps.delete();
  rec_rsps.delete();
  mem_config(100, 100, 4, 4);
  fill_xbuf(2, 1'b0, U_WORDS);
  fill_xbuf(0, 1'b0, GRAM_WORDS);
  big = '0;
  big.slot = 3'd1;
  big.kind = EXPORT_U;
  big.m = M_W'(M_MAX);
  big.k = K_W'(K_MAX);
  big.t = K_W'(K_MAX);
  big.pitch = 32'(8 * M_MAX);
  big.addr = rand_addr(4096);
  short_exp = '0;
  short_exp.slot = 3'd2;
  short_exp.kind = EXPORT_GRAM;
  short_exp.k = K_W'(2);
  short_exp.m = M_W'(2);
  short_exp.t = K_W'(1);
  short_exp.addr = rand_addr(32) + 64'h4_0000_0000;
  raddr = rand_addr(64) + 64'h5_0000_0000;
  for (int unsigned w = 0; w < 16; w++) rec[32*w+:32] = $urandom;
  for (int unsigned w = 0; w < 8; w++) put_bytes(raddr + 8 * w, rec[64*w+:64], 8);
  expect_export(big);
  expect_export(short_exp);
  send_exp(big);
  wait_cycles(20);
  send_exp(short_exp);
  send_rec(0, raddr, rec);
  short_first = 0;
  rec_first   = 0;
  for (int unsigned n = 0; n < 5000 && exp_rsps.size() < 2; n++) begin
    @(negedge clk);
    if (exp_rsps.size() == 1 && exp_rsps[0].kind == EXPORT_GRAM) short_first = 1;
    if (rec_rsps.size() == 1 && !big_done) rec_first = 1;
    foreach (exp_rsps[i]) if (exp_rsps[i].kind == EXPORT_U) big_done = 1;
  end
  wait_count(RSP_EXP, 2, "fairness exports");
  wait_count(RSP_REC, 1, "fairness record");
  check(short_first, "short export answered before the large one");
  check(rec_first, "record answered before the large export");
  check_written("fairness", 1);
  mem_config(100, 100, 2, 8);
endtask

// Abort of an export that drains slowly, with the bank refilled at once
task automatic test_abort();
  int unsigned  empty_before;
  msv_exp_req_t r;
  msv_exp_req_t other;
  clear_written();
  exp_rsps.delete();
  mem_config(15, 100, 2, 8);
  empty_before = u_mem.w_beats_empty;
  fill_xbuf(2, 1'b1, U_WORDS);
  fill_xbuf(0, 1'b1, GRAM_WORDS);
  r = rand_exp(EXPORT_U, 1'b1, 3);
  r.m = M_W'(M_MAX);
  r.t = K_W'(K_MAX);
  r.k = K_W'(K_MAX);
  r.u_int16 = 1'b0;
  r.pitch = 32'(8 * M_MAX);
  other = rand_exp(EXPORT_GRAM, 1'b1, 7);
  expect_export(r);
  expect_export(other);
  send_exp(r);
  send_exp(other);
  wait_cycles(150);
  // The write port holds only the burst on W and the next one, so the abort waits for a U burst
  // with beats still to send
  for (int unsigned n = 0; n < 5000; n++) begin
    if (!u_dma.u_wr.wq_empty && !u_dma.u_wr.wq_head.record &&
        (u_dma.u_wr.wq_head.kind == EXPORT_U) &&
        (32'(u_dma.u_wr.beat_idx) + 2 < 32'(u_dma.u_wr.wq_head.len))) begin
      break;
    end
    @(negedge clk);
  end
  send_abort(EXPORT_U, 1'b1);
  // New producer data in the aborted bank, which must never reach memory
  fill_xbuf(2, 1'b1, U_WORDS);
  wait_count(RSP_EXP, 2, "abort");
  foreach (exp_rsps[i]) begin
    if (exp_rsps[i].kind == EXPORT_U) begin
      check(exp_rsps[i].overrun && exp_rsps[i].slot == 3'd3, "aborted export has overrun");
    end else begin
      check(!exp_rsps[i].overrun && exp_rsps[i].slot == 3'd7, "other export unaffected");
    end
  end
  check_written("abort", 0);
  check(u_mem.w_beats_empty > empty_before,
        "beats of bursts issued before the abort went out with WSTRB low");
  check(xread_bad == 0, $sformatf("%0d export buffer reads after abort", xread_bad));
  xread_forbidden[2][1] = 0;
  mem_config(100, 100, 2, 8);
endtask

// Abort while the export streams at full rate, so the abort cycle meets a buffer read
task automatic test_abort_fast();
  msv_exp_req_t r;
  int unsigned  empty_before;
  clear_written();
  exp_rsps.delete();
  mem_config(100, 100, 2, 4);
  fill_xbuf(2, 1'b0, U_WORDS);
  r = '0;
  r.slot = 3'd5;
  r.kind = EXPORT_U;
  r.m = M_W'(M_MAX);
  r.k = K_W'(K_MAX);
  r.t = K_W'(K_MAX);
  r.pitch = 32'(8 * M_MAX);
  r.addr = rand_addr(4096);
  expect_export(r);
  empty_before = u_mem.w_beats_empty;
  send_exp(r);
  wait_cycles(40 + $urandom_range(20));
  send_abort(EXPORT_U, 1'b0);
  fill_xbuf(2, 1'b0, U_WORDS);
  wait_count(RSP_EXP, 1, "fast abort");
  if (exp_rsps.size() == 1)
    check(exp_rsps[0].overrun && exp_rsps[0].slot == 3'd5, "fast abort has overrun");
  check_written("fast abort", 0);
  check(xread_bad == 0, $sformatf("%0d export buffer reads after the fast abort", xread_bad));
  check(u_mem.w_beats_empty > empty_before, "fast abort sent queued beats with WSTRB low");
  xread_forbidden[2][0] = 0;
  mem_config(100, 100, 2, 8);
endtask

// Descriptors and channel rows at once, with read data of the two IDs interleaved beat by beat.
// The K_MAX 8 build reads rows of one beat, so only a descriptor burst can be split, and one
// round may by chance see no switch. Rounds are repeated, up to four, until one is seen.
task automatic test_interleave();
  addr_t daddr[12];
  addr_t a;
  int unsigned switches_before;
  mem_config(100, 100, 20, 40);
  switches_before = u_mem.r_switches;
  for (int unsigned round = 0; round < 4 && u_mem.r_switches == switches_before; round++) begin
    free_rows();
    desc_rsps.delete();
    pf_rsps.delete();
    for (int unsigned i = 0; i < 12; i++) begin
      daddr[i] = rand_addr(64) + 64'hb_0000_0000;
      for (int unsigned b = 0; b < 64; b++) u_mem.mem[daddr[i]+b] = 8'($urandom);
    end
    a = rand_addr(4096) + 64'hc_0000_0000;
    own_rows(2, a, 32 * ROW_BEATS_MAX, M_MAX, K_MAX, 0);
    fork
      for (int unsigned i = 0; i < 12; i++) send_desc(i % 4, daddr[i]);
      send_pf(2, a, 32 * ROW_BEATS_MAX, M_MAX, K_MAX, 0, 3);
    join
    wait_count(RSP_DESC, 12, "interleave descriptors");
    wait_count(RSP_PF, 1, "interleave prefetch");
    foreach (desc_rsps[i]) begin
      logic [511:0] want;
      for (int unsigned b = 0; b < 64; b++) want[8*b+:8] = u_mem.mem[daddr[i]+b];
      check(desc_rsps[i].desc == want && !desc_rsps[i].bus_error &&
            desc_rsps[i].ring == RING_W'(i % 4), $sformatf("interleave descriptor %0d", i));
    end
    if (pf_rsps.size() == 1) check(!pf_rsps[0].bus_error, "interleave prefetch without error");
    check_rows("interleave prefetch", 2, M_MAX);
  end
  check(u_mem.r_switches > switches_before, $sformatf(
        "interleave: %0d switches of ID inside a burst", u_mem.r_switches - switches_before));
  mem_config(100, 100, 2, 8);
endtask

// A large export of one kind, as a full-size job would have it
function automatic msv_exp_req_t big_exp(msv_export_e kind, bit bank, int unsigned slot, bit int16);
  msv_exp_req_t r;
  r = '0;
  r.slot = SLOT_W'(slot);
  r.ring = RING_W'($urandom_range(RINGS - 1));
  r.kind = kind;
  r.bank = bank;
  r.m = M_W'(M_MAX);
  r.k = K_W'(K_MAX);
  r.t = K_W'(K_MAX);
  r.want_sigma = 1'b1;
  r.want_v = 1'b1;
  r.u_int16 = (kind == EXPORT_U) && int16;
  r.pitch = 32 * (int16 ? (M_MAX + 7) / 8 : (M_MAX + 3) / 4);
  r.addr = rand_addr(4096) + 64'(slot) * 64'h1_0000_0000;
  return r;
endfunction

function automatic int unsigned xbuf_words(msv_export_e kind);
  case (kind)
    EXPORT_GRAM: return GRAM_WORDS;
    EXPORT_SV: return SV_WORDS;
    default: return U_WORDS;
  endcase
endfunction

typedef enum {
  STALL_AW,
  STALL_W,
  STALL_B
} stall_e;

// An export overruns on memory that stalls one write channel. The next job's producer refills the
// bank from the abort cycle on, and with handover the next export of the bank is requested while
// the aborted one still has bursts in flight. No byte may carry the new data.
task automatic test_overrun(msv_export_e kind, bit int16, stall_e stall, bit handover);
  msv_exp_req_t r;
  msv_exp_req_t next;
  bit bank;
  int unsigned beats_before;
  int unsigned cut;
  int unsigned waited;
  addr_t own_bytes[$];
  string what;
  what = $sformatf("overrun of export %0d int16 %0d, %s stalled%s", kind, int16, stall.name(),
                   handover ? ", next export at once" : "");
  clear_written();
  exp_rsps.delete();
  mem_config(100, 100, 2, 8);
  case (stall)
    STALL_AW: u_mem.aw_ready_pct = 4;
    STALL_W: u_mem.w_ready_pct = 4;
    default: begin
      u_mem.b_lat_min = 300;
      u_mem.b_lat_max = 400;
    end
  endcase
  bank = 1'($urandom_range(1));
  fill_xbuf(int'(kind), bank, xbuf_words(kind));
  r = big_exp(kind, bank, 2, int16);
  expect_export(r);
  foreach (expect_bytes[a]) own_bytes.push_back(a);
  beats_before = u_mem.w_beats_total;
  send_exp(r);

  // Abort once the export is under way, with the new producer writing from the same cycle
  waited = 0;
  while (u_mem.w_beats_total - beats_before < 2 && waited < 20000) begin
    @(negedge clk);
    waited++;
  end
  fork
    send_abort(kind, bank);
    fill_xbuf(int'(kind), bank, xbuf_words(kind));
  join
  if (handover) begin
    next = rand_exp(kind, bank, 6);
    next.k = K_W'((K_MAX < 4) ? K_MAX : 4);
    next.m = M_W'(16);
    next.t = K_W'(1);
    next.want_sigma = 1'b1;
    next.want_v = 1'b1;
    next.pitch = 32 * 8;
    put_required = 1;
    expect_export(next);
    put_required = 0;
    send_exp(next);
  end
  wait_count(RSP_EXP, handover ? 2 : 1, what);
  foreach (exp_rsps[i]) begin
    if (exp_rsps[i].slot == 3'd2) begin
      check(exp_rsps[i].overrun && !exp_rsps[i].bus_error && exp_rsps[i].kind == kind, $sformatf(
            "%s: overrun flagged", what));
      // Write responses come 300 cycles after the bursts, so some arrive after the abort
      if (stall == STALL_B) begin
        check(!exp_rsps[i].stopped, $sformatf("%s: ended on a write response", what));
      end
    end else begin
      check(!exp_rsps[i].overrun && !exp_rsps[i].bus_error && exp_rsps[i].slot == 3'd6,
            $sformatf("%s: next export complete", what));
    end
  end
  check_written(what, 0);
  cut = 0;
  foreach (own_bytes[i]) if (!u_mem.written.exists(own_bytes[i])) cut++;
  check(cut != 0, $sformatf("%s: the abort cut no byte, the test missed its case", what));
  check(xread_bad == 0, $sformatf("%s: %0d export buffer reads after the abort", what, xread_bad));
  xread_forbidden[int'(kind)][bank] = 0;
  mem_config(100, 100, 2, 8);
endtask

// The next export of a bank whose stopped export still has five bursts outstanding, with write
// responses 700 cycles plus the refill time of the bank after the stopped export's bursts, and
// 10 cycles after the new one's. The stopped export gives its bank's share back at the abort,
// so the new export issues its first five bursts while all five old ones wait for their
// responses, and it completes by its own reservation end with a WRITE_ALLOW 300 cycles above
// the old latency (interface specification, sections Exports and Concurrent events). The
// refill writes one word a cycle, so on the larger builds the old responses must outlast it.
bit stop_watch = 0;
addr_t stop_watch_old = 0;
addr_t stop_watch_new = 0;
int unsigned stop_watch_old_open = 0;
int unsigned stop_watch_new_open = 0;
int unsigned stop_watch_new_before = 0;
int unsigned stop_watch_most = 0;
longint unsigned stop_watch_new_b_last = 0;
int unsigned stop_watch_aw[$];

always @(posedge clk) begin
  if (rst_n && stop_watch) begin
    if (axi_awvalid && axi_awready) begin
      int unsigned slot;
      slot = (axi_awaddr >> 32 == stop_watch_old >> 32) ? 1 :
          (axi_awaddr >> 32 == stop_watch_new >> 32) ? 2 : 0;
      stop_watch_aw.push_back(slot);
      if (slot == 1) stop_watch_old_open++;
      if (slot == 2) begin
        stop_watch_new_open++;
        if (stop_watch_old_open == 5) stop_watch_new_before++;
      end
      if (stop_watch_old_open + stop_watch_new_open > stop_watch_most) begin
        stop_watch_most = stop_watch_old_open + stop_watch_new_open;
      end
    end
    if (axi_bvalid && axi_bready) begin
      int unsigned slot;
      slot = stop_watch_aw.pop_front();
      if (slot == 1) stop_watch_old_open--;
      if (slot == 2) begin
        stop_watch_new_open--;
        stop_watch_new_b_last = cycle;
      end
    end
  end
end

task automatic test_stopped_share(msv_export_e kind);
  msv_exp_req_t old;
  msv_exp_req_t next;
  bit bank;
  int unsigned share;
  int unsigned waited;
  int unsigned n;
  int unsigned allow;
  int unsigned old_latency;
  longint unsigned request;
  longint unsigned reservation_end;
  string what;
  what = $sformatf("stopped export %0d, next export of its bank", kind);
  old_latency = 700 + xbuf_words(kind);
  clear_written();
  exp_rsps.delete();
  mem_config(100, 100, 2, 8);
  u_mem.b_lat_min = old_latency;
  u_mem.b_lat_max = old_latency;
  bank = 1'($urandom_range(1));
  share = int'(export_bank(kind, bank));
  fill_xbuf(int'(kind), bank, xbuf_words(kind));
  old = big_exp(kind, bank, 2, 1'b0);
  next = big_exp(kind, bank, 6, 1'b0);
  stop_watch_old = old.addr;
  stop_watch_new = next.addr;
  stop_watch_old_open = 0;
  stop_watch_new_open = 0;
  stop_watch_new_before = 0;
  stop_watch_most = 0;
  stop_watch_aw.delete();
  stop_watch = 1;
  expect_export(old);
  send_exp(old);

  // Abort once the bank holds its whole share, then the next export with fast memory
  waited = 0;
  while (!(u_dma.u_wsched.bank_inflight[share] == 5 && stop_watch_old_open == 5) &&
         waited < 5000) begin
    @(negedge clk);
    waited++;
  end
  check(waited < 5000, $sformatf("%s: the stopped export filled its share", what));
  fork
    send_abort(kind, bank);
    fill_xbuf(int'(kind), bank, xbuf_words(kind));
  join
  u_mem.b_lat_min = 10;
  u_mem.b_lat_max = 10;
  n = spec_bursts(next);
  allow = old_latency + 300;
  put_required = 1;
  expect_export(next);
  put_required = 0;
  send_exp(next);
  request = cycle;
  reservation_end = request - 2 + share_drain(n, allow);
  wait_count(RSP_EXP, 2, what);
  stop_watch = 0;

  foreach (exp_rsps[i]) begin
    if (exp_rsps[i].slot == 3'd2) begin
      check(exp_rsps[i].overrun && !exp_rsps[i].bus_error, $sformatf("%s: overrun flagged", what));
    end else begin
      check(!exp_rsps[i].overrun && !exp_rsps[i].bus_error && exp_rsps[i].slot == 3'd6,
            $sformatf("%s: next export complete", what));
    end
  end
  $display("%s: %0d bursts, %0d of them issued while the stopped export held five, %0d outstanding on the bank at most, last response %0d cycles after the request, reservation end at %0d",
           what, n, stop_watch_new_before, stop_watch_most, stop_watch_new_b_last - request,
           reservation_end - request);
  check(n > 5 && stop_watch_new_before >= 5, $sformatf(
        "%s: %0d bursts issued beside the five outstanding ones of the stopped export", what,
        stop_watch_new_before));
  check(stop_watch_new_b_last + 3 <= reservation_end, $sformatf(
        "%s: last response %0d cycles after the request, after the reservation end", what,
        stop_watch_new_b_last - request));
  check_written(what, 0);
  check(xread_bad == 0, $sformatf("%s: %0d export buffer reads after the abort", what, xread_bad));
  xread_forbidden[int'(kind)][bank] = 0;
  mem_config(100, 100, 2, 8);
endtask

// A U export is stopped in the cycle after the grant of its third burst, with AWREADY held low
// for 40 cycles from the stop in the second run. The burst is still issued, after the
// stop, and every one of its beats is written with WSTRB low (interface specification, section
// Exports).
task automatic test_abort_after_grant(bit aw_held);
  msv_exp_req_t r;
  bit bank;
  int unsigned grants;
  int unsigned waited;
  int unsigned empty_before;
  int unsigned aw_seen;
  int unsigned strobed;
  addr_t burst_addr;
  int unsigned burst_beats;
  string what;
  what = $sformatf("stop one cycle after a grant%s", aw_held ? ", AW held low" : "");
  clear_written();
  exp_rsps.delete();
  mem_config(100, 100, 2, 8);
  bank = 1'($urandom_range(1));
  fill_xbuf(int'(EXPORT_U), bank, xbuf_words(EXPORT_U));
  r = big_exp(EXPORT_U, bank, 2, 1'b0);
  send_exp(r);

  // Third grant of the export, seen before the clock edge that takes it
  grants = 0;
  waited = 0;
  while (grants < 3 && waited < 20000) begin
    @(negedge clk);
    waited++;
    if (u_dma.u_wsched.wsched_wr_valid && !u_dma.u_wsched.wsched_wr_burst.record) begin
      grants++;
      burst_addr  = addr_t'(u_dma.u_wsched.wsched_wr_burst.addr);
      burst_beats = int'(u_dma.u_wsched.wsched_wr_burst.len) + 1;
    end
  end
  check(grants == 3, $sformatf("%s: third burst granted", what));
  if (aw_held) u_mem.aw_ready_pct = 0;
  empty_before = u_mem.w_beats_empty;
  aw_seen = 0;
  fork
    send_abort(EXPORT_U, bank);
    fill_xbuf(int'(EXPORT_U), bank, xbuf_words(EXPORT_U));
    begin
      repeat (40) @(negedge clk);
      u_mem.aw_ready_pct = 100;
    end
    begin
      waited = 0;
      while (aw_seen == 0 && waited < 20000) begin
        @(negedge clk);
        waited++;
        if (axi_awvalid && axi_awready && addr_t'(axi_awaddr) == burst_addr) aw_seen++;
      end
    end
  join
  wait_count(RSP_EXP, 1, what);
  check(exp_rsps[0].overrun && !exp_rsps[0].bus_error, $sformatf("%s: overrun flagged", what));
  check(aw_seen == 1, $sformatf("%s: the burst granted before the stop was issued", what));
  check(u_mem.w_beats_empty - empty_before >= burst_beats, $sformatf(
        "%s: %0d beats with WSTRB low, at least %0d wanted", what,
        u_mem.w_beats_empty - empty_before, burst_beats));
  strobed = 0;
  for (int unsigned b = 0; b < 32 * burst_beats; b++) begin
    if (u_mem.written.exists(burst_addr + b)) strobed++;
  end
  check(strobed == 0, $sformatf("%s: %0d bytes of the burst written", what, strobed));
  check(xread_bad == 0, $sformatf("%s: %0d export buffer reads after the stop", what, xread_bad));
  xread_forbidden[int'(EXPORT_U)][bank] = 0;
  clear_written();
  mem_config(100, 100, 2, 8);
endtask

// A channel read error and an export write error in the same cycle are both reported, read first
task automatic test_error_pair();
  addr_t a;
  addr_t first;
  msv_exp_req_t r;
  int unsigned ring;
  longint unsigned stride;
  free_rows();
  clear_written();
  pf_rsps.delete();
  exp_rsps.delete();
  mem_config(100, 100, 2, 8);
  pick_err_resp();
  buserr_pairs = 0;
  u_mem.pair_errors = 1;
  ring = $urandom_range(RINGS - 1);
  stride = 32 * ROW_BEATS_MAX;
  a = rand_addr(4096);
  own_rows(1, a, stride, 4, K_MAX, 0);
  u_mem.err_lo.push_back(a + stride * 2);
  u_mem.err_hi.push_back(a + stride * 2 + 1);
  fill_xbuf(1, 1'b0, SV_WORDS);
  r = rand_exp(EXPORT_SV, 1'b0, 4);
  expect_export(r);
  first = '1;
  foreach (expect_bytes[b]) if (b < first) first = b;
  u_mem.err_lo.push_back(first);
  u_mem.err_hi.push_back(first + 1);
  fork
    send_pf(1, a, stride, 4, K_MAX, 0, ring);
    send_exp(r);
  join
  wait_count(RSP_PF, 1, "error pair prefetch");
  wait_count(RSP_EXP, 1, "error pair export");
  if (pf_rsps.size() == 1) check(pf_rsps[0].bus_error, "error pair: prefetch failed");
  if (exp_rsps.size() == 1) check(exp_rsps[0].bus_error, "error pair: export failed");
  check(buserr_pairs == 1, $sformatf("error pair: %0d cycles with both reports", buserr_pairs));
  check(buserr_rpts.size() == 2, $sformatf("error pair: %0d reports", buserr_rpts.size()));
  if (buserr_rpts.size() == 2) begin
    check(buserr_rpts[0].source == 2'd1 && buserr_rpts[0].ring == RING_W'(ring) &&
          buserr_rpts[0].addr == ADDR_W'(a + stride * 2) && buserr_rpts[0].resp == u_mem.err_resp,
          "error pair: channel read report");
    check(buserr_rpts[1].source == 2'd2 && buserr_rpts[1].ring == r.ring &&
          buserr_rpts[1].resp == u_mem.err_resp, "error pair: export write report");
  end
  check_written("error pair", 1);
  u_mem.pair_errors = 0;
  u_mem.err_lo.delete();
  u_mem.err_hi.delete();
  buserr_rpts.delete();
  u_mem.fail_log.delete();
endtask

// Nothing leaves the write side after a reset without a request, and every port is ready
task automatic check_idle_after_reset(string what);
  int unsigned aw_before;
  aw_before = u_mem.aw_count;
  wait_cycles(2);
  check(desc_req_ready && pf_req_ready && exp_req_ready && rec_req_ready, $sformatf(
        "%s: request ports ready after reset", what));
  wait_cycles(60);
  check(u_mem.aw_count == aw_before && rec_rsps.size() == 0 && exp_rsps.size() == 0, $sformatf(
        "%s: %0d writes and %0d responses without a request", what, u_mem.aw_count - aw_before,
        rec_rsps.size() + exp_rsps.size()));
endtask

// Records between exports, one on an error range
task automatic test_records();
  msv_record_t recs[4];
  addr_t addrs[4];
  clear_written();
  rec_rsps.delete();
  mem_config(70, 80, 2, 20);
  for (int unsigned i = 0; i < 4; i++) begin
    addrs[i] = rand_addr(64);
    for (int unsigned w = 0; w < 16; w++) recs[i][32*w+:32] = $urandom;
    put_bytes(addrs[i], recs[i][63:0], 8);
    for (int unsigned w = 1; w < 8; w++) put_bytes(addrs[i] + 8 * w, recs[i][64*w+:64], 8);
  end
  u_mem.err_lo.push_back(addrs[2] + 40);
  u_mem.err_hi.push_back(addrs[2] + 41);
  pick_err_resp();
  for (int unsigned i = 0; i < 4; i++) send_rec(i, addrs[i], recs[i]);
  wait_count(RSP_REC, 4, "records");
  foreach (rec_rsps[i]) begin
    check(rec_rsps[i].ring == RING_W'(i), $sformatf("record %0d ring", i));
    check(rec_rsps[i].bus_error == (i == 2), $sformatf("record %0d bus error", i));
  end
  check_buserr("records", 2'd3, 2, addrs[2]);
  check_written("records", 1);
  u_mem.err_lo.delete();
  u_mem.err_hi.delete();
  mem_config(100, 100, 2, 8);
endtask

// Every request port at once on a memory with backpressure everywhere
task automatic test_mixed();
  addr_t daddr[4];
  addr_t paddr[4];
  int unsigned pm[4];
  int unsigned pk[4];
  msv_exp_req_t reqs[3];
  msv_record_t recs[3];
  addr_t raddr[3];
  bit bank;
  clear_written();
  free_rows();
  desc_rsps.delete();
  pf_rsps.delete();
  exp_rsps.delete();
  rec_rsps.delete();
  buserr_rpts.delete();
  mem_config(60, 70, 2, 40);
  bank = 1'($urandom_range(1));
  fill_xbuf(0, bank, GRAM_WORDS);
  fill_xbuf(1, bank, SV_WORDS);
  fill_xbuf(2, bank, U_WORDS);
  for (int unsigned i = 0; i < 4; i++) begin
    daddr[i] = rand_addr(64) + 64'h8_0000_0000;
    for (int unsigned b = 0; b < 64; b++) u_mem.mem[daddr[i]+b] = 8'($urandom);
    pk[i] = $urandom_range(K_MAX, 1);
    pm[i] = $urandom_range(GRANULE_ROWS, pk[i]);
    paddr[i] = rand_addr(32) + 64'h9_0000_0000 + 64'(i) * 64'h1000_0000;
    own_rows(i, paddr[i], 32 * ((pk[i] + 7) / 8), pm[i], pk[i], 2 * i);
  end
  for (int unsigned kind = 0; kind < 3; kind++) begin
    reqs[kind] = rand_exp(msv_export_e'(kind), bank, kind + 1);
    expect_export(reqs[kind]);
    raddr[kind] = rand_addr(64) + 64'ha_0000_0000;
    for (int unsigned w = 0; w < 16; w++) recs[kind][32*w+:32] = $urandom;
    for (int unsigned w = 0; w < 8; w++) put_bytes(raddr[kind] + 8 * w, recs[kind][64*w+:64], 8);
  end
  fork
    for (int unsigned i = 0; i < 4; i++) send_desc(i, daddr[i]);
    for (int unsigned i = 0; i < 4; i++)
    send_pf(i, paddr[i], 32 * ((pk[i] + 7) / 8), pm[i], pk[i], 2 * i);
    for (int unsigned i = 0; i < 3; i++) send_exp(reqs[i]);
    for (int unsigned i = 0; i < 3; i++) send_rec(i, raddr[i], recs[i]);
  join
  wait_count(RSP_DESC, 4, "mixed descriptors");
  wait_count(RSP_PF, 4, "mixed prefetches");
  wait_count(RSP_EXP, 3, "mixed exports");
  wait_count(RSP_REC, 3, "mixed records");
  foreach (desc_rsps[i]) begin
    logic [511:0] want;
    for (int unsigned b = 0; b < 64; b++) want[8*b+:8] = u_mem.mem[daddr[i]+b];
    check(desc_rsps[i].desc == want && !desc_rsps[i].bus_error && desc_rsps[i].ring == RING_W'(i),
          $sformatf("mixed descriptor %0d", i));
  end
  foreach (pf_rsps[i]) begin
    check(pf_rsps[i].slot == SLOT_W'(i) && !pf_rsps[i].cancelled && !pf_rsps[i].bus_error,
          $sformatf("mixed prefetch response %0d", i));
    check_rows($sformatf("mixed prefetch %0d", i), i, pm[i]);
  end
  foreach (exp_rsps[i]) begin
    check(
        !exp_rsps[i].bus_error && !exp_rsps[i].overrun &&
          exp_rsps[i].slot == SLOT_W'(int'(exp_rsps[i].kind) + 1),
        $sformatf("mixed export response %0d", i));
  end
  foreach (rec_rsps[i]) begin
    check(rec_rsps[i].ring == RING_W'(i) && !rec_rsps[i].bus_error, $sformatf(
          "mixed record response %0d", i));
  end
  check_written("mixed exports and records", 1);
  check(buserr_rpts.size() == 0, $sformatf(
        "mixed: %0d bus error reports, want 0", buserr_rpts.size()));
  mem_config(100, 100, 2, 8);
endtask

// A channel read error and an export write error on each ring
task automatic test_bus_error_rings();
  for (int ring = 0; ring < RINGS; ring++) begin
    test_prefetch(2, 1, ring);
    test_exports(1, 1, ring);
  end
endtask

// Abort of an export that never got a burst, behind one whose bursts wait for AWREADY. The first
// ends at the abort and answers as stopped, the second ends on its late write responses.
task automatic test_abort_unissued();
  msv_exp_req_t blocker;
  msv_exp_req_t r;
  int unsigned gram_written;
  clear_written();
  exp_rsps.delete();
  mem_config(100, 100, 2, 8);
  u_mem.aw_ready_pct = 0;
  fill_xbuf(2, 1'b0, U_WORDS);
  fill_xbuf(0, 1'b1, GRAM_WORDS);
  blocker = big_exp(EXPORT_U, 1'b0, 4, 1'b0);
  r = rand_exp(EXPORT_GRAM, 1'b1, 6);
  expect_export(blocker);
  expect_export(r);
  send_exp(blocker);
  wait_cycles(50);
  send_exp(r);
  wait_cycles(20);
  send_abort(EXPORT_GRAM, 1'b1);
  wait_count(RSP_EXP, 1, "unissued abort");
  if (exp_rsps.size() == 1) begin
    check(exp_rsps[0].slot == 3'd6 && exp_rsps[0].overrun && exp_rsps[0].stopped,
          "unissued abort: answered as stopped with overrun");
  end
  send_abort(EXPORT_U, 1'b0);
  u_mem.aw_ready_pct = 100;
  wait_count(RSP_EXP, 2, "blocked abort");
  if (exp_rsps.size() == 2) begin
    check(exp_rsps[1].slot == 3'd4 && exp_rsps[1].overrun && !exp_rsps[1].stopped,
          "blocked abort: ended on its write responses");
  end
  check_written("unissued abort", 0);
  gram_written = 0;
  foreach (expect_bytes[a]) begin
    if (a >= r.addr && a < r.addr + 64'h1000_0000 && u_mem.written.exists(a)) gram_written++;
  end
  check(gram_written == 0, $sformatf("unissued abort: %0d Gram bytes written", gram_written));
  check(xread_bad == 0, $sformatf("unissued abort: %0d export buffer reads after the abort",
                                  xread_bad));
  xread_forbidden[0][1] = 0;
  xread_forbidden[2][0] = 0;
  mem_config(100, 100, 2, 8);
endtask

// Four export banks reach their reservation ends F in one cycle (spread 0), or in four
// consecutive cycles (spread 1), and each is aborted in the cycle of its own F. Each export must
// carry WRITE_OVERRUN and end at the later of F and the write response of its last issued burst,
// which msv_cmd reads three cycles after that response, or from F for a stopped export. F moves
// over 24 cycles so that last responses fall before, at and after it, and at least one must fall
// in F + 1 to F + 3, which a queued abort used to lose.
task automatic test_abort_together(int unsigned spread);
  int unsigned  banks[4];
  int unsigned  window;
  int unsigned  stopped;
  msv_exp_req_t r;
  string        what;
  banks  = '{2, 3, 4, 5};
  window = 0;
  stopped = 0;
  what = (spread == 0) ? "reservation ends together" : "reservation ends in consecutive cycles";
  mem_config(100, 100, 2, 8);
  for (int unsigned kind = 1; kind < 3; kind++) begin
    fill_xbuf(kind, 1'b0, xbuf_words(msv_export_e'(kind)));
    fill_xbuf(kind, 1'b1, xbuf_words(msv_export_e'(kind)));
  end
  for (int unsigned offset = 0; offset < 24; offset++) begin
    clear_written();
    exp_rsps.delete();
    end_aw_bank.delete();
    foreach (end_b_seen[b]) begin
      end_b_seen[b] = 0;
      end_rsp_count[b] = 0;
    end
    end_clock = 0;
    end_on = 1;
    foreach (banks[i]) begin
      r = big_exp(msv_export_e'(banks[i] / 2), 1'(banks[i] % 2), banks[i], 1'b0);
      r.addr = (addr_t'(END_BASE + banks[i]) << 32) + 64'(4096 * $urandom_range(15));
      expect_export(r);
      send_exp(r);
    end
    wait_cycles(40 + offset);
    foreach (banks[i]) begin
      if (spread == 0 || i == 0) @(negedge clk);
      exp_abort_banks = (spread == 0) ? 6'b111100 : 6'(1 << banks[i]);
      xread_forbidden[banks[i]/2][banks[i]%2] = 1;
      if (spread != 0) begin
        @(negedge clk);
        exp_abort_banks = '0;
      end
    end
    if (spread == 0) begin
      @(negedge clk);
      exp_abort_banks = '0;
    end
    wait_count(RSP_EXP, 4, $sformatf("%s, offset %0d", what, offset));
    end_on = 0;
    foreach (banks[i]) begin
      int unsigned b;
      longint unsigned f;
      longint unsigned want;
      longint unsigned seen;
      b = banks[i];
      f = end_abort_cycle[b];
      want = (end_b_seen[b] && end_b_last[b] > f) ? end_b_last[b] : f;
      seen = end_rsp[b].stopped ? f : end_rsp_cycle[b] - 3;
      if (seen < f) seen = f;
      check(end_rsp_count[b] == 1 && end_rsp[b].overrun && !end_rsp[b].bus_error, $sformatf(
            "%s, offset %0d: bank %0d answered %0d times, overrun %0d", what, offset, b,
            end_rsp_count[b], end_rsp[b].overrun));
      check(seen == want, $sformatf(
            "%s, offset %0d: bank %0d ends at F %0s %0d, its last response at F %0s %0d",
            what, offset, b, (seen >= f) ? "+" : "-", (seen >= f) ? seen - f : f - seen,
            (want >= f) ? "+" : "-", (want >= f) ? want - f : f - want));
      if (!end_rsp[b].stopped) begin
        check(end_b_seen[b] && end_rsp_cycle[b] == end_b_last[b] + 3, $sformatf(
              "%s, offset %0d: bank %0d answered %0d cycles after its last write response",
              what, offset, b, end_rsp_cycle[b] - end_b_last[b]));
      end else begin
        stopped++;
      end
      if (end_b_seen[b] && end_b_last[b] > f && end_b_last[b] <= f + 3) window++;
    end
    check_written(what, 0);
    foreach (banks[i]) xread_forbidden[banks[i]/2][banks[i]%2] = 0;
  end
  $display("%s: %0d of 96 exports stopped, %0d ended on a response in F + 1 to F + 3", what,
           stopped, window);
  check(window != 0 && stopped != 0, $sformatf(
        "%s: %0d stopped exports and %0d last responses in F + 1 to F + 3, want both", what,
        stopped, window));
  check(xread_bad == 0, $sformatf("%s: %0d export buffer reads after an abort", what, xread_bad));
  mem_config(100, 100, 2, 8);
endtask

// Reset in mid-traffic, then a request in the first cycle after reset
task automatic test_reset();
  addr_t a;
  msv_exp_req_t r;
  free_rows();
  mem_config(60, 60, 20, 40);
  a = rand_addr(4096);
  own_rows(3, a, 128, M_MAX, K_MAX, 0);
  fill_xbuf(1, 1'b0, SV_WORDS);
  r = rand_exp(EXPORT_SV, 1'b0, 2);
  fork
    send_pf(3, a, 128, M_MAX, K_MAX, 0);
    send_exp(r);
  join
  wait_cycles(40);
  reset_dut(4);
  mem_config(100, 100, 2, 8);
  check_idle_after_reset("reset in traffic");
  a = rand_addr(64);
  for (int unsigned b = 0; b < 64; b++) u_mem.mem[a+b] = 8'($urandom);
  send_desc(1, a);
  wait_count(RSP_DESC, 1, "descriptor after reset");
  if (desc_rsps.size() == 1) begin
    logic [511:0] want;
    for (int unsigned b = 0; b < 64; b++) want[8*b+:8] = u_mem.mem[a+b];
    check(desc_rsps[0].desc == want && !desc_rsps[0].bus_error, "descriptor after reset");
  end
  wait_cycles(50);
  check(pf_rsps.size() == 0 && exp_rsps.size() == 0, "no response of traffic before reset");
  // The read path works after reset
  test_prefetch(3, 0);
  // The export path works after reset
  test_exports(1, 0);
endtask

// Latencies of the share test in the main sequence, for memory that answers within a turn.
// make dma-share-slow runs slower memory, and test_write_share_limit the response limit.
localparam int unsigned SHARE_LATENCIES[2] = '{10, 100};

// Burst lengths of the share test: the longest the build allows, one beat, or one beat for the
// U export of bank 1 (K_MAX bursts) among the longest of the other banks
typedef enum int unsigned {
  SHARE_LONG,
  SHARE_SHORT,
  SHARE_MIXED
} share_mode_e;

// One export of a stream of the write port share test
function automatic msv_exp_req_t share_exp(int unsigned stream, share_mode_e mode);
  bit short_bursts;
  msv_exp_req_t r;
  int unsigned  k;
  int unsigned  m;
  short_bursts = (mode == SHARE_SHORT) || ((mode == SHARE_MIXED) && (stream == 5));
  r = '0;
  r.slot = SLOT_W'(stream);
  r.kind = msv_export_e'(stream / 2);
  r.bank = 1'(stream % 2);
  r.addr = addr_t'(SHARE_BASE + stream) << 32;
  r.want_sigma = 1'b1;
  r.want_v = 1'b1;
  case (r.kind)
    EXPORT_GRAM: k = short_bursts ? 1 : K_MAX;
    EXPORT_SV: k = short_bursts ? 4 : K_MAX;
    default: k = K_MAX;
  endcase
  m = (r.kind == EXPORT_U) ? (short_bursts ? 4 : M_MAX) : k;
  r.k = K_W'(k);
  r.m = M_W'(m);
  r.t = K_W'(k);
  r.pitch = 32'(32 * ((m + 3) / 4));
  return r;
endfunction

// Six export banks and the record slot keep the write port busy while memory answers every
// write L cycles after its last beat (a response latency of L + 1 from the last beat's handshake
// to the response's), with AWREADY and WREADY high. WRITE_ALLOW covers that latency up to 448
// and is 256 beyond it, unless +share_allow gives it. Every export burst must end within its
// turn and no bank may hold more than its share of the tracker. While the responses come within
// WRITE_ALLOW every export must answer by its reservation end and every burst within the span
// that the drain bound books for it. Beyond that an export open at its reservation end is
// aborted there and must end as a stopped export does. Every byte written must be one of an
// export or a record, with its value, and every record must be written.
task automatic test_write_share(int unsigned latency, share_mode_e mode, int unsigned run);
  bit busy[SHARE_REC];
  bit stop;
  int unsigned exports;
  int unsigned answered;
  int unsigned records;
  int unsigned bad;
  longint unsigned start;
  string what;
  int burst_over;
  int export_over;
  bit beyond;
  string stall;
  what = $sformatf("write share L %0d %s bursts", latency,
                   (mode == SHARE_LONG) ? "long" : (mode == SHARE_SHORT) ? "short" : "mixed");
  clear_written();
  exp_rsps.delete();
  rec_rsps.delete();
  mem_config(100, 100, 2, 8);
  u_mem.b_lat_min = latency;
  u_mem.b_lat_max = latency;

  // AW or W ready half of the cycles, outside the drain bound's condition
  share_stalled = 0;
  if ($value$plusargs("share_stall=%s", stall)) begin
    share_stalled = 1;
    if (stall == "aw") u_mem.aw_ready_pct = 50;
    else u_mem.w_ready_pct = 50;
    what = {what, ", ", stall, " stalled"};
  end
  if (!$value$plusargs("share_allow=%d", share_allow)) begin
    share_allow = (latency + 1 > 256 && latency + 1 <= SHARE_RESPONSE_MAX) ? latency + 1 : 256;
  end
  share_aborts = 0;
  share_end_bad = 0;
  share_stop_late_max = 0;
  foreach (share_exp_open[s]) share_exp_open[s] = 0;
  share_aw_stream.delete();
  foreach (share_wait_max[s]) share_wait_max[s] = 0;
  foreach (share_turn_max[s]) share_turn_max[s] = 0;
  foreach (share_bursts[s]) share_bursts[s] = 0;
  foreach (share_open[s]) share_open[s] = 0;
  foreach (share_open_max[s]) share_open_max[s] = 0;
  foreach (share_b_cycle[s]) share_b_cycle[s].delete();
  share_b_stream.delete();
  share_b_last.delete();
  share_span_index.delete();
  share_span_cycles.delete();
  share_span_stream.delete();
  share_export_bursts.delete();
  share_export_cycles.delete();
  share_over = 0;
  share_resp_min = 0;
  share_resp_max = 0;
  share_late = 0;
  share_beat = 0;
  share_gap = 0;
  share_gap_max = 0;
  share_spacing_max = 0;
  share_seen_first = 0;
  share_idle = 0;
  share_busy = 0;
  share_ready_sum = 0;
  share_all_ready = 0;
  share_cycle = 0;
  share_on = 1;
  foreach (busy[s]) busy[s] = 0;
  stop = 0;
  exports = 0;
  answered = 0;
  records = 0;
  bad = 0;
  start = cycle;

  // Records and exports, each bank getting its next export once the last one answered
  fork
    while (!stop) begin
      msv_record_t rec;
      addr_t a;
      for (int unsigned w = 0; w < 16; w++) rec[32*w+:32] = $urandom;
      a = (addr_t'(SHARE_BASE + SHARE_REC) << 32) + 64 * (records % 64);
      put_required = 1;
      for (int unsigned w = 0; w < 8; w++) put_bytes(a + 8 * w, rec[64*w+:64], 8);
      put_required = 0;
      send_rec(0, a, rec);
      records++;
    end
    begin
      while (cycle - start < run || busy.or() != 0) begin
        @(negedge clk);
        while (exp_rsps.size() != 0) begin
          msv_exp_rsp_t r;
          r = exp_rsps.pop_front();
          busy[r.slot] = 0;
          answered++;
          if (r.bus_error || r.slot >= SHARE_REC) bad++;
        end
        if (cycle - start < run) begin
          for (int unsigned s = 0; s < SHARE_REC; s++) begin
            if (!busy[s]) begin
              busy[s] = 1;
              expect_export(share_exp(s, mode));
              send_exp(share_exp(s, mode));
              exports++;
            end
          end
        end
        if (cycle - start > run + 20000) break;
      end
      stop = 1;
    end
  join
  wait_count(RSP_REC, records, $sformatf("%s records", what));
  share_on = 0;

  exp_abort_banks = '0;
  foreach (xread_forbidden[k, b]) xread_forbidden[k][b] = 0;
  beyond = share_stalled || share_resp_max > share_allow;
  share_excess(share_resp_max, burst_over, export_over);

  $display("%s: %0d export and %0d record bursts in %0d cycles, responses %0d to %0d cycles, longest wait %0d %0d %0d %0d %0d %0d (streams 0 to 5) and %0d (records), longest turn %0d %0d %0d %0d %0d %0d, most outstanding %0d %0d %0d %0d %0d %0d and %0d, %0d exports, span over E(j) %0d, export over E(N) + R + 3 %0d, %0d idle W cycles of %0d busy, longest idle run %0d, longest first-beat spacing %0d, %0d.%02d requesters ready on average, all seven in %0d cycles",
           what, share_bursts.sum() - share_bursts[SHARE_REC], share_bursts[SHARE_REC],
           share_cycle, share_resp_min, share_resp_max, share_wait_max[0], share_wait_max[1],
           share_wait_max[2], share_wait_max[3], share_wait_max[4], share_wait_max[5],
           share_wait_max[SHARE_REC], share_turn_max[0], share_turn_max[1], share_turn_max[2],
           share_turn_max[3], share_turn_max[4], share_turn_max[5], share_open_max[0],
           share_open_max[1], share_open_max[2], share_open_max[3], share_open_max[4],
           share_open_max[5], share_open_max[SHARE_REC], share_export_bursts.size(),
           burst_over, export_over, share_idle, share_busy, share_gap_max,
           share_spacing_max, share_ready_sum / share_cycle,
           (share_ready_sum * 100 / share_cycle) % 100, share_all_ready);
  $display("%s: WRITE_ALLOW %0d, %0d exports stopped at their reservation end, the latest ending %0d cycles after it",
           what, share_allow, share_aborts, share_stop_late_max);
  check(answered == exports && bad == 0, $sformatf(
        "%s: %0d of %0d exports answered, %0d with a bus error", what, answered, exports, bad));
  check(share_late == 0, $sformatf(
        "%s: %0d export bursts took longer than a turn (%0d from a join, %0d after a burst)",
        what, share_late, SHARE_JOIN_REACH, SHARE_NEXT_REACH));
  check(share_over == 0, $sformatf(
        "%s: a bank or the records went %0d times above their share", what, share_over));
  check(share_end_bad == 0, $sformatf(
        "%s: %0d exports ended otherwise than at their reservation end or last response", what,
        share_end_bad));
  if (!beyond) begin
    check(share_aborts == 0 && share_export_bursts.size() != 0 && burst_over <= 0 &&
          export_over <= 0, $sformatf(
          "%s: %0d exports open at their reservation end, bursts end up to %0d cycles and exports answer up to %0d cycles after their bound",
          what, share_aborts, burst_over, export_over));
  end else if (!share_stalled) begin
    check(share_stop_late_max <= int'(SHARE_STOP_BEATS + share_resp_max), $sformatf(
          "%s: a stopped export ends %0d cycles after its reservation end, %0d allowed", what,
          share_stop_late_max, SHARE_STOP_BEATS + share_resp_max));
  end
  check_written(what, !beyond);
  clear_written();
  mem_config(100, 100, 2, 8);
endtask

// The longest turn from a join (interface specification, section Exports). Five exports hold
// places 0 to 3 and 5 (SIGMA and V of both banks, the Gram matrix of bank 1, U of both banks,
// place 4 freed by a one-beat Gram export of bank 0) and the records keep their slot busy. The
// Gram export of bank 0 is requested in the cycle in which place 5 is granted a 16-beat burst
// while the last beat of the burst ahead is read, so it joins the round behind the records and
// places 0 to 3 with the most beats ahead of it that W at full rate leaves.
bit join_watch = 0;
longint unsigned join_cycle = 0;
longint unsigned join_last = 0;
int unsigned join_grants = 0;
bit join_granted = 0;
int unsigned join_queued = 0;
int unsigned join_aw[$];

always @(posedge clk) begin
  if (rst_n && join_watch) begin
    if (axi_awvalid && axi_awready) join_aw.push_back(int'(axi_awaddr[39:32]) - SHARE_BASE);
    if (axi_wvalid && axi_wready && axi_wlast) begin
      int unsigned stream;
      stream = join_aw.pop_front();
      if (stream == 0 && join_last == 0 && join_cycle != 0) join_last = cycle;
    end
    if (join_cycle != 0 && !join_granted && u_dma.u_wsched.grant_any) begin
      join_grants++;
      if (u_dma.u_wsched.grant_idx == 4) join_granted = 1;
    end
  end
end

task automatic test_join_backlog();
  msv_exp_req_t place[6];
  msv_exp_req_t joiner;
  bit stop;
  int unsigned records;
  int unsigned waited;
  int unsigned turn;
  string what;
  what = "turn from a join behind a full backlog";
  for (int unsigned kind = 0; kind < 3; kind++) begin
    fill_xbuf(kind, 1'b0, xbuf_words(msv_export_e'(kind)));
    fill_xbuf(kind, 1'b1, xbuf_words(msv_export_e'(kind)));
  end
  clear_written();
  exp_rsps.delete();
  mem_config(100, 100, 2, 8);
  u_mem.b_lat_min = 10;
  u_mem.b_lat_max = 10;
  place[0] = share_exp(2, SHARE_LONG);
  place[1] = share_exp(3, SHARE_LONG);
  place[2] = share_exp(1, SHARE_LONG);
  place[3] = share_exp(5, SHARE_LONG);
  place[4] = share_exp(0, SHARE_SHORT);
  place[5] = share_exp(4, SHARE_LONG);
  joiner = share_exp(0, SHARE_LONG);
  joiner.slot = SLOT_W'(6);
  join_aw.delete();
  join_cycle = 0;
  join_last = 0;
  join_grants = 0;
  join_granted = 0;
  join_watch = 1;
  stop = 0;
  records = 0;
  fork
    while (!stop) begin
      msv_record_t rec;
      addr_t a;
      for (int unsigned w = 0; w < 16; w++) rec[32*w+:32] = $urandom;
      a = (addr_t'(SHARE_BASE + SHARE_REC) << 32) + 64 * (records % 64);
      put_required = 1;
      for (int unsigned w = 0; w < 8; w++) put_bytes(a + 8 * w, rec[64*w+:64], 8);
      put_required = 0;
      send_rec(0, a, rec);
      records++;
    end
    begin
      foreach (place[i]) begin
        expect_export(place[i]);
        send_exp(place[i]);
      end
      wait_count(RSP_EXP, 1, {what, ": one-beat Gram export"});

      // Request in the cycle in which place 5 is granted a burst behind a full output queue
      waited = 0;
      @(negedge clk);
      while (!(u_dma.u_wsched.grant_any && u_dma.u_wsched.grant_idx == 5 &&
               !u_dma.u_wr.wq_empty) && waited < 5000) begin
        @(negedge clk);
        waited++;
      end
      check(waited < 5000, {what, ": place 5 granted while the burst ahead is read"});
      join_queued = int'(u_dma.u_wr.wout_count) + int'(u_dma.u_wr.data_valid_s1);
      expect_export(joiner);
      exp_req = joiner;
      exp_req_valid = 1'b1;
      join_cycle = cycle + 1;
      check(exp_req_ready, {what, ": place 4 free for the request"});
      @(negedge clk);
      exp_req_valid = 1'b0;
      xread_forbidden[0][0] = 0;
      wait (join_last != 0);
      stop = 1;
    end
  join
  wait_count(RSP_EXP, 7, what);
  wait_count(RSP_REC, records, {what, ": records"});
  join_watch = 0;
  turn = int'(join_last - join_cycle);
  $display("%s: last beat of the joining export's first burst %0d cycles after its join, %0d grants up to it, %0d beats queued behind the data path at the join",
           what, turn, join_grants, join_queued);
  check(join_grants == 7, $sformatf("%s: %0d grants up to the joining export's, 7 wanted", what,
                                    join_grants));
  check(turn <= SHARE_JOIN_REACH, $sformatf("%s: %0d cycles, %0d allowed", what, turn,
                                            SHARE_JOIN_REACH));
  foreach (exp_rsps[i]) begin
    check(!exp_rsps[i].overrun && !exp_rsps[i].bus_error, $sformatf(
          "%s: export of slot %0d complete", what, exp_rsps[i].slot));
  end
  check_written(what, 1);
  clear_written();
endtask

// The share test at the response limit of the drain bound and beyond it, with the longest
// bursts of the build, one-beat and mixed bursts. At the limit every export must keep the drain
// bound, and beyond it a stopped export must end by its reservation end plus 20 cycles and the
// response latency.
task automatic test_write_share_limit();
  int unsigned latency[2];
  latency[0] = SHARE_RESPONSE_MAX - 1;
  latency[1] = SHARE_RESPONSE_MAX + SHARE_WAIT_MAX - 1;
  foreach (latency[i]) begin
    for (int unsigned mode = 0; mode < 3; mode++) begin
      test_write_share(latency[i], share_mode_e'(mode), 3000);
      check(share_resp_min == latency[i] + 1 && share_resp_max == latency[i] + 1, $sformatf(
            "write share limit: responses %0d to %0d cycles after the last beat, %0d wanted",
            share_resp_min, share_resp_max, latency[i] + 1));
    end
  end
endtask

task automatic test_write_shares();
  for (int unsigned kind = 0; kind < 3; kind++) begin
    fill_xbuf(kind, 1'b0, xbuf_words(msv_export_e'(kind)));
    fill_xbuf(kind, 1'b1, xbuf_words(msv_export_e'(kind)));
  end
  foreach (SHARE_LATENCIES[i]) begin
    test_write_share(SHARE_LATENCIES[i], SHARE_LONG, 3000);
    test_write_share(SHARE_LATENCIES[i], SHARE_SHORT, 3000);
  end
  test_write_share_limit();
endtask

`include "tb_dma_first_segment.svh"

initial begin
  int unsigned seed;
  int unsigned share_latency;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  void'($urandom(seed));
  $display("tb_dma: seed %0d, M_MAX %0d, K_MAX %0d", seed, M_MAX, K_MAX);
  free_rows();
  foreach (xread_forbidden[i, j]) xread_forbidden[i][j] = 0;
  foreach (xwr_valid[i]) xwr_valid[i] = 1'b0;
  reset_dut(5);

  // Only the write port share test at one latency, for make dma-share
  if ($value$plusargs("share_latency=%d", share_latency)) begin
    for (int unsigned kind = 0; kind < 3; kind++) begin
      fill_xbuf(kind, 1'b0, xbuf_words(msv_export_e'(kind)));
      fill_xbuf(kind, 1'b1, xbuf_words(msv_export_e'(kind)));
    end
    test_write_share(share_latency,
                     $test$plusargs("share_short") ? SHARE_SHORT :
                     $test$plusargs("share_mixed") ? SHARE_MIXED : SHARE_LONG, 6000);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Only the longest turn from a join
  if ($test$plusargs("share_join")) begin
    test_join_backlog();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Only the join and drain bound by first segment
  if ($test$plusargs("first_segment")) begin
    test_first_segment();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Only the next export behind a stopped one
  if ($test$plusargs("stopped_share")) begin
    test_stopped_share(EXPORT_U);
    test_stopped_share(EXPORT_SV);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Only the reservation end tests
  if ($test$plusargs("abort_together")) begin
    test_abort_together(0);
    test_abort_together(1);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  check_idle_after_reset("first reset");
  test_desc();
  test_prefetch(6, 0);
  test_prefetch(4, 1);
  mem_config(60, 70, 2, 30);
  test_prefetch(8, 0);
  mem_config(100, 100, 2, 8);
  test_read_rate();
  test_cancel();
  test_exports(3, 0);
  mem_config(50, 60, 2, 30);
  test_exports(3, 0);
  mem_config(100, 100, 2, 8);
  test_exports(2, 1);
  test_write_rate();
  test_fairness();
  test_abort();
  test_abort_fast();
  test_records();
  test_mixed();
  test_mixed();
  test_interleave();
  test_error_pair();
  for (int kind = 0; kind < 3; kind++) begin
    for (int stall = 0; stall < 3; stall++) begin
      test_overrun(msv_export_e'(kind), 1'b0, stall_e'(stall), stall == 1);
    end
  end
  test_overrun(EXPORT_U, 1'b1, STALL_W, 1'b0);
  test_overrun(EXPORT_U, 1'b1, STALL_AW, 1'b1);
  test_bus_error_rings();
  test_abort_unissued();
  test_abort_after_grant(1'b0);
  test_abort_after_grant(1'b1);
  test_stopped_share(EXPORT_U);
  test_stopped_share(EXPORT_SV);
  test_abort_together(0);
  test_abort_together(1);
  test_reset();
  test_first_segment();
  test_write_shares();
  check(u_mem.errors == 0, $sformatf("memory model saw %0d protocol errors", u_mem.errors));
  check(chbuf_bad == 0, $sformatf("%0d bad channel buffer writes of %0d", chbuf_bad, chbuf_writes));
  $display("tb_dma: %0d cycles", cycle);
  $display("%0d passed, %0d failed", passed, failed);
  $finish;
end
