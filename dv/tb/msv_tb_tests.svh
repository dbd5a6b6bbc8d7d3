// Tests, selected by +TEST=<name>

class msv_tb_test;
  msv_tb_env env;
  int rings_used = 1;
  int dring_size = 64;
  int cring_size = 64;
  bit start_polling = 1;
  bit use_interrupts = 0;

  function new(msv_tb_env env);
    this.env = env;
  endfunction

  // A test's own size, cut to the build's limit
  static function int build_m(int m);
    return (m < msv_pkg::M_MAX) ? m : msv_pkg::M_MAX;
  endfunction

  static function int build_k(int k);
    return (k < msv_pkg::K_MAX) ? k : msv_pkg::K_MAX;
  endfunction

  virtual task setup();
  endtask

  virtual task body();
  endtask

  task run();
    setup();
    env.start();
    env.configure();
    for (int ring = 0; ring < rings_used; ring++) begin
      env.firmware.setup_ring(ring, dring_size, cring_size);
    end
    if (start_polling) begin
      fork
        env.firmware.poll();
      join_none
    end
    if (use_interrupts) begin
      env.firmware.poll_gap_max = 400;
      env.apb.write(REG_IRQ_ENABLE, 32'hff);
      fork
        env.firmware.serve_interrupts(env.sys);
      join_none
    end
    body();
    if (use_interrupts) begin
      msv_tb_report::check(env.scoreboard.records == 0 || env.firmware.irq_seen[IRQ_JOB_DONE],
                           "no JOB_DONE interrupt with records posted");
    end
    env.finish();
  endtask

  // Releases at the earliest admissible cycle after not_before, in list order
  function void place_earliest(msv_tb_job jobs[$], longint unsigned not_before);
    longint release_time;
    int slack;
    // +SLACK=<n> moves every release n cycles past the earliest, to bound a rejection
    slack = 0;
    void'($value$plusargs("SLACK=%d", slack));
    release_time = longint'(not_before);
    foreach (jobs[i]) begin
      release_time = env.schedule.earliest_release(jobs[i], release_time) + slack;
      env.set_release(jobs[i], longint'(release_time));
      env.schedule.admit(jobs[i], release_time);
    end
  endfunction

  // Record write through slow memory and its read by the firmware, after the job slot frees
  localparam longint RECORD_MARGIN = 2000;

  // Releases in list order for jobs on several rings, posted with post_in_order. A candidate is
  // rejected when a head of a higher-priority ring would not be admissible right after it, so
  // every head is also placed where it fits in the state left by each lower-priority job
  // admitted while it waited. A job is posted only once the record of the job JOB_SLOTS places
  // earlier has been read, and its release leaves the lead after the latest cycle of that.
  function void place_rings(msv_tb_job jobs[$], longint unsigned not_before, int gap_max = 0);
    msv_tb_schedule states[$];
    int state_ring[$];
    int head_since[4];
    longint record_by[$];
    longint release_time;
    longint in_order;
    longint slack;
    int slack_after;
    release_time = longint'(not_before);
    foreach (head_since[ring]) head_since[ring] = 0;
    foreach (jobs[i]) begin
      int ring;
      longint hold_end;
      ring = jobs[i].ring;
      if (i > 0) release_time += (gap_max > 0 && $urandom_range(0, 1)) ? $urandom_range(1, gap_max) : 1;
      if (i >= msv_pkg::JOB_SLOTS) begin
        longint posted_by;
        posted_by = record_by[i-msv_pkg::JOB_SLOTS] + longint'(env.earliest_lead());
        if (posted_by > release_time) release_time = posted_by;
      end
      release_time = env.schedule.earliest_release(jobs[i], release_time);
      in_order = release_time;
      for (int state = head_since[ring]; state < states.size(); state++) begin
        if (state_ring[state] > ring) begin
          release_time = states[state].earliest_release(jobs[i], release_time);
        end
      end
      env.set_release(jobs[i], release_time);

      // Smallest margin to a check of a lower-priority candidate, for reading rejections
      slack = -1;
      slack_after = -1;
      for (int state = head_since[ring]; state < states.size(); state++) begin
        if (state_ring[state] > ring) begin
          longint margin;
          margin = release_time - states[state].earliest_release(jobs[i], 0);
          if (slack < 0 || margin < slack) begin
            slack = margin;
            slack_after = state;
          end
        end
      end
      msv_tb_report::note($sformatf(
                          "placed %0d: %s, %0d cycles after the admissible release in order, smallest margin %0d after %0d, at the limit of%s",
                          i,
                          jobs[i].describe(),
                          release_time - in_order,
                          slack,
                          slack_after,
                          env.schedule.binding(jobs[i], release_time)
                          ));
      env.schedule.admit(jobs[i], release_time);
      hold_end = env.schedule.slot_hold_end(jobs[i], release_time) + RECORD_MARGIN;
      if (i > 0 && record_by[i-1] > hold_end) hold_end = record_by[i-1];
      record_by.push_back(hold_end);
      states.push_back(env.schedule.copy());
      state_ring.push_back(ring);
      head_since[ring] = states.size();
    end
  endfunction

  function longint unsigned last_finish(msv_tb_job jobs[$]);
    longint unsigned latest = 0;
    foreach (jobs[i]) begin
      longint unsigned finish;
      finish = jobs[i].release_time + msv_tb_schedule::total_latency(jobs[i]);
      if (finish > latest) latest = finish;
    end
    return latest;
  endfunction

  task run_stream(msv_tb_job jobs[$], longint unsigned drain = 30_000);
    place_earliest(jobs, env.now() + env.earliest_lead());
    env.firmware.post(jobs);
    env.wait_records(last_finish(jobs) - env.now() + drain);
  endtask
endclass

// Single jobs of K up to 4, each alone
class msv_tb_test_single extends msv_tb_test;
  function new(msv_tb_env env);
    super.new(env);
    // Small rings, so both wrap and the phase toggles
    dring_size = 4;
    cring_size = 4;
  endfunction

  task body();
    for (int i = 0; i < 8; i++) begin
      msv_tb_job job;
      job = env.new_job(0, 4);
      job.out_mask = 4'($urandom_range(1, 15));
      if (i == 0) begin
        job = env.fixed_job(job.k, job.k, job.t, job.iters, 4'hf);
      end
      job.deadline = $urandom_range(0, 1) ? 0 : $urandom_range(100, 8000);
      env.set_release(job, env.now() + env.earliest_lead() + $urandom_range(0, 300));
      env.firmware.post_one(job);
      env.wait_records(job.release_time - env.now() + 40_000);
    end
  endtask
endclass

// Jobs at the earliest admissible releases, every output requested
class msv_tb_test_back_to_back extends msv_tb_test;
  function new(msv_tb_env env);
    super.new(env);
    use_interrupts = 1;
  endfunction

  task body();
    msv_tb_job jobs[$];
    for (int i = 0; i < 10; i++) begin
      msv_tb_job job;
      job = env.new_job(0, 4);
      job.deadline = $urandom_range(0, 1) ? 0 : $urandom_range(2000, 9000);
      jobs.push_back(job);
    end
    run_stream(jobs);
  endtask
endclass

// Every output mask, GRAM only and none included
class msv_tb_test_out_masks extends msv_tb_test;
  function new(msv_tb_env env);
    super.new(env);
    use_interrupts = 1;
  endfunction

  task body();
    msv_tb_job jobs[$];
    int order[16];
    foreach (order[i]) order[i] = i;
    order.shuffle();
    foreach (order[i]) begin
      msv_tb_job job;
      job = env.new_job(0, 4);
      job.iters = $urandom_range(1, 6);
      job.out_mask = 4'(order[i]);
      jobs.push_back(job);
    end
    run_stream(jobs);
  endtask
endclass

// A large job followed by small ones at the earliest releases
class msv_tb_test_large_then_small extends msv_tb_test;
  int k_large = 4;

  function new(msv_tb_env env);
    super.new(env);
  endfunction

  task body();
    msv_tb_job jobs[$];
    jobs.push_back(env.fixed_job(msv_pkg::M_MAX, k_large, k_large, 31, 4'hf));
    for (int i = 0; i < 5; i++) begin
      jobs.push_back(env.fixed_job($urandom_range(1, 2), 1, 1, 1, 4'hf));
    end
    jobs.push_back(env.fixed_job(2, 2, 2, 1, 4'hf));
    run_stream(jobs);
  endtask
endclass

// Random ready and valid on every AXI channel, random latencies
class msv_tb_test_backpressure extends msv_tb_test;
  function new(msv_tb_env env);
    super.new(env);
  endfunction

  task setup();
    env.memory.knobs.set_ready_percent(50);
    env.memory.knobs.read_latency_min = 1;
    env.memory.knobs.read_latency_max = 30;
    env.memory.knobs.write_latency_min = 1;
    env.memory.knobs.write_latency_max = 20;
    env.memory.knobs.read_interleave_percent = 30;
    env.apb.idle_max = 8;
  endtask

  task body();
    msv_tb_job jobs[$];
    for (int i = 0; i < 8; i++) begin
      jobs.push_back(env.new_job(0, 4));
    end
    // Spaced well beyond the earliest releases, so memory speed alone decides
    place_earliest(jobs, env.now() + env.earliest_lead() + 2000);
    env.firmware.post(jobs);
    env.wait_records(last_finish(jobs) - env.now() + 40_000);
  endtask
endclass

// Reset under traffic, then an APB access in the first cycle after reset
class msv_tb_test_reset_traffic extends msv_tb_test;
  function new(msv_tb_env env);
    super.new(env);
  endfunction

  task body();
    msv_tb_job jobs[$];
    bit [31:0] value;
    bit slverr;
    int waits;
    for (int i = 0; i < 6; i++) jobs.push_back(env.new_job(0, 4));
    place_earliest(jobs, env.now() + env.earliest_lead());
    env.firmware.post(jobs);

    // Mid-traffic: after the first record, with later jobs in flight and admitted
    while (env.scoreboard.records == 0 && env.cycle < 200_000) @(env.sys.cb);
    repeat ($urandom_range(50, 400)) @(env.sys.cb);
    env.firmware.stop_polling();
    env.apply_reset($urandom_range(3, 20));

    env.sys.cb.rst_n <= 1'b1;
    env.in_reset = 0;
    env.apb.expect_no_wait = 0;
    env.apb.transfer(1'b0, REG_ID, '0, value, slverr, waits, 1);
    env.apb.expect_no_wait = 1;
    msv_tb_report::check(value == ID_VALUE && !slverr, $sformatf(
                         "first access after reset read ID %08h, PSLVERR %0d", value, slverr));
    msv_tb_report::note($sformatf("first access after reset waited %0d cycles", waits));

    // Doorbell-class write in the first cycle after a second reset
    env.apply_reset(4);
    env.sys.cb.rst_n <= 1'b1;
    env.in_reset = 0;
    env.apb.expect_no_wait = 0;
    env.apb.transfer(1'b1, REG_ADMIT_WINDOW, 32'd6000, value, slverr, waits, 1);
    env.apb.expect_no_wait = 1;
    env.apb.read(REG_ADMIT_WINDOW, value);
    msv_tb_report::check(value == 6000 && !slverr, $sformatf(
                         "write in the first cycle after reset: ADMIT_WINDOW %0d", value));

    // Traffic again after reset
    env.admit_window = 6000;
    env.configure();
    env.firmware.setup_ring(0, dring_size, cring_size);
    fork
      env.firmware.poll();
    join_none
    jobs.delete();
    for (int i = 0; i < 3; i++) jobs.push_back(env.new_job(0, 4));
    run_stream(jobs);
  endtask
endclass

// Degenerate channels of K up to 4, checked bit for bit
class msv_tb_test_degenerate extends msv_tb_test;
  function new(msv_tb_env env);
    super.new(env);
  endfunction

  task body();
    msv_tb_job jobs[$];
    msv_tb_channel_e kinds[$];
    kinds = '{
        CHANNEL_ZERO,
        CHANNEL_RANK_DEFICIENT,
        CHANNEL_MIN_COLUMNS,
        CHANNEL_ORTHOGONAL,
        CHANNEL_ZERO_LAST_COLUMN,
        CHANNEL_SATURATED,
        CHANNEL_SMALL
    };
    foreach (kinds[i]) begin
      for (int k = 1; k <= 4; k++) begin
        msv_tb_job job;
        int m;
        m = (kinds[i] == CHANNEL_ORTHOGONAL) ? 4 * $urandom_range(1, msv_pkg::M_MAX / 4) :
            $urandom_range(k, msv_pkg::M_MAX);
        job = env.fixed_job(m, k, $urandom_range(1, k), $urandom_range(1, 12), 4'hf, 0, kinds[i]);
        jobs.push_back(job);
      end
    end
    run_stream(jobs);
  endtask
endclass

// Parameter errors in order with valid jobs
class msv_tb_test_param_error extends msv_tb_test;
  function new(msv_tb_env env);
    super.new(env);
  endfunction

  function msv_tb_job bad_job(int m, int k, int t, int iters);
    msv_tb_job job;
    job = env.fixed_job((m < 1) ? 1 : m, (k < 1) ? 1 : k, (t < 1) ? 1 : t, (iters < 1) ? 1 : iters,
                        4'hf);
    job.m = m;
    job.k = k;
    job.t = t;
    job.iters = iters;
    job.expect_outcome(OUTCOME_PARAM_ERROR);
    return job;
  endfunction

  task body();
    msv_tb_job jobs[$];
    msv_tb_job job;
    jobs.push_back(bad_job(2, 3, 1, 5));
    jobs.push_back(bad_job(1, 4, 4, 5));
    jobs.push_back(bad_job(8, 4, 0, 5));
    jobs.push_back(bad_job(8, 4, 5, 5));
    jobs.push_back(bad_job(8, 4, 4, 0));
    jobs.push_back(bad_job(8, 0, 0, 5));
    jobs.push_back(bad_job(msv_pkg::M_MAX + 1, 4, 4, 5));
    jobs.push_back(bad_job(40, msv_pkg::K_MAX + 1, 1, 5));
    job = bad_job(8, 4, 4, 5);
    job.in_addr += 16;
    jobs.push_back(job);
    job = bad_job(8, 4, 4, 5);
    job.in_stride += 4;
    jobs.push_back(job);
    job = bad_job(8, 4, 4, 5);
    job.sv_addr += 8;
    jobs.push_back(job);
    job = bad_job(8, 4, 4, 5);
    job.u_stride = 32;
    jobs.push_back(job);
    // Misaligned address of an export that is not requested is no error
    job = env.fixed_job(8, 4, 4, 5, 4'b0111);
    job.gram_addr += 8;
    jobs.push_back(job);
    jobs.push_back(env.fixed_job(6, 3, 2, 4, 4'hf));
    foreach (jobs[i]) begin
      if (jobs[i].allowed_outcomes == (8'b1 << OUTCOME_PARAM_ERROR)) begin
        env.set_release(jobs[i], env.now() + env.earliest_lead() + 200 * i);
      end
    end
    // Only the valid jobs take reservations
    begin
      msv_tb_job valid[$];
      foreach (jobs[i]) if (jobs[i].allowed_outcomes[OUTCOME_OK]) valid.push_back(jobs[i]);
      place_earliest(valid, env.now() + env.earliest_lead() + 3000);
    end
    env.firmware.post(jobs);
    env.wait_records(60_000);
  endtask
endclass

// A release while stage 1 is busy with the previous job
class msv_tb_test_release_busy extends msv_tb_test;
  function new(msv_tb_env env);
    super.new(env);
  endfunction

  task body();
    msv_tb_job first;
    msv_tb_job second;
    msv_tb_job third;
    msv_tb_job jobs[$];
    first  = env.fixed_job(msv_pkg::M_MAX, 4, 4, 10, 4'hf);
    second = env.fixed_job(16, 2, 2, 10, 4'hf);
    third  = env.fixed_job(16, 2, 2, 10, 4'hf);
    jobs.push_back(first);
    place_earliest(jobs, env.now() + env.earliest_lead());
    env.set_release(second, first.release_time + msv_sched_pkg::lat_gram(first.m, first.k) / 2);
    second.expect_outcome(OUTCOME_RELEASE_CONFLICT);
    jobs.push_back(second);
    jobs.push_back(third);
    begin
      msv_tb_job later[$];
      later.push_back(third);
      place_earliest(later, second.release_time);
    end
    env.firmware.post(jobs);
    env.wait_records(third.release_time - env.now() + 30_000);
  endtask
endclass

// A release before the input has landed
class msv_tb_test_late_input extends msv_tb_test;
  function new(msv_tb_env env);
    super.new(env);
  endfunction

  task body();
    msv_tb_job late;
    msv_tb_job normal;
    msv_tb_job jobs[$];
    late = env.fixed_job(build_m(64), 4, 4, 5, 4'hf);
    env.memory.add_slow_region(late.in_addr, late.m * late.in_stride);
    env.memory.slow_latency = 3000;
    env.set_release(late, env.now() + env.earliest_lead());
    late.expect_outcome(OUTCOME_LATE_INPUT);
    jobs.push_back(late);
    env.firmware.post(jobs);
    env.wait_records(20_000);
    jobs.delete();
    normal = env.fixed_job(build_m(64), 4, 4, 5, 4'hf);
    jobs.push_back(normal);
    env.schedule.clear();
    run_stream(jobs);
  endtask
endclass

// Four rings with interleaved releases, all admitted
class msv_tb_test_rings extends msv_tb_test;
  function new(msv_tb_env env);
    super.new(env);
    use_interrupts = 1;
    rings_used = 4;
  endfunction

  task body();
    msv_tb_job jobs[$];
    for (int i = 0; i < 12; i++) begin
      jobs.push_back(env.new_job($urandom_range(0, 3), 4));
    end
    place_rings(jobs, env.now() + env.earliest_lead());
    env.firmware.post_in_order(jobs);
    env.wait_records(last_finish(jobs) - env.now() + 30_000);
  endtask
endclass

// Slot-relative releases for the current, the next and a past slot, posted across a strobe
class msv_tb_test_slot_release extends msv_tb_test;
  function new(msv_tb_env env);
    super.new(env);
    rings_used = 4;
  endfunction

  function msv_tb_job slot_job(int ring, int slot, longint unsigned offset,
                               longint unsigned slot_time, bit known);
    msv_tb_job job;
    job = env.fixed_job(16, 2, 2, 4, 4'hf, ring);
    job.slot_rel = 1;
    job.slot_id = 8'(slot);
    job.release_field = offset;
    job.release_time = slot_time + offset;
    job.release_known = known;
    return job;
  endfunction

  task body();
    longint unsigned period;
    longint unsigned next_strobe;
    bit [31:0] count;
    msv_tb_job current;
    msv_tb_job next;
    msv_tb_job past;
    msv_tb_job after_past;
    msv_tb_job after_current;
    msv_tb_job jobs[$];
    period = 20_000;
    next_strobe = env.now() + 1000;
    env.time_generator.set_strobes(next_strobe, int'(period));
    env.time_generator.wait_until(next_strobe + period - 4000);
    env.apb.read(REG_SLOT_COUNT, count);
    msv_tb_report::check(count == env.time_generator.slot_count, $sformatf(
                         "SLOT_COUNT %0d, strobes %0d", count, env.time_generator.slot_count));

    // Slot n is current, n + 1 starts at the coming strobe
    current = slot_job(0, count, period - 1500, env.time_generator.slot_time, 1);
    next = slot_job(1, count + 1, 3000, env.time_generator.slot_time + period, 1);
    past = slot_job(2, count - 1, 2000, 0, 0);
    past.expect_outcome(OUTCOME_RELEASE_CONFLICT);
    jobs = '{current, next, past};
    env.firmware.post(jobs);

    env.time_generator.wait_until(next_strobe + period + 200);
    after_past = slot_job(2, count, 2000, 0, 0);
    after_past.expect_outcome(OUTCOME_RELEASE_CONFLICT);
    after_current = slot_job(3, count + 1, 7000, env.time_generator.slot_time, 1);
    jobs = '{after_past, after_current};
    env.firmware.post(jobs);
    env.wait_records(40_000);
  endtask
endclass

// Timebase jumps forward and backward with jobs admitted and in flight
class msv_tb_test_timebase_jump extends msv_tb_test;
  function new(msv_tb_env env);
    super.new(env);
  endfunction

  task jump_round(longint signed delta);
    msv_tb_job flight;
    msv_tb_job admitted;
    msv_tb_job later;
    msv_tb_job jobs[$];
    longint unsigned jump_point;
    longint unsigned old_value;
    longint unsigned new_value;
    flight = env.fixed_job(16, 4, 4, 10, 4'hf);
    admitted = env.fixed_job(16, 4, 4, 10, 4'hf);
    later = env.fixed_job(16, 4, 4, 10, 4'hf);
    env.set_release(flight, env.now() + env.earliest_lead());
    env.set_release(admitted, flight.release_time + 6000);
    env.set_release(later,
                    flight.release_time + 6000 + longint'(env.admit_window) + 4000 +
                    ((delta < 0) ? -delta : 0));
    flight.allowed_flags = 4'b1001;
    flight.check_latency = 0;
    admitted.expect_outcome(OUTCOME_TIMEBASE_JUMP);
    jobs = '{flight, admitted, later};
    env.firmware.post(jobs);

    // Jump while the first job is in stage 2
    jump_point = flight.release_time + msv_sched_pkg::lat_gram(16, 4) + 100;
    env.time_generator.schedule_jump(jump_point, delta);
    env.time_generator.wait_until(jump_point + 1);
    repeat (20) @(env.sys.cb);
    old_value = jump_point + 1;
    new_value = jump_point + 1 + delta;
    begin
      longint unsigned value;
      env.apb.read64(REG_TBJUMP_OLD_LO, value);
      msv_tb_report::check(value == old_value, $sformatf(
                           "TBJUMP_OLD %0d, expected %0d", value, old_value));
      env.apb.read64(REG_TBJUMP_NEW_LO, value);
      msv_tb_report::check(value == new_value, $sformatf(
                           "TBJUMP_NEW %0d, expected %0d", value, new_value));
    end
    begin
      bit [31:0] status;
      env.apb.read(REG_IRQ_STATUS, status);
      msv_tb_report::check(status[IRQ_TIMEBASE_JUMP], "TIMEBASE_JUMP interrupt status not set");
      env.apb.write(REG_IRQ_STATUS, 32'h80);
    end
    env.wait_records(40_000);
  endtask

  task body();
    env.check_counters = 0;
    jump_round(5000);
    jump_round(-3000);
  endtask
endclass

// Bus errors on descriptor, channel, export and record traffic
class msv_tb_test_bus_errors extends msv_tb_test;
  function new(msv_tb_env env);
    super.new(env);
    rings_used = 2;
  endfunction

  task body();
    msv_tb_job jobs[$];
    msv_tb_job channel_error;
    msv_tb_job export_error;
    msv_tb_job record_error;
    msv_tb_job last_job;
    msv_tb_job halted;
    bit [31:0] value;
    longint unsigned address;
    env.check_counters = 0;

    // Channel read error
    channel_error = env.fixed_job(32, 4, 4, 4, 4'hf);
    env.memory.add_error_region(channel_error.in_addr + 5 * channel_error.in_stride, 32,
                                RESP_SLVERR, 1, 0);
    channel_error.expect_outcome(OUTCOME_INPUT_BUS_ERROR);
    // Export write error on U
    export_error = env.fixed_job(32, 4, 4, 4, 4'hf);
    env.memory.add_error_region(export_error.u_addr, 32, RESP_DECERR, 0, 1);
    export_error.allowed_flags = 4'b0011;
    // Record write error on the third record of ring 0
    record_error = env.fixed_job(8, 2, 2, 4, 4'hf);
    env.memory.add_error_region(env.firmware.rings[0].cring_base + 64 * 2, 64, RESP_SLVERR, 0, 1);
    record_error.record_may_be_lost = 1;
    last_job = env.fixed_job(8, 2, 2, 4, 4'hf);
    jobs = '{channel_error, export_error, record_error, last_job};
    channel_error.release_time = env.now() + env.earliest_lead();
    env.set_release(channel_error, channel_error.release_time);
    begin
      msv_tb_job rest[$];
      rest = '{export_error, record_error, last_job};
      place_earliest(rest, channel_error.release_time + 4000);
    end
    env.firmware.post(jobs);
    env.wait_records(last_job.release_time - env.now() + 30_000);
    env.apb.read(REG_IRQ_STATUS, value);
    msv_tb_report::check(value[IRQ_BUS_ERROR] && value[IRQ_RECORD_LOST], $sformatf(
                         "IRQ_STATUS %02h after channel, export and record errors", value));
    env.apb.write(REG_IRQ_STATUS, value);

    // Descriptor read error halts ring 1 only
    halted  = env.fixed_job(8, 2, 2, 4, 4'hf, 1);
    address = env.firmware.rings[1].dring_base;
    env.memory.add_error_region(address, 64 * env.firmware.rings[1].dring_size, RESP_SLVERR, 1, 0);
    env.firmware.write_channel(halted);
    env.firmware.write_descriptor(halted, 0);
    env.firmware.rings[1].dring_tail = 1;
    env.firmware.doorbell(1);
    repeat (500) @(env.sys.cb);
    env.apb.read(ring_reg(1, RING_STATUS), value);
    msv_tb_report::check(value[0] == 1'b1 && value[7:4] == 4'd1, $sformatf(
                         "ring 1 status %03h after a descriptor read error", value));
    env.apb.read(REG_STATUS, value);
    msv_tb_report::check(value[5] == 1'b1, $sformatf("STATUS %02h, ring 1 not HALTED", value));
    env.apb.read(REG_IRQ_STATUS, value);
    msv_tb_report::check(value[IRQ_RING_HALT] && value[IRQ_BUS_ERROR], $sformatf(
                         "IRQ_STATUS %02h after a descriptor error", value));
    env.apb.read(REG_BUSERR_INFO, value);
    msv_tb_report::check(
        value[31] && value[1:0] == 2'd0 && value[3:2] == 2'd1 && value[5:4] == RESP_SLVERR,
        $sformatf("BUSERR_INFO %08h after a descriptor error", value));
    env.apb.read(ring_reg(1, RING_DRING_HEAD), value);
    msv_tb_report::check(value == 0, $sformatf("ring 1 DRING_HEAD %0d after the halt", value));

    // Ring 0 goes on
    jobs.delete();
    jobs.push_back(env.fixed_job(8, 2, 2, 4, 4'hf));
    env.schedule.clear();
    run_stream(jobs);

    // Re-enabling clears the halt and the descriptor is taken again
    env.memory.error_regions.delete();
    env.apb.write(ring_reg(1, RING_CTRL), 0);
    env.apb.write(ring_reg(1, RING_CTRL), 1);
    env.set_release(halted, env.now() + env.earliest_lead() + 2000);
    env.firmware.write_descriptor(halted, 0);
    env.scoreboard.add(halted);
    env.wait_records(40_000);
  endtask
endclass

// Register map, reset values and access rules
class msv_tb_test_registers extends msv_tb_test;
  function new(msv_tb_env env);
    super.new(env);
    rings_used = 0;
    start_polling = 0;
  endfunction

  task expect_read(bit [11:0] addr, bit [31:0] expected, string name);
    bit [31:0] value;
    env.apb.read(addr, value);
    msv_tb_report::check(value == expected, $sformatf(
                         "%s reads %08h, expected %08h", name, value, expected));
  endtask

  task body();
    bit [31:0] value;
    bit slverr;
    int waits;
    longint unsigned time_before;
    longint unsigned time_after;
    longint unsigned timebase_value;
    bit [11:0] unmapped[8];
    unmapped = '{12'h00C, 12'h034, 12'h05C, 12'h074, 12'h0FC, 12'h130, 12'h200, 12'hFFC};

    // Reset values, before configure changes them
    env.apply_reset(5);
    env.release_reset();
    expect_read(REG_ID, ID_VALUE, "ID");
    expect_read(REG_BUILD, {8'd1, 8'(msv_pkg::LANES), 8'(msv_pkg::M_MAX), 8'(msv_pkg::K_MAX)},
                "BUILD");
    expect_read(REG_STATUS, 32'h1, "STATUS");
    expect_read(REG_ADMIT_WINDOW, 8192, "ADMIT_WINDOW");
    expect_read(REG_PREFETCH_ALLOW, 1024, "PREFETCH_ALLOW");
    expect_read(REG_WRITE_ALLOW, 256, "WRITE_ALLOW");
    expect_read(REG_TRUNC_FRAC, 0, "TRUNC_FRAC");
    expect_read(REG_IRQ_STATUS, 0, "IRQ_STATUS");
    expect_read(REG_IRQ_ENABLE, 0, "IRQ_ENABLE");
    expect_read(REG_BUSERR_INFO, 0, "BUSERR_INFO");
    for (int offset = 'h60; offset <= 'h70; offset += 4) begin
      expect_read(12'(offset), 0, $sformatf("counter 0x%03h", offset));
    end
    for (int ring = 0; ring < 4; ring++) begin
      for (int offset = 0; offset <= 'h2C; offset += 4) begin
        expect_read(ring_reg(ring, 12'(offset)), 0, $sformatf(
                    "ring %0d register 0x%02h", ring, offset));
      end
    end

    // RW registers
    env.apb.write(REG_TRUNC_FRAC, 32'h3c23_d70a);
    expect_read(REG_TRUNC_FRAC, 32'h3c23_d70a, "TRUNC_FRAC");
    env.apb.write(REG_IRQ_ENABLE, 32'hff);
    expect_read(REG_IRQ_ENABLE, 32'hff, "IRQ_ENABLE");
    env.apb.write(REG_IRQ_ENABLE, 0);

    // Read-only registers ignore writes without an error
    env.apb.write(REG_ID, 32'h1234_5678);
    expect_read(REG_ID, ID_VALUE, "ID after a write");
    env.apb.write(REG_STATUS, 32'h0);
    expect_read(REG_STATUS, 32'h1, "STATUS after a write");

    // Unmapped addresses
    foreach (unmapped[i]) begin
      bit [11:0] addr;
      addr = unmapped[i];
      env.apb.transfer(1'b0, addr, '0, value, slverr, waits);
      msv_tb_report::check(slverr && value == 0, $sformatf(
                           "unmapped read of 0x%03h: PSLVERR %0d data %08h", addr, slverr, value));
      env.apb.transfer(1'b1, addr, 32'hffff_ffff, value, slverr, waits);
      msv_tb_report::check(slverr, $sformatf("unmapped write of 0x%03h without PSLVERR", addr));
    end
    expect_read(REG_STATUS, 32'h1, "STATUS after unmapped writes");

    // Ring registers while disabled and while enabled
    env.apb.write(ring_reg(2, RING_DRING_BASE_LO), 32'hffff_ffff);
    expect_read(ring_reg(2, RING_DRING_BASE_LO), 32'hffff_ffc0, "DRING_BASE_LO bits 5:0");
    env.apb.write(ring_reg(2, RING_DRING_SIZE), 16);
    env.apb.write(ring_reg(2, RING_CRING_SIZE), 16);
    env.apb.write(ring_reg(2, RING_CRING_BASE_LO), 32'h1000);
    env.apb.write(ring_reg(2, RING_CTRL), 1);
    env.apb.write(ring_reg(2, RING_DRING_SIZE), 8);
    expect_read(ring_reg(2, RING_DRING_SIZE), 16, "DRING_SIZE written while enabled");
    expect_read(ring_reg(2, RING_STATUS), 32'h100, "RING_STATUS after enable (PHASE 1)");
    env.apb.write(ring_reg(2, RING_CTRL), 0);

    // Timebase capture
    time_before = env.now();
    env.apb.read(REG_TIMEBASE_LO, value);
    time_after = env.now() + 1;
    timebase_value[31:0] = value;
    env.apb.read(REG_TIMEBASE_HI, value);
    timebase_value[63:32] = value;
    msv_tb_report::check(timebase_value >= time_before && timebase_value <= time_after, $sformatf(
                         "TIMEBASE %0d outside [%0d, %0d]", timebase_value, time_before, time_after
                         ));

    // Slot strobes
    env.time_generator.set_strobes(env.now() + 20, 100);
    env.time_generator.wait_until(env.now() + 560);
    env.time_generator.stop_strobes();
    repeat (5) @(env.sys.cb);
    env.apb.read(REG_SLOT_COUNT, value);
    msv_tb_report::check(value == env.time_generator.slot_count, $sformatf(
                         "SLOT_COUNT %0d, strobes %0d", value, env.time_generator.slot_count));
    begin
      longint unsigned slot_time;
      env.apb.read64(REG_SLOT_TIME_LO, slot_time);
      msv_tb_report::check(
          slot_time == env.time_generator.slot_time, $sformatf(
          "SLOT_TIME %0d, last strobe at %0d", slot_time, env.time_generator.slot_time));
    end
    env.apb.write(REG_TRUNC_FRAC, 0);
  endtask
endclass

// Design review S1: a real priority conflict between ring 3 and ring 0
class msv_tb_test_s1_conflict extends msv_tb_test;
  function new(msv_tb_env env);
    super.new(env);
    rings_used = 4;
  endfunction

  task setup();
    env.timebase_start = 0;
    env.admit_window   = 8000;
  endtask

  task body();
    msv_tb_job low;
    msv_tb_job high;
    msv_tb_job jobs [$];
    low  = env.fixed_job(build_m(64), build_k(16), build_k(16), 10, 4'hf, 3);
    high = env.fixed_job(build_m(64), build_k(16), build_k(16), 10, 4'hf, 0);
    env.set_release(low, 20_000);
    env.set_release(high, 20_100);
    low.expect_outcome(OUTCOME_RELEASE_CONFLICT);
    msv_tb_report::check(env.now() < 20_000 - 8000 - 2000, "S1: heads posted too late");
    jobs = '{low, high};
    env.firmware.post(jobs);
    env.wait_records(40_000);
  endtask
endclass

// Design review S2: Gram export drained while a large U export is draining
class msv_tb_test_s2_drain extends msv_tb_test;
  function new(msv_tb_env env);
    super.new(env);
  endfunction

  task body();
    msv_tb_job large_job;
    msv_tb_job small_job;
    msv_tb_job jobs[$];
    longint release_small;
    large_job = env.fixed_job(msv_pkg::M_MAX, msv_pkg::K_MAX, msv_pkg::K_MAX, 10, 4'b0100);
    small_job = env.fixed_job(build_m(64), build_k(16), build_k(16), 10, 4'b1000);
    jobs.push_back(large_job);
    place_earliest(jobs, env.now() + env.earliest_lead());
    // Stage 1 of the small job finishes one cycle after stage 5 of the large one
    release_small = longint'(large_job.release_time) + msv_tb_schedule::total_latency(large_job) +
        1 - msv_sched_pkg::lat_gram(small_job.m, small_job.k);
    msv_tb_report::check(env.schedule.admissible(small_job, release_small), $sformatf(
                         "S2: release %0d of the small job is not admissible", release_small));
    env.set_release(small_job, release_small);
    env.schedule.admit(small_job, release_small);
    jobs.push_back(small_job);
    env.firmware.post(jobs);
    env.wait_records(release_small + 40_000 - env.now());
  endtask
endclass

// Design review S3: a job after a LATE_INPUT job never runs on stale rows
class msv_tb_test_s3_late_rows extends msv_tb_test;
  function new(msv_tb_env env);
    super.new(env);
  endfunction

  task body();
    msv_tb_job late;
    msv_tb_job jobs [$];
    late = env.fixed_job(build_m(64), 4, 4, 5, 4'hf);
    env.memory.add_slow_region(late.in_addr + late.m * 3 / 4 * late.in_stride,
                               late.m / 4 * late.in_stride);
    env.memory.slow_latency = 2500;
    env.set_release(late, env.now() + env.earliest_lead());
    env.schedule.admit(late, late.release_time);
    late.expect_outcome(OUTCOME_LATE_INPUT);
    jobs.push_back(late);
    // Enough jobs to pass through every job slot and granule
    for (int i = 0; i < 10; i++) begin
      msv_tb_job job;
      job = env.fixed_job(build_m(64), 4, 4, 5, 4'hf);
      job.allow_outcome(OUTCOME_LATE_INPUT);
      jobs.push_back(job);
    end
    begin
      msv_tb_job rest[$];
      rest = jobs[1:$];
      place_earliest(rest, late.release_time + 1);
    end
    env.firmware.post(jobs);
    env.wait_records(last_finish(jobs) - env.now() + 30_000);
  endtask
endclass

// Design review S4: a full completion ring waits for software
class msv_tb_test_s4_cring_full extends msv_tb_test;
  function new(msv_tb_env env);
    super.new(env);
    cring_size = 8;
    start_polling = 0;
  endfunction

  task body();
    msv_tb_job jobs[$];
    msv_tb_job bad;
    bit [31:0] head;
    bit [31:0] dring_head;
    for (int i = 0; i < 7; i++) begin
      jobs.push_back(env.fixed_job(8, 2, 2, (i == 6) ? 31 : 2, 4'hf));
    end
    place_earliest(jobs, env.now() + env.earliest_lead());
    env.firmware.post(jobs);

    // Six records written and the seventh job running
    do begin
      repeat (100) @(env.sys.cb);
      env.apb.read(ring_reg(0, RING_CRING_HEAD), head);
    end while (head < 6 && env.cycle < 300_000);
    msv_tb_report::check(env.now() < jobs[6].release_time + msv_tb_schedule::total_latency(jobs[6]),
                         "S4: the seventh job already finished");

    bad = env.fixed_job(2, 4, 2, 2, 4'hf);
    bad.expect_outcome(OUTCOME_PARAM_ERROR);
    env.firmware.post_one(bad);
    env.time_generator.wait_until(jobs[6].release_time + msv_tb_schedule::total_latency(jobs[6]
                                  ) + 3000);
    env.apb.read(ring_reg(0, RING_CRING_HEAD), head);
    msv_tb_report::check(head == 7, $sformatf("S4: CRING_HEAD %0d with a full ring", head));
    env.apb.read(ring_reg(0, RING_DRING_HEAD), dring_head);
    msv_tb_report::check(
        dring_head == 7, $sformatf(
        "S4: DRING_HEAD %0d, the M<K descriptor was taken with no place", dring_head));

    // Software frees places, then the PARAM_ERROR record follows in order
    env.firmware.service_ring(0);
    repeat (2000) @(env.sys.cb);
    env.firmware.service_ring(0);
    env.wait_records(100);
  endtask
endclass

// Design review S5: a zero singular value with TRUNC_FRAC 0
class msv_tb_test_s5_zero_sigma extends msv_tb_test;
  function new(msv_tb_env env);
    super.new(env);
  endfunction

  task body();
    msv_tb_job job;
    msv_tb_job jobs[$];
    job = env.fixed_job($urandom_range(2, msv_pkg::M_MAX), 2, 2, 10, 4'b0111, 0,
                        CHANNEL_ZERO_LAST_COLUMN);
    for (int row = 0; row < job.m; row++) begin
      if (job.sample(row, 0) == 0) job.set_sample(row, 0, 1, 0);
    end
    jobs.push_back(job);
    run_stream(jobs);

    // Checks that do not rely on the model
    begin
      bit [63:0] pair;
      int nonzero;
      pair = env.memory.read_word64(job.sv_addr + 8);
      msv_tb_report::check(pair == 64'h0, $sformatf("S5: (sigma_2, 1/sigma_2) = %016h", pair));
      pair = env.memory.read_word64(job.sv_addr);
      msv_tb_report::check(pair[31:0] != 0 && !msv_pkg::fp32_is_nan(pair[31:0]
                           ) && !msv_pkg::fp32_is_nan(pair[63:32]), $sformatf(
                           "S5: (sigma_1, 1/sigma_1) = %016h", pair));
      nonzero = 0;
      for (int row = 0; row < job.m; row++) begin
        if (env.memory.read_word64(job.u_addr + job.u_stride + 8 * row) != 0) nonzero++;
      end
      msv_tb_report::check(nonzero == 0, $sformatf("S5: %0d entries of U column 2 not +0", nonzero
                           ));
    end
  endtask
endclass

// Design review S6: a slot-relative release across a timebase correction
class msv_tb_test_s6_slot_jump extends msv_tb_test;
  function new(msv_tb_env env);
    super.new(env);
  endfunction

  task setup();
    env.timebase_start = 95_000;
    env.admit_window   = 2000;
  endtask

  task body();
    msv_tb_job job;
    bit [31:0] count;
    longint unsigned value;
    env.check_counters = 0;
    env.time_generator.set_strobes(100_000, 0);
    env.time_generator.wait_until(100_001);
    env.time_generator.stop_strobes();
    env.apb.read(REG_SLOT_COUNT, count);
    job = env.fixed_job(16, 4, 4, 10, 4'hf);
    job.slot_rel = 1;
    job.slot_id = 8'(count);
    job.release_field = 8000;
    // SLOT_TIME 100,000 is corrected by +5,000, so the release is 113,000
    job.release_time = 113_000;
    job.release_known = 1;
    env.firmware.post_one(job);
    env.time_generator.schedule_jump(100_499, 5000);
    env.time_generator.wait_until(105_600);
    env.apb.read64(REG_SLOT_TIME_LO, value);
    msv_tb_report::check(value == 105_000, $sformatf("S6: SLOT_TIME %0d after the correction", value
                         ));
    env.apb.read64(REG_TBJUMP_OLD_LO, value);
    msv_tb_report::check(value == 100_500, $sformatf("S6: TBJUMP_OLD %0d", value));
    env.apb.read64(REG_TBJUMP_NEW_LO, value);
    msv_tb_report::check(value == 105_500, $sformatf("S6: TBJUMP_NEW %0d", value));
    env.wait_records(30_000);
  endtask
endclass

// Concurrent events: an interrupt event in the cycle of its clear
class msv_tb_test_concurrent_clear extends msv_tb_test;
  function new(msv_tb_env env);
    super.new(env);
    start_polling = 0;
  endfunction

  // Edges are counted on the clocking block's own samples, so no other process can reorder them
  task automatic wait_seen(longint unsigned value);
    do @(env.sys.cb); while (env.sys.cb.timebase_seen != value);
  endtask

  // Edges from the first edge that sees a timebase jump to the first edge that sees irq high
  task automatic jump_to_irq(output int delay);
    longint unsigned jump_point;
    jump_point = env.now() + 50;
    env.time_generator.schedule_jump(jump_point, 1000);
    wait_seen(jump_point + 1001);
    delay = 0;
    while (env.sys.cb.irq !== 1'b1 && delay < 100) begin
      @(env.sys.cb);
      delay++;
    end
  endtask

  // A write of 1 to TIMEBASE_JUMP takes effect at clear_edge, counted from the jump edge
  task automatic clear_at(int clear_edge, output bit [31:0] status);
    longint unsigned jump_point;
    bit [31:0] unused;
    bit slverr;
    int waits;
    jump_point = env.now() + 50;
    env.time_generator.schedule_jump(jump_point, 1000);
    // The write takes effect two edges after the edge that drives its setup phase
    wait_seen(jump_point - 20);
    repeat (21 + clear_edge - 2) @(env.sys.cb);
    env.apb.transfer(1'b1, REG_IRQ_STATUS, 32'h80, unused, slverr, waits, 1);
    repeat (3) @(env.sys.cb);
    env.apb.read(REG_IRQ_STATUS, status);
    env.apb.write(REG_IRQ_STATUS, 32'hff);
  endtask

  task body();
    int delay;
    int set_edge;
    bit [31:0] status;
    env.check_counters = 0;
    env.apb.write(REG_IRQ_ENABLE, 32'h80);
    repeat (10) @(env.sys.cb);
    jump_to_irq(delay);
    // The status bit cannot set before the jump edge, and irq is one register after it at most
    set_edge = (delay >= 2) ? delay - 2 : 0;
    msv_tb_report::note($sformatf(
                        "concurrent clear: irq seen %0d cycles after the jump, status set at edge %0d",
                        delay,
                        set_edge
                        ));
    msv_tb_report::check(delay < 100, "concurrent clear: no interrupt after a timebase jump");
    env.apb.write(REG_IRQ_STATUS, 32'hff);
    repeat (10) @(env.sys.cb);
    for (int clear_edge = set_edge - 2; clear_edge <= set_edge + 2; clear_edge++) begin
      clear_at(clear_edge, status);
      if (clear_edge <= set_edge) begin
        msv_tb_report::check(status[IRQ_TIMEBASE_JUMP], $sformatf(
                             "concurrent clear: a clear at edge %0d lost the event set at edge %0d",
                             clear_edge,
                             set_edge
                             ));
      end else begin
        msv_tb_report::check(
            !status[IRQ_TIMEBASE_JUMP], $sformatf(
            "concurrent clear: a clear at edge %0d after the event left the bit set", clear_edge));
      end
      repeat (10) @(env.sys.cb);
    end
  endtask
endclass

// Latency with zero spread over random and degenerate channels
class msv_tb_test_latency extends msv_tb_test;
  int count = 20;
  int degenerate_count = 4;
  int m_value = 64;
  int k_value = 16;
  int t_value = 16;
  int iters_value = 10;
  int cap = 6000;
  int square = 0;

  function new(msv_tb_env env);
    super.new(env);
  endfunction

  task setup();
    void'($value$plusargs("COUNT=%d", count));
    void'($value$plusargs("DEGENERATE=%d", degenerate_count));
    void'($value$plusargs("SQUARE=%d", square));
    if (square != 0) begin
      m_value = 32;
      k_value = 32;
      t_value = 32;
      cap = 12000;
    end

    // A build below the shape runs the largest one it holds
    m_value = build_m(m_value);
    k_value = build_k(k_value);
    t_value = build_k(t_value);
    env.max_cycles = 20_000 + longint'(count + degenerate_count) * 6000;
  endtask

  task body();
    int latency_min;
    int latency_max;
    int seen;
    int table_latency;
    longint release_time;
    msv_tb_job jobs[$];
    msv_tb_channel_e kinds[$];
    kinds = '{
        CHANNEL_ZERO,
        CHANNEL_RANK_DEFICIENT,
        CHANNEL_MIN_COLUMNS,
        CHANNEL_ORTHOGONAL,
        CHANNEL_ZERO_LAST_COLUMN,
        CHANNEL_SATURATED
    };
    latency_min = 1 << 30;
    latency_max = 0;
    seen = 0;
    release_time = 0;

    // A steady stream at the earliest releases, six jobs in the window at most
    for (int i = 0; i < count + degenerate_count; i++) begin
      msv_tb_job job;
      msv_tb_channel_e kind;
      while (env.scoreboard.outstanding() >= 6) @(env.sys.cb);
      kind = (i < count) ? CHANNEL_RANDOM : kinds[(i-count)%kinds.size()];
      job  = env.fixed_job(m_value, k_value, t_value, iters_value, 4'hf, 0, kind);
      if (release_time < longint'(env.now() + env.earliest_lead())) begin
        release_time = longint'(env.now() + env.earliest_lead());
      end
      release_time = env.schedule.earliest_release(job, release_time);
      env.set_release(job, release_time);
      env.schedule.admit(job, release_time);
      env.firmware.post_one(job);
      jobs.push_back(job);
    end
    env.wait_records(release_time - env.now() + 40_000);

    foreach (jobs[i]) begin
      if (jobs[i].done && jobs[i].outcome == OUTCOME_OK) begin
        seen++;
        if (jobs[i].observed_latency < latency_min) latency_min = jobs[i].observed_latency;
        if (jobs[i].observed_latency > latency_max) latency_max = jobs[i].observed_latency;
      end
    end
    table_latency = msv_model_latency(m_value, k_value, t_value, iters_value, 0);
    msv_tb_report::note($sformatf(
                        "latency M=%0d K=%0d T=%0d iters=%0d: %0d random and %0d degenerate channels, %0d ran, min %0d max %0d spread %0d, table %0d",
                        m_value,
                        k_value,
                        t_value,
                        iters_value,
                        count,
                        degenerate_count,
                        seen,
                        latency_min,
                        latency_max,
                        latency_max - latency_min,
                        table_latency
                        ));
    msv_tb_report::check(seen == count + degenerate_count, $sformatf(
                         "latency: only %0d of %0d jobs ran", seen, count + degenerate_count));
    msv_tb_report::check(seen > 0 && latency_max == latency_min, $sformatf(
                         "latency: spread %0d cycles", latency_max - latency_min));
    msv_tb_report::check(table_latency <= cap, $sformatf(
                         "latency: table value %0d above the cap of %0d cycles", table_latency, cap
                         ));
  endtask
endclass

// Random jobs of larger K, one at a time and then a short stream
class msv_tb_test_large_k extends msv_tb_test;
  function new(msv_tb_env env);
    super.new(env);
  endfunction

  task body();
    int k_values[3];
    msv_tb_job jobs[$];
    k_values = '{build_k(8), build_k(16), msv_pkg::K_MAX};
    foreach (k_values[i]) begin
      msv_tb_job job;
      job = env.new_job(0, k_values[i]);
      job.k = k_values[i];
      job.m = $urandom_range(job.k, msv_pkg::M_MAX);
      job.t = $urandom_range(1, job.k);
      job.iters = $urandom_range(1, 12);
      env.firmware.place(job);
      job.make_channel(CHANNEL_RANDOM);
      jobs.push_back(job);
    end
    jobs.push_back(env.fixed_job(4, 2, 2, 3, 4'hf));
    jobs.push_back(env.fixed_job(8, 1, 1, 3, 4'hf));
    run_stream(jobs, 60_000);
  endtask
endclass

// M=128 jobs, then M=128 and M=64 mixed, at the earliest releases
class msv_tb_test_m128_stream extends msv_tb_test;
  function new(msv_tb_env env);
    super.new(env);
  endfunction

  task body();
    msv_tb_job jobs[$];
    for (int i = 0; i < 5; i++) begin
      jobs.push_back(env.fixed_job(msv_pkg::M_MAX, 4, $urandom_range(1, 4), 4, 4'hf));
    end
    for (int i = 0; i < 6; i++) begin
      jobs.push_back(env.fixed_job((i % 2 == 0) ? msv_pkg::M_MAX : msv_pkg::M_MAX / 2, 4, 4, 4, 4'hf
                     ));
    end
    run_stream(jobs);
  endtask
endclass

// Write channels slower than the drain bound: overruns are flagged and no beat is corrupt
class msv_tb_test_slow_writes extends msv_tb_test;
  function new(msv_tb_env env);
    super.new(env);
  endfunction

  task setup();
    env.memory.knobs.aw_ready_percent = 10;
    env.memory.knobs.w_ready_percent = 4;
    env.memory.knobs.write_latency_min = 20;
    env.memory.knobs.write_latency_max = 60;
    env.write_allow = 0;
  endtask

  task body();
    msv_tb_job jobs[$];
    int overruns;
    for (int i = 0; i < 8; i++) begin
      msv_tb_job job;
      job = env.fixed_job(msv_pkg::M_MAX, 4, 4, 1, 4'hf);
      job.allowed_flags = 4'b0101;
      job.check_deadline_flag = 1;
      jobs.push_back(job);
    end
    run_stream(jobs, 80_000);
    overruns = 0;
    foreach (jobs[i]) if (jobs[i].done && jobs[i].flags[FLAG_WRITE_OVERRUN]) overruns++;
    msv_tb_report::note($sformatf("slow writes: %0d of %0d jobs overran", overruns, jobs.size()));
    msv_tb_report::check(overruns > 0, "slow writes: no export overran, the test missed its case");
  endtask
endclass

// Random jobs over the build's whole range of M, K, T and iters, on four rings (+RINGS=<n>),
// with random memory latency and backpressure, and with +RESET=1 a reset in mid-traffic
class msv_tb_test_random extends msv_tb_test;
  int job_count = 10;
  int reset_traffic = 0;
  int int16_percent = 50;
  int ring_count = 4;
  int gap_max = 600;

  function new(msv_tb_env env);
    super.new(env);
    rings_used = 4;
    use_interrupts = 1;
  endfunction

  task setup();
    void'($value$plusargs("JOBS=%d", job_count));
    void'($value$plusargs("RESET=%d", reset_traffic));
    void'($value$plusargs("INT16=%d", int16_percent));
    void'($value$plusargs("RINGS=%d", ring_count));
    randomize_memory();
    env.apb.idle_max = $urandom_range(0, 8);

    // Slow memory needs a longer prefetch and drain allowance, which firmware programs
    env.prefetch_allow = 4096;
    env.write_allow = 2048;
    env.admit_window = 16384;
    env.max_cycles = 200_000 + 30_000 * longint'(job_count);
  endtask

  // Ready, valid and latency drawn once per channel for the whole run
  function void randomize_memory();
    msv_tb_axi_knobs knobs;
    knobs = env.memory.knobs;
    knobs.ar_ready_percent = $urandom_range(30, 100);
    knobs.r_valid_percent = $urandom_range(30, 100);
    knobs.aw_ready_percent = $urandom_range(30, 100);
    knobs.w_ready_percent = $urandom_range(30, 100);
    knobs.b_valid_percent = $urandom_range(30, 100);
    knobs.read_latency_min = $urandom_range(1, 10);
    knobs.read_latency_max = knobs.read_latency_min + $urandom_range(0, 40);
    knobs.write_latency_min = $urandom_range(1, 10);
    knobs.write_latency_max = knobs.write_latency_min + $urandom_range(0, 30);
    knobs.read_interleave_percent = $urandom_range(0, 50);
    msv_tb_report::note($sformatf(
                        "memory: ready AR %0d R %0d AW %0d W %0d B %0d percent, read latency %0d to %0d, write latency %0d to %0d",
                        knobs.ar_ready_percent,
                        knobs.r_valid_percent,
                        knobs.aw_ready_percent,
                        knobs.w_ready_percent,
                        knobs.b_valid_percent,
                        knobs.read_latency_min,
                        knobs.read_latency_max,
                        knobs.write_latency_min,
                        knobs.write_latency_max
                        ));
  endfunction

  // K at the ends of its range and in between; M anywhere from K, often off a multiple of 8
  function msv_tb_job draw_job();
    msv_tb_job job;
    int pick;
    job = new();
    job.srandom($urandom);
    if (!job.randomize()) msv_tb_report::fail("job randomization failed");
    pick = $urandom_range(0, 9);
    if (pick == 0) job.k = 1;
    else if (pick <= 2) job.k = msv_pkg::K_MAX;
    else job.k = $urandom_range(1, msv_pkg::K_MAX);
    pick = $urandom_range(0, 9);
    if (pick == 0) job.m = job.k;
    else if (pick == 1) job.m = msv_pkg::M_MAX;
    else job.m = $urandom_range(job.k, msv_pkg::M_MAX);
    job.t = $urandom_range(1, job.k);
    job.iters = $urandom_range(1, 31);
    job.out_mask = 4'($urandom_range(0, 15));
    job.u_int16 = $urandom_range(0, 99) < int16_percent;
    job.ring = $urandom_range(0, ring_count - 1);
    job.tag = env.next_tag++;
    job.deadline = $urandom_range(0, 1) ? 0 : $urandom_range(1, 20000);
    env.firmware.place(job);
    pick = $urandom_range(0, 9);
    job.make_channel((pick == 0) ? CHANNEL_SMALL : (pick == 1) ? CHANNEL_SATURATED : CHANNEL_RANDOM);
    return job;
  endfunction

  task stream();
    msv_tb_job jobs[$];
    for (int i = 0; i < job_count; i++) jobs.push_back(draw_job());
    place_rings(jobs, env.now() + env.earliest_lead(), gap_max);
    env.firmware.post_in_order(jobs);
    env.wait_records(last_finish(jobs) - env.now() + 60_000);
  endtask

  task reset_in_traffic();
    msv_tb_job jobs[$];
    bit [31:0] value;
    bit slverr;
    int waits;
    for (int i = 0; i < 4; i++) jobs.push_back(draw_job());
    place_rings(jobs, env.now() + env.earliest_lead());
    env.firmware.post_in_order(jobs);
    while (env.scoreboard.records == 0 && env.scoreboard.outstanding() > 0 &&
           env.cycle < env.max_cycles / 2) begin
      @(env.sys.cb);
    end
    repeat ($urandom_range(1, 3000)) @(env.sys.cb);
    env.firmware.stop_polling();
    env.apply_reset($urandom_range(1, 20));

    // First access in the first cycle after reset
    env.sys.cb.rst_n <= 1'b1;
    env.in_reset = 0;
    env.apb.expect_no_wait = 0;
    env.apb.transfer(1'b0, REG_BUILD, '0, value, slverr, waits, 1);
    env.apb.expect_no_wait = 1;
    msv_tb_report::check(
        value == {8'd1, 8'(msv_pkg::LANES), 8'(msv_pkg::M_MAX), 8'(msv_pkg::K_MAX)} && !slverr,
        $sformatf("first access after reset read BUILD %08h, PSLVERR %0d", value, slverr));

    env.configure();
    for (int ring = 0; ring < rings_used; ring++) begin
      env.firmware.setup_ring(ring, dring_size, cring_size);
    end
    fork
      env.firmware.poll();
    join_none
  endtask

  task body();
    if (reset_traffic != 0) reset_in_traffic();
    stream();
  endtask
endclass

// The corner cases of the requirements at the build's own sizes, in one stream
class msv_tb_test_corners extends msv_tb_test;
  function new(msv_tb_env env);
    super.new(env);
    use_interrupts = 1;
  endfunction

  function int next_power_of_two(int value);
    int result = 1;
    while (result < value) result *= 2;
    return result;
  endfunction

  function msv_tb_job corner_job(int m, int k, int t, msv_tb_channel_e channel);
    msv_tb_job job;
    job = env.fixed_job(m, k, t, $urandom_range(1, 31), 4'hf, 0, channel, $urandom_range(0, 1));
    return job;
  endfunction

  task body();
    msv_tb_job jobs[$];
    int k_values[$];
    int k;
    int period;
    k_values = '{1, 2, 3, msv_pkg::K_MAX};
    k_values.push_back($urandom_range(4, msv_pkg::K_MAX));

    foreach (k_values[i]) begin
      k = k_values[i];

      // Equal-norm orthogonal columns, so whole merges deflate
      period = next_power_of_two(k);
      jobs.push_back(corner_job(period * $urandom_range(1, msv_pkg::M_MAX / period), k, k,
                                CHANNEL_ORTHOGONAL));

      // Zero singular values, truncated before the inverse
      jobs.push_back(corner_job($urandom_range(k, msv_pkg::M_MAX), k, k, CHANNEL_ZERO_LAST_COLUMN));
      jobs.push_back(corner_job($urandom_range(k, msv_pkg::M_MAX), k, k, CHANNEL_RANK_DEFICIENT));
      jobs.push_back(corner_job($urandom_range(k, msv_pkg::M_MAX), k, $urandom_range(1, k),
                                CHANNEL_ZERO));

      // Columns of -32768 and full-scale samples
      jobs.push_back(corner_job($urandom_range(k, msv_pkg::M_MAX), k, $urandom_range(1, k),
                                CHANNEL_MIN_COLUMNS));
      jobs.push_back(corner_job($urandom_range(k, msv_pkg::M_MAX), k, $urandom_range(1, k),
                                CHANNEL_SATURATED));
    end
    run_stream(jobs, 60_000);

    // M<K at the largest K and at a random one, in order with a valid job
    jobs.delete();
    begin
      msv_tb_job job;
      k = msv_pkg::K_MAX;
      job = env.fixed_job(k, k, 1, 4, 4'hf);
      job.m = (k > 1) ? k - 1 : 0;
      job.expect_outcome(OUTCOME_PARAM_ERROR);
      env.set_release(job, env.now() + env.earliest_lead());
      jobs.push_back(job);
      k = $urandom_range(2, msv_pkg::K_MAX);
      job = env.fixed_job(k, k, 1, 4, 4'hf);
      job.m = $urandom_range(1, k - 1);
      job.expect_outcome(OUTCOME_PARAM_ERROR);
      env.set_release(job, env.now() + env.earliest_lead() + 100);
      jobs.push_back(job);
      job = env.fixed_job(msv_pkg::K_MAX, msv_pkg::K_MAX, 1, 4, 4'hf);
      jobs.push_back(job);
      begin
        msv_tb_job valid[$];
        valid.push_back(job);
        env.schedule.clear();
        place_earliest(valid, env.now() + env.earliest_lead() + 3000);
      end
    end
    env.firmware.post(jobs);
    env.wait_records(60_000);
  endtask
endclass

// Block-scaled int16 U against the model: random columns, all-zero columns, odd M, and
// columns whose largest part saturates at 32767
class msv_tb_test_u_int16 extends msv_tb_test;
  function new(msv_tb_env env);
    super.new(env);
    use_interrupts = 1;
  endfunction

  function msv_tb_job int16_job(int m, int k, int t, msv_tb_channel_e channel);
    msv_tb_job job;
    job = new();
    job.m = m;
    job.k = k;
    job.t = t;
    job.iters = $urandom_range(1, 31);
    job.out_mask = 4'b0100 | 4'($urandom_range(0, 15));
    job.u_int16 = 1;
    job.stride_extra_beats = $urandom_range(0, 2);
    job.ring = 0;
    job.tag = env.next_tag++;
    env.firmware.place(job);
    job.make_channel(channel);
    return job;
  endfunction

  function int odd_m(int k);
    int m;
    m = $urandom_range(k, msv_pkg::M_MAX);
    if (m % 2 == 0) m = (m + 1 <= msv_pkg::M_MAX) ? m + 1 : m - 1;
    return (m < k) ? k : m;
  endfunction

  task body();
    msv_tb_job jobs[$];
    int k;
    int positive_before;
    int zero_before;
    positive_before = msv_tb_report::cover_hits.exists("u_int16_positive_full_scale") ?
        msv_tb_report::cover_hits["u_int16_positive_full_scale"] : 0;
    zero_before = msv_tb_report::cover_hits.exists("u_int16_zero_column") ?
        msv_tb_report::cover_hits["u_int16_zero_column"] : 0;

    // Random channels over the range, the largest K and M included
    jobs.push_back(int16_job(msv_pkg::M_MAX, msv_pkg::K_MAX, msv_pkg::K_MAX, CHANNEL_RANDOM));
    jobs.push_back(int16_job(1, 1, 1, CHANNEL_RANDOM));
    for (int i = 0; i < 3; i++) begin
      k = $urandom_range(1, msv_pkg::K_MAX);
      jobs.push_back(int16_job(odd_m(k), k, $urandom_range(1, k), CHANNEL_RANDOM));
    end

    // All-zero columns: a zero channel and a zero last column kept in T
    k = $urandom_range(1, msv_pkg::K_MAX);
    jobs.push_back(int16_job($urandom_range(k, msv_pkg::M_MAX), k, k, CHANNEL_ZERO));
    k = $urandom_range(2, msv_pkg::K_MAX);
    jobs.push_back(int16_job(odd_m(k), k, k, CHANNEL_ZERO_LAST_COLUMN));

    // Saturating scales, at one column and at the largest K
    jobs.push_back(int16_job($urandom_range(1, msv_pkg::M_MAX), 1, 1, CHANNEL_DOMINANT_ENTRY));
    k = msv_pkg::K_MAX;
    jobs.push_back(int16_job($urandom_range(k, msv_pkg::M_MAX), k, k, CHANNEL_DOMINANT_ENTRY));

    // Extreme samples
    k = $urandom_range(1, msv_pkg::K_MAX);
    jobs.push_back(int16_job($urandom_range(k, msv_pkg::M_MAX), k, $urandom_range(1, k),
                             CHANNEL_MIN_COLUMNS));
    k = $urandom_range(1, msv_pkg::K_MAX);
    jobs.push_back(int16_job($urandom_range(k, msv_pkg::M_MAX), k, $urandom_range(1, k),
                             CHANNEL_SMALL));
    run_stream(jobs, 60_000);

    msv_tb_report::check(
        msv_tb_report::cover_hits.exists("u_int16_positive_full_scale") &&
        msv_tb_report::cover_hits["u_int16_positive_full_scale"] > positive_before,
        "u_int16: no expected sample saturated at 32767, the test missed its case");
    msv_tb_report::check(
        msv_tb_report::cover_hits.exists("u_int16_zero_column") &&
        msv_tb_report::cover_hits["u_int16_zero_column"] > zero_before,
        "u_int16: no all-zero column was exported, the test missed its case");
  endtask
endclass

// Jobs of 31 and 1 iterations on the two D&C engines: the short one may not reach the back
// stage before the long one has left it
class msv_tb_test_mixed_iters extends msv_tb_test;
  function new(msv_tb_env env);
    super.new(env);
  endfunction

  task body();
    msv_tb_job long_job;
    msv_tb_job close_job;
    msv_tb_job short_job;
    msv_tb_job jobs[$];
    longint close_release;
    int m;
    int k;
    m = build_m(64);
    k = build_k(16);
    long_job = env.fixed_job(m, k, k, 31, 4'hf);
    jobs.push_back(long_job);
    place_earliest(jobs, env.now() + env.earliest_lead());

    // 2,500 cycles after the long job, rejected unless the admission rules allow it
    close_job = env.fixed_job(m, k, k, 1, 4'hf);
    close_release = longint'(long_job.release_time) + 2500;
    env.set_release(close_job, close_release);
    if (env.schedule.admissible(close_job, close_release)) begin
      env.schedule.admit(close_job, close_release);
    end else begin
      close_job.expect_outcome(OUTCOME_RELEASE_CONFLICT);
    end
    msv_tb_report::note($sformatf(
                        "mixed iters: release +2500 %s",
                        close_job.allowed_outcomes[OUTCOME_OK] ? "admissible" : "rejected"
                        ));
    jobs.push_back(close_job);

    // At its earliest release the short job starts the back stage after the long one left it
    short_job = env.fixed_job(m, k, k, 1, 4'hf);
    begin
      msv_tb_job later[$];
      later.push_back(short_job);
      place_earliest(later, close_release + 1);
    end
    msv_tb_report::check(
        short_job.release_time + msv_tb_schedule::stage_offset(short_job, 4) >=
            long_job.release_time + msv_tb_schedule::stage_offset(long_job, 5), $sformatf(
        "mixed iters: the short job's back stage at %0d, the long job's ends at %0d",
        short_job.release_time + msv_tb_schedule::stage_offset(short_job, 4),
        long_job.release_time + msv_tb_schedule::stage_offset(long_job, 5)));
    jobs.push_back(short_job);
    env.firmware.post(jobs);
    env.wait_records(last_finish(jobs) - env.now() + 40_000);
  endtask
endclass
