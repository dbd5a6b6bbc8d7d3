// Testbench environment: components, reset, configuration and the end of a test

class msv_tb_env;
  virtual msv_tb_sys_if sys;
  virtual msv_tb_apb_if apb_vif;
  virtual msv_tb_axi_if axi_vif;

  msv_tb_axi_memory memory;
  msv_tb_apb_driver apb;
  msv_tb_time_generator time_generator;
  msv_tb_scoreboard scoreboard;
  msv_tb_schedule schedule;
  msv_tb_firmware firmware;

  longint unsigned max_cycles = 400_000;
  longint unsigned cycle;
  bit in_reset;
  int next_tag;
  bit check_counters = 1;

  int unsigned admit_window = 8192;
  int unsigned prefetch_allow = 1024;
  int unsigned write_allow = 256;
  bit [31:0] trunc_frac;
  longint unsigned timebase_start;

  function new(virtual msv_tb_sys_if sys, virtual msv_tb_apb_if apb_vif,
               virtual msv_tb_axi_if axi_vif);
    this.sys = sys;
    this.apb_vif = apb_vif;
    this.axi_vif = axi_vif;
    memory = new(axi_vif, sys);
    apb = new(apb_vif);
    time_generator = new(sys);
    scoreboard = new(memory);
    schedule = new();
    scoreboard.schedule = schedule;
    firmware = new(apb, memory, scoreboard);
    next_tag = $urandom_range(0, 32'h0fff_ffff);
    timebase_start = {24'h0, 40'($urandom)} + 64'h0000_0001_0000_0000;
  endfunction

  task start();
    time_generator.start_at(timebase_start);
    apb.drive_idle();
    sys.cb.rst_n <= 1'b0;
    fork
      time_generator.run();
      memory.run();
      watchdog();
      monitor_reset();
    join_none
    repeat (5) @(sys.cb);
    release_reset();
  endtask

  task release_reset();
    sys.cb.rst_n <= 1'b1;
    in_reset = 0;
    repeat (4) @(sys.cb);
  endtask

  // Reset in mid-traffic: every job taken is dropped without a record
  task apply_reset(int cycles);
    sys.cb.rst_n <= 1'b0;
    in_reset = 1;
    repeat (cycles) @(sys.cb);
    scoreboard.abort_all();
    firmware.reset_state();
    time_generator.clear_slot_history();
    schedule.clear();
  endtask

  task watchdog();
    forever begin
      @(sys.cb);
      cycle++;
      if (cycle > max_cycles) begin
        msv_tb_report::fail(
            $sformatf(
            "cycle watchdog: %0d cycles, %0d jobs without a record", cycle, scoreboard.outstanding()
            ));
        scoreboard.final_check();
        msv_tb_report::summary();
        $finish;
      end
    end
  endtask

  // Outputs that must stay low while rst_n is low
  task monitor_reset();
    forever begin
      @(sys.cb);
      if (sys.cb.rst_n_seen !== 1'b0 || cycle <= 3) continue;
      msv_tb_report::check(apb_vif.cb.pready !== 1'b1, "PREADY high in reset");
      msv_tb_report::check(sys.cb.irq !== 1'b1, "irq high in reset");
    end
  endtask

  task configure();
    apb.write(REG_ADMIT_WINDOW, admit_window);
    apb.write(REG_PREFETCH_ALLOW, prefetch_allow);
    apb.write(REG_WRITE_ALLOW, write_allow);
    apb.write(REG_TRUNC_FRAC, trunc_frac);
    scoreboard.trunc_frac = trunc_frac;
    schedule.prefetch_allow = prefetch_allow;
    schedule.write_allow = write_allow;
  endtask

  task set_trunc_frac(bit [31:0] value);
    trunc_frac = value;
    apb.write(REG_TRUNC_FRAC, value);
    scoreboard.trunc_frac = value;
  endtask

  // A random job of K up to k_limit on the given ring, placed in memory
  function msv_tb_job new_job(int ring = 0, int k_limit = 4, int m_limit = msv_pkg::M_MAX,
                              msv_tb_channel_e channel = CHANNEL_RANDOM);
    msv_tb_job job;
    job = new();
    job.k_limit = k_limit;
    job.m_limit = m_limit;
    job.srandom($urandom);
    if (!job.randomize()) msv_tb_report::fail("job randomization failed");
    job.ring = ring;
    job.tag = next_tag++;
    job.out_mask = 4'hf;
    job.deadline = 0;
    firmware.place(job);
    job.make_channel(channel);
    return job;
  endfunction

  function msv_tb_job fixed_job(int m, int k, int t, int iters, bit [3:0] out_mask, int ring = 0,
                                msv_tb_channel_e channel = CHANNEL_RANDOM, bit u_int16 = 0);
    msv_tb_job job;
    job = new();
    job.u_int16 = u_int16;
    job.m = m;
    job.k = k;
    job.t = t;
    job.iters = iters;
    job.out_mask = out_mask;
    job.stride_extra_beats = $urandom_range(0, 2);
    job.ring = ring;
    job.tag = next_tag++;
    firmware.place(job);
    job.make_channel(channel);
    return job;
  endfunction

  function longint unsigned now();
    return time_generator.seen;
  endfunction

  // Absolute release
  function void set_release(msv_tb_job job, longint unsigned release_time);
    job.slot_rel = 0;
    job.release_field = release_time;
    job.release_time = release_time;
    job.release_known = 1;
  endfunction

  // Lead that covers the fetch, the admission and the prefetch allowance
  function longint unsigned earliest_lead();
    return prefetch_allow + 79 + 600;
  endfunction

  task wait_records(longint unsigned cycle_limit);
    longint unsigned start;
    start = cycle;
    while (scoreboard.outstanding() > 0 && cycle - start < cycle_limit) @(sys.cb);
    msv_tb_report::check(
        scoreboard.outstanding() == 0, $sformatf(
        "%0d jobs still without a record after %0d cycles", scoreboard.outstanding(), cycle_limit));
  endtask

  // Counters against the records, then the final line
  task finish();
    firmware.polling = 0;
    repeat (50) @(sys.cb);
    scoreboard.final_check();
    if (check_counters && !in_reset) begin
      bit [31:0] value;
      apb.read(REG_CNT_JOBS, value);
      msv_tb_report::check(value == scoreboard.count_ran, $sformatf(
                           "CNT_JOBS %0d, records of jobs that ran %0d", value, scoreboard.count_ran
                           ));
      apb.read(REG_CNT_RELEASE_CONFLICT, value);
      msv_tb_report::check(value == scoreboard.count_conflict, $sformatf(
                           "CNT_RELEASE_CONFLICT %0d, records %0d", value, scoreboard.count_conflict
                           ));
      apb.read(REG_CNT_DEADLINE_MISS, value);
      msv_tb_report::check(
          value == scoreboard.count_deadline_miss, $sformatf(
          "CNT_DEADLINE_MISS %0d, records %0d", value, scoreboard.count_deadline_miss));
      apb.read(REG_CNT_DEFLATIONS, value);
      msv_tb_report::check(value == 32'(scoreboard.count_deflations), $sformatf(
                           "CNT_DEFLATIONS %0d, records %0d", value, scoreboard.count_deflations));
      apb.read(REG_CNT_TRUNCATIONS, value);
      msv_tb_report::check(value == 32'(scoreboard.count_truncations), $sformatf(
                           "CNT_TRUNCATIONS %0d, records %0d", value, scoreboard.count_truncations
                           ));
    end
    $display("memory: %0d read bursts (peak %0d outstanding), %0d write bursts, %0d cycles",
             memory.read_bursts, memory.reads_outstanding_peak, memory.write_bursts, cycle);
    msv_tb_report::summary();
    $finish;
  endtask
endclass
