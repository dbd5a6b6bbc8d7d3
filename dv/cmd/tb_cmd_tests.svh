// Directed and random tests of tb_cmd, expected values from the interface specification

  // Reference admission model on the timebase, valid while the timebase has no jump
  longint unsigned ref_stage_free[5];
  longint unsigned ref_engine_free[2];
  longint unsigned ref_granule_free[8];
  longint unsigned ref_bank_free[3][2];
  int ref_granule_next;
  int ref_seq;
  int unsigned ref_prefetch_allow = 1024;
  int unsigned ref_write_allow = 256;
  // Lead of the first admission check beyond PREFETCH_ALLOW (Admission)
  localparam longint unsigned LEAD_MARGIN = 79;

  task automatic ref_reset();
    foreach (ref_stage_free[i]) ref_stage_free[i] = 0;
    foreach (ref_engine_free[i]) ref_engine_free[i] = 0;
    foreach (ref_granule_free[i]) ref_granule_free[i] = 0;
    for (int i = 0; i < 3; i++) for (int b = 0; b < 2; b++) ref_bank_free[i][b] = 0;
    ref_granule_next = 0;
    ref_seq = 0;
  endtask

  function automatic longint unsigned ceil_div(input longint unsigned a, input longint unsigned b);
    return (a + b - 1) / b;
  endfunction

  // Write bursts of one segment by the rule of the interface specification (Exports): every
  // burst takes as many beats as it can, at most 16, up to the segment end and, when paged is
  // set, up to the next 4 KB boundary
  function automatic longint unsigned segment_bursts(input longint unsigned addr,
                                                     input longint unsigned beats,
                                                     input bit paged = 1'b1);
    longint unsigned bursts;
    bursts = 0;
    while (beats > 0) begin
      longint unsigned burst;
      longint unsigned to_page;
      burst = 16;
      to_page = (4096 - addr % 4096) / 32;
      if (beats < burst) burst = beats;
      if (paged && to_page < burst) burst = to_page;
      addr += 32 * burst;
      beats -= burst;
      bursts++;
    end
    return bursts;
  endfunction

  // Bursts of one export: the Gram segment, Σ and the V columns, or the int16 shifts and the
  // U columns
  function automatic longint unsigned export_bursts(
      input msv_export_e kind, input int unsigned m, input int unsigned k, input int unsigned t,
      input logic [3:0] out_mask, input bit u_int16, input longint unsigned gram_addr,
      input longint unsigned sv_addr, input longint unsigned u_addr, input int unsigned u_stride,
      input bit paged = 1'b1);
    longint unsigned bursts;
    longint unsigned v_beats;
    bursts = 0;
    v_beats = ceil_div(k, 4);
    case (kind)
      EXPORT_GRAM: bursts = segment_bursts(gram_addr, ceil_div(k * (k + 1), 8), paged);
      EXPORT_SV: begin
        if (out_mask[0]) bursts += segment_bursts(sv_addr, ceil_div(t, 4), paged);
        if (out_mask[1]) begin
          for (int c = 0; c < int'(t); c++) begin
            bursts += segment_bursts(sv_addr + 256 + 32 * v_beats * longint'(c), v_beats, paged);
          end
        end
      end
      default: begin
        if (u_int16) begin
          bursts = segment_bursts(u_addr, 1, paged);
          for (int c = 0; c < int'(t); c++) begin
            bursts += segment_bursts(u_addr + 32 + longint'(u_stride) * longint'(c), ceil_div(m, 8),
                                     paged);
          end
        end else begin
          for (int c = 0; c < int'(t); c++) begin
            bursts += segment_bursts(u_addr + longint'(u_stride) * longint'(c), ceil_div(m, 4),
                                     paged);
          end
        end
      end
    endcase
    return bursts;
  endfunction

  function automatic longint unsigned job_bursts(input job_desc_t d, input msv_export_e kind,
                                                 input bit paged = 1'b1);
    return export_bursts(kind, d.m, d.k, d.t, d.out_mask, d.u_int16, d.gram_addr, d.sv_addr,
                         d.u_addr, d.u_stride, paged);
  endfunction

  // Drain bound of the interface specification (Admission): every full share of five bursts
  // behind the first five books the allowance above 448 once more
  function automatic longint unsigned spec_drain(input longint unsigned bursts,
                                                 input longint unsigned allow);
    longint unsigned rounds;
    rounds = (bursts == 0) ? 0 : (bursts - 1) / 5;
    return 112 * bursts + allow + rounds * ((allow > 448) ? allow - 448 : 0);
  endfunction

  function automatic longint unsigned drain(input job_desc_t d, input msv_export_e kind);
    return spec_drain(job_bursts(d, kind), longint'(ref_write_allow));
  endfunction

  // Returns 1 and reserves when the job fits, per the admission rules
  function automatic bit ref_admit(input job_desc_t d, input longint unsigned r, input bit commit);
    longint unsigned s[6];
    int n;
    int bank;
    bit ok;
    s[0] = r;
    s[1] = s[0] + longint'(lat_gram(d.m, d.k));
    s[2] = s[1] + longint'(lat_hh(d.k));
    s[3] = s[2] + longint'(lat_dc(d.k, d.iters));
    s[4] = s[3] + longint'(lat_back(d.k, d.t));
    s[5] = s[4] + longint'(lat_ub(d.m, d.k, d.t));
    bank = ref_seq % 2;
    n = int'(ceil_div(d.m, M_MAX / 4));
    ok = 1;
    if (s[0] < ref_stage_free[0] || s[1] < ref_stage_free[1] || s[2] < ref_engine_free[bank]
        || s[3] < ref_stage_free[3] || s[4] < ref_stage_free[4]) ok = 0;
    for (int i = 0; i < n; i++) begin
      if (ref_granule_free[(ref_granule_next + i) % 8] > r - ref_prefetch_allow) ok = 0;
    end
    if (d.out_mask[3] && s[0] < ref_bank_free[0][bank]) ok = 0;
    if ((d.out_mask[0] || d.out_mask[1]) && s[3] < ref_bank_free[1][bank]) ok = 0;
    if (d.out_mask[2] && s[4] < ref_bank_free[2][bank]) ok = 0;
    if (ok && commit) begin
      ref_stage_free[0] = s[1];
      ref_stage_free[1] = s[2];
      ref_engine_free[bank] = s[3];
      ref_stage_free[3] = s[4];
      ref_stage_free[4] = s[5];
      for (int i = 0; i < n; i++) ref_granule_free[(ref_granule_next + i) % 8] = s[5];
      ref_granule_next = (ref_granule_next + n) % 8;
      if (d.out_mask[3]) ref_bank_free[0][bank] = s[1] + drain(d, EXPORT_GRAM);
      if (d.out_mask[0] || d.out_mask[1]) ref_bank_free[1][bank] = s[4] + drain(d, EXPORT_SV);
      if (d.out_mask[2]) ref_bank_free[2][bank] = s[5] + drain(d, EXPORT_U);
      ref_seq++;
    end
    return ok;
  endfunction

  task automatic reset_dut();
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
    rst_n <= 1'b0;
    wait_cycles(5);
    desc_q.delete();
    desc_fetch_cyc.delete();
    desc_fetch_addr.delete();
    desc_rsp_tb.delete();
    desc_req_tb.delete();
    pf_q.delete();
    exp_q.delete();
    exp_b_q.delete();
    exp_b_cyc.delete();
    exp_b_tb.delete();
    exp_due_tb = 0;
    exp_ready_hold = 0;
    exp_ready_cyc = 0;
    buserr_pair = 0;
    rec_q.delete();
    rec_log.delete();
    rec_rsp_count = 0;
    pf_log.delete();
    cancel_log.delete();
    exp_log.delete();
    exp_log_tb.delete();
    abort_log.delete();
    abort_log_tb.delete();
    start_log.delete();
    exp_rsp_tb.delete();
    exp_rsp_log.delete();
    err_addr.delete();
    buserr_q.delete();
    err_resp = 2'b10;
    mem.delete();
    plan_gram.delete();
    plan_hh.delete();
    plan_dc.delete();
    plan_back.delete();
    plan_ub.delete();
    exp_hold = 0;
    pf_latency = 200;
    exp_latency = 50;
    rec_latency = 10;
    for (int r = 0; r < RINGS; r++) begin
      dring_tail[r] = 0;
      cring_tail[r] = 0;
      rec_seen[r] = 0;
    end
    ref_reset();
    rst_n <= 1'b1;
  endtask

  // Record consumed by software, CRING_TAIL follows it
  task automatic take_record(output msv_record_t rec, input int timeout);
    next_record(rec, timeout);
    cring_tail[rec.ring] = (cring_tail[rec.ring] + 1) % RING_ENTRIES;
    wr(ring_reg(int'(rec.ring), CRING_TAIL), 32'(cring_tail[rec.ring]));
  endtask

  task automatic expect_not_run(input msv_record_t rec, input job_desc_t d, input int ring,
                                input msv_outcome_e outcome, input string name);
    check(rec.tag == d.tag, {name, ": tag"});
    check(rec.ring == RING_W'(ring), {name, ": ring"});
    check(rec.outcome == outcome, $sformatf("%s: outcome %0d", name, rec.outcome));
    check(rec.start_time == 0 && rec.finish_time == 0 && rec.wb_time == 0, {name, ": times zero"});
    check(rec.rank == 0 && rec.ndefl == 0, {name, ": rank and ndefl zero"});
  endtask

  task automatic expect_ran(input msv_record_t rec, input job_desc_t d, input int ring,
                            input longint unsigned r, input string name);
    check(rec.tag == d.tag, {name, ": tag"});
    check(rec.ring == RING_W'(ring), {name, ": ring"});
    check(rec.outcome == OUTCOME_OK, $sformatf("%s: outcome %0d", name, rec.outcome));
    check(rec.start_time == r, $sformatf("%s: start %0d expected %0d", name, rec.start_time, r));
    check(rec.finish_time == r + total_lat(d),
          $sformatf("%s: finish %0d expected %0d", name, rec.finish_time, r + total_lat(d)));
    check(rec.release_time == r, {name, ": release_time"});
    check(rec.deadline_time == ((d.deadline == 0) ? 0 : r + d.deadline), {name, ": deadline_time"});
    check(rec.rank == 8'((d.t > rank_drop) ? d.t - rank_drop : d.t), {name, ": rank"});
    check(rec.ndefl == 16'(ndefl_value), {name, ": ndefl"});
  endtask

  // Register map, access rules and reset values
  task automatic test_registers();
    logic [31:0] v;
    bit err;
    rd(R_ID, v);
    check(v == 32'h4D53_5644, "ID");
    rd(R_BUILD, v);
    check(v == {8'd1, 8'(K_MAX), 8'(M_MAX), 8'(K_MAX)}, $sformatf("BUILD %h", v));
    rd(R_STATUS, v);
    check(v == 32'h1, "STATUS reset");
    rd(R_ADMIT_WINDOW, v);
    check(v == 8192, "ADMIT_WINDOW reset");
    rd(R_PREFETCH_ALLOW, v);
    check(v == 1024, "PREFETCH_ALLOW reset");
    rd(R_WRITE_ALLOW, v);
    check(v == 256, "WRITE_ALLOW reset");
    rd(R_TRUNC_FRAC, v);
    check(v == 0, "TRUNC_FRAC reset");
    wr(R_TRUNC_FRAC, 32'h3c23d70a);
    rd(R_TRUNC_FRAC, v);
    check(v == 32'h3c23d70a, "TRUNC_FRAC write");
    wr(R_ID, 32'h0);
    rd(R_ID, v);
    check(v == 32'h4D53_5644, "ID ignores writes");
    apb_access(12'h00C, 1'b0, '0, v, err);
    check(err && v == 0, "unmapped 0x00C read errors");
    apb_access(12'h074, 1'b1, 32'h1, v, err);
    check(err, "unmapped 0x074 write errors");
    apb_access(12'h130, 1'b0, '0, v, err);
    check(err, "ring offset 0x30 unmapped");
    apb_access(12'h200, 1'b0, '0, v, err);
    check(err, "0x200 unmapped");
    apb_access(12'h011, 1'b0, '0, v, err);
    check(err, "unaligned address errors");
    apb_access(R_ID, 1'b0, '0, v, err);
    check(!err, "mapped read no error");
    // Ring registers while disabled and enabled
    wr(ring_reg(2, DRING_BASE_LO), 32'h1234_567F);
    rd(ring_reg(2, DRING_BASE_LO), v);
    check(v == 32'h1234_5640, "DRING_BASE bits 5:0 read zero");
    wr(ring_reg(2, DRING_SIZE), 8);
    wr(ring_reg(2, DRING_HEAD), 3);
    rd(ring_reg(2, DRING_HEAD), v);
    check(v == 3, "DRING_HEAD writable while disabled");
    wr(ring_reg(2, CRING_HEAD), 5);
    rd(ring_reg(2, CRING_HEAD), v);
    check(v == 5, "CRING_HEAD writable while disabled");
    wr(ring_reg(2, CRING_SIZE), 8);
    wr(ring_reg(2, DRING_TAIL), 3);
    wr(ring_reg(2, RING_CTRL), 1);
    rd(ring_reg(2, RING_STATUS), v);
    check(v == 32'h100, $sformatf("RING_STATUS after enable %h", v));
    wr(ring_reg(2, DRING_SIZE), 9);
    rd(ring_reg(2, DRING_SIZE), v);
    check(v == 8, "DRING_SIZE ignored while enabled");
    wr(ring_reg(2, DRING_HEAD), 1);
    rd(ring_reg(2, DRING_HEAD), v);
    check(v == 3, "DRING_HEAD ignored while enabled");
    wr(ring_reg(2, CRING_TAIL), 4);
    rd(ring_reg(2, CRING_TAIL), v);
    check(v == 4, "CRING_TAIL writable while enabled");
    wr(ring_reg(2, RING_CTRL), 0);
    rd(ring_reg(2, RING_CTRL), v);
    check(v == 0, "RING_CTRL cleared");
    // Timebase latch
    rd(R_TIMEBASE_LO, v);
    begin
      logic [31:0] hi;
      rd(R_TIMEBASE_HI, hi);
      check(hi == timebase[63:32], "TIMEBASE_HI latched");
      check(v <= timebase[31:0] && v + 10 > timebase[31:0], "TIMEBASE_LO current");
    end
    // Interrupt enable and W1C
    wr(R_IRQ_ENABLE, 32'hff);
    rd(R_IRQ_ENABLE, v);
    check(v == 32'hff, "IRQ_ENABLE write");
    tb_step_once = 5;
    wait_cycles(3);
    rd(R_IRQ_STATUS, v);
    check(v[IRQ_TIMEBASE_JUMP], "TIMEBASE_JUMP raised by a step");
    check(irq, "irq high with an enabled bit");
    wr(R_IRQ_STATUS, 32'h80);
    rd(R_IRQ_STATUS, v);
    check(!v[IRQ_TIMEBASE_JUMP], "W1C clears");
    wait_cycles(2);
    check(!irq, "irq low after clear");
    wr(R_IRQ_ENABLE, 0);
  endtask

  // Event in the cycle of a clearing write
  task automatic test_set_wins();
    logic [31:0] v;
    wr(R_IRQ_STATUS, 32'hff);
    // The step lands on the edge that starts the access phase of the clearing write
    @(posedge clk);
    apb_paddr <= R_IRQ_STATUS;
    apb_pwrite <= 1'b1;
    apb_pwdata <= 32'h80;
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    @(negedge clk);
    tb_step_once = 7;
    @(posedge clk);
    apb_penable <= 1'b1;
    @(posedge clk);
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
    rd(R_IRQ_STATUS, v);
    check(v[IRQ_TIMEBASE_JUMP], "jump in the W1C cycle leaves the bit set");
    wr(R_IRQ_STATUS, 32'hff);
    rd(R_IRQ_STATUS, v);
    check(!v[IRQ_TIMEBASE_JUMP], "W1C without an event clears");
  endtask

  // One job end to end on ring 0
  task automatic test_basic();
    job_desc_t d;
    msv_record_t rec;
    longint unsigned r;
    logic [31:0] v;
    ring_setup(0);
    r = timebase + 3000;
    d = default_job(1, r);
    d.deadline = 20000;
    post(0, d);
    take_record(rec, 20000);
    expect_ran(rec, d, 0, r, "basic");
    check(rec.phase == 1'b1, "basic: phase 1");
    check(rec.flags == 0, $sformatf("basic: flags %h", rec.flags));
    check(exp_b_tb.size() == 3 && exp_rsp_tb.size() == 3, "basic: three export responses");
    check(rec.wb_time == exp_b_tb[$],
          $sformatf("basic: wb_time %0d expected %0d, the last export B handshake", rec.wb_time,
                    exp_b_tb[$]));
    check(exp_rsp_tb[$] == exp_b_tb[$] + longint'(EXP_RSP_DELAY),
          "basic: export response 3 cycles after the B handshake");
    check(start_log.size() == 1 && start_log[0].tb == r, "basic: start pulse at the release");
    check(start_log[0].job.m == M_W'(64) && start_log[0].job.k == K_W'(16)
          && start_log[0].job.t == K_W'(16) && start_log[0].job.iters == 10
          && start_log[0].job.out_mask == 4'hf && start_log[0].job.seq == 0
          && start_log[0].job.granule == 0, "basic: job context");
    check(pf_log.size() == 1 && pf_log[0].in_addr == d.in_addr && pf_log[0].in_stride == 256
          && pf_log[0].m == M_W'(64) && pf_log[0].k == K_W'(16), "basic: prefetch request");
    check(exp_log.size() == 3, $sformatf("basic: three exports, saw %0d", exp_log.size()));
    if (exp_log.size() == 3) begin
      check(exp_log[0].kind == EXPORT_GRAM && exp_log[0].addr == d.gram_addr && exp_log[0].bank == 0,
            "basic: GRAM export");
      check(exp_log_tb[0] > r + longint'(lat_gram(64, 16)), "basic: GRAM after stage 1");
      check(exp_log[1].kind == EXPORT_SV && exp_log[1].addr == d.sv_addr && exp_log[1].want_sigma
            && exp_log[1].want_v, "basic: SV export");
      check(exp_log[2].kind == EXPORT_U && exp_log[2].addr == d.u_addr && exp_log[2].pitch == 1024,
            "basic: U export");
      check(exp_log_tb[2] > rec.finish_time, "basic: U after stage 5");
    end
    wait_cycles(4);
    rd(ring_reg(0, CRING_HEAD), v);
    check(v == 1, "basic: CRING_HEAD advanced");
    rd(ring_reg(0, DRING_HEAD), v);
    check(v == 1, "basic: DRING_HEAD advanced");
    rd(R_CNT_JOBS, v);
    check(v == 1, "basic: CNT_JOBS");
    rd(R_CNT_DEFLATIONS, v);
    check(v == 32'(ndefl_value), "basic: CNT_DEFLATIONS");
    rd(R_CNT_TRUNCATIONS, v);
    check(v == 32'(rank_drop), "basic: CNT_TRUNCATIONS");
    rd(R_IRQ_STATUS, v);
    check(v[IRQ_JOB_DONE] && !v[IRQ_DEADLINE_MISS], "basic: JOB_DONE");
    rd(R_STATUS, v);
    check(v[0], "basic: idle again");
    wr(R_CNT_JOBS, 0);
    rd(R_CNT_JOBS, v);
    check(v == 0, "basic: CNT_JOBS cleared by a write");
  endtask

  // Parameter errors, in ring order
  task automatic test_param_errors();
    job_desc_t d[$];
    msv_record_t rec;
    logic [31:0] v;
    longint unsigned r;
    ring_setup(0);
    r = timebase + 4000;
    for (int i = 0; i < 7; i++) d.push_back(default_job(10 + i, r));
    d[0].m = 8;  // M < K
    d[1].k = 0;
    d[2].t = 17;  // T > K
    d[3].iters = 0;
    d[4].in_addr = d[4].in_addr + 16;
    d[5].u_stride = 256;  // below the FP32 column of 64 rows
    d[6].k = K_MAX + 1;
    d[6].m = M_MAX;
    foreach (d[i]) post(0, d[i]);
    foreach (d[i]) begin
      take_record(rec, 5000);
      expect_not_run(rec, d[i], 0, OUTCOME_PARAM_ERROR, $sformatf("param %0d", i));
      check(rec.release_time == 0, "param: release_time zero");
    end
    rd(R_IRQ_STATUS, v);
    check(v[IRQ_PARAM_ERROR], "param: PARAM_ERROR interrupt");
    rd(R_CNT_RELEASE_CONFLICT, v);
    check(v == 0, "param: not counted as conflicts");
    check(start_log.size() == 0 && pf_log.size() == 0, "param: nothing started or read");
  endtask

  // Spacing at the reservation limits of a second and third job
  task automatic test_spacing();
    job_desc_t a;
    job_desc_t b;
    job_desc_t c;
    job_desc_t e;
    job_desc_t f;
    msv_record_t rec;
    longint unsigned r1;
    longint unsigned gap;
    longint unsigned third;
    logic [31:0] v;
    wr(R_ADMIT_WINDOW, 100000);
    ring_setup(0);
    r1 = timebase + 3000;
    a = default_job(20, r1);
    gap = longint'(lat_gram(64, 16));
    if (longint'(lat_hh(16)) > gap) gap = longint'(lat_hh(16));
    if (longint'(lat_back(16, 16)) > gap) gap = longint'(lat_back(16, 16));
    if (longint'(lat_ub(64, 16, 16)) > gap) gap = longint'(lat_ub(64, 16, 16));
    b = default_job(21, r1 + gap - 1);
    c = default_job(22, r1 + gap);
    third = r1 + gap + gap;
    if (r1 + longint'(lat_dc(16, 10)) > third) third = r1 + longint'(lat_dc(16, 10));
    e = default_job(23, third - 1);
    f = default_job(24, third);
    check(ref_admit(a, a.release_time, 1), "spacing: model admits a");
    check(!ref_admit(b, b.release_time, 0), "spacing: model rejects b");
    check(ref_admit(c, c.release_time, 1), "spacing: model admits c");
    check(!ref_admit(e, e.release_time, 0), "spacing: model rejects e");
    check(ref_admit(f, f.release_time, 1), "spacing: model admits f");
    post(0, a);
    post(0, b);
    post(0, c);
    post(0, e);
    post(0, f);
    take_record(rec, 30000);
    expect_ran(rec, a, 0, a.release_time, "spacing a");
    take_record(rec, 30000);
    expect_not_run(rec, b, 0, OUTCOME_RELEASE_CONFLICT, "spacing b");
    check(rec.release_time == b.release_time, "spacing b: release_time kept");
    take_record(rec, 30000);
    expect_ran(rec, c, 0, c.release_time, "spacing c");
    take_record(rec, 30000);
    expect_not_run(rec, e, 0, OUTCOME_RELEASE_CONFLICT, "spacing e");
    take_record(rec, 30000);
    expect_ran(rec, f, 0, f.release_time, "spacing f");
    check(start_log.size() == 3, "spacing: three starts");
    if (start_log.size() == 3) begin
      check(start_log[1].job.seq == 1 && start_log[2].job.seq == 2, "spacing: seq counts admitted jobs");
      check(start_log[1].job.granule == 2 && start_log[2].job.granule == 4, "spacing: granules");
    end
    rd(R_CNT_RELEASE_CONFLICT, v);
    check(v == 2, "spacing: two conflicts counted");
    wr(R_ADMIT_WINDOW, 8192);
  endtask

  // Release too close to the current cycle
  task automatic test_lead();
    job_desc_t d;
    msv_record_t rec;
    ring_setup(0);
    d = default_job(30, timebase + 200);
    post(0, d);
    take_record(rec, 5000);
    expect_not_run(rec, d, 0, OUTCOME_RELEASE_CONFLICT, "lead");
  endtask

  // Late input, then an input bus error
  task automatic test_input_errors();
    job_desc_t d;
    job_desc_t e;
    msv_record_t rec;
    logic [31:0] v;
    ring_setup(0);
    pf_latency = 5000;
    d = default_job(40, timebase + 2000);
    post(0, d);
    take_record(rec, 20000);
    expect_not_run(rec, d, 0, OUTCOME_LATE_INPUT, "late input");
    check(cancel_log.size() == 1 && cancel_log[0] == 0, "late input: prefetch cancelled");
    rd(R_CNT_RELEASE_CONFLICT, v);
    check(v == 1, "late input: counted as a conflict");
    pf_latency = 100;
    e = default_job(41, timebase + 3000);
    err_addr.push_back(e.in_addr);
    post(0, e);
    take_record(rec, 20000);
    expect_not_run(rec, e, 0, OUTCOME_INPUT_BUS_ERROR, "input bus error");
    rd(R_BUSERR_INFO, v);
    check(v[31] && v[1:0] == 2'd1 && v[3:2] == 2'd0, $sformatf("input bus error: BUSERR_INFO %h", v));
    rd(R_BUSERR_ADDR_LO, v);
    check(v == e.in_addr[31:0], "input bus error: BUSERR_ADDR");
    rd(R_IRQ_STATUS, v);
    check(v[IRQ_BUS_ERROR], "input bus error: BUS_ERROR interrupt");
    check(start_log.size() == 0, "input errors: nothing started");
  endtask

  // Export write error, slow export with abort, deadline miss
  task automatic test_write_errors();
    job_desc_t d;
    job_desc_t e;
    msv_record_t rec;
    logic [31:0] v;
    longint unsigned gram_end;
    ring_setup(0);
    d = default_job(50, timebase + 3000);
    err_addr.push_back(d.sv_addr);
    post(0, d);
    take_record(rec, 20000);
    expect_ran(rec, d, 0, d.release_time, "export bus error");
    check(rec.flags == 4'b0010, $sformatf("export bus error: flags %b", rec.flags));
    rd(R_BUSERR_INFO, v);
    check(v[1:0] == 2'd2, "export bus error: source 2");
    rd(R_BUSERR_ADDR_LO, v);
    check(v == d.sv_addr[31:0], "export bus error: BUSERR_ADDR");
    exp_hold = 1;
    e = default_job(51, timebase + 3000);
    e.out_mask = 4'b1000;
    e.deadline = 100;
    post(0, e);
    take_record(rec, 20000);
    expect_ran(rec, e, 0, e.release_time, "overrun");
    check(rec.flags[FLAG_WRITE_OVERRUN], $sformatf("overrun: flag, flags %b", rec.flags));
    check(rec.flags[FLAG_DEADLINE_MISS], "overrun: deadline missed");
    gram_end = e.release_time + longint'(lat_gram(64, 16)) + drain(e, EXPORT_GRAM);
    check(abort_log.size() == 1 && abort_log[0].kind == EXPORT_GRAM && abort_log[0].bank == 1'b1,
          "overrun: one GRAM abort on bank 1");
    if (abort_log_tb.size() == 1) begin
      check(abort_log_tb[0] == gram_end, $sformatf("overrun: abort at %0d expected %0d",
                                                  abort_log_tb[0], gram_end));
    end
    exp_hold = 0;
    rd(R_CNT_DEADLINE_MISS, v);
    check(v == 1, "deadline: counted");
    rd(R_IRQ_STATUS, v);
    check(v[IRQ_DEADLINE_MISS], "deadline: interrupt");
  endtask

  // Descriptor bus error and malformed descriptor halt only their ring
  task automatic test_ring_halt();
    job_desc_t d;
    job_desc_t e;
    job_desc_t f;
    msv_record_t rec;
    logic [31:0] v;
    ring_setup(0);
    ring_setup(1);
    err_addr.push_back(DRING_AREA);
    d = default_job(60, timebase + 3000);
    post(0, d);
    e = default_job(61, timebase + 3000);
    e.raw_or = 64'h2000_0000_0000_0000;
    post(1, e);
    wait_cycles(100);
    rd(ring_reg(0, RING_STATUS), v);
    check(v[0] && v[7:4] == 4'd1, $sformatf("halt: ring 0 bus error status %h", v));
    rd(ring_reg(1, RING_STATUS), v);
    check(v[0] && v[7:4] == 4'd2, $sformatf("halt: ring 1 malformed status %h", v));
    rd(ring_reg(0, DRING_HEAD), v);
    check(v == 0, "halt: DRING_HEAD not advanced");
    rd(R_STATUS, v);
    check(v[7:4] == 4'b0011 && v[0], $sformatf("halt: STATUS %h", v));
    rd(R_IRQ_STATUS, v);
    check(v[IRQ_RING_HALT] && v[IRQ_BUS_ERROR], "halt: interrupts");
    // Other rings go on
    ring_setup(2);
    f = default_job(62, timebase + 3000);
    post(2, f);
    take_record(rec, 20000);
    expect_ran(rec, f, 2, f.release_time, "halt: ring 2 runs");
    check(rec_log.size() == 1, "halt: no record for descriptors not taken");
    // Re-enabling clears the halt
    wr(ring_reg(1, RING_CTRL), 0);
    wr(ring_reg(1, RING_CTRL), 1);
    rd(ring_reg(1, RING_STATUS), v);
    check(v[0] == 0 || v[7:4] == 4'd2, "halt: enable restarts the fetch");
  endtask

  // Pulses the slot strobe for one cycle and returns the new SLOT_COUNT
  task automatic strobe(output logic [31:0] count);
    @(posedge clk);
    slot_strobe <= 1'b1;
    @(posedge clk);
    slot_strobe <= 1'b0;
    rd(R_SLOT_COUNT, count);
  endtask

  // Two rings whose heads become known together, the earlier release goes first
  task automatic test_two_rings();
    job_desc_t a;
    job_desc_t b;
    msv_record_t rec;
    logic [31:0] count;
    logic [31:0] v;
    ring_setup(0);
    ring_setup(1);
    rd(R_SLOT_COUNT, count);
    a = default_job(70, 3700);
    a.slot_rel = 1;
    a.slot_id = 8'(count + 1);
    b = default_job(71, 1200);
    b.slot_rel = 1;
    b.slot_id = 8'(count + 1);
    post(0, a);
    post(1, b);
    wait_cycles(100);
    strobe(count);
    rd(R_SLOT_TIME_LO, v);
    take_record(rec, 30000);
    expect_ran(rec, b, 1, {32'd0, v} + 1200, "two rings: ring 1 first");
    take_record(rec, 30000);
    expect_ran(rec, a, 0, {32'd0, v} + 3700, "two rings: ring 0 second");
  endtask

  // A real conflict between rings goes to the higher-priority ring
  task automatic test_priority_conflict();
    job_desc_t a;
    job_desc_t b;
    msv_record_t rec;
    logic [31:0] count;
    logic [31:0] v;
    ring_setup(0);
    ring_setup(1);
    rd(R_SLOT_COUNT, count);
    a = default_job(80, 1300);
    a.slot_rel = 1;
    a.slot_id = 8'(count + 1);
    b = default_job(81, 1200);
    b.slot_rel = 1;
    b.slot_id = 8'(count + 1);
    post(0, a);
    post(1, b);
    wait_cycles(100);
    strobe(count);
    rd(R_SLOT_TIME_LO, v);
    take_record(rec, 30000);
    expect_not_run(rec, b, 1, OUTCOME_RELEASE_CONFLICT, "priority: ring 1 loses");
    check(rec.release_time == {32'd0, v} + 1200, "priority: resolved release in the record");
    take_record(rec, 30000);
    expect_ran(rec, a, 0, {32'd0, v} + 1300, "priority: ring 0 runs");
  endtask

  // Slot-relative releases for the current, a future and a past slot
  task automatic test_slots();
    job_desc_t a;
    job_desc_t b;
    job_desc_t c;
    msv_record_t rec;
    logic [31:0] v;
    logic [31:0] count;
    longint unsigned slot_time;
    ring_setup(0);
    @(posedge clk);
    slot_strobe <= 1'b1;
    @(posedge clk);
    slot_strobe <= 1'b0;
    rd(R_SLOT_COUNT, count);
    check(count == 1, "slots: SLOT_COUNT");
    rd(R_SLOT_TIME_LO, v);
    slot_time = {32'd0, v};
    a = default_job(90, 2500);
    a.slot_rel = 1;
    a.slot_id = 8'(count);
    post(0, a);
    take_record(rec, 20000);
    expect_ran(rec, a, 0, slot_time + 2500, "slots: current slot");
    b = default_job(91, 1500);
    b.slot_rel = 1;
    b.slot_id = 8'(count + 1);
    c = default_job(92, 1500);
    c.slot_rel = 1;
    c.slot_id = 8'(count - 1);
    post(0, c);
    take_record(rec, 5000);
    expect_not_run(rec, c, 0, OUTCOME_RELEASE_CONFLICT, "slots: past slot");
    post(0, b);
    wait_cycles(3000);
    check(rec_log.size() == 2 && start_log.size() == 1, "slots: future slot waits");
    @(posedge clk);
    slot_strobe <= 1'b1;
    slot_time = timebase + 1;
    @(posedge clk);
    slot_strobe <= 1'b0;
    take_record(rec, 20000);
    expect_ran(rec, b, 0, slot_time + 1500, "slots: next slot");
  endtask

  // Timebase jump with one job in flight and one admitted
  task automatic test_jump();
    job_desc_t a;
    job_desc_t b;
    msv_record_t rec;
    logic [31:0] v;
    longint unsigned expected_old;
    wr(R_ADMIT_WINDOW, 100000);
    ring_setup(0);
    a = default_job(100, timebase + 2000);
    b = default_job(101, timebase + 9000);
    post(0, a);
    post(0, b);
    wait (start_log.size() == 1);
    wait_cycles(100);
    @(negedge clk);
    expected_old = timebase + 1;
    tb_step_once = 1000;
    wait_cycles(3);
    rd(R_TBJUMP_OLD_LO, v);
    check(v == expected_old[31:0], "jump: TBJUMP_OLD");
    rd(R_TBJUMP_NEW_LO, v);
    check(v == expected_old[31:0] + 999, "jump: TBJUMP_NEW");
    take_record(rec, 20000);
    check(rec.tag == a.tag && rec.outcome == OUTCOME_OK && rec.flags[FLAG_TIMEBASE_JUMP],
          "jump: in-flight job flagged");
    check(rec.finish_time - rec.start_time == total_lat(a) + 999, "jump: finish on the internal counter");
    take_record(rec, 20000);
    expect_not_run(rec, b, 0, OUTCOME_TIMEBASE_JUMP, "jump: admitted job retired");
    rd(R_IRQ_STATUS, v);
    check(v[IRQ_TIMEBASE_JUMP], "jump: interrupt");
    wr(R_ADMIT_WINDOW, 8192);
  endtask

  // Bounds of the slot model of the random stream, in cycles. A descriptor read returns
  // desc_latency cycles after it is accepted, and the ready of every behavioral port is low
  // one cycle in four, so a few tens of cycles cover the waits with a wide margin.
  localparam longint unsigned FETCH_TO_CHECK_MIN = 21;
  localparam longint unsigned FETCH_TO_CHECK_MAX = 21 + 60;
  localparam longint unsigned RECORD_MIN = 12;
  localparam longint unsigned RECORD_MAX = 60;
  localparam longint unsigned EXPORT_MAX = 150;
  localparam longint unsigned POST_POLL = 50;

  // Random single-ring stream against the reference admission model. The model counts the
  // eight job slots too: a descriptor is fetched only once the job eight places earlier has
  // its record response, and its check must leave PREFETCH_ALLOW + 79 cycles of lead. The
  // check cycle is known only within bounds, so a release that would fall between them is
  // moved past the upper bound, and a job checked too late for any cycle in the bounds must
  // be rejected.
  task automatic test_random_stream(input int jobs);
    job_desc_t d[$];
    bit expect_ok[$];
    msv_record_t rec;
    longint unsigned r;
    longint unsigned start;
    longint unsigned check_lo[$];
    longint unsigned check_hi[$];
    longint unsigned record_lo[$];
    longint unsigned record_hi[$];
    longint unsigned seen_hi[$];
    int lead_rejects;
    wr(R_ADMIT_WINDOW, 32'hFFFF_FFFF);
    ring_setup(0);
    start = timebase;
    r = start + 4000;
    lead_rejects = 0;
    for (int i = 0; i < jobs; i++) begin
      job_desc_t j;
      int unsigned k;
      longint unsigned fetch_lo;
      longint unsigned fetch_hi;
      longint unsigned lead;
      bit ok;
      k = $urandom_range(1, 16);
      j = default_job(200 + i, r);
      j.k = k;
      j.m = $urandom_range(k, 64);
      j.t = $urandom_range(1, k);
      j.iters = $urandom_range(1, 6);
      j.out_mask = 4'($urandom_range(0, 15));
      j.u_int16 = $urandom_range(0, 1);

      // Fetch after the post, the take of the previous head and a free job slot
      fetch_lo = start;
      fetch_hi = start + 20 * longint'(i + 1);
      if (i > 10) begin
        if (record_lo[i-11] > fetch_lo) fetch_lo = record_lo[i-11];
        if (seen_hi[i-11] + POST_POLL + 20 > fetch_hi) fetch_hi = seen_hi[i-11] + POST_POLL + 20;
      end
      if (i > 0) begin
        if (check_lo[i-1] > fetch_lo) fetch_lo = check_lo[i-1];
        if (check_hi[i-1] + 3 > fetch_hi) fetch_hi = check_hi[i-1] + 3;
      end
      if (i >= JOB_SLOTS) begin
        if (record_lo[i-JOB_SLOTS] > fetch_lo) fetch_lo = record_lo[i-JOB_SLOTS];
        if (record_hi[i-JOB_SLOTS] + 3 > fetch_hi) fetch_hi = record_hi[i-JOB_SLOTS] + 3;
      end
      check_lo.push_back(fetch_lo + FETCH_TO_CHECK_MIN);
      check_hi.push_back(fetch_hi + FETCH_TO_CHECK_MAX);

      // Lead of the interface specification, Admission
      lead = longint'(ref_prefetch_allow) + LEAD_MARGIN;
      if (r < check_lo[i] + lead) begin
        ok = 0;
        lead_rejects++;
      end else begin
        if (r < check_hi[i] + lead) r = check_hi[i] + lead;
        j.release_time = r;
        ok = ref_admit(j, r, 1);
      end
      expect_ok.push_back(ok);
      d.push_back(j);

      // Record response, in order after the previous one, which frees the job slot
      if (ok) begin
        longint unsigned finish;
        finish = r + total_lat(j);
        record_lo.push_back(finish + RECORD_MIN);
        record_hi.push_back(finish + EXPORT_MAX + RECORD_MAX);
      end else begin
        record_lo.push_back(check_lo[i] + RECORD_MIN);
        record_hi.push_back(check_hi[i] + 3 + RECORD_MAX);
      end
      if (i > 0 && record_lo[i-1] + RECORD_MIN > record_lo[i]) record_lo[i] = record_lo[i-1] + RECORD_MIN;
      if (i > 0 && record_hi[i-1] + RECORD_MAX > record_hi[i]) record_hi[i] = record_hi[i-1] + RECORD_MAX;
      seen_hi.push_back(record_hi[i] + 10);
      if (i > 0 && seen_hi[i-1] + 10 > seen_hi[i]) seen_hi[i] = seen_hi[i-1] + 10;
      r = r + longint'($urandom_range(200, 1500));
    end
    $display("  random stream: %0d of %0d jobs expected to miss the lead behind the job slots",
             lead_rejects, jobs);
    fork
      begin
        foreach (d[i]) begin
          while (((dring_tail[0] + RING_ENTRIES - rec_seen[0]) % RING_ENTRIES) > 10) wait_cycles(50);
          post(0, d[i]);
        end
      end
    join_none
    foreach (d[i]) begin
      take_record(rec, 40000);
      if (expect_ok[i]) expect_ran(rec, d[i], 0, d[i].release_time, $sformatf("random %0d", i));
      else expect_not_run(rec, d[i], 0, OUTCOME_RELEASE_CONFLICT, $sformatf("random %0d", i));
    end
    wait fork;
    wr(R_ADMIT_WINDOW, 8192);
  endtask

  // Access in the first cycle after reset waits for ready
  task automatic test_reset_access();
    logic [31:0] v;
    bit err;
    rst_n <= 1'b0;
    wait_cycles(3);
    @(posedge clk);
    rst_n <= 1'b1;
    apb_paddr <= R_ID;
    apb_pwrite <= 1'b0;
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    check(!apb_pready, "reset: pready low in reset");
    @(posedge clk);
    apb_penable <= 1'b1;
    do @(posedge clk); while (!apb_pready);
    v = apb_rd_sample;
    err = apb_err_sample;
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
    check(v == 32'h4D53_5644 && !err, "reset: first access completes after reset");
  endtask


  // Counter event in the access phase of the clearing write
  task automatic test_counter_race();
    job_desc_t a;
    job_desc_t b;
    msv_record_t rec;
    logic [31:0] v;
    ring_setup(0);
    a = default_job(300, timebase + 100);
    post(0, a);
    take_record(rec, 5000);
    expect_not_run(rec, a, 0, OUTCOME_RELEASE_CONFLICT, "counter race: first conflict");
    rec_latency = 100000;
    b = default_job(301, timebase + 100);
    post(0, b);
    while (rec_q.size() == 0) @(posedge clk);
    @(posedge clk);
    apb_paddr <= R_CNT_RELEASE_CONFLICT;
    apb_pwrite <= 1'b1;
    apb_pwdata <= 32'h0;
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    @(negedge clk);
    rec_q[0].due = cyc;
    @(posedge clk);
    apb_penable <= 1'b1;
    @(posedge clk);
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
    rec_latency = 10;
    rd(R_CNT_RELEASE_CONFLICT, v);
    check(v == 1, $sformatf("counter race: event counted after the clear, saw %0d", v));
  endtask

  // A full completion ring stops the fetch until software reads records
  task automatic test_cring_full();
    job_desc_t d[$];
    logic [31:0] v;
    ring_setup(0);
    wr(ring_reg(0, RING_CTRL), 0);
    wr(ring_reg(0, CRING_SIZE), 4);
    wr(ring_reg(0, RING_CTRL), 1);
    for (int i = 0; i < 5; i++) begin
      d.push_back(default_job(310 + i, timebase + 3000));
      d[i].k = 0;
      post(0, d[i]);
    end
    wait_cycles(400);
    check(rec_log.size() == 3, $sformatf("cring full: three records fit, saw %0d", rec_log.size()));
    rd(ring_reg(0, DRING_HEAD), v);
    check(v == 3, $sformatf("cring full: three descriptors taken, DRING_HEAD %0d", v));
    rd(ring_reg(0, CRING_HEAD), v);
    check(v == 3, "cring full: CRING_HEAD");
    wr(ring_reg(0, CRING_TAIL), 2);
    wait_cycles(400);
    check(rec_log.size() == 5, $sformatf("cring full: all records after the tail moved, saw %0d",
                                         rec_log.size()));
    if (rec_log.size() == 5) begin
      check(rec_log[3].addr == CRING_AREA + 3 * 64 && rec_log[4].addr == CRING_AREA,
            "cring full: record addresses wrap");
      check(rec_log[3].record.phase == 1'b1 && rec_log[4].record.phase == 1'b0,
            "cring full: phase toggles at the wrap");
      foreach (rec_log[i]) check(rec_log[i].record.tag == 310 + i, "cring full: record order");
    end
  endtask

  // Record write error, and the idle bit while a job is held
  task automatic test_record_error();
    job_desc_t a;
    job_desc_t b;
    msv_record_t rec;
    logic [31:0] v;
    ring_setup(0);
    err_addr.push_back(CRING_AREA);
    a = default_job(320, timebase + 100);
    post(0, a);
    take_record(rec, 5000);
    check(rec.tag == a.tag, "record error: record issued");
    rd(R_IRQ_STATUS, v);
    check(v[IRQ_RECORD_LOST] && v[IRQ_BUS_ERROR] && !v[IRQ_JOB_DONE], $sformatf("record error: interrupts %h", v));
    rd(ring_reg(0, CRING_HEAD), v);
    check(v == 1, "record error: CRING_HEAD still advances");
    rd(R_BUSERR_INFO, v);
    check(v[31] && v[1:0] == 2'd3 && v[5:4] == 2'b10, $sformatf("record error: BUSERR_INFO %h", v));
    rd(R_BUSERR_ADDR_LO, v);
    check(v == CRING_AREA[31:0], "record error: BUSERR_ADDR");
    b = default_job(321, timebase + 3000);
    post(0, b);
    wait_cycles(200);
    rd(R_STATUS, v);
    check(!v[0], "idle low while a job is held");
    take_record(rec, 20000);
    expect_ran(rec, b, 0, b.release_time, "record error: next job runs");
  endtask

  // Strobe in the cycle of a jump captures the new timebase
  task automatic test_strobe_jump();
    logic [31:0] v;
    longint unsigned expected;
    @(negedge clk);
    tb_step_once = 50;
    expected = timebase + 50;
    @(posedge clk);
    slot_strobe <= 1'b1;
    @(posedge clk);
    slot_strobe <= 1'b0;
    wait_cycles(2);
    rd(R_SLOT_TIME_LO, v);
    check(v == expected[31:0], $sformatf("strobe and jump: SLOT_TIME %0d expected %0d", v, expected));
    @(negedge clk);
    tb_step_once = 21;
    wait_cycles(3);
    rd(R_SLOT_TIME_LO, v);
    check(v == expected[31:0] + 20, "jump alone: SLOT_TIME corrected by the jump size");
  endtask

  // Reset in mid-traffic, then normal operation
  task automatic test_reset_traffic();
    job_desc_t a;
    job_desc_t b;
    msv_record_t rec;
    logic [31:0] v;
    ring_setup(0);
    ring_setup(1);
    a = default_job(330, timebase + 2000);
    b = default_job(331, timebase + 6000);
    post(0, a);
    post(1, b);
    wait (start_log.size() == 1);
    wait_cycles(300);
    reset_dut();
    wait_cycles(3);
    rd(R_STATUS, v);
    check(v == 32'h1, "reset traffic: idle after reset");
    rd(ring_reg(0, RING_CTRL), v);
    check(v == 0, "reset traffic: rings disabled");
    rd(ring_reg(0, DRING_HEAD), v);
    check(v == 0, "reset traffic: DRING_HEAD reset");
    rd(R_CNT_JOBS, v);
    check(v == 0, "reset traffic: counters reset");
    wait_cycles(8000);
    check(rec_log.size() == 0 && start_log.size() == 0, "reset traffic: nothing left from before");
    ring_setup(0);
    a = default_job(332, timebase + 2000);
    post(0, a);
    take_record(rec, 20000);
    expect_ran(rec, a, 0, a.release_time, "reset traffic: job after reset");
  endtask


  // Equal releases on two rings, the lower ring is the candidate
  task automatic test_equal_release();
    job_desc_t a;
    job_desc_t b;
    msv_record_t rec;
    logic [31:0] count;
    logic [31:0] v;
    ring_setup(0);
    ring_setup(1);
    rd(R_SLOT_COUNT, count);
    a = default_job(340, 1500);
    a.slot_rel = 1;
    a.slot_id = 8'(count + 1);
    b = default_job(341, 1500);
    b.slot_rel = 1;
    b.slot_id = 8'(count + 1);
    post(1, b);
    post(0, a);
    wait_cycles(100);
    strobe(count);
    rd(R_SLOT_TIME_LO, v);
    take_record(rec, 30000);
    expect_ran(rec, a, 0, {32'd0, v} + 1500, "equal release: ring 0 admitted");
    take_record(rec, 30000);
    expect_not_run(rec, b, 1, OUTCOME_RELEASE_CONFLICT, "equal release: ring 1 conflicts");
  endtask

  // CRING_HEAD moves only with the record's write response
  task automatic test_head_after_response();
    job_desc_t a;
    logic [31:0] v;
    ring_setup(0);
    rec_latency = 100000;
    a = default_job(350, timebase + 100);
    post(0, a);
    while (rec_q.size() == 0) @(posedge clk);
    rd(ring_reg(0, CRING_HEAD), v);
    check(v == 0, "head: not advanced before the response");
    rec_q[0].due = cyc;
    wait_cycles(3);
    rd(ring_reg(0, CRING_HEAD), v);
    check(v == 1, "head: advanced after the response");
    rec_latency = 10;
  endtask


  // Random traffic on four rings, checked for one record per descriptor in ring order
  task automatic test_random_rings(input int jobs);
    job_desc_t d[$];
    int ring_of[$];
    int expected_tag[RINGS][$];
    msv_record_t rec;
    longint unsigned base;
    int ok_count;
    wr(R_ADMIT_WINDOW, 6000);
    for (int r = 0; r < RINGS; r++) ring_setup(r);
    base = timebase + 3000;
    for (int i = 0; i < jobs; i++) begin
      job_desc_t j;
      int unsigned k;
      int r;
      k = $urandom_range(1, 16);
      j = default_job(400 + i, base + longint'(i * 2000 + $urandom_range(0, 400)));
      j.k = k;
      j.m = $urandom_range(k, 64);
      j.t = $urandom_range(1, k);
      j.iters = $urandom_range(1, 4);
      j.out_mask = 4'($urandom_range(0, 15));
      if ($urandom_range(0, 9) == 0) j.t = k + 1;
      r = $urandom_range(0, RINGS - 1);
      d.push_back(j);
      ring_of.push_back(r);
      expected_tag[r].push_back(j.tag);
    end
    foreach (d[i]) post(ring_of[i], d[i]);
    ok_count = 0;
    for (int i = 0; i < jobs; i++) begin
      int idx;
      take_record(rec, 60000);
      check(expected_tag[rec.ring].size() != 0 && expected_tag[rec.ring][0] == rec.tag,
            $sformatf("random rings: ring %0d order at tag %0d", rec.ring, rec.tag));
      if (expected_tag[rec.ring].size() != 0) void'(expected_tag[rec.ring].pop_front());
      idx = int'(rec.tag) - 400;
      if (idx >= 0 && idx < jobs) begin
        if (rec.outcome == OUTCOME_OK) begin
          ok_count++;
          expect_ran(rec, d[idx], ring_of[idx], d[idx].release_time, $sformatf("random rings %0d", idx));
        end else begin
          check(rec.outcome == ((d[idx].t > d[idx].k) ? OUTCOME_PARAM_ERROR : OUTCOME_RELEASE_CONFLICT),
                $sformatf("random rings %0d: outcome %0d", idx, rec.outcome));
        end
      end
    end
    check(ok_count > jobs / 2, $sformatf("random rings: %0d of %0d admitted", ok_count, jobs));
    wr(R_ADMIT_WINDOW, 8192);
  endtask

  // Reports driven straight onto the bus error port, in bursts of back-to-back pulses
  task automatic test_buserr_port();
    logic [31:0] v;
    msv_buserr_t e;
    rd(R_BUSERR_INFO, v);
    check(v == 0, $sformatf("bus error port: BUSERR_INFO %h after reset", v));
    for (int i = 0; i < 12; i++) begin
      int unsigned n;
      n = $urandom_range(3, 1);
      for (int j = 0; j < n; j++) begin
        e.addr = {$urandom, $urandom} & ~64'h1f;
        e.source = 2'($urandom);
        e.ring = RING_W'($urandom);
        e.resp = 2'($urandom_range(3, 1));
        buserr_q.push_back(e);
      end
      wait_cycles(6);
      rd(R_BUSERR_ADDR_LO, v);
      check(v == e.addr[31:0], $sformatf("bus error port %0d: BUSERR_ADDR_LO %h", i, v));
      rd(R_BUSERR_ADDR_HI, v);
      check(v == e.addr[63:32], $sformatf("bus error port %0d: BUSERR_ADDR_HI %h", i, v));
      rd(R_BUSERR_INFO, v);
      check(v == {1'b1, 25'd0, e.resp, e.ring, e.source}, $sformatf(
            "bus error port %0d: BUSERR_INFO %h after %0d reports", i, v, n));
    end
  endtask

  // A deadline that ends exactly at the B handshake of the U export is met, one cycle less is not
  task automatic test_wb_deadline();
    job_desc_t d;
    msv_record_t rec;
    longint unsigned r;
    ring_setup(0);
    for (int late = 0; late < 2; late++) begin
      string name;
      name = late ? "wb deadline missed" : "wb deadline met";
      r = timebase + 3000;
      d = default_job(360 + late, r);
      d.out_mask = 4'b0100;
      d.deadline = 32'(total_lat(d)) + 300 - 32'(late);
      exp_due_tb = r + total_lat(d) + 300;
      post(0, d);
      take_record(rec, 20000);
      expect_ran(rec, d, 0, r, name);
      check(rec.wb_time == exp_due_tb,
            $sformatf("%s: wb_time %0d expected %0d", name, rec.wb_time, exp_due_tb));
      check(rec.flags == (late ? 4'(1 << FLAG_DEADLINE_MISS) : 4'd0),
            $sformatf("%s: flags %b", name, rec.flags));
    end
    exp_due_tb = 0;
  endtask

  // Failed descriptor fetches, and a fetch that lands while its ring is disabled, give back
  // their job slots and completion places
  task automatic test_fetch_failures();
    job_desc_t d;
    job_desc_t e;
    job_desc_t f;
    job_desc_t g;
    msv_record_t rec;
    logic [31:0] v;
    int fetches;
    ring_setup(0);
    ring_setup(1);
    err_addr.push_back(DRING_AREA);
    d = default_job(110, timebase + 3000);
    post(0, d);
    e = default_job(111, timebase + 3000);
    e.raw_or = 64'h2000_0000_0000_0000;
    post(1, e);

    // Ten halts on each ring, more than the eight job slots
    for (int pass = 0; pass < 10; pass++) begin
      wait_cycles(80);
      rd(R_STATUS, v);
      check(v[5:4] == 2'b11, $sformatf("fetch failures: both rings halted, pass %0d, STATUS %h",
                                      pass, v));
      wr(ring_reg(0, RING_CTRL), 0);
      wr(ring_reg(0, RING_CTRL), 1);
      wr(ring_reg(1, RING_CTRL), 0);
      wr(ring_reg(1, RING_CTRL), 1);
    end
    wait_cycles(80);
    rd(R_STATUS, v);
    check(v[0] && v[5:4] == 2'b11, $sformatf("fetch failures: every slot back, STATUS %h", v));

    // Another ring still fetches and runs
    ring_setup(2);
    f = default_job(112, timebase + 3000);
    post(2, f);
    take_record(rec, 20000);
    expect_ran(rec, f, 2, f.release_time, "fetch failures: ring 2 runs");
    check(rec_log.size() == 1, "fetch failures: no record for a failed fetch");

    // Disable while the fetch is in flight, then enable again
    ring_setup(3);
    g = default_job(113, timebase + 3000);
    fetches = desc_fetch_cyc.size();
    post(3, g);
    wr(ring_reg(3, RING_CTRL), 0);
    wait_cycles(80);
    check(desc_fetch_cyc.size() == fetches + 1, "fetch failures: fetch issued before the disable");
    rd(ring_reg(3, DRING_HEAD), v);
    check(v == 0, $sformatf("fetch failures: dropped fetch leaves DRING_HEAD, read %0d", v));
    rd(ring_reg(3, RING_STATUS), v);
    check(v[0] == 0, "fetch failures: dropped fetch does not halt the ring");
    rd(R_STATUS, v);
    check(v[0], $sformatf("fetch failures: dropped fetch gives its slot back, STATUS %h", v));
    check(rec_log.size() == 1, "fetch failures: no record for a dropped fetch");
    wr(ring_reg(3, RING_CTRL), 1);
    take_record(rec, 20000);
    expect_ran(rec, g, 3, g.release_time, "fetch failures: ring 3 runs after the enable");

    // Stale reads, on a fresh block with a slow descriptor read
    reset_dut();
    wait_cycles(4);
    desc_latency = 200;
    stale_read_case(0, 1);
    stale_read_case(1, 0);
    desc_latency = 20;
  endtask

  // A stale read: while the read of descriptor A at index 0 is in flight, ENABLE is cleared
  // and set again. With new_head, descriptor B is at index 1 and DRING_HEAD is rewritten to 1
  // in between. The read of A is dropped when it lands, and the ring fetches again at DRING_HEAD.
  task automatic stale_read_case(input int r, input bit new_head);
    job_desc_t a;
    job_desc_t b;
    job_desc_t runs;
    msv_record_t rec;
    logic [31:0] v;
    string name;
    int fetches;
    int responses;
    int records;
    int head;
    longint unsigned dbase;
    name = new_head ? "fetch failures: DRING_HEAD rewritten under a read"
        : "fetch failures: ENABLE toggled under a read";
    dbase = DRING_AREA + 64'(r) * 64'h10000;
    ring_setup(r);
    fetches = desc_fetch_cyc.size();
    responses = desc_rsp_tb.size();
    records = rec_log.size();
    a = default_job(120 + 2 * r, timebase + 3000);
    b = default_job(121 + 2 * r, timebase + 3000);
    post(r, a);
    if (new_head) post(r, b);
    for (int i = 0; i < 100 && desc_fetch_cyc.size() == fetches; i++) @(posedge clk);

    // Disable, rewrite the head, enable
    head = new_head ? 1 : 0;
    wr(ring_reg(r, RING_CTRL), 0);
    if (new_head) wr(ring_reg(r, DRING_HEAD), 32'(head));
    wr(ring_reg(r, RING_CTRL), 1);
    check(desc_fetch_cyc.size() == fetches + 1 && desc_rsp_tb.size() == responses,
          $sformatf("%s: read of A in flight across the writes, %0d issued, %0d landed", name,
                    desc_fetch_cyc.size() - fetches, desc_rsp_tb.size() - responses));
    check(desc_fetch_addr[fetches] == dbase, $sformatf("%s: first read at %h", name,
                                                         desc_fetch_addr[fetches]));

    // The descriptor at DRING_HEAD runs, and it is the ring's only record
    runs = new_head ? b : a;
    take_record(rec, 20000);
    expect_ran(rec, runs, r, runs.release_time, name);
    wait_cycles(3000);
    check(rec_log.size() == records + 1,
          $sformatf("%s: %0d records", name, rec_log.size() - records));
    check(desc_fetch_cyc.size() == fetches + 2 && desc_fetch_addr[fetches+1] == dbase + 64'(head) * 64,
          $sformatf("%s: %0d reads, the second at index %0d", name, desc_fetch_cyc.size() - fetches,
                    head));
    rd(ring_reg(r, DRING_HEAD), v);
    check(v == 32'((head + 1) % RING_ENTRIES),
          $sformatf("%s: DRING_HEAD %0d expected %0d", name, v, (head + 1) % RING_ENTRIES));
    rd(ring_reg(r, RING_STATUS), v);
    check(v[0] == 0, $sformatf("%s: RING_STATUS %h, halted", name, v));
    rd(R_STATUS, v);
    check(v[0] && v[7:4] == 0, $sformatf("%s: STATUS %h", name, v));
  endtask

  // Four heads known together, each admissible after the ones with earlier releases. The
  // candidate on ring 3 must not be rejected for the higher-priority heads behind it.
  task automatic test_whatif_rings(input longint unsigned gap1, input longint unsigned gap2,
                                   input longint unsigned gap0, input int unsigned iters2);
    job_desc_t d[4];
    int ring_of[4];
    longint unsigned offset[4];
    msv_record_t rec;
    logic [31:0] count;
    logic [31:0] v;
    for (int i = 0; i < RINGS; i++) ring_setup(i);
    rd(R_SLOT_COUNT, count);
    offset[0] = 1024 + 32 + 2000;
    offset[1] = offset[0] + gap1;
    offset[2] = offset[0] + gap2;
    offset[3] = offset[0] + gap0;
    ring_of = '{3, 1, 2, 0};
    foreach (d[i]) begin
      d[i] = default_job(370 + i, offset[i]);
      d[i].slot_rel = 1;
      d[i].slot_id = 8'(count + 1);
      d[i].k = 4;
      d[i].t = 4;
    end
    d[0].m = 128;
    d[0].iters = 3;
    d[1].m = 94;
    d[1].iters = 10;
    d[2].m = 107;
    d[2].k = 1;
    d[2].t = 1;
    d[2].iters = iters2;
    d[3].m = 125;
    d[3].iters = 21;

    // Heads become known together at the strobe
    foreach (d[i]) post(ring_of[i], d[i]);
    wait_cycles(100);
    strobe(count);
    rd(R_SLOT_TIME_LO, v);
    foreach (d[i]) begin
      take_record(rec, 60000);
      expect_ran(rec, d[i], ring_of[i], {32'd0, v} + offset[i], $sformatf("what-if rings %0d", i));
    end
  endtask

  // +TEST=<name> runs one test alone
  string only_test = "";
  string skip_test = "";
  localparam int unsigned CALC_SWEEP_JOBS = 20000;

  function automatic bit chosen(input string name);
    return (only_test == "" && name != skip_test) || only_test == name;
  endfunction

  task automatic run_one(input string name);
    $display("tb_cmd: %s", name);
    test_start_cyc = cyc;
    reset_dut();
    wait_cycles(4);
  endtask

  task automatic run_all();
    void'($value$plusargs("TEST=%s", only_test));
    void'($value$plusargs("SKIP=%s", skip_test));
    if (chosen("registers")) begin
      run_one("registers");
      test_registers();
      test_set_wins();
    end
    if (chosen("basic")) begin
      run_one("basic");
      test_basic();
    end
    if (chosen("param errors")) begin
      run_one("param errors");
      test_param_errors();
    end
    if (chosen("lead")) begin
      run_one("lead");
      test_lead();
    end
    if (chosen("spacing")) begin
      run_one("spacing");
      test_spacing();
    end
    if (chosen("input errors")) begin
      run_one("input errors");
      test_input_errors();
    end
    if (chosen("write errors")) begin
      run_one("write errors");
      test_write_errors();
    end
    if (chosen("ring halt")) begin
      run_one("ring halt");
      test_ring_halt();
    end
    if (chosen("two rings")) begin
      run_one("two rings");
      test_two_rings();
    end
    if (chosen("priority conflict")) begin
      run_one("priority conflict");
      test_priority_conflict();
    end
    if (chosen("slots")) begin
      run_one("slots");
      test_slots();
    end
    if (chosen("jump")) begin
      run_one("jump");
      test_jump();
    end
    if (chosen("counter race")) begin
      run_one("counter race");
      test_counter_race();
    end
    if (chosen("cring full")) begin
      run_one("cring full");
      test_cring_full();
    end
    if (chosen("record error")) begin
      run_one("record error");
      test_record_error();
    end
    if (chosen("bus error port")) begin
      run_one("bus error port");
      test_buserr_port();
    end
    if (chosen("strobe and jump")) begin
      run_one("strobe and jump");
      test_strobe_jump();
    end
    if (chosen("reset in traffic")) begin
      run_one("reset in traffic");
      test_reset_traffic();
    end
    if (chosen("equal release")) begin
      run_one("equal release");
      test_equal_release();
    end
    if (chosen("head after response")) begin
      run_one("head after response");
      test_head_after_response();
    end
    if (chosen("fetch failures")) begin
      run_one("fetch failures");
      test_fetch_failures();
    end
    if (chosen("wb deadline")) begin
      run_one("wb deadline");
      test_wb_deadline();
    end
    // Both gap sets share one call, so the task is inlined once
    for (int close = 0; close <= 1; close++) begin
      longint unsigned gaps[2][3] = '{'{2296, 6419, 8536}, '{296, 2641, 3609}};
      string name;
      name = close ? "what-if rings close" : "what-if rings";
      if (chosen(name)) begin
        run_one(name);
        test_whatif_rings(gaps[close][0], gaps[close][1], gaps[close][2], 10);
      end
    end
    // A job takes CALC_CYCLES + 2 cycles, so the sweep runs in parts of at most
    // CALC_SWEEP_JOBS jobs, each within the cycle watchdog of one test
    if (chosen("calc sweep")) begin
      int unsigned first;
      first = 1;
      while (first <= K_MAX) begin
        int unsigned last;
        int unsigned jobs;
        last = first;
        jobs = first * (M_MAX - first + 1);
        while ((last < K_MAX) && (jobs + (last + 1) * (M_MAX - last) <= CALC_SWEEP_JOBS)) begin
          last++;
          jobs += last * (M_MAX - last + 1);
        end
        run_one($sformatf("calc sweep, K %0d to %0d", first, last));
        test_calc_sweep(first, last);
        first = last + 1;
      end
    end
    if (chosen("calc bursts")) begin
      run_one("calc bursts");
      test_calc_bursts();
    end
    if (chosen("split boundaries")) test_split_boundaries();
    if (chosen("own boundaries")) test_own_boundaries();
    if (chosen("odd boundaries")) test_odd_boundaries();
    if (chosen("what-if boundaries")) test_whatif_boundaries();
    if (chosen("lead boundary")) test_lead_boundary();
    if (chosen("window boundary")) test_window_boundary();
    if (chosen("what-if lead")) begin
      run_one("what-if lead");
      test_whatif_lead();
    end
    if (chosen("landing order")) test_landing_order();
    if (chosen("known order")) test_known_order();
    if (chosen("place boundary")) begin
      run_one("place boundary");
      test_place_boundary();
    end
    if (chosen("random stream")) begin
      run_one("random stream");
      test_random_stream(24);
    end
    if (chosen("random rings")) begin
      run_one("random rings");
      test_random_rings(40);
      test_reset_access();
    end
  endtask
