// Join and drain bound of one-burst exports by their first segment

// The exports under test write to their own region and answer on their own slot. The producer's
// finish is taken as six cycles before the request was taken, the latest that the interface
// specification allows a request that found a free place (section Exports), so the reservation
// end F = finish + D is the earliest such an export can have.
localparam int unsigned EDGE_BASE = 'h30;
localparam int unsigned EDGE_SLOT = 6;
localparam int unsigned EDGE_FINISH_LEAD = 6;
localparam int unsigned EDGE_ALLOW = 256;
// Latest last response of a one-burst export at L = WRITE_ALLOW on the turns the port reaches
localparam int unsigned EDGE_REACH_MARGIN = 19;

typedef enum int unsigned {
  EDGE_U_FP32,
  EDGE_V_ONLY,
  EDGE_GRAM,
  EDGE_SIGMA_ONLY
} edge_shape_e;

bit edge_on = 0;
longint unsigned edge_clock = 0;
longint unsigned edge_accept = 0;
int unsigned edge_entry = 0;
bit edge_taken = 0;
bit edge_joined = 0;
longint unsigned edge_join = 0;
bit edge_aw_seen = 0;
longint unsigned edge_aw = 0;
longint unsigned edge_last_beat = 0;
bit edge_b_seen = 0;
longint unsigned edge_b = 0;
int unsigned edge_bursts = 0;
int unsigned edge_aw_region[$];
int unsigned edge_w_region[$];
longint unsigned edge_end = 0;
bit edge_end_set = 0;
bit edge_aborted = 0;
int unsigned edge_rsp_count = 0;
longint unsigned edge_rsp_cycle = 0;
msv_exp_rsp_t edge_rsp;
msv_export_e edge_kind = EXPORT_GRAM;

