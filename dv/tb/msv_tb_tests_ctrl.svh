// Control-plane tests: stopped exports, drain allowances, job slots and request order

// Helpers shared by the control-plane tests
class msv_tb_ctrl_test extends msv_tb_test;
  // Write bursts seen on AW, by timebase and address. AWREADY is held high, so every sampled
  // AWVALID is a handshake.
  longint unsigned aw_timebase[$];
  longint unsigned aw_addr[$];
  bit aw_watch;

  function new(msv_tb_env env);
    super.new(env);
  endfunction

  function longint unsigned page(longint unsigned size);
    return env.firmware.allocate(size, 4096);
  endfunction

  static function int bank_of(int kind);
    return (kind == 0) ? 0 : (kind == 3) ? 2 : 1;
  endfunction

  static function longint producer_finish(msv_tb_job job, int bank);
    int stage;
    stage = msv_tb_schedule::producer_stage(bank);
    return longint'(job.release_time) + msv_tb_schedule::stage_offset(job, stage) +
        msv_tb_schedule::stage_latency(job, stage);
  endfunction

  function longint reservation_end(msv_tb_job job, int bank);
    return producer_finish(job, bank) + env.schedule.admitted_drain_bound(job, bank);
  endfunction

  // Latest write response of one bank of a job, in timebase and in memory cycles
  function bit bank_response(msv_tb_job job, int bank, output longint unsigned timebase,
                             output longint unsigned cycle, output int count);
    bit any = 0;
    timebase = 0;
    cycle = 0;
    count = 0;
    for (int kind = 0; kind < 4; kind++) begin
      int key;
      if (bank_of(kind) != bank || !job.out_mask[msv_tb_scoreboard::export_bit(kind)]) continue;
      key = msv_tb_scoreboard::owner_key(job, kind);
      if (!env.memory.owner_b_count.exists(key)) continue;
      any = 1;
      count += env.memory.owner_b_count[key];
      if (env.memory.owner_last_b_cycle[key] >= cycle) begin
        cycle = env.memory.owner_last_b_cycle[key];
        timebase = env.memory.owner_last_b_timebase[key];
      end
    end
    return any;
  endfunction

  task watch_aw();
    aw_watch = 1;
    fork
      forever begin
        @(env.axi_vif.cb);
        if (aw_watch && env.axi_vif.cb.awvalid === 1'b1) begin
          aw_timebase.push_back(env.sys.cb.timebase_seen);
          aw_addr.push_back(env.axi_vif.cb.awaddr);
        end
      end
    join_none
  endtask

  // Export bank of a burst address for the job, -1 when it is none of its exports
  static function int export_at(msv_tb_job job, longint unsigned addr);
    if (job.out_mask[OUT_GRAM] && addr >= job.gram_addr &&
        addr < job.gram_addr + 32 * longint'(job.gram_beats()))
      return 0;
    if ((job.out_mask[OUT_SIGMA] || job.out_mask[OUT_V]) && addr >= job.sv_addr &&
        addr < job.sv_addr + 256 + 32 * longint'(job.k_quads() * job.t))
      return 1;
    if (job.out_mask[OUT_U] && addr >= job.u_addr &&
        addr < job.u_addr + 32 + longint'(job.u_stride) * job.t)
      return 2;
    return -1;
  endfunction

  // First AW of the job's bank at or after a timebase, as an index into the log, or -1
  function int first_aw(msv_tb_job job, int bank, longint unsigned from);
    foreach (aw_addr[i]) begin
      if (aw_timebase[i] >= from && export_at(job, aw_addr[i]) == bank) return i;
    end
    return -1;
  endfunction
endclass

// A SIGMA and V export stopped at its reservation end F with five bursts still outstanding,
// then the next export of the same bank (two admissions later) from F. The old bursts answer
// 150 cycles after the new producer's finish, and the new export's own bursts answer 5 to 10
// cycles inside WRITE_ALLOW. The new export has the whole share from its request, so its
// single burst goes out at once and its response, queued behind the old ones, still comes
// within WRITE_ALLOW. It must complete without WRITE_OVERRUN. A bank that kept the stopped
// bursts in its share would hold the new burst until the first old response and push its
// end past its own reservation end.
class msv_tb_test_overrun_cascade extends msv_tb_ctrl_test;
  localparam int unsigned OLD_ANSWER = 150;

  function new(msv_tb_env env);
    super.new(env);
  endfunction

  task setup();
    env.memory.knobs.write_latency_min = 60_000;
    env.memory.knobs.write_latency_max = 60_000;
  endtask

  task body();
    msv_tb_job stopped;
    msv_tb_job spacer;
    msv_tb_job next;
    msv_tb_job jobs[$];
    longint stop_end;
    longint next_finish;
    longint next_end;
    longint unsigned response_timebase;
    longint unsigned response_cycle;
    int responses;
    int held;
    int bursts;
    string binding;

    stopped = env.fixed_job(16, build_k(8), build_k(8), 1, 4'b0011);
    stopped.sv_addr = page(256 + 32 * stopped.k_quads() * stopped.t);
    stopped.allowed_flags = 4'b0101;
    spacer = env.fixed_job(16, build_k(4), 1, 1, 4'b0000);
    next = env.fixed_job(16, build_k(8), 1, 1, 4'b0001);
    next.sv_addr = page(256);
    jobs.push_back(stopped);
    jobs.push_back(spacer);
    place_earliest(jobs, env.now() + env.earliest_lead() + 200);
    bursts = msv_tb_schedule::export_bursts(stopped, 1);
    msv_tb_report::check(bursts > 5, $sformatf("stopped export has %0d bursts, needs six or more",
                                               bursts));

    // The next export's producer starts at the stopped export's reservation end
    stop_end = reservation_end(stopped, 1);
    next.release_time = env.schedule.earliest_release(next, stop_end -
                                                      msv_tb_schedule::stage_offset(next, 4));
    binding = env.schedule.binding(next, longint'(next.release_time));
    msv_tb_report::check(longint'(next.release_time) + msv_tb_schedule::stage_offset(next, 4) ==
                         stop_end, $sformatf(
                         "next job's stage 4 starts %0d cycles after the stopped export's F (bound by%s)",
                         longint'(next.release_time) + msv_tb_schedule::stage_offset(next, 4) -
                         stop_end, binding));
    env.set_release(next, next.release_time);
    env.schedule.admit(next, next.release_time);
    jobs.push_back(next);
    next_finish = producer_finish(next, 1);
    next_end = reservation_end(next, 1);
    foreach (jobs[i]) msv_tb_report::note(jobs[i].describe());
    msv_tb_report::note($sformatf(
                        "stopped export F %0d, next producer finish %0d, next F %0d",
                        stop_end, next_finish, next_end));
    env.firmware.post(jobs);

    // Own answers of the next export, once the stopped export's bursts are out
    env.time_generator.wait_until(producer_finish(stopped, 1) + 300);
    env.memory.knobs.write_latency_min = env.write_allow - 11;
    env.memory.knobs.write_latency_max = env.write_allow - 6;

    // The old bursts answer 150 cycles after the next producer's finish
    env.time_generator.wait_until(next_finish);
    held = 0;
    foreach (env.memory.responses[i]) begin
      foreach (env.memory.responses[i].owners[j]) begin
        if (env.memory.responses[i].owners[j] / 8 == stopped.id) begin
          env.memory.responses[i].ready_cycle = env.memory.cycle + OLD_ANSWER + i;
          held++;
          break;
        end
      end
    end
    msv_tb_report::check(held == 5, $sformatf(
                         "%0d bursts of the stopped export outstanding at the next finish, expected its whole share of 5",
                         held));
    env.wait_records(next_end - env.now() + 20_000);

    // The stopped export ends at its last response, after F
    msv_tb_report::check(stopped.done && stopped.outcome == OUTCOME_OK &&
                         stopped.flags[FLAG_WRITE_OVERRUN], $sformatf(
                         "%s: outcome %0d flags %04b, expected WRITE_OVERRUN", stopped.describe(),
                         stopped.outcome, stopped.flags));
    if (bank_response(stopped, 1, response_timebase, response_cycle, responses)) begin
      msv_tb_report::check(responses == held && stopped.record[3] == response_timebase,
                           $sformatf("%s: %0d responses, wb_time %0d, last response at %0d",
                                     stopped.describe(), responses, stopped.record[3],
                                     response_timebase));
    end else begin
      msv_tb_report::fail($sformatf("%s: no write response", stopped.describe()));
    end

    // The next export has its own answers in time, so no overrun of its own
    msv_tb_report::check(next.done && next.outcome == OUTCOME_OK &&
                         next.flags == 4'b0000, $sformatf(
                         "%s: outcome %0d flags %04b, expected no flag: the stopped export's late bursts overran the next export of its bank",
                         next.describe(), next.outcome, next.flags));
    if (bank_response(next, 1, response_timebase, response_cycle, responses)) begin
      msv_tb_report::note($sformatf("next export answered at F - %0d, wb_time %0d",
                                    next_end - longint'(response_timebase), next.record[3]));
    end
  endtask
endclass

// WRITE_ALLOW at 448, 449, 1,000 and the largest value, each with a U export of 16 bursts
// (M = 128, T = 8, 4 KB-aligned columns, fewer where M_MAX is smaller) and memory that answers
// every write 0 to 5 cycles inside the allowance. The export must complete without
// WRITE_OVERRUN. Two small U jobs of two bursts then ask for the export's bank, the first one
// cycle before its reservation end F and the second at F, and only the second may be
// admitted. A U export of one burst could miss its bound by a cycle at L = WRITE_ALLOW, because
// it starts with a column. Above 448 the drain bound grows by WRITE_ALLOW - 448 for every five
// bursts after the first five, so F moves by 3 cycles at 449.
//
// The largest value cannot be answered inside its allowance in a simulation, so memory answers
// at once there, and the same-bank job comes 2,000 cycles after the export's producer finish.
// With six or more bursts its bound is above 2^33 cycles, and the same bound wrapped at 32 bits
// would be a few hundred cycles and admit that job.
class msv_tb_test_write_allow_edges extends msv_tb_ctrl_test;
  function new(msv_tb_env env);
    super.new(env);
  endfunction

  task setup();
    env.max_cycles = 600_000;
  endtask

  task set_allow(longint unsigned allow);
    env.apb.write(REG_WRITE_ALLOW, allow[31:0]);
    env.write_allow = int'(allow[31:0]);
    env.schedule.write_allow = allow[31:0];
  endtask

  function msv_tb_job u_job(int m, int t);
    msv_tb_job job;
    job = env.fixed_job(build_m(m), build_k(8), build_k(t), 1, 4'b0100);
    job.u_stride = 8 * job.m;
    job.u_addr = page(longint'(job.u_stride) * job.t);
    return job;
  endfunction

  task round(longint unsigned allow);
    msv_tb_job exporter;
    msv_tb_job spacer;
    msv_tb_job early;
    msv_tb_job late;
    msv_tb_job jobs[$];
    longint release_time;
    longint stop_end;
    string binding;
    string name;
    int bursts;
    bit [31:0] value;
    bit unanswerable;

    unanswerable = allow > 100_000;
    name = $sformatf("WRITE_ALLOW %0d", allow);
    set_allow(allow);
    env.apb.read(REG_WRITE_ALLOW, value);
    msv_tb_report::check(value == allow[31:0], $sformatf("%s: read back %0d", name, value));
    if (unanswerable) begin
      env.memory.knobs.write_latency_min = 1;
      env.memory.knobs.write_latency_max = 4;
    end else begin
      env.memory.knobs.write_latency_min = int'(allow) - 6;
      env.memory.knobs.write_latency_max = int'(allow) - 1;
    end
    env.memory.write_response_latency_max = 0;

    exporter = u_job(128, 8);
    spacer = env.fixed_job(16, build_k(4), 1, 1, 4'b0000);
    jobs.push_back(exporter);
    jobs.push_back(spacer);
    place_earliest(jobs, env.now() + env.earliest_lead() + 200);
    bursts = msv_tb_schedule::export_bursts(exporter, 2);
    stop_end = reservation_end(exporter, 2);
    msv_tb_report::note($sformatf("%s: %s, %0d bursts, drain bound %0d, F %0d", name,
                                  exporter.describe(), bursts,
                                  env.schedule.admitted_drain_bound(exporter, 2), stop_end));
    msv_tb_report::check(bursts > 5, $sformatf("%s: %0d U bursts, expected six or more", name,
                                               bursts));

    early = u_job(16, 2);
    if (unanswerable) begin
      msv_tb_schedule state;
      state = env.schedule.copy();
      state.bank_free[2][state.admitted%2] = 0;
      release_time = state.earliest_release(early, producer_finish(exporter, 2) + 2000 -
                                            msv_tb_schedule::stage_offset(early, 5));
      msv_tb_report::check(!env.schedule.admissible(early, release_time), $sformatf(
                           "%s: the testbench schedule admits the same-bank job at %0d", name,
                           release_time));
      env.set_release(early, release_time);
      early.expect_outcome(OUTCOME_RELEASE_CONFLICT);
      jobs.push_back(early);
    end else begin
      late = u_job(16, 2);
      release_time = env.schedule.earliest_release(late, 0);
      binding = env.schedule.binding(late, release_time);
      msv_tb_report::check(release_time + msv_tb_schedule::stage_offset(late, 5) == stop_end &&
                           binding == $sformatf(" export 2 bank %0d", env.schedule.admitted % 2),
                           $sformatf("%s: same-bank job at %0d bound by%s", name, release_time,
                                     binding));
      env.set_release(early, release_time - 1);
      early.expect_outcome(OUTCOME_RELEASE_CONFLICT);
      env.set_release(late, release_time);
      env.schedule.admit(late, release_time);
      jobs.push_back(early);
      jobs.push_back(late);
    end
    env.firmware.post(jobs);
    env.wait_records(last_finish(jobs) - env.now() + (unanswerable ? 20_000 : 3 * allow + 20_000));

    msv_tb_report::check(exporter.done && exporter.outcome == OUTCOME_OK &&
                         exporter.flags == 4'b0000, $sformatf(
                         "%s: %s outcome %0d flags %04b, expected a complete export", name,
                         exporter.describe(), exporter.outcome, exporter.flags));
    if (!unanswerable) begin
      msv_tb_report::check(env.memory.write_response_latency_max <= allow &&
                           env.memory.write_response_latency_max + 5 >= allow, $sformatf(
                           "%s: longest write response latency %0d, expected within 5 below", name,
                           env.memory.write_response_latency_max));
      msv_tb_report::check(late.done && late.outcome == OUTCOME_OK, $sformatf(
                           "%s: job at the reservation end F, outcome %0d", name, late.outcome));
    end
    msv_tb_report::check(early.done && early.outcome == OUTCOME_RELEASE_CONFLICT, $sformatf(
                         "%s: job inside the reservation, outcome %0d, expected RELEASE_CONFLICT",
                         name, early.outcome));
  endtask

  task body();
    round(448);
    round(449);
    round(1000);
    round(64'hffff_ffff);
  endtask
endclass

// A backward timebase jump while the U export of a job drains, 40 cycles after the finish or
// five cycles after the last SIGMA and V response, whichever is later. wb_time is the timebase in the cycle of the last export end, the U
// export's last write response, so it lies below finish_time and below the timebase at which
// SIGMA and V ended. The deadline falls 100 cycles after the finish, before the U end in
// cycles, but DEADLINE_MISS compares the timebase values, so the job is on time.
class msv_tb_test_jump_wb_time extends msv_tb_ctrl_test;
  localparam longint signed BACKWARD = -5000;

  function new(msv_tb_env env);
    super.new(env);
  endfunction

  task setup();
    env.memory.knobs.write_latency_min = 150;
    env.memory.knobs.write_latency_max = 160;
    env.check_counters = 0;
  endtask

  task body();
    msv_tb_job job;
    msv_tb_job jobs[$];
    longint unsigned finish;
    longint unsigned expected_finish;
    longint unsigned jump_after;
    longint unsigned jump_cycle;
    longint unsigned sv_timebase;
    longint unsigned sv_cycle;
    longint unsigned u_timebase;
    longint unsigned u_cycle;
    int sv_count;
    int u_count;

    job = env.fixed_job(build_m(64), build_k(8), build_k(8), 1, 4'b0111);
    job.sv_addr = page(256 + 32 * job.k_quads() * job.t);
    job.u_stride = 8 * job.m;
    job.u_addr = page(longint'(job.u_stride) * job.t);
    job.allowed_flags = 4'b1001;
    jobs.push_back(job);
    place_earliest(jobs, env.now() + env.earliest_lead() + 200);
    finish = job.release_time + msv_tb_schedule::total_latency(job);
    job.deadline = int'(finish + 100 - job.release_time);
    env.firmware.post(jobs);

    // The jump after the finish and after the last SIGMA and V response
    sv_count = 0;
    while (sv_count < msv_tb_schedule::export_bursts(job, 1) && env.now() < finish + 20_000) begin
      @(env.sys.cb);
      void'(bank_response(job, 1, sv_timebase, sv_cycle, sv_count));
    end
    jump_after = (env.now() + 5 > finish + 40) ? env.now() + 5 : finish + 40;
    env.time_generator.schedule_jump(jump_after, BACKWARD);
    while (env.time_generator.jump_armed) @(env.sys.cb);
    jump_cycle = env.memory.cycle;
    expected_finish = (jump_after < finish) ? finish + BACKWARD : finish;
    env.wait_records(40_000);

    void'(bank_response(job, 2, u_timebase, u_cycle, u_count));
    msv_tb_report::note($sformatf(
                        "%s: finish %0d, SIGMA and V ended at %0d (cycle %0d), jump after %0d in cycle %0d, U ended at %0d (cycle %0d)",
                        job.describe(), finish, sv_timebase, sv_cycle, jump_after, jump_cycle,
                        u_timebase, u_cycle));
    msv_tb_report::check(sv_count == msv_tb_schedule::export_bursts(job, 1) &&
                         u_count == msv_tb_schedule::export_bursts(job, 2) && u_cycle > jump_cycle,
                         "the exports did not end on both sides of the jump");
    msv_tb_report::check(job.done && job.outcome == OUTCOME_OK && job.flags == 4'b1000, $sformatf(
                         "%s: outcome %0d flags %04b, expected TIMEBASE_JUMP alone",
                         job.describe(), job.outcome, job.flags));
    msv_tb_report::check(job.record[2] == expected_finish, $sformatf(
                         "finish_time %0d, expected %0d", job.record[2], expected_finish));
    msv_tb_report::check(job.record[3] == u_timebase && u_timebase < sv_timebase &&
                         u_timebase < job.record[2], $sformatf(
                         "wb_time %0d, expected the timebase %0d of the U export's end, below SIGMA and V's end %0d and finish_time",
                         job.record[3], u_timebase, sv_timebase));
  endtask
endclass

// The in-flight window of TIMEBASE_JUMP. A jump that lands on the release cycle stops the
// start, and the job retires with outcome TIMEBASE_JUMP. A jump in the cycle after the start
// flags the job, whose finish_time moves by the jump. A job with no export that has finished
// while an older job's U export still drains has no record yet, so it is flagged, and an
// older job whose record was formed before the jump is not.
class msv_tb_test_inflight_jump extends msv_tb_ctrl_test;
  function new(msv_tb_env env);
    super.new(env);
  endfunction

  task setup();
    env.check_counters = 0;
  endtask

  function msv_tb_job small_job();
    return env.fixed_job(16, build_k(4), 1, 1, 4'b0000);
  endfunction

  task release_cycle_jump();
    msv_tb_job job;
    msv_tb_job jobs[$];
    job = small_job();
    job.expect_outcome(OUTCOME_TIMEBASE_JUMP);
    jobs.push_back(job);
    place_earliest(jobs, env.now() + env.earliest_lead() + 200);
    env.time_generator.schedule_jump(job.release_time - 100, 99);
    env.firmware.post(jobs);
    env.wait_records(job.release_time - env.now() + 20_000);
    msv_tb_report::check(job.done && job.outcome == OUTCOME_TIMEBASE_JUMP, $sformatf(
                         "jump onto the release cycle: %s outcome %0d, expected TIMEBASE_JUMP",
                         job.describe(), job.outcome));
  endtask

  task first_cycle_jump();
    msv_tb_job job;
    msv_tb_job jobs[$];
    longint unsigned finish;
    job = small_job();
    job.allowed_flags = 4'b1001;
    jobs.push_back(job);
    place_earliest(jobs, env.now() + env.earliest_lead() + 200);
    env.time_generator.schedule_jump(job.release_time, 3000);
    env.firmware.post(jobs);
    env.wait_records(job.release_time - env.now() + 20_000);
    finish = job.release_time + msv_tb_schedule::total_latency(job) + 3000;
    msv_tb_report::check(job.done && job.outcome == OUTCOME_OK && job.flags == 4'b1000 &&
                         job.record[1] == job.release_time && job.record[2] == finish, $sformatf(
                         "jump in the cycle after the start: %s outcome %0d flags %04b start %0d finish %0d, expected TIMEBASE_JUMP, start %0d, finish %0d",
                         job.describe(), job.outcome, job.flags, job.record[1], job.record[2],
                         job.release_time, finish));
  endtask

  task record_wait_jump();
    msv_tb_job older;
    msv_tb_job draining;
    msv_tb_job waiting;
    msv_tb_job jobs[$];
    longint unsigned jump_point;
    longint unsigned jump_cycle;
    longint unsigned u_timebase;
    longint unsigned u_cycle;
    longint unsigned waiting_finish;
    int u_count;
    int records_before;

    older = small_job();
    draining = env.fixed_job(build_m(128), build_k(8), build_k(8), 1, 4'b0100);
    draining.u_stride = 8 * draining.m;
    draining.u_addr = page(longint'(draining.u_stride) * draining.t);
    draining.allowed_flags = 4'b1001;
    waiting = small_job();
    waiting.allowed_flags = 4'b1001;
    jobs = '{older, draining, waiting};
    place_earliest(jobs, env.now() + env.earliest_lead() + 200);
    waiting_finish = waiting.release_time + msv_tb_schedule::total_latency(waiting);
    jump_point = waiting_finish + 20;
    records_before = env.memory.owner_b_count.exists(1_000_000) ?
        -env.memory.owner_b_count[1_000_000] : 0;
    env.memory.knobs.write_latency_min = env.write_allow - 25;
    env.memory.knobs.write_latency_max = env.write_allow - 20;
    env.time_generator.schedule_jump(jump_point, 2000);
    env.firmware.post(jobs);

    env.time_generator.wait_until(jump_point);
    jump_cycle = env.memory.cycle + 1;
    if (env.memory.owner_b_count.exists(1_000_000))
      records_before += env.memory.owner_b_count[1_000_000];
    env.wait_records(40_000);
    env.memory.knobs.write_latency_min = 1;
    env.memory.knobs.write_latency_max = 4;

    void'(bank_response(draining, 2, u_timebase, u_cycle, u_count));
    msv_tb_report::check(records_before >= 1 && u_cycle > jump_cycle, $sformatf(
                         "record wait: %0d records before the jump, U export ended in cycle %0d, jump in %0d",
                         records_before, u_cycle, jump_cycle));
    msv_tb_report::check(older.done && older.outcome == OUTCOME_OK && older.flags == 4'b0000,
                         $sformatf("record wait: %s with its record before the jump, flags %04b",
                                   older.describe(), older.flags));
    msv_tb_report::check(draining.done && draining.outcome == OUTCOME_OK &&
                         draining.flags == 4'b1000, $sformatf(
                         "record wait: %s draining at the jump, flags %04b, expected TIMEBASE_JUMP",
                         draining.describe(), draining.flags));
    msv_tb_report::check(waiting.done && waiting.outcome == OUTCOME_OK &&
                         waiting.flags == 4'b1000 && waiting.record[2] == waiting_finish &&
                         waiting.record[3] == waiting_finish, $sformatf(
                         "record wait: %s finished before the jump, record behind an older one, flags %04b finish %0d wb %0d, expected TIMEBASE_JUMP and %0d",
                         waiting.describe(), waiting.flags, waiting.record[2], waiting.record[3],
                         waiting_finish));
  endtask

  task body();
    release_cycle_jump();
    first_cycle_jump();
    record_wait_jump();
  endtask
endclass

// More descriptors than job slots on four rings. Ring 3 takes seven jobs without exports and
// ring 1 a job H, so the eight slots are full. Rings 0 and 2 then get one job each, W with a
// release 10 cycles before H and Z well after it. W waits for a slot, so it is not a head and
// H is admitted first. W is fetched only after the first ring 3 record has been written, and
// is then checked against H and rejected. Z gets the slot of the second ring 3 record, because
// W keeps its own until its record, which follows H's, and Z is admitted. Every release is
// placed here from the schedule, and the slot frees from the record write responses.
class msv_tb_test_slot_wait extends msv_tb_ctrl_test;
  longint unsigned record_cycles[int][$];
  longint unsigned read_cycle[longint unsigned];

  function new(msv_tb_env env);
    super.new(env);
    rings_used = 4;
  endfunction

  // Record write responses by ring, and the first read of the given descriptor slots
  task watch(longint unsigned slots[$]);
    fork
      forever begin
        @(env.sys.cb);
        for (int ring = 0; ring < 4; ring++) begin
          int count;
          count = env.memory.owner_b_count.exists(1_000_000 + ring) ?
              env.memory.owner_b_count[1_000_000+ring] : 0;
          if (!record_cycles.exists(ring)) record_cycles[ring] = {};
          while (record_cycles[ring].size() < count) record_cycles[ring].push_back(env.memory.cycle);
        end
        foreach (slots[i]) begin
          if (read_cycle.exists(slots[i])) continue;
          if (env.memory.current_read != null && env.memory.current_read.addr == slots[i])
            read_cycle[slots[i]] = env.memory.cycle;
          foreach (env.memory.pending_reads[j]) begin
            if (env.memory.pending_reads[j].addr == slots[i]) read_cycle[slots[i]] = env.memory.cycle;
          end
        end
      end
    join_none
  endtask

  function longint unsigned slot_addr(int ring);
    return env.firmware.rings[ring].dring_base + 64 * env.firmware.rings[ring].dring_tail;
  endfunction

  task body();
    msv_tb_job fillers[$];
    msv_tb_job head;
    msv_tb_job waiter;
    msv_tb_job later;
    msv_tb_job pair[$];
    longint unsigned slots[$];
    longint unsigned first_finish;
    longint unsigned second_finish;
    longint release_time;
    longint head_check;
    longint unsigned waiter_slot;
    longint unsigned later_slot;

    for (int i = 0; i < msv_pkg::JOB_SLOTS - 1; i++) begin
      fillers.push_back(env.fixed_job(16, build_k(4), 1, 1, 4'b0000, 3));
    end
    head = env.fixed_job(16, build_k(4), 1, 1, 4'b0000, 1);
    waiter = env.fixed_job(16, build_k(4), 1, 1, 4'b0000, 0);
    later = env.fixed_job(16, build_k(4), 1, 1, 4'b0000, 2);
    waiter_slot = slot_addr(0);
    later_slot = slot_addr(2);
    slots = '{waiter_slot, later_slot};
    watch(slots);

    // Fillers, then H once they are admitted
    place_earliest(fillers, env.now() + env.earliest_lead() + 300);
    first_finish = fillers[0].release_time + msv_tb_schedule::total_latency(fillers[0]);
    second_finish = fillers[1].release_time + msv_tb_schedule::total_latency(fillers[1]);
    env.firmware.post(fillers);
    repeat (800) @(env.sys.cb);

    release_time = env.schedule.earliest_release(waiter, first_finish + 2500);
    env.set_release(waiter, release_time);
    release_time = env.schedule.earliest_release(head, release_time + 10);
    msv_tb_report::check(release_time == waiter.release_time + 10, $sformatf(
                         "H at %0d, 10 cycles after W at %0d expected", release_time,
                         waiter.release_time));
    env.set_release(head, release_time);
    env.schedule.admit(head, release_time);
    msv_tb_report::check(!env.schedule.admissible(waiter, waiter.release_time),
                         "W would be admissible after H, the test misses its case");
    waiter.expect_outcome(OUTCOME_RELEASE_CONFLICT);
    release_time = env.schedule.earliest_release(later, second_finish + 2500);
    env.set_release(later, release_time);
    env.schedule.admit(later, release_time);
    head_check = longint'(head.release_time) - longint'(env.admit_window) + 10;
    if (head_check < longint'(env.now()) + 200) head_check = longint'(env.now()) + 200;
    msv_tb_report::check(head_check < longint'(first_finish), $sformatf(
                         "H is checked by %0d, not before the first slot frees at %0d",
                         head_check, first_finish));
    env.firmware.post_one(head);
    repeat (200) @(env.sys.cb);

    msv_tb_report::check(record_cycles[3].size() == 0 && env.now() + 100 < first_finish,
                         "a ring 3 record came before W was posted, the test misses its case");
    pair = '{waiter, later};
    env.firmware.post(pair);
    env.wait_records(later.release_time - env.now() + 20_000);

    // Fetches against the records that freed their slots
    msv_tb_report::check(read_cycle.exists(waiter_slot) && record_cycles[3].size() >= 2 &&
                         read_cycle[waiter_slot] > record_cycles[3][0] &&
                         read_cycle[waiter_slot] <= record_cycles[3][1], $sformatf(
                         "W read in cycle %0d, expected after the first ring 3 record (cycle %0d) and by the second",
                         read_cycle.exists(waiter_slot) ? read_cycle[waiter_slot] : 0,
                         (record_cycles[3].size() > 0) ? record_cycles[3][0] : 0));
    msv_tb_report::check(read_cycle.exists(later_slot) && record_cycles[3].size() >= 2 &&
                         read_cycle[later_slot] > record_cycles[3][1], $sformatf(
                         "Z read in cycle %0d, expected after the second ring 3 record (cycle %0d)",
                         read_cycle.exists(later_slot) ? read_cycle[later_slot] : 0,
                         (record_cycles[3].size() > 1) ? record_cycles[3][1] : 0));

    // Outcomes and the record order over the rings
    foreach (fillers[i]) begin
      msv_tb_report::check(fillers[i].done && fillers[i].outcome == OUTCOME_OK, $sformatf(
                           "filler %0d outcome %0d", i, fillers[i].outcome));
    end
    msv_tb_report::check(head.done && head.outcome == OUTCOME_OK, $sformatf(
                         "H outcome %0d, expected OK", head.outcome));
    msv_tb_report::check(waiter.done && waiter.outcome == OUTCOME_RELEASE_CONFLICT, $sformatf(
                         "W outcome %0d, expected RELEASE_CONFLICT behind H", waiter.outcome));
    msv_tb_report::check(later.done && later.outcome == OUTCOME_OK, $sformatf(
                         "Z outcome %0d, expected OK", later.outcome));
    msv_tb_report::check(record_cycles[1].size() == 1 && record_cycles[0].size() == 1 &&
                         record_cycles[2].size() == 1 &&
                         record_cycles[1][0] < record_cycles[0][0] &&
                         record_cycles[0][0] < record_cycles[2][0],
                         "records of H, W and Z not in the order H, W, Z");
  endtask
endclass

// Request slots of exports whose producers finish in one cycle or one cycle apart. A lone U
// and a lone Gram export give the cycles from the producer's finish to the first AW on an
// idle port. A U export in FP32 starts with a column and joins one cycle later than Gram, and
// the specification gives the request and the join but not the cycle of the AW, so each kind
// is measured on its own and the pairs are held against it. With one-burst exports:
//   U at t, Gram at t + 1: U is requested in t + 2 and Gram in t + 3, so they join in t + 3
//   and t + 4, and the first of their AWs must come as early as a lone export's. A lone U
//   export and a lone Gram export send their first AW equally late after their finishes.
//   Gram at t, U at t + 1: Gram goes first at its lone delay, U is requested in t + 4 and
//   goes out at least one cycle later than alone.
//   Both at t: Gram goes first, U is requested two cycles later.
class msv_tb_test_request_order extends msv_tb_ctrl_test;
  function new(msv_tb_env env);
    super.new(env);
  endfunction

  function msv_tb_job u_job();
    msv_tb_job job;
    job = env.fixed_job(32, build_k(4), 1, 1, 4'b0100);
    job.u_stride = 256;
    job.u_addr = page(256);
    return job;
  endfunction

  function msv_tb_job gram_job();
    msv_tb_job job;
    job = env.fixed_job(16, 2, 1, 1, 4'b1000);
    job.gram_addr = page(32);
    return job;
  endfunction

  // Cycles from the producer's finish to the export's first AW
  function longint delay_of(msv_tb_job job, int bank);
    int index;
    index = first_aw(job, bank, producer_finish(job, bank));
    if (index < 0) return -1;
    return longint'(aw_timebase[index]) - producer_finish(job, bank);
  endfunction

  task lone(msv_tb_job job, int bank, output longint delay);
    msv_tb_job jobs[$];
    jobs.push_back(job);
    place_earliest(jobs, env.now() + env.earliest_lead() + 200);
    env.firmware.post(jobs);
    env.wait_records(last_finish(jobs) - env.now() + 20_000);
    delay = delay_of(job, bank);
    msv_tb_report::note($sformatf("lone %s export: first AW %0d cycles after the finish",
                                  (bank == 0) ? "Gram" : "U", delay));
  endtask

  // The Gram job's stage 1 finishes offset cycles after the U job's stage 5
  task pair(int offset, longint u_lone, longint gram_lone);
    msv_tb_job u;
    msv_tb_job gram;
    msv_tb_job jobs[$];
    longint release_time;
    longint u_delay;
    longint gram_delay;
    int u_index;
    int gram_index;
    string name;
    u = u_job();
    gram = gram_job();
    jobs.push_back(u);
    place_earliest(jobs, env.now() + env.earliest_lead() + 200);
    release_time = producer_finish(u, 2) + longint'(offset) -
        longint'(msv_tb_schedule::stage_latency(gram, 1));
    msv_tb_report::check(env.schedule.admissible(gram, release_time), $sformatf(
                         "Gram job not admissible at %0d (earliest %0d)", release_time,
                         env.schedule.earliest_release(gram, release_time)));
    env.set_release(gram, release_time);
    env.schedule.admit(gram, release_time);
    jobs.push_back(gram);
    env.firmware.post(jobs);
    env.wait_records(last_finish(jobs) - env.now() + 20_000);

    name = (offset > 0) ? "U at t, Gram at t + 1" : (offset < 0) ? "Gram at t - 1, U at t" :
        "U and Gram at t";
    u_index = first_aw(u, 2, producer_finish(u, 2));
    gram_index = first_aw(gram, 0, producer_finish(gram, 0));
    u_delay = delay_of(u, 2);
    gram_delay = delay_of(gram, 0);
    msv_tb_report::note($sformatf("%s: first AW of U %0d and of Gram %0d cycles after each finish",
                                  name, u_delay, gram_delay));
    msv_tb_report::check(u_index >= 0 && gram_index >= 0, $sformatf("%s: an export without AW",
                                                                    name));
    if (u_index < 0 || gram_index < 0) return;
    if (offset > 0) begin
      msv_tb_report::check((u_index < gram_index) ? u_delay == u_lone :
                           gram_delay == gram_lone, $sformatf(
                           "%s: first AW %0d cycles after its finish, a lone export of its kind %0d",
                           name, (u_index < gram_index) ? u_delay : gram_delay,
                           (u_index < gram_index) ? u_lone : gram_lone));
      msv_tb_report::check(u_lone == gram_lone, $sformatf(
                           "%s: lone U %0d and Gram %0d cycles, though every export joins in the cycle after its request is taken",
                           name, u_lone, gram_lone));
    end else begin
      msv_tb_report::check(gram_index < u_index && gram_delay == gram_lone, $sformatf(
                           "%s: Gram first with a lone Gram export's %0d cycles expected, Gram %s U, Gram after %0d",
                           name, gram_lone, (gram_index < u_index) ? "before" : "after",
                           gram_delay));
      msv_tb_report::check(u_delay >= u_lone + ((offset < 0) ? 1 : 2), $sformatf(
                           "%s: U's first AW %0d cycles after its finish, a lone U export needs %0d and U is requested %0d cycles later",
                           name, u_delay, u_lone, (offset < 0) ? 1 : 2));
    end
  endtask

  task body();
    longint u_lone;
    longint gram_lone;
    watch_aw();
    lone(u_job(), 2, u_lone);
    lone(gram_job(), 0, gram_lone);
    msv_tb_report::check(u_lone > 0 && gram_lone > 0, "a lone export without AW");
    pair(1, u_lone, gram_lone);
    pair(-1, u_lone, gram_lone);
    pair(0, u_lone, gram_lone);
  endtask
endclass

function automatic msv_tb_test create_ctrl_test(string name, msv_tb_env env);
  msv_tb_test_overrun_cascade overrun_cascade;
  msv_tb_test_write_allow_edges write_allow_edges;
  msv_tb_test_jump_wb_time jump_wb_time;
  msv_tb_test_inflight_jump inflight_jump;
  msv_tb_test_slot_wait slot_wait;
  msv_tb_test_request_order request_order;
  case (name)
    "overrun_cascade": begin
      overrun_cascade = new(env);
      return overrun_cascade;
    end
    "write_allow_edges": begin
      write_allow_edges = new(env);
      return write_allow_edges;
    end
    "jump_wb_time": begin
      jump_wb_time = new(env);
      return jump_wb_time;
    end
    "inflight_jump": begin
      inflight_jump = new(env);
      return inflight_jump;
    end
    "slot_wait": begin
      slot_wait = new(env);
      return slot_wait;
    end
    "request_order": begin
      request_order = new(env);
      return request_order;
    end
    default: return null;
  endcase
endfunction
