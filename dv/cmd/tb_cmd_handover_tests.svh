// Cases of an export request that waits past its reservation end while the next job of its bank
// finishes, and of the BUS_ERROR interrupt, expected values from the interface specification

  // Producer finishes and bus error events as msv_cmd sees them
  longint unsigned gram_pulse_tb[$];
  msv_job_t gram_pulse_job[$];
  longint unsigned bus_strobe_cyc[$];
  bit bus_strobe_both[$];
  longint unsigned bus_irq_cyc[$];

  always @(posedge clk) begin
    if (rst_n && gram_hh_start) begin
      gram_pulse_tb.push_back(timebase);
      gram_pulse_job.push_back(gram_hh_job);
    end
    if (rst_n && (dma_cmd_rd_buserr_valid || dma_cmd_wr_buserr_valid)) begin
      bus_strobe_cyc.push_back(cyc);
      bus_strobe_both.push_back(dma_cmd_rd_buserr_valid && dma_cmd_wr_buserr_valid);
    end
    if (rst_n && cmd_regs_stat.irq_set[IRQ_BUS_ERROR]) bus_irq_cyc.push_back(cyc);
  end

  typedef enum int {
    HANDOVER_ANSWERED,
    HANDOVER_HELD,
    HANDOVER_DROPPED,
    HANDOVER_SAME_CYCLE
  } handover_e;

  function automatic string handover_name(input handover_e mode);
    case (mode)
      HANDOVER_ANSWERED: return "export hand-over, answered";
      HANDOVER_HELD: return "export hand-over, held";
      HANDOVER_DROPPED: return "export hand-over, dropped";
      default: return "export hand-over, same cycle";
    endcase
  endfunction

  // Slot of the job whose stage 1 started at release r, -1 when none did
  function automatic int handover_slot(input longint unsigned r);
    foreach (start_log[i]) if (start_log[i].tb == r) return int'(start_log[i].job.slot);
    return -1;
  endfunction

  // Jobs A and C export the Gram matrix on bank 0, with job B between them on bank 1 and without
  // exports. Every place of the write port is held, so A's request is still presented at its own
  // reservation end F_A, and C's stage 1 finishes after F_A on the same bank. A's request must be
  // taken first with A's slot and address, and its bank stopped in the next cycle. C's request
  // follows with C's own slot and address and ends by C's own reservation end F_C: answered
  // before F_C, stopped at F_C with its response held, or never taken before F_C. In the last
  // mode A's request is taken in the very cycle of C's producer finish.
  task automatic test_handover(input handover_e mode);
    job_desc_t d[3];
    msv_record_t rec;
    longint unsigned r[3];
    longint unsigned end_a;
    longint unsigned end_c;
    longint unsigned pulse_c;
    int slot[3];
    string name;
    name = handover_name(mode);
    run_one(name);
    ring_setup(0);
    review_stop_aborted = 1'b1;
    exp_hold = (mode == HANDOVER_HELD);
    exp_ready_hold = 1'b1;
    gram_pulse_tb.delete();
    gram_pulse_job.delete();

    d[0] = review_job(1200, 16, 4, 1, 4'b1000);
    d[1] = review_job(1201, 16, 4, 1, 4'b0000);
    d[2] = review_job(1202, 16, 4, 1, 4'b1000);
    r[0] = timebase + 3000;
    end_a = review_gram_end(d[0], r[0], REVIEW_WRITE_ALLOW);
    r[1] = r[0] + total_lat(d[0]) + 100;
    r[2] = r[1] + total_lat(d[1]) + 100;
    if (r[2] < end_a + 50) r[2] = end_a + 50;
    end_c = review_gram_end(d[2], r[2], REVIEW_WRITE_ALLOW);
    for (int i = 0; i < 3; i++) begin
      d[i].release_time = r[i];
      check(ref_admit(d[i], r[i], 1'b1), $sformatf("%s: job %0d fits", name, i));
    end
    check(r[2] + longint'(lat_gram(d[2].m, d[2].k)) > end_a, {name, ": C finishes after F_A"});
    for (int i = 0; i < 3; i++) post(0, d[i]);

    // C's producer finish while A's request is still presented
    wait (start_log.size() == 3);
    for (int i = 0; i < 3; i++) slot[i] = handover_slot(r[i]);
    check(slot[0] >= 0 && slot[2] >= 0 && slot[0] != slot[2], $sformatf(
          "%s: slots A %0d C %0d", name, slot[0], slot[2]));
    if (mode == HANDOVER_SAME_CYCLE) begin
      // The stage model plans C's pulse for the cycle whose cyc is the plan's key
      foreach (plan_gram[t]) if (plan_gram[t].slot == SLOT_W'(slot[2])) exp_ready_cyc = t;
      check(exp_ready_cyc > cyc + 1, {name, ": take planned ahead of C's finish"});
    end
    wait (gram_pulse_tb.size() == 3);
    pulse_c = gram_pulse_tb[2];
    check(pulse_c == r[2] + longint'(lat_gram(d[2].m, d[2].k)) && gram_pulse_job[2].slot == slot[2],
          $sformatf("%s: C's producer finish at %0d", name, pulse_c));
    wait_cycles(5);
    exp_ready_cyc = 0;
    if (mode == HANDOVER_SAME_CYCLE) begin
      check(exp_log.size() == 1 && abort_log.size() == 1, {
            name, ": A's request taken in C's finish and stopped"});
    end else begin
      check(cmd_dma_exp_req_valid && exp_log.size() == 0 && abort_log.size() == 0, {
            name, ": A's request still waiting after C's finish"});
    end
    if (mode == HANDOVER_DROPPED) review_wait_tb(end_c + 5);
    exp_ready_hold = 1'b0;

    for (int i = 0; i < 3; i++) begin
      string job_name;
      job_name = $sformatf("%s, job %s", name, (i == 0) ? "A" : (i == 1) ? "B" : "C");
      take_record(rec, 40000);
      expect_ran(rec, d[i], 0, r[i], job_name);
      if (i == 0 || (i == 2 && (mode == HANDOVER_HELD || mode == HANDOVER_DROPPED))) begin
        review_expect_overrun(rec, (i == 0) ? end_a : end_c, job_name);
      end else if (i == 1) begin
        check(rec.flags == 4'd0 && rec.wb_time == rec.finish_time, $sformatf(
              "%s: flags %b wb_time %0d", job_name, rec.flags, rec.wb_time));
      end else begin
        int b;
        b = -1;
        foreach (exp_rsp_log[j]) if (exp_rsp_log[j].slot == SLOT_W'(slot[2])) b = j;
        check(b >= 0 && exp_b_tb[b] + 3 <= end_c, {job_name, ": answered by F_C - 3"});
        check(rec.flags == 4'd0 && b >= 0 && rec.wb_time == exp_b_tb[b], $sformatf(
              "%s: flags %b wb_time %0d", job_name, rec.flags, rec.wb_time));
      end
    end
    wait_cycles(200);
    check(rec_log.size() == 3, $sformatf("%s: %0d records", name, rec_log.size()));

    // A's request first, with A's slot and address, and its bank stopped in the next cycle
    check(exp_log.size() >= 1 && exp_log[0].slot == SLOT_W'(slot[0]) && exp_log[0].kind == EXPORT_GRAM
          && exp_log[0].bank == 1'b0 && exp_log[0].addr == d[0].gram_addr, {name, ": A's request first"});
    if (exp_log.size() >= 1) begin
      bit stopped;
      stopped = 0;
      foreach (abort_log[i]) begin
        if (abort_log_tb[i] == exp_log_tb[0] + 1 && abort_log[i].kind == EXPORT_GRAM
            && abort_log[i].bank == 1'b0) begin
          stopped = 1;
        end
      end
      check(stopped, $sformatf("%s: A's bank stopped in the cycle after its take at %0d", name,
                               exp_log_tb[0]));
      if (mode == HANDOVER_SAME_CYCLE) begin
        check(exp_log_tb[0] == pulse_c, $sformatf(
              "%s: A's request taken at %0d, C's finish at %0d", name, exp_log_tb[0], pulse_c));
      end
    end

    // Then C's own request, which ends by F_C
    if (mode == HANDOVER_DROPPED) begin
      foreach (exp_log[i]) begin
        if (i > 0) begin
          bit stopped;
          stopped = 0;
          foreach (abort_log[j]) begin
            if (abort_log_tb[j] == exp_log_tb[i] + 1 && abort_log[j].bank == 1'b0) stopped = 1;
          end
          check(exp_log[i].slot == SLOT_W'(slot[2]) && stopped, {
                name, ": C's request after F_C is stopped in the next cycle"});
        end
      end
    end else begin
      check(exp_log.size() == 2 && exp_log[1].slot == SLOT_W'(slot[2]) &&
            exp_log[1].kind == EXPORT_GRAM && exp_log[1].bank == 1'b0 &&
            exp_log[1].addr == d[2].gram_addr && exp_log_tb[1] > exp_log_tb[0], {
            name, ": C's request second, with C's slot and address"});
    end
    if (mode == HANDOVER_HELD) begin
      check(abort_log.size() == 2 && abort_log_tb[1] == end_c && abort_log[1].bank == 1'b0, $sformatf(
            "%s: C's bank stopped at F_C %0d", name, end_c));
    end else if (mode != HANDOVER_DROPPED) begin
      check(abort_log.size() == 1, $sformatf("%s: %0d stops", name, abort_log.size()));
    end
    exp_hold = 1'b0;
    review_stop_aborted = 1'b0;
  endtask

  // BUS_ERROR is set once for each failing burst, in the cycle of its error report, in which
  // BUSERR_ADDR and BUSERR_INFO take it. The job's own response comes later and sets nothing.
  task automatic bus_error_job(input job_desc_t d, input longint unsigned addr, input string name);
    msv_record_t rec;
    logic [31:0] v;
    int strobes;
    strobes = bus_strobe_cyc.size();
    err_addr.push_back(addr);
    post(0, d);
    wait (bus_strobe_cyc.size() == strobes + 1);
    rd(R_IRQ_STATUS, v);
    check(v[IRQ_BUS_ERROR], {name, ": BUS_ERROR after the error report"});
    wr(R_IRQ_STATUS, 32'(1 << IRQ_BUS_ERROR));
    take_record(rec, 40000);
    wait_cycles(20);
    rd(R_IRQ_STATUS, v);
    check(!v[IRQ_BUS_ERROR], {name, ": BUS_ERROR not set again by the job's response"});
    rd(R_BUSERR_ADDR_LO, v);
    check(v == addr[31:0], $sformatf("%s: BUSERR_ADDR_LO %h", name, v));
    check(bus_strobe_cyc.size() == strobes + 1 && bus_irq_cyc.size() == strobes + 1
          && bus_irq_cyc[strobes] == bus_strobe_cyc[strobes], $sformatf(
          "%s: %0d reports, BUS_ERROR in %0d cycles", name, bus_strobe_cyc.size() - strobes,
          bus_irq_cyc.size() - strobes));
    if (d.out_mask == 4'b0000) begin
      expect_not_run(rec, d, 0, OUTCOME_INPUT_BUS_ERROR, name);
    end else begin
      expect_ran(rec, d, 0, d.release_time, name);
      check(rec.flags == 4'd1 << FLAG_WRITE_BUS_ERROR, $sformatf("%s: flags %b", name, rec.flags));
    end
  endtask

  task automatic test_bus_error_strobes();
    job_desc_t d;
    msv_buserr_t e[2];
    logic [31:0] v;
    bus_strobe_cyc.delete();
    bus_strobe_both.delete();
    bus_irq_cyc.delete();
    ring_setup(0);

    // A channel row, then a Gram export burst
    d = review_job(1210, 16, 4, 1, 4'b0000);
    d.release_time = timebase + 3000;
    bus_error_job(d, d.in_addr, "bus error strobes, channel row");
    d = review_job(1211, 16, 4, 1, 4'b1000);
    d.release_time = timebase + 3000;
    bus_error_job(d, d.gram_addr, "bus error strobes, export");

    // A read and a write error in one cycle, the example of the Bus errors section
    buserr_pair = 1'b1;
    e[0].addr = 64'h8000_1000;
    e[0].source = 2'd1;
    e[0].ring = RING_W'(2);
    e[0].resp = 2'b10;
    e[1].addr = 64'h9000_2000;
    e[1].source = 2'd2;
    e[1].ring = RING_W'(0);
    e[1].resp = 2'b11;
    buserr_q.push_back(e[0]);
    buserr_q.push_back(e[1]);
    wait_cycles(10);
    check(bus_strobe_cyc.size() == 3 && bus_strobe_both[2], "bus error strobes, pair: one cycle");
    check(bus_irq_cyc.size() == 3 && bus_strobe_cyc.size() == 3 && bus_irq_cyc[2] == bus_strobe_cyc[2],
          $sformatf("bus error strobes, pair: BUS_ERROR in %0d cycles", bus_irq_cyc.size() - 2));
    rd(R_BUSERR_INFO, v);
    check(v == {1'b1, 25'd0, e[1].resp, e[1].ring, e[1].source}, $sformatf(
          "bus error strobes, pair: BUSERR_INFO %h", v));
    rd(R_IRQ_STATUS, v);
    check(v[IRQ_BUS_ERROR], "bus error strobes, pair: BUS_ERROR");
  endtask

  task automatic run_handover();
    if (chosen("export hand-over")) begin
      for (int mode = HANDOVER_ANSWERED; mode <= HANDOVER_SAME_CYCLE; mode++) begin
        test_handover(handover_e'(mode));
      end
    end
    if (chosen("bus error strobes")) begin
      run_one("bus error strobes");
      test_bus_error_strobes();
    end
  endtask
