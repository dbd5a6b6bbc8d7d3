// Cases of the design review of the job-slot and export-end rules, expected values from the
// interface specification

  // Write-latency allowance and window of the register table after reset
  localparam longint unsigned REVIEW_WRITE_ALLOW = 256;
  localparam longint unsigned REVIEW_WINDOW = 8192;
  // Drain cycles of one write burst (Admission)
  localparam longint unsigned REVIEW_BURST_DRAIN = 112;
  // Check delays of the Admission section: a window head is checked when the timebase equals
  // R - ADMIT_WINDOW + 7, a head that lands 9 cycles after its last read beat
  localparam longint unsigned REVIEW_WINDOW_CHECK = 7;
  localparam longint unsigned REVIEW_LAND_CHECK = 9;
  localparam longint unsigned REVIEW_LEAD = 32;
  // msv_dma_rd registers the descriptor response, so it reaches msv_cmd one cycle after the
  // last read beat at the AXI port
  localparam longint unsigned REVIEW_DESC_RSP_DELAY = 1;

  // msv_dma answers an aborted export whose bursts were never answered as stopped, and the
  // behavioral port answers it 3 cycles after the abort, so this marks those answers
  bit review_stop_aborted = 1'b0;

  always @(negedge clk) begin
    if (review_stop_aborted) begin
      foreach (exp_q[i]) if (exp_q[i].rsp.overrun) exp_q[i].rsp.stopped = 1'b1;
      foreach (exp_b_q[i]) if (exp_b_q[i].overrun) exp_b_q[i].stopped = 1'b1;
    end
  end

  // Jobs whose exports each leave as one burst: one segment of at most 16 beats at a 4 KB
  // aligned address, so N = 1 in the drain bound
  function automatic job_desc_t review_job(input int unsigned tag, input int unsigned m,
                                           input int unsigned k, input int unsigned iters,
                                           input logic [3:0] out_mask);
    job_desc_t d;
    d = default_job(tag, 0);
    d.m = m;
    d.k = k;
    d.t = 1;
    d.iters = iters;
    d.out_mask = out_mask;
    return d;
  endfunction

  function automatic longint unsigned review_drain(input longint unsigned write_allow);
    return REVIEW_BURST_DRAIN + write_allow;
  endfunction

  // Returns in the second half of the cycle whose timebase is t
  task automatic review_wait_tb(input longint unsigned t);
    @(negedge clk);
    while (timebase < t) @(negedge clk);
    check(timebase == t, $sformatf("review: reached timebase %0d expected %0d", timebase, t));
  endtask

  // The cycle whose timebase would have been t carries t + size instead
  task automatic review_jump_at(input longint unsigned t, input longint signed size);
    review_wait_tb(t - 1);
    tb_step_once = size + 1;
  endtask

  // One APB write whose access phase is the cycle with timebase t
  task automatic review_write_at(input logic [11:0] addr, input logic [31:0] data,
                                 input longint unsigned t);
    apb_lock.get(1);
    review_wait_tb(t - 1);
    apb_paddr = addr;
    apb_pwrite = 1'b1;
    apb_pwdata = data;
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    @(negedge clk);
    apb_penable = 1'b1;
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_lock.put(1);
  endtask

  // Index of the first export response of one kind, -1 when there is none
  function automatic int review_rsp_index(input msv_export_e kind);
    foreach (exp_rsp_log[i]) if (exp_rsp_log[i].kind == kind) return i;
    return -1;
  endfunction

  // wb_time is the timebase of the later export end, decided on cycles. One export is stopped
  // at its reservation end F and the other answered, and a backward jump between the two ends
  // makes the later end carry the smaller timebase.
  task automatic test_wb_jump(input bit stop_first);
    job_desc_t d;
    msv_record_t rec;
    longint unsigned r;
    longint unsigned expected;
    longint signed size;
    string name;
    name = stop_first ? "wb jump, stop first" : "wb jump, stop last";
    d = review_job(700 + 32'(stop_first), 16, 4, 1, 4'b1100);

    // A jump ahead with no job taken keeps the backward jump below clear of zero
    @(negedge clk);
    tb_step_once = 100000;
    wait_cycles(2);
    ring_setup(0);
    review_stop_aborted = 1'b1;
    r = timebase + 3000;
    d.release_time = r;
    size = -longint'(total_lat(d) + review_drain(REVIEW_WRITE_ALLOW) + 2000);
    if (stop_first) begin
      // Gram held until its abort, U answered after the jump
      exp_hold = 1'b1;
      post(0, d);
      wait (exp_log.size() == 1);
      exp_hold = 1'b0;
      wait (abort_log.size() == 1);
      check(abort_log_tb[0] == r + longint'(lat_gram(d.m, d.k)) + review_drain(REVIEW_WRITE_ALLOW),
            $sformatf("%s: Gram stopped at %0d", name, abort_log_tb[0]));
      wait_cycles(10);
      @(negedge clk);
      tb_step_once = size + 1;
      take_record(rec, 40000);
      if (review_rsp_index(EXPORT_U) >= 0) begin
        expected = exp_b_tb[review_rsp_index(EXPORT_U)];
      end else begin
        expected = 0;
        check(0, {name, ": U answered"});
      end
    end else begin
      // Gram answered before the jump, U held until its abort
      post(0, d);
      wait (exp_log.size() == 1);
      exp_hold = 1'b1;
      wait (exp_rsp_log.size() == 1);
      wait_cycles(10);
      @(negedge clk);
      tb_step_once = size + 1;
      take_record(rec, 40000);
      expected = longint'(longint'(r + total_lat(d) + review_drain(REVIEW_WRITE_ALLOW)) + size);
      check(abort_log.size() == 1, {name, ": U stopped"});
    end
    check(rec.tag == d.tag && rec.outcome == OUTCOME_OK, $sformatf(
          "%s: outcome %0d", name, rec.outcome));
    check(rec.flags == 4'((1 << FLAG_WRITE_OVERRUN) | (1 << FLAG_TIMEBASE_JUMP)), $sformatf(
          "%s: flags %b", name, rec.flags));
    check(rec.wb_time == expected, $sformatf(
          "%s: wb_time %0d expected %0d", name, rec.wb_time, expected));
    exp_hold = 1'b0;
    review_stop_aborted = 1'b0;
  endtask

  // A job keeps the WRITE_ALLOW that it read when its check began, and a later job takes the
  // value written while the first was in flight
  task automatic test_write_allow_flight();
    job_desc_t d[2];
    msv_record_t rec;
    longint unsigned r[2];
    longint unsigned end_time[2];
    longint unsigned allow[2];
    ring_setup(0);
    review_stop_aborted = 1'b1;
    exp_hold = 1'b1;
    allow[0] = REVIEW_WRITE_ALLOW;
    allow[1] = 1000;
    for (int i = 0; i < 2; i++) begin
      string name;
      name = $sformatf("write allow %0d", i);
      d[i] = review_job(710 + i, 16, 4, 1, 4'b1000);
      r[i] = timebase + 3000;
      d[i].release_time = r[i];
      post(0, d[i]);
      wait (start_log.size() == i + 1);
      if (i == 0) wr(R_WRITE_ALLOW, 32'(allow[1]));
      end_time[i] = r[i] + longint'(lat_gram(d[i].m, d[i].k)) + review_drain(allow[i]);
      take_record(rec, 40000);
      check(abort_log.size() == i + 1 && abort_log_tb[i] == end_time[i], $sformatf(
            "%s: export stopped at %0d expected %0d", name, (abort_log.size() == i + 1) ?
            abort_log_tb[i] : 0, end_time[i]));
      expect_ran(rec, d[i], 0, r[i], name);
      check(rec.flags == 4'(1 << FLAG_WRITE_OVERRUN), $sformatf("%s: flags %b", name, rec.flags));
      check(rec.wb_time == end_time[i], $sformatf(
            "%s: wb_time %0d expected %0d", name, rec.wb_time, end_time[i]));
    end
    wr(R_WRITE_ALLOW, 32'(REVIEW_WRITE_ALLOW));
    exp_hold = 1'b0;
    review_stop_aborted = 1'b0;
  endtask

  // An export stopped at F ends at F. A deadline at F is met although stage 5 finishes later,
  // and one cycle before F is missed.
  task automatic test_stop_deadline();
    ring_setup(0);
    review_stop_aborted = 1'b1;
    exp_hold = 1'b1;
    for (int late = 0; late < 2; late++) begin
      job_desc_t d;
      msv_record_t rec;
      longint unsigned r;
      longint unsigned end_time;
      string name;
      name = late ? "stop deadline missed" : "stop deadline met";
      d = review_job(720 + late, 32, 8, 10, 4'b1000);
      r = timebase + 3000;
      d.release_time = r;
      end_time = r + longint'(lat_gram(d.m, d.k)) + review_drain(REVIEW_WRITE_ALLOW);
      d.deadline = 32'(end_time - r) - 32'(late);
      post(0, d);
      take_record(rec, 40000);
      expect_ran(rec, d, 0, r, name);
      check(rec.wb_time == end_time, $sformatf(
            "%s: wb_time %0d expected %0d", name, rec.wb_time, end_time));
      check(rec.finish_time > rec.deadline_time, {name, ": stage 5 finished after the deadline"});
      check(rec.flags == (late ? 4'((1 << FLAG_WRITE_OVERRUN) | (1 << FLAG_DEADLINE_MISS)) :
                                 4'(1 << FLAG_WRITE_OVERRUN)), $sformatf(
            "%s: flags %b", name, rec.flags));
    end
    exp_hold = 1'b0;
    review_stop_aborted = 1'b0;
  endtask

  // The last write response of an export arrives at F - 3 (complete) or F - 2 (WRITE_OVERRUN,
  // and the export ends at F)
  task automatic test_response_boundary();
    ring_setup(0);
    for (int late = 0; late < 2; late++) begin
      job_desc_t d;
      msv_record_t rec;
      longint unsigned r;
      longint unsigned reservation_end;
      string name;
      name = late ? "response at F - 2" : "response at F - 3";
      d = review_job(730 + late, 16, 4, 1, 4'b1000);
      r = timebase + 3000;
      d.release_time = r;
      reservation_end = r + longint'(lat_gram(d.m, d.k)) + review_drain(REVIEW_WRITE_ALLOW);
      exp_due_tb = reservation_end - 3 + longint'(late);
      exp_b_tb.delete();
      post(0, d);
      take_record(rec, 40000);
      check(exp_b_tb.size() == 1 && exp_b_tb[0] == exp_due_tb, {name, ": write response cycle"});
      expect_ran(rec, d, 0, r, name);
      check(rec.flags == (late ? 4'(1 << FLAG_WRITE_OVERRUN) : 4'd0), $sformatf(
            "%s: flags %b", name, rec.flags));
      check(rec.wb_time == (late ? reservation_end : exp_due_tb), $sformatf(
            "%s: wb_time %0d", name, rec.wb_time));
    end
    exp_due_tb = 0;
  endtask

  // A ring 0 head of the next slot becomes known while the ring 1 head is being checked, which
  // entered the window at timebase e and is checked at e + 7. The check is cancelled and the
  // ring 0 head, with the earlier release, is admitted first.
  task automatic test_higher_known(input longint unsigned offset);
    job_desc_t high;
    job_desc_t low;
    msv_record_t rec;
    logic [31:0] count;
    longint unsigned entry;
    string name;
    name = $sformatf("higher known %0d", offset);
    run_one(name);
    wr(R_ADMIT_WINDOW, 3000);
    ring_setup(0);
    ring_setup(1);
    entry = timebase + 300;
    low = review_job(740, 4, 1, 1, 4'hf);
    low.release_time = entry + 3000;
    high = review_job(741, 4, 1, 1, 4'hf);
    rd(R_SLOT_COUNT, count);
    high.slot_rel = 1'b1;
    high.slot_id = 8'(count + 1);
    high.release_time = 2000;
    post(0, high);
    post(1, low);
    wait (desc_rsp_tb.size() == 2);
    check(timebase + 10 < entry, {name, ": heads landed before the window entry"});

    // Strobe in the cycle with timebase entry + offset
    review_wait_tb(entry + offset);
    slot_strobe = 1'b1;
    @(negedge clk);
    slot_strobe = 1'b0;
    take_record(rec, 30000);
    expect_ran(rec, high, 0, entry + offset + high.release_time, {name, ": ring 0 first"});
    take_record(rec, 30000);
    expect_ran(rec, low, 1, low.release_time, {name, ": ring 1 second"});
    wr(R_ADMIT_WINDOW, 32'(REVIEW_WINDOW));
  endtask

  // A CRING_TAIL write that lets ring 1 fetch, around the selection of a ring 0 head at its
  // lead limit (ADMIT_WINDOW = PREFETCH_ALLOW + 39). The head enters the window at e and is
  // checked at e + 7. A write at e - 1 makes ring 1 refill from e, which holds the selection
  // past the lead, and a write at e + 7 comes after the selection. Between the two the outcome
  // turns once, at the selection cycle, because a write in the selection cycle lets the
  // selection go ahead. Returns whether the head was admitted.
  task automatic tail_at_selection(input int offset, output bit admitted);
    job_desc_t filler[3];
    job_desc_t waiting;
    job_desc_t head;
    msv_record_t rec;
    longint unsigned window;
    longint unsigned entry;
    string name;
    name = $sformatf("tail at selection %0d", offset);
    run_one(name);
    window = longint'(ref_prefetch_allow) + REVIEW_LEAD + REVIEW_WINDOW_CHECK;
    wr(R_ADMIT_WINDOW, 32'(window));
    ring_setup(0);
    ring_setup(1);
    wr(ring_reg(1, RING_CTRL), 0);
    wr(ring_reg(1, CRING_SIZE), 4);
    wr(ring_reg(1, RING_CTRL), 1);

    // Three unread records fill ring 1, and its fourth descriptor waits for a place
    for (int i = 0; i < 3; i++) begin
      filler[i] = review_job(750 + i, 4, 1, 1, 4'hf);
      filler[i].k = 0;
      filler[i].release_time = timebase + 500;
      post(1, filler[i]);
    end
    wait (rec_rsp_count == 3);
    waiting = review_job(753, 4, 1, 1, 4'hf);
    waiting.release_time = timebase + 100000;
    post(1, waiting);

    head = review_job(754, 4, 1, 1, 4'hf);
    head.release_time = timebase + 3000;
    entry = head.release_time - window;
    post(0, head);
    wait_cycles(400);
    check(desc_fetch_cyc.size() == 4, {name, ": ring 1 waits for a place"});
    review_write_at(ring_reg(1, CRING_TAIL), 1, longint'(entry) + longint'(offset));
    for (int i = 0; i < 3; i++) next_record(rec, 100);
    next_record(rec, 30000);
    admitted = (rec.outcome == OUTCOME_OK);
    if (admitted) begin
      expect_ran(rec, head, 0, head.release_time, name);
    end else begin
      expect_not_run(rec, head, 0, OUTCOME_RELEASE_CONFLICT, name);
    end
    wr(R_ADMIT_WINDOW, 32'(REVIEW_WINDOW));
  endtask

  // A record response that frees a job slot for ring 1, around the same selection. Every job
  // slot is held by the ring 0 head and seven jobs of ring 1 whose records wait for their
  // write responses, so the eighth descriptor of ring 1 waits for a slot. The first response
  // is placed in the cycle with timebase e + offset.
  task automatic record_at_selection(input int offset, output bit admitted);
    job_desc_t filler[7];
    job_desc_t waiting;
    job_desc_t head;
    msv_record_t rec;
    longint unsigned window;
    longint unsigned entry;
    longint unsigned response;
    string name;
    name = $sformatf("record at selection %0d", offset);
    run_one(name);
    window = longint'(ref_prefetch_allow) + REVIEW_LEAD + REVIEW_WINDOW_CHECK;
    wr(R_ADMIT_WINDOW, 32'(window));
    ring_setup(0);
    ring_setup(1);
    head = review_job(755, 4, 1, 1, 4'hf);
    head.release_time = timebase + 3000;
    entry = head.release_time - window;
    response = longint'(entry) + longint'(offset);
    post(0, head);
    wait (desc_rsp_tb.size() == 1);

    // Seven jobs of ring 1 that retire at once and keep their slots until their records answer
    rec_latency = 1 << 20;
    for (int i = 0; i < 7; i++) begin
      filler[i] = review_job(756 + i, 4, 1, 1, 4'hf);
      filler[i].k = 0;
      filler[i].release_time = timebase + 500;
      post(1, filler[i]);
    end
    waiting = review_job(763, 4, 1, 1, 4'hf);
    waiting.release_time = timebase + 100000;
    post(1, waiting);
    wait (rec_q.size() == 1);
    wait_cycles(200);
    check(desc_fetch_cyc.size() == 8, {name, ": ring 1 waits for a job slot"});
    check(timebase + 10 < response, {name, ": records held before the response cycle"});

    // The first response valid in the cycle with timebase e + offset, the others soon after
    rec_latency = 10;
    rec_q[0].due = response - 1 - (timebase - cyc);
    for (int i = 0; i < 7; i++) next_record(rec, 30000);
    check(rec_log.size() >= 1 && rec_log[0].record.tag == filler[0].tag, {
          name, ": first record"});
    next_record(rec, 30000);
    admitted = (rec.outcome == OUTCOME_OK);
    if (admitted) begin
      expect_ran(rec, head, 0, head.release_time, name);
    end else begin
      expect_not_run(rec, head, 0, OUTCOME_RELEASE_CONFLICT, name);
    end
    wr(R_ADMIT_WINDOW, 32'(REVIEW_WINDOW));
  endtask

  // Offsets from e - 1 to e + 7 of the event that lets ring 1 fetch. Returns the first offset
  // at which the head is admitted, or -2 when the outcome does not turn exactly once.
  task automatic sweep_refill(input bit by_record, output int turn);
    bit admitted[int];
    int turns;
    string name;
    name = by_record ? "record at selection" : "tail at selection";
    for (int offset = -1; offset <= int'(REVIEW_WINDOW_CHECK); offset++) begin
      if (by_record) record_at_selection(offset, admitted[offset]);
      else tail_at_selection(offset, admitted[offset]);
    end
    check(!admitted[-1], {name, ": a refill from the entry cycle holds the selection"});
    check(admitted[int'(REVIEW_WINDOW_CHECK)], {name, ": an event in the check cycle is late"});
    turns = 0;
    turn  = -2;
    for (int offset = 0; offset <= int'(REVIEW_WINDOW_CHECK); offset++) begin
      if (admitted[offset] != admitted[offset-1]) begin
        turns++;
        turn = offset;
      end
    end
    check(turns == 1, $sformatf("%s: outcome turns %0d times", name, turns));
    if (turns != 1) turn = -2;
    $display("%s: first event that lets the selection go ahead at e + %0d", name, turn);
  endtask

  // Both events of the row of the concurrent-events table let the selection go ahead from
  // the same cycle
  task automatic test_refill_at_selection();
    int tail_turn;
    int record_turn;
    sweep_refill(1'b0, tail_turn);
    sweep_refill(1'b1, record_turn);
    check(tail_turn >= 0 && tail_turn == record_turn, $sformatf(
          "refill at selection: CRING_TAIL turns at e + %0d, record response at e + %0d",
          tail_turn, record_turn));
  endtask

  // A head that is eligible when it lands is checked 9 cycles after its last read beat, so
  // R = beat + PREFETCH_ALLOW + 41 is admitted and one cycle less is not. The beat is one
  // cycle before the response lands at msv_cmd.
  task automatic test_landed_lead(input int delta);
    job_desc_t d;
    msv_record_t rec;
    longint unsigned landing;
    string name;
    name = $sformatf("landed lead %0d", delta);
    run_one(name);
    ring_setup(0);
    landing = timebase + 200;
    d = review_job(760, 4, 1, 1, 4'hf);
    d.release_time = longint'(landing - REVIEW_DESC_RSP_DELAY + longint'(ref_prefetch_allow) +
                              REVIEW_LEAD + REVIEW_LAND_CHECK) + longint'(delta);
    desc_latency = 1 << 20;
    post(0, d);
    wait (desc_q.size() == 1);
    desc_latency = 20;
    check(timebase + 10 < landing, {name, ": read accepted before the landing cycle"});
    desc_q[0].due = landing - 1 - (timebase - cyc);
    wait (desc_rsp_tb.size() == 1);
    check(desc_rsp_tb[0] == landing, $sformatf(
          "%s: landed at %0d expected %0d", name, desc_rsp_tb[0], landing));
    take_record(rec, 30000);
    if (delta >= 0) begin
      expect_ran(rec, d, 0, d.release_time, name);
    end else begin
      expect_not_run(rec, d, 0, OUTCOME_RELEASE_CONFLICT, name);
    end
  endtask

  // A slot-relative release fixed at strobe n that lies beyond strobes n + 1 and n + 2 stands
  task automatic test_fixed_release();
    job_desc_t d;
    msv_record_t rec;
    logic [31:0] count;
    logic [31:0] slot_time;
    ring_setup(0);
    wr(R_ADMIT_WINDOW, 2000);
    d = review_job(770, 4, 1, 1, 4'hf);
    rd(R_SLOT_COUNT, count);
    d.slot_rel = 1'b1;
    d.slot_id = 8'(count + 1);
    d.release_time = 6000;
    post(0, d);
    wait_cycles(100);
    strobe(count);
    rd(R_SLOT_TIME_LO, slot_time);
    wait_cycles(1000);
    strobe(count);
    wait_cycles(1000);
    strobe(count);
    check(count == 3, $sformatf("fixed release: SLOT_COUNT %0d", count));
    take_record(rec, 30000);
    expect_ran(rec, d, 0, {32'd0, slot_time} + d.release_time, "fixed release");
    wr(R_ADMIT_WINDOW, 32'(REVIEW_WINDOW));
  endtask

  // A timebase jump in the cycle in which a window head is checked. The check is made again
  // against the corrected time: after a backward jump the head waits for the window and runs,
  // after a forward jump it no longer has its lead.
  task automatic test_jump_at_check(input longint signed size);
    job_desc_t d;
    msv_record_t rec;
    longint unsigned check_time;
    string name;
    name = $sformatf("jump at check %0d", size);
    run_one(name);
    ring_setup(0);
    d = review_job(780, 4, 1, 1, 4'hf);
    d.release_time = timebase + REVIEW_WINDOW + 1000;
    check_time = d.release_time - REVIEW_WINDOW + REVIEW_WINDOW_CHECK;
    post(0, d);
    review_jump_at(check_time, size);
    take_record(rec, 30000);
    if (size < 0) begin
      expect_ran(rec, d, 0, d.release_time, name);
      check(rec.flags == 4'd0, $sformatf("%s: flags %b", name, rec.flags));
    end else begin
      expect_not_run(rec, d, 0, OUTCOME_RELEASE_CONFLICT, name);
      check(rec.release_time == d.release_time, {name, ": release in the record"});
    end
  endtask

  task automatic run_review();
    if (chosen("wb jump")) begin
      run_one("wb jump, stop first");
      test_wb_jump(1'b1);
      run_one("wb jump, stop last");
      test_wb_jump(1'b0);
    end
    if (chosen("write allow in flight")) begin
      run_one("write allow in flight");
      test_write_allow_flight();
    end
    if (chosen("stop deadline")) begin
      run_one("stop deadline");
      test_stop_deadline();
    end
    if (chosen("response boundary")) begin
      run_one("response boundary");
      test_response_boundary();
    end
    if (chosen("higher known")) begin
      test_higher_known(1);
      test_higher_known(3);
      test_higher_known(5);
    end
    if (chosen("refill at selection")) test_refill_at_selection();
    if (chosen("landed lead")) begin
      test_landed_lead(-1);
      test_landed_lead(0);
      test_landed_lead(1);
    end
    if (chosen("fixed release")) begin
      run_one("fixed release");
      test_fixed_release();
    end
    if (chosen("jump at check")) begin
      test_jump_at_check(-100);
      test_jump_at_check(7500);
    end
  endtask