always @(posedge clk) begin
  if (rst_n && edge_on) begin
    edge_clock++;
    if (exp_req_valid && exp_req_ready && exp_req.slot == SLOT_W'(EDGE_SLOT)) begin
      edge_accept = edge_clock;
      edge_entry  = int'(u_dma.u_wsched.alloc_idx);
      edge_taken  = 1;
    end else if (edge_taken && !edge_joined && u_dma.u_wsched.req[edge_entry]) begin
      edge_join   = edge_clock;
      edge_joined = 1;
    end
    if (axi_awvalid && axi_awready) begin
      edge_aw_region.push_back(int'(axi_awaddr[39:32]));
      if (int'(axi_awaddr[39:32]) == EDGE_BASE) begin
        edge_bursts++;
        if (!edge_aw_seen) edge_aw = edge_clock;
        edge_aw_seen = 1;
      end
    end
    if (axi_wvalid && axi_wready && axi_wlast) begin
      int unsigned region;
      region = edge_aw_region.pop_front();
      edge_w_region.push_back(region);
      if (region == EDGE_BASE) edge_last_beat = edge_clock;
    end
    if (axi_bvalid && axi_bready) begin
      if (edge_w_region.pop_front() == EDGE_BASE) begin
        edge_b = edge_clock;
        edge_b_seen = 1;
      end
    end
    if (exp_rsp_valid && exp_rsp.slot == SLOT_W'(EDGE_SLOT)) begin
      edge_rsp = exp_rsp;
      edge_rsp_cycle = edge_clock;
      edge_rsp_count++;
    end
  end
end

// msv_cmd's abort at the reservation end, unless the export answers in that cycle
always @(negedge clk) begin
  if (rst_n && edge_on && edge_end_set && !edge_aborted && edge_rsp_count == 0 &&
      edge_clock + 1 == edge_end && !(exp_rsp_valid && exp_rsp.slot == SLOT_W'(EDGE_SLOT))) begin
    exp_abort_banks = msv_dma_pkg::WR_BANKS'(1) << export_bank(edge_kind, 1'b0);
    xread_forbidden[int'(edge_kind)][0] = 1;
    edge_aborted = 1;
  end else if (edge_on) begin
    exp_abort_banks = '0;
  end
end

function automatic string edge_name(edge_shape_e shape);
  case (shape)
    EDGE_U_FP32: return "U FP32";
    EDGE_V_ONLY: return "V without sigma";
    EDGE_GRAM: return "Gram";
    default: return "sigma without V";
  endcase
endfunction

// One export of one burst of each shape, bank 0
function automatic msv_exp_req_t edge_exp(edge_shape_e shape);
  msv_exp_req_t r;
  int unsigned  m;
  int unsigned  k;
  r = '0;
  r.slot = SLOT_W'(EDGE_SLOT);
  r.addr = addr_t'(EDGE_BASE) << 32;
  r.bank = 1'b0;
  m = (M_MAX < 64) ? M_MAX : 64;
  k = K_MAX;
  case (shape)
    EDGE_U_FP32: begin
      r.kind = EXPORT_U;
      r.t = K_W'(1);
    end
    EDGE_V_ONLY: begin
      r.kind = EXPORT_SV;
      r.want_v = 1'b1;
      r.t = K_W'(1);
    end
    EDGE_GRAM: begin
      r.kind = EXPORT_GRAM;
      k = (K_MAX < 10) ? K_MAX : 10;
      r.t = K_W'(1);
    end
    default: begin
      r.kind = EXPORT_SV;
      r.want_sigma = 1'b1;
      r.t = K_W'(K_MAX);
    end
  endcase
  r.m = M_W'(m);
  r.k = K_W'(k);
  r.pitch = 32'(32 * ((m + 3) / 4));
  return r;
endfunction

function automatic int unsigned edge_stream(msv_export_e kind);
  return 2 * int'(kind);
endfunction

// Memory answers every write exactly latency cycles after its last beat
task automatic edge_memory(int unsigned latency);
  mem_config(100, 100, 2, 8);
  u_mem.b_lat_min = latency - 1;
  u_mem.b_lat_max = latency - 1;
endtask

// One export of the shape, with the other five banks busy when backlog is set. F is placed
// end_lead cycles after the request was taken, or from the drain bound when end_lead is 0.
task automatic edge_run(edge_shape_e shape, int unsigned latency, bit backlog,
                        longint unsigned end_lead, string what);
  msv_exp_req_t victim;
  msv_exp_req_t others[$];
  bit stop;
  int unsigned records;
  victim = edge_exp(shape);
  edge_kind = victim.kind;
  check(spec_bursts(victim) == 1, $sformatf("%s: %0d bursts, one wanted", what, spec_bursts(victim)
        ));
  clear_written();
  exp_rsps.delete();
  rec_rsps.delete();
  edge_memory(latency);
  edge_aw_region.delete();
  edge_w_region.delete();
  edge_clock = 0;
  edge_taken = 0;
  edge_joined = 0;
  edge_aw_seen = 0;
  edge_b_seen = 0;
  edge_bursts = 0;
  edge_end_set = 0;
  edge_aborted = 0;
  edge_rsp_count = 0;
  edge_on = 1;
  if (backlog) begin
    for (int unsigned s = 0; s < SHARE_REC; s++) begin
      msv_exp_req_t r;
      if (s == edge_stream(victim.kind)) continue;
      r = share_exp(s, SHARE_LONG);
      if (r.kind != EXPORT_GRAM) r.t = K_W'(4);
      others.push_back(r);
    end
  end
  stop = 0;
  records = 0;
  fork
    while (backlog && !stop) begin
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
      foreach (others[i]) begin
        expect_export(others[i]);
        send_exp(others[i]);
      end
      expect_export(victim);
      send_exp(victim);
      edge_end = edge_accept +
          ((end_lead != 0) ? end_lead : share_drain(1, EDGE_ALLOW) - EDGE_FINISH_LEAD);
      edge_end_set = 1;
      wait_count(RSP_EXP, others.size() + 1, what);
      stop = 1;
    end
  join
  if (backlog) wait_count(RSP_REC, records, {what, ": records"});
  edge_on = 0;
  exp_abort_banks = '0;
  xread_forbidden[int'(victim.kind)][0] = 0;
  check(edge_bursts == 1 && edge_b_seen && edge_rsp_count == 1, $sformatf(
        "%s: %0d bursts, response %0d, %0d answers", what, edge_bursts, edge_b_seen, edge_rsp_count
        ));
  check(edge_b - edge_last_beat == latency, $sformatf(
        "%s: response %0d cycles after the last beat, %0d wanted",
        what,
        edge_b - edge_last_beat,
        latency
        ));
  check_written(what, 1);
  clear_written();
endtask

// Every export joins the round in the cycle after its request is taken, whatever its first
// segment, so one burst of any shape alone on an idle port leaves its address the same number
// of cycles after the request. Then each shape runs behind five busy banks and the records, with
// F from the drain bound, and responses after exactly WRITE_ALLOW and WRITE_ALLOW + 1 cycles.
// On the turns the port reaches both must complete (interface specification, section Exports).
// Last, F is placed so that a response after exactly WRITE_ALLOW cycles comes in F - 3, the
// bound's own limit at N = 1. That response must complete the export. One a cycle later must be
// aborted at F, where msv_cmd flags WRITE_OVERRUN, and the answer must give the end F.
task automatic test_first_segment();
  longint unsigned aw_delay[4];
  longint unsigned beat_delay[4];
  string what;
  for (int unsigned kind = 0; kind < 3; kind++) begin
    fill_xbuf(kind, 1'b0, xbuf_words(msv_export_e'(kind)));
    fill_xbuf(kind, 1'b1, xbuf_words(msv_export_e'(kind)));
  end

  // Alone on an idle port
  for (int shape = 0; shape < 4; shape++) begin
    what = $sformatf("first segment, %s alone", edge_name(edge_shape_e'(shape)));
    edge_run(edge_shape_e'(shape), 10, 1'b0, 0, what);
    check(
        edge_joined && edge_join == edge_accept + 1, $sformatf(
        "%s: joins %0d cycles after its request was taken, 1 wanted", what, edge_join - edge_accept
        ));
    check(!edge_rsp.overrun && !edge_rsp.bus_error, {what, ": complete"});
    aw_delay[shape]   = edge_aw - edge_accept;
    beat_delay[shape] = edge_last_beat - edge_accept;
    $display("%s: joins %0d, address %0d and last beat %0d cycles after the request was taken",
             what, edge_join - edge_accept, edge_aw - edge_accept, edge_last_beat - edge_accept);
  end
  foreach (aw_delay[shape]) begin
    check(aw_delay[shape] == aw_delay[EDGE_GRAM], $sformatf(
          "first segment: %s sends its address %0d cycles after the request, Gram %0d",
          edge_name(
              edge_shape_e'(shape)
          ),
          aw_delay[shape],
          aw_delay[EDGE_GRAM]
          ));
  end

  // Behind a backlog, F from the drain bound
  for (int shape = 0; shape < 4; shape++) begin
    for (int unsigned extra = 0; extra < 2; extra++) begin
      longint unsigned margin;
      what = $sformatf(
          "first segment, %s behind a backlog, L = WRITE_ALLOW%s",
          edge_name(
              edge_shape_e'(shape)
          ),
          (extra != 0) ? " + 1" : ""
      );
      edge_run(edge_shape_e'(shape), EDGE_ALLOW + extra, 1'b1, 0, what);
      margin = edge_end - edge_b;
      $display(
          "%s: joins %0d cycles after the request was taken, last beat %0d after the join, response at F - %0d",
          what, edge_join - edge_accept, edge_last_beat - edge_join, margin);
      check(edge_joined && edge_join == edge_accept + 1, $sformatf(
            "%s: joins %0d cycles after its request was taken, 1 wanted",
            what,
            edge_join - edge_accept
            ));
      check(!edge_rsp.overrun && !edge_rsp.bus_error && !edge_aborted, $sformatf(
            "%s: WRITE_OVERRUN %0d, aborted %0d, response at F - %0d",
            what,
            edge_rsp.overrun,
            edge_aborted,
            margin
            ));
      check(edge_rsp_cycle == edge_b + 3, $sformatf(
            "%s: answered %0d cycles after its write response, 3 wanted",
            what,
            edge_rsp_cycle - edge_b
            ));
      if (extra == 0) begin
        check(margin >= EDGE_REACH_MARGIN, $sformatf(
              "%s: response at F - %0d, F - %0d at the latest", what, margin, EDGE_REACH_MARGIN));
      end
    end
  end

  // F at the bound's limit: the response at exactly WRITE_ALLOW comes in F - 3
  for (int shape = 0; shape < 4; shape++) begin
    longint unsigned lead;
    lead = beat_delay[shape] + EDGE_ALLOW + 3;
    for (int unsigned extra = 0; extra < 2; extra++) begin
      what = $sformatf(
          "first segment, %s alone, F at the limit, L = WRITE_ALLOW%s",
          edge_name(
              edge_shape_e'(shape)
          ),
          (extra != 0) ? " + 1" : ""
      );
      edge_run(edge_shape_e'(shape), EDGE_ALLOW + extra, 1'b0, lead, what);
      check(edge_last_beat - edge_accept == beat_delay[shape], $sformatf(
            "%s: last beat %0d cycles after the request, %0d in the first run",
            what,
            edge_last_beat - edge_accept,
            beat_delay[shape]
            ));
      if (extra == 0) begin
        check(
            edge_b + 3 == edge_end && !edge_rsp.overrun && !edge_aborted &&
              edge_rsp_cycle == edge_end,
            $sformatf(
            "%s: response at F - %0d, WRITE_OVERRUN %0d, aborted %0d, answered at F + %0d",
            what,
            edge_end - edge_b,
            edge_rsp.overrun,
            edge_aborted,
            edge_rsp_cycle - edge_end
            ));
      end else begin
        // msv_cmd flags the export at F from its own reservation end, and the end it takes
        // from the answer must be F
        check(
            edge_b + 2 == edge_end && edge_aborted && (edge_rsp.stopped ||
              edge_rsp_cycle <= edge_end + 3),
            $sformatf(
            "%s: response at F - %0d, aborted %0d, stopped %0d, answered at F + %0d",
            what,
            edge_end - edge_b,
            edge_aborted,
            edge_rsp.stopped,
            edge_rsp_cycle - edge_end
            ));
        $display("%s: aborted at F, answered at F + %0d, stopped %0d, WRITE_OVERRUN %0d", what,
                 edge_rsp_cycle - edge_end, edge_rsp.stopped, edge_rsp.overrun);
      end
    end
  end
  mem_config(100, 100, 2, 8);
endtask
