// Export drain bound tests: write-port contention, 4 KB cuts, and the end of a stopped export

// One export that holds the write port, from the cycle its producer finishes
class msv_tb_drain_writer;
  string name;
  longint ready;
  int sizes[$];
endclass

// Design review R2-2 and R2-3: an export of short segments or with a 4 KB cut, while a
// long U export of another job holds 16-beat bursts ready. Memory answers every write
// within WRITE_ALLOW and takes one write beat a cycle, so the drain bound must hold and
// every export must complete without WRITE_OVERRUN.
//
// The writer's U export becomes ready no later than the victim's producer finish Tv, and
// the port serves ready exports round-robin, so each writer burst still waiting at Tv is
// sent between two victim bursts until the victim's N bursts are out. The victim's last
// beat is then no earlier than Tv + W - 1, with W the victim's beats plus those writer
// bursts, and its response no earlier than Tv + W + WRITE_ALLOW - 11 with the memory
// latency below. The rule D = 112 x ceil(B/16) + WRITE_ALLOW of the old specification
// ends the reservation at Tv + D and flags a response after Tv + D - 3, so the old rule
// must give WRITE_OVERRUN when W > 112 x ceil(B/16) + 8.
//
// For example, sv_t7 is SIGMA and V at K = 8, T = 7: the victim has 16 beats in 8 bursts
// (one old turn), and with seven or more writer bursts waiting at Tv the window is
// W = 16 + 7 x 16 = 128 > 120. The other shapes reach fewer cycles, because no schedule
// makes more than one long U and one Gram export ready at once. The test reports the
// margin and the observed response against the old reservation end.
//
// u_m36 runs at WRITE_ALLOW 1,000 beside a writer of 32 bursts, so its own share of five
// bursts holds the victim back instead: its 17 bursts need four response latencies of at
// least 990 cycles, past the old end at Tv + 1,008 + 1,000 less 3 and inside the new one at
// Tv + 1,904 + 1,000 + 3 x 552 less 3. gram_4k runs at WRITE_ALLOW 1,000 too, with its
// producer finish 300 cycles after the writer's, so the writer's bursts are all granted
// and unanswered when the victim asks. Its own share lets the victim go at once, and its
// responses do not wait behind the writer's, so it must complete well inside either bound.
// A write port that shares one tracker over all banks holds it back until the writer's
// responses come.
class msv_tb_test_drain extends msv_tb_test;
  string shape;
  int unsigned allow = 64;
  int unsigned gram_lag;
  bit must_prove;

  function new(msv_tb_env env, string shape);
    super.new(env);
    this.shape = shape;
    must_prove = (shape == "sv_t7");
    if (shape == "u_m36" || shape == "gram_4k") allow = 1000;
    if (shape == "gram_4k") gram_lag = 300;
  endfunction

  // Responses come 10 to 4 cycles inside WRITE_ALLOW (the model adds one cycle)
  task setup();
    env.write_allow = allow;
    env.memory.knobs.write_latency_min = allow - 11;
    env.memory.knobs.write_latency_max = allow - 5;
  endtask

  function longint unsigned page(longint unsigned size);
    return env.firmware.allocate(size, 4096);
  endfunction

  function int victim_bank();
    return (shape == "gram_4k") ? 0 : (shape == "u_m36") ? 2 : 1;
  endfunction

  function msv_tb_job make_victim();
    msv_tb_job job;
    int k;
    case (shape)
      "sv_t7": begin
        job = env.fixed_job(16, build_k(8), 7, 1, 4'b0011);
        job.sv_addr = page(256 + 32 * job.k_quads() * job.t);
      end
      "sv_t3": begin
        job = env.fixed_job(16, build_k(16), 3, 1, 4'b0011);
        job.sv_addr = page(256 + 32 * job.k_quads() * job.t);
      end
      "gram_4k": begin
        k = (msv_pkg::K_MAX >= 10) ? 10 : 8;
        job = env.fixed_job(16, k, 1, 1, 4'b1000);
        job.gram_addr = page(8192) + 'h0f00;
      end
      default: begin
        msv_tb_report::check(msv_pkg::K_MAX >= 16 && msv_pkg::M_MAX >= 64,
                             "u_m36 needs a build with K_MAX 16 and M_MAX 64 or larger");
        job = env.fixed_job(36, build_k(16), build_k(16), 1, 4'b0100);
        job.u_stride = 320;
        job.u_addr = page(320 * job.t);
      end
    endcase
    return job;
  endfunction

  // U only, with 4 KB-aligned columns, so every burst has 16 beats
  function msv_tb_job make_writer(int k, int t, bit placed);
    msv_tb_job job;
    if (placed) begin
      job = env.fixed_job(msv_pkg::M_MAX, k, t, 1, 4'b0100);
    end else begin
      job = new();
      job.m = msv_pkg::M_MAX;
      job.k = k;
      job.t = t;
      job.iters = 1;
      job.out_mask = 4'b0100;
    end
    job.u_stride = 8 * job.m;
    job.u_addr = placed ? page(longint'(job.u_stride) * t) : 0;
    return job;
  endfunction

  static function longint producer_finish(msv_tb_job job, int bank);
    int stage;
    stage = msv_tb_schedule::producer_stage(bank);
    return longint'(job.release_time) + msv_tb_schedule::stage_offset(job, stage) +
        msv_tb_schedule::stage_latency(job, stage);
  endfunction

  // Release of the victim: a Gram victim finishes stage 1 as the writer finishes stage 5,
  // the others go at their earliest release after the writer
  function longint victim_release(msv_tb_schedule state, msv_tb_job writer, msv_tb_job victim,
                                  longint writer_release);
    longint target;
    target = writer_release;
    if (victim_bank() == 0) begin
      target = writer_release + msv_tb_schedule::total_latency(writer) + gram_lag -
          msv_tb_schedule::stage_latency(victim, 1);
    end
    return state.earliest_release(victim, target);
  endfunction

  // Lower bound of the victim's last response from Tv through its own share of five bursts.
  // Burst j + 5 is granted only after the response of burst j, and every response comes at
  // least allow - 10 cycles after its last beat, so the last of N bursts is answered no
  // earlier than ceil(N/5) such latencies after Tv.
  function longint share_chain(msv_tb_job victim);
    int bursts;
    bursts = msv_tb_schedule::export_bursts(victim, victim_bank());
    return longint'((bursts + 4) / 5) * (longint'(allow) - 10);
  endfunction

  // Beats that must pass on the write port from Tv until the victim's last beat
  function int window_beats(msv_tb_job victim, msv_tb_drain_writer writers[$], longint tv);
    int victim_sizes[$];
    int beats;
    msv_tb_schedule::export_burst_sizes(victim, victim_bank(), victim_sizes);
    beats = 0;
    foreach (victim_sizes[i]) beats += victim_sizes[i];
    foreach (writers[w]) begin
      longint start;
      int counted;
      if (writers[w].ready > tv) continue;
      start = writers[w].ready;
      counted = 0;
      foreach (writers[w].sizes[i]) begin
        if (start >= tv && counted < victim_sizes.size() - 1) begin
          beats += writers[w].sizes[i];
          counted++;
        end
        start += writers[w].sizes[i];
      end
    end
    return beats;
  endfunction

  function msv_tb_drain_writer writer_of(string name, msv_tb_job job, int bank, longint ready);
    msv_tb_drain_writer writer;
    writer = new();
    writer.name = name;
    writer.ready = ready;
    msv_tb_schedule::export_burst_sizes(job, bank, writer.sizes);
    return writer;
  endfunction

  task body();
    msv_tb_job victim;
    msv_tb_job writer;
    msv_tb_job gram_job;
    msv_tb_job jobs[$];
    msv_tb_drain_writer writers[$];
    longint not_before;
    longint tv;
    longint release_time;
    int k_options[$];
    int best_k;
    int best_t;
    int best_window;
    int window;
    int beats;
    int old_turns;
    longint old_bound;
    longint new_bound;
    longint last_response;
    longint share_window;
    bit answered;
    string verdict;

    victim = make_victim();
    not_before = longint'(env.now() + env.earliest_lead() + 500);

    // Writer shape that leaves the most U bursts waiting at Tv
    k_options = {4, 8, 16, 32};
    best_window = -1;
    best_k = 0;
    best_t = 0;
    foreach (k_options[i]) begin
      if (k_options[i] > msv_pkg::K_MAX) continue;
      for (int t = 1; t <= k_options[i]; t++) begin
        msv_tb_schedule state;
        msv_tb_job trial;
        longint trial_release;
        state = env.schedule.copy();
        trial = make_writer(k_options[i], t, 0);
        trial_release = state.earliest_release(trial, not_before);
        state.admit(trial, trial_release);
        trial.release_time = trial_release;
        victim.release_time = victim_release(state, trial, victim, trial_release);
        writers.delete();
        writers.push_back(writer_of("trial", trial, 2, trial_release +
                                    msv_tb_schedule::total_latency(trial)));
        window = window_beats(victim, writers, producer_finish(victim, victim_bank()));
        if (window > best_window) begin
          best_window = window;
          best_k = k_options[i];
          best_t = t;
        end
      end
    end

    // A writer of 16 or 32 bursts keeps the write port busy beside the victim
    if (allow == 1000) begin
      best_k = build_k(16);
      best_t = best_k;
    end

    // The jobs as found, and a Gram export that becomes ready at Tv where it fits
    writer = make_writer(best_k, best_t, 1);
    jobs.push_back(writer);
    place_earliest(jobs, not_before);
    release_time = victim_release(env.schedule, writer, victim, longint'(writer.release_time));
    env.set_release(victim, release_time);
    env.schedule.admit(victim, release_time);
    jobs.push_back(victim);
    tv = producer_finish(victim, victim_bank());
    writers.delete();
    writers.push_back(writer_of("writer U", writer, 2, producer_finish(writer, 2)));
    if (victim_bank() != 0) begin
      gram_job = env.fixed_job(16, build_k(16), 1, 1, 4'b1000);
      gram_job.gram_addr = page(8 * gram_job.k * (gram_job.k + 1) / 2);
      release_time = tv - msv_tb_schedule::stage_latency(gram_job, 1);
      if (env.schedule.admissible(gram_job, release_time)) begin
        env.set_release(gram_job, release_time);
        env.schedule.admit(gram_job, release_time);
        jobs.push_back(gram_job);
        writers.push_back(writer_of("Gram", gram_job, 0, tv));
      end else begin
        msv_tb_report::note("no Gram export fits at Tv, the writer's U alone contends");
      end
    end
    window = window_beats(victim, writers, tv);

    beats = env.schedule.export_beats(victim, victim_bank());
    old_turns = (beats + 15) / 16;
    old_bound = 112 * old_turns + allow;
    new_bound = env.schedule.admitted_drain_bound(victim, victim_bank());
    msv_tb_report::note($sformatf(
                        "%s: %s, %0d beats in %0d bursts, old bound %0d, new bound %0d; writer %s, Tv %0d, window at least %0d beats",
                        shape, victim.describe(), beats,
                        msv_tb_schedule::export_bursts(victim, victim_bank()), old_bound,
                        new_bound, writer.describe(), tv, window));
    if (must_prove) begin
      msv_tb_report::check(window > 112 * old_turns + 8, $sformatf(
                           "%s: a window of %0d beats does not force the old bound over",
                           shape, window));
    end
    share_window = share_chain(victim);
    if (shape == "u_m36") begin
      msv_tb_report::check(share_window > old_bound - 3, $sformatf(
                           "%s: the share chain reaches Tv + %0d, not past the old end Tv + %0d less 3",
                           shape, share_window, old_bound));
    end

    env.firmware.post(jobs);
    env.wait_records(last_finish(jobs) - env.now() + 30_000);

    // The scoreboard checks every record and export; here the victim's end against both rules
    msv_tb_report::check(victim.done && victim.outcome == OUTCOME_OK &&
                         !victim.flags[FLAG_WRITE_OVERRUN], $sformatf(
                         "%s: %s done %0d outcome %0d flags %04b, expected complete exports",
                         shape, victim.describe(), victim.done, victim.outcome, victim.flags));
    msv_tb_report::check(env.memory.write_response_latency_max <= allow, $sformatf(
                         "%s: a write response came %0d cycles after its last beat, beyond WRITE_ALLOW %0d",
                         shape, env.memory.write_response_latency_max, allow));
    last_response = 0;
    answered = 0;
    for (int kind = 0; kind < 4; kind++) begin
      int key;
      if (((kind == 0) ? 0 : (kind == 3) ? 2 : 1) != victim_bank()) continue;
      if (!victim.out_mask[msv_tb_scoreboard::export_bit(kind)]) continue;
      key = msv_tb_scoreboard::owner_key(victim, kind);
      if (!env.memory.owner_b_count.exists(key)) continue;
      answered = 1;
      if (longint'(env.memory.owner_last_b_timebase[key]) > last_response)
        last_response = longint'(env.memory.owner_last_b_timebase[key]);
    end
    msv_tb_report::check(answered, $sformatf("%s: no write response of the victim", shape));
    verdict = (last_response > tv + old_bound - 3) ? "after" : "inside";
    msv_tb_report::note($sformatf(
                        "%s: last victim response at Tv + %0d, %s the old reservation end Tv + %0d less 3, new end Tv + %0d",
                        shape, last_response - tv, verdict, old_bound, new_bound));
    if (window > 112 * old_turns + 8 || share_window > old_bound - 3) begin
      msv_tb_report::check(last_response > tv + old_bound - 3, $sformatf(
                           "%s: last response at Tv + %0d, before the lower bound Tv + %0d",
                           shape, last_response - tv,
                           (share_window > window + allow - 11) ? share_window :
                           window + allow - 11));
    end
  endtask
endclass

// Design review R2-4: a timebase jump between a Gram export's producer finish and the end of
// its reservation, with the write channel held until after that end. The export stops, and
// wb_time is the timebase sampled when it ends: at its last write response when it issued a
// burst, at the reservation end otherwise.
class msv_tb_test_drain_jump extends msv_tb_test;
  function new(msv_tb_env env);
    super.new(env);
  endfunction

  task round(longint signed delta);
    msv_tb_job job;
    msv_tb_job jobs[$];
    longint unsigned gram_finish;
    longint unsigned reservation_end;
    longint unsigned expected;
    longint drain;
    int key;
    job = env.fixed_job(16, build_k(4), 1, 1, 4'b1000);
    job.allowed_flags = 4'b1101;
    job.check_latency = 0;
    jobs.push_back(job);
    env.schedule.clear();
    place_earliest(jobs, env.now() + env.earliest_lead() + 200);
    drain = env.schedule.admitted_drain_bound(job, 0);
    gram_finish = job.release_time + msv_sched_pkg::lat_gram(job.m, job.k);
    env.time_generator.schedule_jump(gram_finish + drain / 2, delta);
    env.firmware.post(jobs);

    env.time_generator.wait_until(job.release_time);
    env.memory.knobs.w_ready_percent = 0;
    env.time_generator.wait_until(gram_finish);
    repeat (drain + 150) @(env.sys.cb);
    env.memory.knobs.w_ready_percent = 100;
    env.wait_records(40_000);

    // The reservation end is drain cycles after the finish on the internal counter
    reservation_end = gram_finish + drain + delta;
    key = msv_tb_scoreboard::owner_key(job, 0);
    if (env.memory.owner_b_count.exists(key)) begin
      expected = env.memory.owner_last_b_timebase[key];
      msv_tb_report::check(expected > reservation_end, $sformatf(
                           "jump %0d: Gram response at %0d, not after the reservation end %0d",
                           delta, expected, reservation_end));
    end else begin
      expected = reservation_end;
    end
    msv_tb_report::check(job.done && job.outcome == OUTCOME_OK &&
                         job.flags[FLAG_WRITE_OVERRUN] && job.flags[FLAG_TIMEBASE_JUMP],
                         $sformatf("jump %0d: %s outcome %0d flags %04b, expected WRITE_OVERRUN and TIMEBASE_JUMP",
                                   delta, job.describe(), job.outcome, job.flags));
    msv_tb_report::check(job.record[3] == expected, $sformatf(
                         "jump %0d: wb_time %0d, expected %0d (%s)", delta, job.record[3],
                         expected, env.memory.owner_b_count.exists(key) ?
                         "last write response" : "reservation end"));
    msv_tb_report::check(job.record[2] == job.release_time + msv_tb_schedule::total_latency(job) +
                         delta, $sformatf("jump %0d: finish_time %0d, expected %0d", delta,
                         job.record[2], job.release_time + msv_tb_schedule::total_latency(job) +
                         delta));
  endtask

  task body();
    round(5000);
    round(-3000);
  endtask
endclass

// Design review R2-6: a Gram export stopped by WRITE_OVERRUN. The write channel is held from
// the release until 150 cycles after the reservation end, and the job two later takes the
// bank with a Gram export of its own from that end (WRITE_ALLOW 2,000 makes the bank the
// binding rule), so the stopped export cannot finish with its own data. Its end alone decides
// DEADLINE_MISS: a deadline 1,500 cycles after the reservation end gives WRITE_OVERRUN
// without DEADLINE_MISS, one 50 cycles after it is passed when the export ends at a late
// response.
class msv_tb_test_overrun_deadline extends msv_tb_test;
  localparam int unsigned ALLOW = 2000;

  function new(msv_tb_env env);
    super.new(env);
  endfunction

  task setup();
    env.write_allow = ALLOW;
  endtask

  task round(int margin);
    msv_tb_job job;
    msv_tb_job spacer;
    msv_tb_job newer;
    msv_tb_job jobs[$];
    longint unsigned gram_finish;
    longint unsigned reservation_end;
    longint unsigned deadline_time;
    longint unsigned expected;
    longint drain;
    string binding;
    int key;
    int written;
    int total;
    job = env.fixed_job(16, build_k(16), 1, 1, 4'b1000);
    job.allowed_flags = 4'b0101;
    spacer = env.fixed_job(16, build_k(4), 1, 1, 4'b0000);
    newer = env.fixed_job(16, build_k(16), 1, 1, 4'b1000);
    env.schedule.clear();
    jobs.push_back(job);
    jobs.push_back(spacer);
    place_earliest(jobs, env.now() + env.earliest_lead() + 200);
    drain = env.schedule.admitted_drain_bound(job, 0);
    gram_finish = job.release_time + msv_sched_pkg::lat_gram(job.m, job.k);
    reservation_end = gram_finish + drain;
    binding = env.schedule.binding(newer, reservation_end);
    msv_tb_report::check(env.schedule.admissible(newer, reservation_end) &&
                         binding == $sformatf(" export 0 bank %0d", env.schedule.admitted % 2),
                         $sformatf("deadline margin %0d: newer job at %0d bound by%s", margin,
                                   reservation_end, binding));
    env.set_release(newer, reservation_end);
    env.schedule.admit(newer, reservation_end);
    jobs.push_back(newer);
    job.deadline = int'(reservation_end + margin - job.release_time);
    deadline_time = job.release_time + job.deadline;
    env.firmware.post(jobs);

    env.time_generator.wait_until(job.release_time);
    env.memory.knobs.w_ready_percent = 0;
    env.time_generator.wait_until(reservation_end + 150);
    env.memory.knobs.w_ready_percent = 100;
    env.wait_records(last_finish(jobs) - env.now() + 20_000);

    key = msv_tb_scoreboard::owner_key(job, 0);
    expected = env.memory.owner_b_count.exists(key) ? env.memory.owner_last_b_timebase[key] :
        reservation_end;
    total = 8 * job.k * (job.k + 1) / 2;
    written = env.memory.count_written(job.gram_addr, total);
    msv_tb_report::check(job.done && job.outcome == OUTCOME_OK && job.flags[FLAG_WRITE_OVERRUN],
                         $sformatf("deadline margin %0d: %s outcome %0d flags %04b, expected WRITE_OVERRUN",
                                   margin, job.describe(), job.outcome, job.flags));
    msv_tb_report::check(job.record[3] == expected, $sformatf(
                         "deadline margin %0d: wb_time %0d, expected the export end %0d",
                         margin, job.record[3], expected));
    msv_tb_report::check(job.flags[FLAG_DEADLINE_MISS] == (expected > deadline_time), $sformatf(
                         "deadline margin %0d: DEADLINE_MISS %0d, export end %0d, deadline_time %0d",
                         margin, job.flags[FLAG_DEADLINE_MISS], expected, deadline_time));
    msv_tb_report::check(newer.done && newer.outcome == OUTCOME_OK, $sformatf(
                         "deadline margin %0d: newer job outcome %0d", margin, newer.outcome));
    msv_tb_report::note($sformatf(
                        "deadline margin %0d: export end %0d, deadline_time %0d, flags %04b, %0d of %0d Gram bytes written",
                        margin, expected, deadline_time, job.flags, written, total));
  endtask

  task body();
    round(1500);
    round(50);
  endtask
endclass

// Design review R2-5: WRITE_ALLOW written while a job is in flight. Every job is a Gram export
// of one burst, so a bank is reserved for 112 + WRITE_ALLOW cycles after stage 1. The first
// job reads 3,000, the value is then raised to 5,000 before the second job's check. The third
// job takes the first job's bank at the end of its 3,000 reservation and must be admitted, the
// fourth asks for the second job's bank one cycle before the end of its 5,000 reservation and
// must be rejected, and the fifth takes that bank at the end.
class msv_tb_test_write_allow_change extends msv_tb_test;
  localparam int unsigned FIRST_ALLOW = 3000;
  localparam int unsigned SECOND_ALLOW = 5000;

  function new(msv_tb_env env);
    super.new(env);
  endfunction

  task setup();
    env.write_allow = FIRST_ALLOW;
    env.admit_window = 2000;
  endtask

  function msv_tb_job gram_job();
    return env.fixed_job(16, build_k(4), 1, 1, 4'b1000);
  endfunction

  function longint bank_end(msv_tb_job job);
    return longint'(job.release_time) + msv_sched_pkg::lat_gram(job.m, job.k) +
        env.schedule.admitted_drain_bound(job, 0);
  endfunction

  task body();
    msv_tb_job jobs[5];
    msv_tb_job posted[$];
    longint release_time;
    string binding;
    foreach (jobs[i]) begin
      jobs[i] = gram_job();
      posted.push_back(jobs[i]);
    end

    // The first job is known long before its window opens
    release_time = env.schedule.earliest_release(jobs[0], env.now() + env.earliest_lead() + 3000);
    env.set_release(jobs[0], release_time);
    env.schedule.admit(jobs[0], release_time);
    env.schedule.write_allow = SECOND_ALLOW;
    release_time = env.schedule.earliest_release(jobs[1], jobs[0].release_time + 2600);
    env.set_release(jobs[1], release_time);
    env.schedule.admit(jobs[1], release_time);

    release_time = bank_end(jobs[0]);
    binding = env.schedule.binding(jobs[2], release_time);
    msv_tb_report::check(env.schedule.admissible(jobs[2], release_time) &&
                         binding == $sformatf(" export 0 bank %0d", env.schedule.admitted % 2),
                         $sformatf("third job: release %0d bound by%s", release_time, binding));
    env.set_release(jobs[2], release_time);
    env.schedule.admit(jobs[2], release_time);

    release_time = bank_end(jobs[1]);
    binding = env.schedule.binding(jobs[3], release_time);
    msv_tb_report::check(env.schedule.admissible(jobs[3], release_time) &&
                         !env.schedule.admissible(jobs[3], release_time - 1) &&
                         binding == $sformatf(" export 0 bank %0d", env.schedule.admitted % 2),
                         $sformatf("fourth job: release %0d bound by%s", release_time, binding));
    env.set_release(jobs[3], release_time - 1);
    jobs[3].expect_outcome(OUTCOME_RELEASE_CONFLICT);
    env.set_release(jobs[4], release_time);
    env.schedule.admit(jobs[4], release_time);

    env.firmware.post(posted);

    // Raise the allowance while the first job runs, before the second job's check
    env.time_generator.wait_until(jobs[0].release_time + 300);
    msv_tb_report::check(env.now() + 100 < jobs[1].release_time - env.admit_window, $sformatf(
                         "WRITE_ALLOW written at %0d, too close to the second job's check at %0d",
                         env.now(), jobs[1].release_time - env.admit_window));
    env.apb.write(REG_WRITE_ALLOW, SECOND_ALLOW);
    env.write_allow = SECOND_ALLOW;
    env.wait_records(last_finish(posted) - env.now() + 20_000);

    msv_tb_report::check(jobs[2].done && jobs[2].outcome == OUTCOME_OK, $sformatf(
                         "third job outcome %0d: the first job did not keep WRITE_ALLOW %0d",
                         jobs[2].outcome, FIRST_ALLOW));
    msv_tb_report::check(jobs[3].done && jobs[3].outcome == OUTCOME_RELEASE_CONFLICT,
                         $sformatf("fourth job outcome %0d: the second job did not take WRITE_ALLOW %0d",
                                   jobs[3].outcome, SECOND_ALLOW));
    msv_tb_report::check(jobs[4].done && jobs[4].outcome == OUTCOME_OK, $sformatf(
                         "fifth job outcome %0d at the end of the second job's reservation",
                         jobs[4].outcome));
  endtask
endclass

// A timebase jump right after a stopped export's reservation end F. WREADY is held low from
// the first job's release until after both jumps, so the first burst granted stays on its way
// to W and no later burst is granted, and the victim export has no burst granted before its F.
// A second export of another bank is stopped in the same cycle F. A forward jump follows F by
// one cycle and a backward jump comes 200 cycles later. The victim ends at F, so its record
// must hold the timebase sampled in cycle F. The first round has a SIGMA and V victim (T = 1)
// beside a stopped U export, the second a U victim beside a stopped Gram export, each behind
// two jobs with every export. Every end is worked out here from the cycles of F and of the
// write responses, and the timebase that the block saw then.
class msv_tb_test_overrun_jump extends msv_tb_test;
  localparam int unsigned ALLOW = 64;
  localparam longint signed FORWARD = 7000;
  localparam longint signed BACKWARD = -2500;
  localparam int unsigned BACKWARD_AFTER = 200;

  function new(msv_tb_env env);
    super.new(env);
  endfunction

  task setup();
    env.write_allow = ALLOW;
    env.memory.log_timebase = 1;
  endtask

  function longint unsigned cycle_of(longint unsigned timebase_value);
    foreach (env.memory.timebase_log[i]) begin
      if (env.memory.timebase_log[i] == timebase_value) return longint'(i) + 1;
    end
    return 0;
  endfunction

  static function int bank_of(int kind);
    return (kind == 0) ? 0 : (kind == 3) ? 2 : 1;
  endfunction

  function longint reservation_end(msv_tb_job job, int bank);
    int stage;
    stage = msv_tb_schedule::producer_stage(bank);
    return longint'(job.release_time) + msv_tb_schedule::stage_offset(job, stage) +
        msv_tb_schedule::stage_latency(job, stage) + env.schedule.admitted_drain_bound(job, bank);
  endfunction

  function bit answered(msv_tb_job job, int bank);
    for (int kind = 0; kind < 4; kind++) begin
      if (bank_of(kind) == bank &&
          env.memory.owner_b_count.exists(msv_tb_scoreboard::owner_key(job, kind)))
        return 1;
    end
    return 0;
  endfunction

  // The job's record against the Exports section: an export whose last response came in
  // cycle F - 3 or earlier with every burst answered ends at that response, any other ends at
  // the later of its last response and F, and wb_time is the timebase of the latest end
  function void check_job(string name, msv_tb_job job, ref bit stopped[3]);
    longint unsigned release_cycle;
    longint unsigned finish_cycle;
    longint unsigned latest;
    bit overrun;
    release_cycle = cycle_of(job.release_time);
    msv_tb_report::check(job.done && job.outcome == OUTCOME_OK && release_cycle != 0, $sformatf(
                         "%s %s: done %0d outcome %0d, release cycle %0d", name,
                         job.describe(), job.done, job.outcome, release_cycle));
    if (!job.done || release_cycle == 0) return;
    finish_cycle = release_cycle + msv_tb_schedule::total_latency(job);
    latest = 0;
    overrun = 0;
    for (int bank = 0; bank < 3; bank++) begin
      longint unsigned end_cycle;
      longint unsigned last_cycle;
      longint unsigned end_reservation;
      int stage;
      int responses;
      stopped[bank] = 0;
      if (!env.schedule.wants_export(job, bank)) continue;
      stage = msv_tb_schedule::producer_stage(bank);
      end_reservation = release_cycle + msv_tb_schedule::stage_offset(job, stage) +
          msv_tb_schedule::stage_latency(job, stage) + env.schedule.admitted_drain_bound(job, bank);
      responses = 0;
      last_cycle = 0;
      for (int kind = 0; kind < 4; kind++) begin
        int key;
        if (bank_of(kind) != bank || !job.out_mask[msv_tb_scoreboard::export_bit(kind)]) continue;
        key = msv_tb_scoreboard::owner_key(job, kind);
        if (!env.memory.owner_b_count.exists(key)) continue;
        responses += env.memory.owner_b_count[key];
        if (env.memory.owner_last_b_cycle[key] > last_cycle)
          last_cycle = env.memory.owner_last_b_cycle[key];
      end
      if (responses == msv_tb_schedule::export_bursts(job, bank) &&
          last_cycle + 3 <= end_reservation) begin
        end_cycle = last_cycle;
      end else begin
        stopped[bank] = 1;
        overrun = 1;
        end_cycle = (last_cycle > end_reservation) ? last_cycle : end_reservation;
      end
      msv_tb_report::note($sformatf(
                          "%s bank %0d: %0d of %0d bursts answered, the last in cycle %0d, F in cycle %0d (timebase %0d), %0s, ends at timebase %0d",
                          name, bank, responses, msv_tb_schedule::export_bursts(job, bank),
                          last_cycle, end_reservation, env.memory.timebase_at(end_reservation),
                          stopped[bank] ? "stopped" : "complete", env.memory.timebase_at(end_cycle)));
      if (end_cycle > latest) latest = end_cycle;
    end
    if (latest == 0) latest = finish_cycle;
    msv_tb_report::check(job.record[2] == env.memory.timebase_at(finish_cycle), $sformatf(
                         "%s %s: finish_time %0d, expected %0d", name, job.describe(),
                         job.record[2], env.memory.timebase_at(finish_cycle)));
    msv_tb_report::check(job.record[3] == env.memory.timebase_at(latest), $sformatf(
                         "%s %s: wb_time %0d, expected %0d, the timebase in cycle %0d", name,
                         job.describe(), job.record[3], env.memory.timebase_at(latest), latest));
    msv_tb_report::check(job.flags[FLAG_WRITE_OVERRUN] == overrun &&
                         job.flags[FLAG_TIMEBASE_JUMP], $sformatf(
                         "%s %s: flags %04b, expected WRITE_OVERRUN %0d and TIMEBASE_JUMP", name,
                         job.describe(), job.flags, overrun));
  endfunction

  function msv_tb_job make_job(int m, bit [3:0] out_mask);
    msv_tb_job job;
    job = env.fixed_job(build_m(m), build_k(8),
                        (out_mask == 4'b1000 || out_mask == 4'b0011) ? 1 : build_k(8), 1, out_mask);
    job.allowed_flags = 4'b1101;
    return job;
  endfunction

  // The collider's release that puts its reservation end on the victim's
  function void place_collider(string name, msv_tb_job collider, int bank, longint target);
    longint release_time;
    int stage;
    stage = msv_tb_schedule::producer_stage(bank);
    release_time = target - msv_tb_schedule::stage_offset(collider, stage) -
        msv_tb_schedule::stage_latency(collider, stage) - env.schedule.drain_bound(collider, bank);
    msv_tb_report::check(env.schedule.admissible(collider, release_time), $sformatf(
                         "%s: collider at %0d not admissible, earliest %0d (%s)", name,
                         release_time, env.schedule.earliest_release(collider, release_time),
                         env.schedule.binding(collider, release_time)));
    env.set_release(collider, release_time);
    env.schedule.admit(collider, release_time);
  endfunction

  // Jobs placed in admission order, W held from the first release until past both jumps
  task run_round(string name, msv_tb_job jobs[$], msv_tb_job victim, int victim_bank,
                 msv_tb_job collider, int collider_bank);
    longint end_time;
    bit stopped[3];
    end_time = reservation_end(victim, victim_bank);
    msv_tb_report::check(reservation_end(collider, collider_bank) == end_time, $sformatf(
                         "%s: collider reservation end %0d, victim %0d", name,
                         reservation_end(collider, collider_bank), end_time));
    env.time_generator.schedule_jump(longint'(end_time), FORWARD);
    env.firmware.post(jobs);
    foreach (jobs[i]) msv_tb_report::note($sformatf("%s: %s", name, jobs[i].describe()));
    msv_tb_report::note($sformatf("%s: reservation end %0d, WREADY low from %0d", name,
                                  end_time, jobs[0].release_time));

    // Nothing is written before the first release, so every grant after it waits on W
    env.time_generator.wait_until(jobs[0].release_time);
    env.memory.knobs.w_ready_percent = 0;

    // The backward jump once the forward one has been taken, and W again after it
    while (env.time_generator.jump_armed) @(env.sys.cb);
    env.time_generator.schedule_jump(
        longint'(end_time) + FORWARD + longint'(BACKWARD_AFTER), BACKWARD);
    while (env.time_generator.jump_armed) @(env.sys.cb);
    repeat (100) @(env.sys.cb);
    msv_tb_report::check(env.memory.write_addresses.size() <= 2, $sformatf(
                         "%s: %0d write bursts waiting for W, expected at most two granted", name,
                         env.memory.write_addresses.size()));
    env.memory.knobs.w_ready_percent = 100;
    env.wait_records(40_000);

    foreach (jobs[i]) begin
      check_job($sformatf("%s job %0d", name, i), jobs[i], stopped);
      if (jobs[i] == victim) begin
        msv_tb_report::check(stopped[victim_bank] && !answered(victim, victim_bank), $sformatf(
                             "%s: the victim's export issued a burst, the test missed its case",
                             name));
      end
      if (jobs[i] == collider) begin
        msv_tb_report::check(stopped[collider_bank], $sformatf(
                             "%s: the collider's export was not stopped, the test missed its case",
                             name));
      end
    end
  endtask

  // A SIGMA and V victim on the bank of the first job's SIGMA and V export, beside the second
  // job's U
  task sv_victim();
    msv_tb_job jobs[$];
    msv_tb_job victim;
    jobs.push_back(make_job(64, 4'hf));
    jobs.push_back(make_job(64, 4'b0111));
    place_earliest(jobs, env.now() + env.earliest_lead() + 200);
    victim = make_job(16, 4'b0011);
    place_collider("SIGMA and V victim", victim, 1, reservation_end(jobs[1], 2));
    jobs.push_back(victim);
    run_round("SIGMA and V victim", jobs, victim, 1, jobs[1], 2);
  endtask

  // A U victim behind two jobs that fill the write port, beside a later job's Gram export
  task u_victim();
    msv_tb_job jobs[$];
    msv_tb_job victim;
    msv_tb_job collider;
    jobs.push_back(make_job(64, 4'hf));
    jobs.push_back(make_job(64, 4'hf));
    victim = make_job(32, 4'b0100);
    jobs.push_back(victim);
    place_earliest(jobs, env.now() + env.earliest_lead() + 2000);
    collider = make_job(16, 4'b1000);
    place_collider("U victim", collider, 0, reservation_end(victim, 2));
    jobs.push_back(collider);
    run_round("U victim", jobs, victim, 2, collider, 0);
  endtask

  task body();
    sv_victim();
    u_victim();
  endtask
endclass

function automatic msv_tb_test create_drain_test(string name, msv_tb_env env);
  msv_tb_test_drain drain;
  msv_tb_test_drain_jump drain_jump;
  msv_tb_test_overrun_deadline overrun_deadline;
  msv_tb_test_write_allow_change write_allow_change;
  msv_tb_test_overrun_jump overrun_jump;
  case (name)
    "drain_sv_t7", "drain_sv_t3", "drain_gram_4k", "drain_u_m36": begin
      drain = new(env, name.substr(6, name.len() - 1));
      return drain;
    end
    "drain_jump": begin
      drain_jump = new(env);
      return drain_jump;
    end
    "overrun_deadline": begin
      overrun_deadline = new(env);
      return overrun_deadline;
    end
    "write_allow_change": begin
      write_allow_change = new(env);
      return write_allow_change;
    end
    "overrun_jump": begin
      overrun_jump = new(env);
      return overrun_jump;
    end
    default: return create_padding_test(name, env);
  endcase
endfunction
