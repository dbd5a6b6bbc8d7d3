// msv_cmd and msv_regs testbench with behavioral msv_dma and compute stages
`timescale 1ns / 1ps
module tb_cmd;
  import msv_pkg::*;
  import msv_sched_pkg::*;
  import msv_ctrl_pkg::*;

  // Register offsets, typed in from the register table
  localparam logic [11:0] R_ID = 12'h000;
  localparam logic [11:0] R_BUILD = 12'h004;
  localparam logic [11:0] R_STATUS = 12'h008;
  localparam logic [11:0] R_ADMIT_WINDOW = 12'h010;
  localparam logic [11:0] R_PREFETCH_ALLOW = 12'h014;
  localparam logic [11:0] R_WRITE_ALLOW = 12'h018;
  localparam logic [11:0] R_TRUNC_FRAC = 12'h01C;
  localparam logic [11:0] R_IRQ_STATUS = 12'h020;
  localparam logic [11:0] R_IRQ_ENABLE = 12'h024;
  localparam logic [11:0] R_TIMEBASE_LO = 12'h028;
  localparam logic [11:0] R_TIMEBASE_HI = 12'h02C;
  localparam logic [11:0] R_SLOT_COUNT = 12'h030;
  localparam logic [11:0] R_SLOT_TIME_LO = 12'h038;
  localparam logic [11:0] R_SLOT_TIME_HI = 12'h03C;
  localparam logic [11:0] R_TBJUMP_OLD_LO = 12'h040;
  localparam logic [11:0] R_TBJUMP_NEW_LO = 12'h048;
  localparam logic [11:0] R_BUSERR_ADDR_LO = 12'h050;
  localparam logic [11:0] R_BUSERR_ADDR_HI = 12'h054;
  localparam logic [11:0] R_BUSERR_INFO = 12'h058;
  localparam logic [11:0] R_CNT_JOBS = 12'h060;
  localparam logic [11:0] R_CNT_DEADLINE_MISS = 12'h064;
  localparam logic [11:0] R_CNT_RELEASE_CONFLICT = 12'h068;
  localparam logic [11:0] R_CNT_DEFLATIONS = 12'h06C;
  localparam logic [11:0] R_CNT_TRUNCATIONS = 12'h070;
  localparam logic [5:0] DRING_BASE_LO = 6'h00;
  localparam logic [5:0] DRING_BASE_HI = 6'h04;
  localparam logic [5:0] DRING_SIZE = 6'h08;
  localparam logic [5:0] DRING_HEAD = 6'h0C;
  localparam logic [5:0] DRING_TAIL = 6'h10;
  localparam logic [5:0] CRING_BASE_LO = 6'h14;
  localparam logic [5:0] CRING_SIZE = 6'h1C;
  localparam logic [5:0] CRING_HEAD = 6'h20;
  localparam logic [5:0] CRING_TAIL = 6'h24;
  localparam logic [5:0] RING_CTRL = 6'h28;
  localparam logic [5:0] RING_STATUS = 6'h2C;

  localparam longint unsigned DRING_AREA = 64'h1000_0000;
  localparam longint unsigned CRING_AREA = 64'h2000_0000;
  localparam int unsigned RING_ENTRIES = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  longint unsigned cyc = 0;
  logic [CYCLE_W-1:0] timebase = 64'd1000;
  logic slot_strobe = 1'b0;
  longint signed tb_step_once = 0;

  // APB
  logic [11:0] apb_paddr = '0;
  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [31:0] apb_pwdata = '0;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  msv_regs_cfg_t regs_cmd_cfg;
  msv_cmd_stat_t cmd_regs_stat;

  msv_desc_req_t cmd_dma_desc_req;
  logic cmd_dma_desc_req_valid;
  logic dma_cmd_desc_req_ready = 1'b0;
  msv_desc_rsp_t dma_cmd_desc_rsp = '0;
  logic dma_cmd_desc_rsp_valid = 1'b0;
  msv_pf_req_t cmd_dma_pf_req;
  logic cmd_dma_pf_req_valid;
  logic dma_cmd_pf_req_ready = 1'b0;
  logic cmd_dma_pf_cancel_valid;
  logic [SLOT_W-1:0] cmd_dma_pf_cancel_slot;
  msv_pf_rsp_t dma_cmd_pf_rsp = '0;
  logic dma_cmd_pf_rsp_valid = 1'b0;
  msv_exp_req_t cmd_dma_exp_req;
  logic cmd_dma_exp_req_valid;
  logic dma_cmd_exp_req_ready = 1'b0;
  logic [EXPORT_BANKS-1:0] cmd_dma_exp_abort_banks;
  msv_exp_rsp_t dma_cmd_exp_rsp = '0;
  logic dma_cmd_exp_rsp_valid = 1'b0;
  msv_rec_req_t cmd_dma_rec_req;
  logic cmd_dma_rec_req_valid;
  logic dma_cmd_rec_req_ready = 1'b0;
  msv_rec_rsp_t dma_cmd_rec_rsp = '0;
  logic dma_cmd_rec_rsp_valid = 1'b0;
  logic dma_cmd_rd_buserr_valid = 1'b0;
  msv_buserr_t dma_cmd_rd_buserr = '0;
  logic dma_cmd_wr_buserr_valid = 1'b0;
  msv_buserr_t dma_cmd_wr_buserr = '0;

  logic cmd_gram_start;
  msv_job_t cmd_gram_job;
  logic gram_hh_start = 1'b0;
  msv_job_t gram_hh_job = '0;
  logic hh_dc_start = 1'b0;
  msv_job_t hh_dc_job = '0;
  logic dc_back_start = 1'b0;
  msv_job_t dc_back_job = '0;
  logic back_ub_start = 1'b0;
  msv_job_t back_ub_job = '0;
  logic ub_cmd_done = 1'b0;
  msv_job_t ub_cmd_job = '0;

  msv_regs u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .apb_paddr    (apb_paddr),
      .apb_psel     (apb_psel),
      .apb_penable  (apb_penable),
      .apb_pwrite   (apb_pwrite),
      .apb_pwdata   (apb_pwdata),
      .apb_pstrb    (4'hf),
      .apb_pprot    (3'd0),
      .apb_prdata   (apb_prdata),
      .apb_pready   (apb_pready),
      .apb_pslverr  (apb_pslverr),
      .regs_cmd_cfg (regs_cmd_cfg),
      .cmd_regs_stat(cmd_regs_stat),
      .irq          (irq)
  );

  msv_cmd u_cmd (
      .clk                    (clk),
      .rst_n                  (rst_n),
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

  // Schedule calculator alone, for the sweep over every job shape
  logic sweep_valid = 1'b0;
  msv_desc_t sweep_desc = '0;
  logic [CYCLE_W-1:0] sweep_release = '0;
  logic [31:0] sweep_prefetch_allow = '0;
  logic [31:0] sweep_write_allow = '0;
  logic sweep_out_valid;
  msv_sched_t sweep_sched;

  msv_cmd_calc u_calc_sweep (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .calc_flush               (1'b0),
      .admit_calc_valid         (sweep_valid),
      .admit_calc_desc          (sweep_desc),
      .admit_calc_release       (sweep_release),
      .admit_calc_prefetch_allow(sweep_prefetch_allow),
      .admit_calc_write_allow   (sweep_write_allow),
      .calc_admit_valid         (sweep_out_valid),
      .calc_admit_sched         (sweep_sched)
  );

  msv_sched_t sweep_seen[$];
  always @(posedge clk) if (sweep_out_valid) sweep_seen.push_back(sweep_sched);

  // Checks
  int passed = 0;
  int failed = 0;

  task automatic check(input bit cond, input string name);
    if (cond) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0d: %s", cyc, name);
    end
  endtask

  // Memory, 64-bit words by byte address
  logic [63:0] mem[longint unsigned];
  longint unsigned err_addr[$];

  function automatic bit is_err(input longint unsigned addr);
    foreach (err_addr[i]) if (err_addr[i] == addr) return 1'b1;
    return 1'b0;
  endfunction

  // Bus error reports, one a cycle on the port of its direction. Each failing request queues its
  // report when it is accepted, with the ring of its request.
  msv_buserr_t buserr_q[$];
  logic [1:0] err_resp = 2'b10;
  // Lets a read report and the write report behind it go out in the same cycle
  bit buserr_pair = 1'b0;

  function automatic void report_buserr(input longint unsigned addr, input logic [1:0] source,
                                        input int ring);
    msv_buserr_t e;
    e.addr   = addr;
    e.source = source;
    e.ring   = RING_W'(ring);
    e.resp   = err_resp;
    buserr_q.push_back(e);
  endfunction

  always @(posedge clk) begin
    dma_cmd_rd_buserr_valid <= 1'b0;
    dma_cmd_wr_buserr_valid <= 1'b0;
    if (buserr_q.size() != 0) begin
      bit read_first;
      read_first = buserr_q[0].source < 2'd2;
      if (read_first) begin
        dma_cmd_rd_buserr <= buserr_q[0];
        dma_cmd_rd_buserr_valid <= 1'b1;
      end else begin
        dma_cmd_wr_buserr <= buserr_q[0];
        dma_cmd_wr_buserr_valid <= 1'b1;
      end
      void'(buserr_q.pop_front());
      if (buserr_pair && read_first && buserr_q.size() != 0 && buserr_q[0].source >= 2'd2) begin
        dma_cmd_wr_buserr <= buserr_q[0];
        dma_cmd_wr_buserr_valid <= 1'b1;
        void'(buserr_q.pop_front());
      end
    end
  end

  // Time source, advances by one unless a step is requested
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (tb_step_once != 0) begin
      timebase <= timebase + 64'(tb_step_once);
      tb_step_once <= 0;
    end else begin
      timebase <= timebase + 1;
    end
  end

  // Descriptor reads
  typedef struct {
    longint unsigned due;
    msv_desc_rsp_t rsp;
  } desc_pending_t;
  desc_pending_t desc_q[$];
  int desc_latency = 20;
  longint unsigned desc_fetch_cyc[$];
  longint unsigned desc_fetch_addr[$];

  always @(posedge clk) begin
    dma_cmd_desc_rsp_valid <= 1'b0;
    dma_cmd_desc_req_ready <= rst_n && ($urandom_range(3) != 0);
    if (cmd_dma_desc_req_valid && dma_cmd_desc_req_ready) begin
      desc_pending_t p;
      logic [511:0] raw;
      for (int w = 0; w < 8; w++) begin
        longint unsigned a;
        a = cmd_dma_desc_req.addr + 64'(8 * w);
        raw[64*w+:64] = mem.exists(a) ? mem[a] : 64'd0;
      end
      p.due = cyc + longint'(desc_latency);
      p.rsp.ring = cmd_dma_desc_req.ring;
      p.rsp.bus_error = is_err(cmd_dma_desc_req.addr);
      if (p.rsp.bus_error) report_buserr(cmd_dma_desc_req.addr, 2'd0, int'(cmd_dma_desc_req.ring));
      p.rsp.desc = raw;
      desc_q.push_back(p);
      desc_fetch_cyc.push_back(cyc);
      desc_fetch_addr.push_back(cmd_dma_desc_req.addr);
    end
    if (desc_q.size() != 0 && desc_q[0].due <= cyc) begin
      dma_cmd_desc_rsp <= desc_q[0].rsp;
      dma_cmd_desc_rsp_valid <= 1'b1;
      void'(desc_q.pop_front());
    end
  end

  // Timebase of every descriptor response as msv_cmd sees it
  longint unsigned desc_rsp_tb[$];
  always @(posedge clk) if (dma_cmd_desc_rsp_valid) desc_rsp_tb.push_back(timebase);

  // Timebase of the first cycle of every descriptor read request
  longint unsigned desc_req_tb[$];
  logic desc_req_valid_q = 1'b0;
  always @(posedge clk) begin
    desc_req_valid_q <= cmd_dma_desc_req_valid;
    if (cmd_dma_desc_req_valid && !desc_req_valid_q) desc_req_tb.push_back(timebase);
  end

  // Channel prefetch
  typedef struct {
    longint unsigned due;
    msv_pf_rsp_t rsp;
  } pf_pending_t;
  pf_pending_t pf_q[$];
  int pf_latency = 200;
  msv_pf_req_t pf_log[$];
  int cancel_log[$];

  always @(posedge clk) begin
    dma_cmd_pf_rsp_valid <= 1'b0;
    dma_cmd_pf_req_ready <= rst_n && ($urandom_range(3) != 0);
    if (cmd_dma_pf_req_valid && dma_cmd_pf_req_ready) begin
      pf_pending_t p;
      p.due = cyc + longint'(pf_latency);
      p.rsp.slot = cmd_dma_pf_req.slot;
      p.rsp.bus_error = is_err(cmd_dma_pf_req.in_addr);
      if (p.rsp.bus_error) report_buserr(cmd_dma_pf_req.in_addr, 2'd1, int'(cmd_dma_pf_req.ring));
      p.rsp.cancelled = 1'b0;
      pf_q.push_back(p);
      pf_log.push_back(cmd_dma_pf_req);
    end
    if (cmd_dma_pf_cancel_valid) begin
      cancel_log.push_back(int'(cmd_dma_pf_cancel_slot));
      foreach (pf_q[i]) begin
        if (pf_q[i].rsp.slot == cmd_dma_pf_cancel_slot) begin
          pf_q[i].rsp.cancelled = 1'b1;
          if (pf_q[i].due > cyc + 10) pf_q[i].due = cyc + 10;
        end
      end
    end
    if (pf_q.size() != 0 && pf_q[0].due <= cyc) begin
      dma_cmd_pf_rsp <= pf_q[0].rsp;
      dma_cmd_pf_rsp_valid <= 1'b1;
      void'(pf_q.pop_front());
    end
  end

  // Exports, held ones answer only after their abort
  typedef struct {
    longint unsigned due;
    bit held;
    bit bank;
    msv_exp_rsp_t rsp;
  } exp_pending_t;
  exp_pending_t exp_q[$];
  int exp_latency = 50;
  bit exp_hold = 1'b0;
  msv_exp_req_t exp_log[$];
  longint unsigned exp_log_tb[$];
  typedef struct {
    msv_export_e kind;
    bit bank;
  } exp_abort_t;
  exp_abort_t abort_log[$];
  longint unsigned abort_log_tb[$];

  // msv_dma answers an export 3 cycles after the B handshake of its last burst: the done flop
  // in msv_dma_wr, then the in-flight count and the response flop in msv_dma_wsched. A burst
  // that falls due here ends its B handshake in the cycle before this edge, and its response
  // is driven 2 edges later so that it is valid in the third cycle after the handshake.
  localparam int EXP_RSP_DELAY = 3;
  msv_exp_rsp_t exp_b_q[$];
  longint unsigned exp_b_cyc[$];
  longint unsigned exp_b_tb[$];
  // Exports fall due no earlier than this timebase when it is not zero
  longint unsigned exp_due_tb = 0;
  // Holds export requests off while set
  bit exp_ready_hold = 1'b0;
  // Takes the presented request in the cycle whose cyc is this value, hold or not
  longint unsigned exp_ready_cyc = 0;

  always @(posedge clk) begin
    dma_cmd_exp_rsp_valid <= 1'b0;
    dma_cmd_exp_req_ready <= (rst_n && !exp_ready_hold && ($urandom_range(3) != 0))
        || (rst_n && exp_ready_cyc != 0 && cyc + 1 == exp_ready_cyc);
    if (cmd_dma_exp_req_valid && dma_cmd_exp_req_ready) begin
      exp_pending_t p;
      p.due = cyc + longint'(exp_latency);
      p.held = exp_hold;
      p.bank = cmd_dma_exp_req.bank;
      p.rsp.slot = cmd_dma_exp_req.slot;
      p.rsp.kind = cmd_dma_exp_req.kind;
      p.rsp.bus_error = is_err(cmd_dma_exp_req.addr);
      if (p.rsp.bus_error) report_buserr(cmd_dma_exp_req.addr, 2'd2, int'(cmd_dma_exp_req.ring));
      p.rsp.overrun = 1'b0;
      p.rsp.stopped = 1'b0;
      exp_q.push_back(p);
      exp_log.push_back(cmd_dma_exp_req);
      exp_log_tb.push_back(timebase);
    end
    for (int b = 0; b < EXPORT_BANKS; b++) begin
      if (cmd_dma_exp_abort_banks[b]) begin
        exp_abort_t abort;
        abort.kind = msv_export_e'(b / 2);
        abort.bank = b[0];
        abort_log.push_back(abort);
        abort_log_tb.push_back(timebase);
        foreach (exp_q[i]) begin
          if (exp_q[i].rsp.kind == abort.kind && exp_q[i].bank == abort.bank) begin
            exp_q[i].held = 1'b0;
            exp_q[i].rsp.overrun = 1'b1;
            exp_q[i].due = cyc + 3;
          end
        end
      end
    end
    foreach (exp_q[i]) begin
      if (!exp_q[i].held && exp_q[i].due <= cyc && timebase >= exp_due_tb) begin
        exp_b_q.push_back(exp_q[i].rsp);
        exp_b_cyc.push_back(cyc);
        exp_b_tb.push_back(timebase);
        exp_q.delete(i);
        break;
      end
    end
    if (exp_b_q.size() != 0 && exp_b_cyc[0] + longint'(EXP_RSP_DELAY - 1) <= cyc) begin
      dma_cmd_exp_rsp <= exp_b_q.pop_front();
      dma_cmd_exp_rsp_valid <= 1'b1;
      void'(exp_b_cyc.pop_front());
    end
  end

  // Records
  typedef struct {
    longint unsigned due;
    msv_rec_rsp_t rsp;
  } rec_pending_t;
  rec_pending_t rec_q[$];
  int rec_latency = 10;
  msv_rec_req_t rec_log[$];
  int rec_rsp_count = 0;
  always @(posedge clk) if (dma_cmd_rec_rsp_valid) rec_rsp_count <= rec_rsp_count + 1;

  always @(posedge clk) begin
    dma_cmd_rec_rsp_valid <= 1'b0;
    dma_cmd_rec_req_ready <= rst_n && ($urandom_range(3) != 0);
    if (cmd_dma_rec_req_valid && dma_cmd_rec_req_ready) begin
      rec_pending_t p;
      p.due = cyc + longint'(rec_latency);
      p.rsp.ring = cmd_dma_rec_req.ring;
      p.rsp.bus_error = is_err(cmd_dma_rec_req.addr);
      if (p.rsp.bus_error) report_buserr(cmd_dma_rec_req.addr, 2'd3, int'(cmd_dma_rec_req.ring));
      rec_q.push_back(p);
      rec_log.push_back(cmd_dma_rec_req);
      if (!p.rsp.bus_error) begin
        for (int w = 0; w < 8; w++) mem[cmd_dma_rec_req.addr+64'(8*w)] = cmd_dma_rec_req.record[64*w+:64];
      end
    end
    if (rec_q.size() != 0 && rec_q[0].due <= cyc) begin
      dma_cmd_rec_rsp <= rec_q[0].rsp;
      dma_cmd_rec_rsp_valid <= 1'b1;
      void'(rec_q.pop_front());
    end
  end

  // Compute stages with the schedule table latencies
  typedef struct {
    longint unsigned tb;
    msv_job_t job;
  } start_t;
  start_t start_log[$];
  msv_job_t plan_gram[longint unsigned];
  msv_job_t plan_hh[longint unsigned];
  msv_job_t plan_dc[longint unsigned];
  msv_job_t plan_back[longint unsigned];
  msv_job_t plan_ub[longint unsigned];
  int ndefl_value = 3;
  int rank_drop = 1;

  always @(posedge clk) begin
    gram_hh_start <= 1'b0;
    hh_dc_start <= 1'b0;
    dc_back_start <= 1'b0;
    back_ub_start <= 1'b0;
    ub_cmd_done <= 1'b0;
    if (cmd_gram_start) begin
      start_t s;
      msv_job_t j;
      longint unsigned t1;
      longint unsigned t2;
      longint unsigned t3;
      longint unsigned t4;
      longint unsigned t5;
      int unsigned m;
      int unsigned k;
      int unsigned t;
      int unsigned it;
      s.tb = timebase;
      s.job = cmd_gram_job;
      start_log.push_back(s);
      j = cmd_gram_job;
      m = int'(j.m);
      k = int'(j.k);
      t = int'(j.t);
      it = int'(j.iters);
      t1 = cyc + longint'(lat_gram(m, k));
      t2 = t1 + longint'(lat_hh(k));
      t3 = t2 + longint'(lat_dc(k, it));
      t4 = t3 + longint'(lat_back(k, t));
      t5 = t4 + longint'(lat_ub(m, k, t));
      plan_gram[t1] = j;
      plan_hh[t2] = j;
      j.ndefl = NDEFL_W'(ndefl_value);
      plan_dc[t3] = j;
      j.rank = (j.t > K_W'(rank_drop)) ? j.t - K_W'(rank_drop) : j.t;
      plan_back[t4] = j;
      plan_ub[t5] = j;
    end
    // The pulse leaves one cycle after the planned cycle is reached, so plans are keyed by cyc+1
    if (plan_gram.exists(cyc + 1)) begin
      gram_hh_start <= 1'b1;
      gram_hh_job <= plan_gram[cyc+1];
    end
    if (plan_hh.exists(cyc + 1)) begin
      hh_dc_start <= 1'b1;
      hh_dc_job <= plan_hh[cyc+1];
    end
    if (plan_dc.exists(cyc + 1)) begin
      dc_back_start <= 1'b1;
      dc_back_job <= plan_dc[cyc+1];
    end
    if (plan_back.exists(cyc + 1)) begin
      back_ub_start <= 1'b1;
      back_ub_job <= plan_back[cyc+1];
    end
    if (plan_ub.exists(cyc + 1)) begin
      ub_cmd_done <= 1'b1;
      ub_cmd_job <= plan_ub[cyc+1];
    end
  end

  semaphore apb_lock = new(1);

  // Sampled in the middle of the access phase
  logic [31:0] apb_rd_sample;
  logic apb_err_sample;
  always @(negedge clk) begin
    if (apb_psel && apb_penable && apb_pready) begin
      apb_rd_sample <= apb_prdata;
      apb_err_sample <= apb_pslverr;
    end
  end

  // Export responses as msv_cmd sees them
  longint unsigned exp_rsp_tb[$];
  msv_exp_rsp_t exp_rsp_log[$];
  always @(posedge clk) begin
    if (dma_cmd_exp_rsp_valid) begin
      exp_rsp_tb.push_back(timebase);
      exp_rsp_log.push_back(dma_cmd_exp_rsp);
    end
  end

  // APB phases of apb_access
  typedef enum int {
    APB_SETUP,
    APB_ACCESS,
    APB_IDLE
  } apb_phase_e;

  apb_phase_e apb_phase = APB_IDLE;
  logic [11:0] apb_setup_addr = '0;
  logic apb_setup_write = 1'b0;
  logic [31:0] apb_setup_wdata = '0;
  int unsigned apb_phase_count = 0;

  // apb_access is inlined into each of its more than a thousand calls, where every nonblocking
  // assignment would get an update flag of its own, tested on every edge. So the calls only
  // name the phase and count it, and this block makes the assignments in the same time step.
  // It waits on the count and not on an event, whose thousand triggers did not finish
  // verilating within ten minutes.
  always @(apb_phase_count) begin
    case (apb_phase)
      APB_SETUP: begin
        apb_paddr <= apb_setup_addr;
        apb_pwrite <= apb_setup_write;
        apb_pwdata <= apb_setup_wdata;
        apb_psel <= 1'b1;
        apb_penable <= 1'b0;
      end
      APB_ACCESS: apb_penable <= 1'b1;
      default: begin
        apb_psel <= 1'b0;
        apb_penable <= 1'b0;
      end
    endcase
  end

  // APB access, setup then access phase
  task automatic apb_access(input logic [11:0] addr, input bit write, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    // One access at a time when several test threads use the bus
    apb_lock.get(1);
    @(posedge clk);
    apb_setup_addr = addr;
    apb_setup_write = write;
    apb_setup_wdata = wdata;
    apb_phase = APB_SETUP;
    apb_phase_count++;
    @(posedge clk);
    apb_phase = APB_ACCESS;
    apb_phase_count++;
    do begin
      @(posedge clk);
    end while (!apb_pready);
    rdata = apb_rd_sample;
    err = apb_err_sample;
    apb_phase = APB_IDLE;
    apb_phase_count++;
    apb_lock.put(1);
  endtask


  task automatic wr(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    bit err;
    apb_access(addr, 1'b1, data, unused, err);
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    logic [31:0] raw;
    bit err;
    apb_access(addr, 1'b0, '0, raw, err);
    data = apb_rd_sample;
  endtask

  function automatic logic [11:0] ring_reg(input int r, input logic [5:0] off);
    return 12'h100 + 12'(r * 'h40) + 12'(off);
  endfunction

  // Descriptors
  typedef struct {
    int unsigned tag;
    int unsigned m;
    int unsigned k;
    int unsigned t;
    int unsigned iters;
    logic [3:0] out_mask;
    bit u_int16;
    bit slot_rel;
    logic [7:0] slot_id;
    int unsigned deadline;
    longint unsigned release_time;
    longint unsigned in_addr;
    int unsigned in_stride;
    int unsigned u_stride;
    longint unsigned sv_addr;
    longint unsigned u_addr;
    longint unsigned gram_addr;
    logic [63:0] raw_or;
  } job_desc_t;

  int dring_tail[RINGS];
  int cring_tail[RINGS];
  int rec_seen[RINGS];

  function automatic job_desc_t default_job(input int unsigned tag, input longint unsigned release_time);
    job_desc_t d;
    d.tag = tag;
    d.m = 64;
    d.k = 16;
    d.t = 16;
    d.iters = 10;
    d.out_mask = 4'hf;
    d.u_int16 = 0;
    d.slot_rel = 0;
    d.slot_id = 0;
    d.deadline = 0;
    d.release_time = release_time;
    d.in_addr = 64'h8000_0000 + 64'(tag) * 64'h10000;
    d.in_stride = 256;
    d.u_stride = 1024;
    d.sv_addr = 64'h9000_0000 + 64'(tag) * 64'h10000;
    d.u_addr = 64'hA000_0000 + 64'(tag) * 64'h10000;
    d.gram_addr = 64'hB000_0000 + 64'(tag) * 64'h10000;
    d.raw_or = '0;
    return d;
  endfunction

  function automatic logic [511:0] pack_desc(input job_desc_t d);
    logic [511:0] w;
    w = '0;
    w[31:0] = d.tag;
    w[39:32] = 8'(d.m);
    w[47:40] = 8'(d.k);
    w[55:48] = 8'(d.t);
    w[60:56] = 5'(d.iters);
    w[64+:4] = d.out_mask;
    w[68] = d.u_int16;
    w[69] = d.slot_rel;
    w[72+:8] = d.slot_id;
    w[96+:32] = d.deadline;
    w[128+:64] = d.release_time;
    w[192+:64] = d.in_addr;
    w[256+:32] = d.in_stride;
    w[288+:32] = d.u_stride;
    w[320+:64] = d.sv_addr;
    w[384+:64] = d.u_addr;
    w[448+:64] = d.gram_addr;
    w[63:0] = w[63:0] | d.raw_or;
    return w;
  endfunction

  task automatic post(input int r, input job_desc_t d);
    logic [511:0] w;
    longint unsigned base;
    w = pack_desc(d);
    base = DRING_AREA + 64'(r) * 64'h10000 + 64'(dring_tail[r]) * 64;
    for (int i = 0; i < 8; i++) mem[base+64'(8*i)] = w[64*i+:64];
    dring_tail[r] = (dring_tail[r] + 1) % RING_ENTRIES;
    wr(ring_reg(r, DRING_TAIL), 32'(dring_tail[r]));
  endtask

  task automatic ring_setup(input int r);
    longint unsigned dbase;
    longint unsigned cbase;
    logic [5:0] offsets[6];
    logic [31:0] values[6];
    dbase = DRING_AREA + 64'(r) * 64'h10000;
    cbase = CRING_AREA + 64'(r) * 64'h10000;
    offsets = '{DRING_BASE_LO, DRING_BASE_HI, DRING_SIZE, CRING_BASE_LO, CRING_SIZE, RING_CTRL};
    values = '{dbase[31:0], dbase[63:32], RING_ENTRIES, cbase[31:0], RING_ENTRIES, 32'd1};
    // One write in a loop, because this task is inlined into every test
    foreach (offsets[i]) wr(ring_reg(r, offsets[i]), values[i]);
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // Waits for the next record and returns it
  task automatic next_record(output msv_record_t rec, input int timeout);
    int start_size;
    start_size = rec_seen[0] + rec_seen[1] + rec_seen[2] + rec_seen[3];
    for (int i = 0; i < timeout; i++) begin
      if (rec_rsp_count > start_size) break;
      @(posedge clk);
    end
    @(posedge clk);
    if (rec_log.size() > start_size) begin
      rec = rec_log[start_size].record;
      rec_seen[rec.ring]++;
    end else begin
      rec = '0;
      rec.tag = 32'hDEAD_BEEF;
      check(0, "record timeout");
      $display("  jobs: alloc %0d rel %0d pf %0d ret %0d valid %b started %b finished %b pf_issued %b pf_done %b",
               u_cmd.u_jobs.alloc_ptr_q, u_cmd.u_jobs.rel_ptr_q, u_cmd.u_jobs.pf_ptr_q,
               u_cmd.u_jobs.ret_ptr_q, u_cmd.u_jobs.valid_q, u_cmd.u_jobs.started_q,
               u_cmd.u_jobs.finished_q, u_cmd.u_jobs.pf_issued_q, u_cmd.u_jobs.pf_done_q);
      $display("  heads: %b admit state %0d taken %0d dring_tail %0d", {u_cmd.u_fetch.fetch_admit_head[3].valid,
               u_cmd.u_fetch.fetch_admit_head[2].valid, u_cmd.u_fetch.fetch_admit_head[1].valid,
               u_cmd.u_fetch.fetch_admit_head[0].valid}, u_cmd.u_admit.state_q, u_cmd.u_fetch.taken_q,
               dring_tail[0]);
    end
  endtask

  function automatic longint unsigned total_lat(input job_desc_t d);
    return longint'(lat_total(d.m, d.k, d.t, d.iters));
  endfunction

  `include "tb_cmd_tests.svh"
  `include "tb_cmd_admit_tests.svh"
  `include "tb_cmd_review_tests.svh"
  `include "tb_cmd_decision_tests.svh"
  `include "tb_cmd_handover_tests.svh"

  initial begin
    $display("tb_cmd: start");
    run_all();
    run_review();
    run_decision();
    run_handover();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Cycle watchdog of each test
  localparam longint unsigned TEST_CYCLE_LIMIT = 400000;
  longint unsigned test_start_cyc = 0;

  always @(posedge clk) begin
    if (cyc - test_start_cyc > TEST_CYCLE_LIMIT) begin
      $display("FAIL watchdog");
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

endmodule
