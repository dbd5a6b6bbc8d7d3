// Write port tests: the join of column-first exports and requests that wait for a place; and
// slot-relative releases across a timebase jump after admission

// Design review X11: an export whose first segment is a column (U in FP32, V without Σ) joins
// the round one cycle after the write port takes its request, like any other export. Each
// kind runs alone as a one-burst export on an idle port, with every write response after
// exactly WRITE_ALLOW cycles and then after WRITE_ALLOW + 1, and a lone Gram export gives the
// reference. Every export must send its first address as many cycles after its producer's
// finish as the Gram export does and complete without a flag. From a join the port's longest
// turn is 86 cycles, and the join comes at most seven cycles after the finish, so the last
// response must come by F - 19 at L = WRITE_ALLOW and by F - 18 one cycle later. A U export
// at t with a Gram export at t + 1 then has every handshake of both checked.
class msv_tb_test_column_first extends msv_tb_ctrl_test;
  localparam int unsigned ALLOW = 256;

  function new(msv_tb_env env);
    super.new(env);
  endfunction

  task setup();
    env.write_allow = ALLOW;
    env.memory.log_timebase = 1;
  endtask

  // Cycles of a memory-model cycle after a timebase value
  function longint after(longint unsigned cycle, longint origin);
    return longint'(env.memory.timebase_log[cycle-1]) - origin;
  endfunction

  static function string kind_name(int bank);
    return (bank == 0) ? "Gram" : (bank == 1) ? "V without SIGMA" : "U in FP32";
  endfunction

  function msv_tb_job make_job(int bank);
    msv_tb_job job;
    case (bank)
      0: begin
        job = env.fixed_job(16, 2, 1, 1, 4'b1000);
        job.gram_addr = page(32);
      end
      1: begin
        job = env.fixed_job(16, build_k(8), 1, 1, 4'b0010);
        job.sv_addr = page(256 + 32 * job.k_quads());
      end
      default: begin
        job = env.fixed_job(32, build_k(4), 1, 1, 4'b0100);
        job.u_stride = 256;
        job.u_addr = page(256);
      end
    endcase
    return job;
  endfunction

  // One export alone, every response L cycles after its last beat (the model adds a cycle)
  task lone(int bank, int latency, output longint delay);
    msv_tb_job job;
    msv_tb_job jobs[$];
    longint unsigned response_timebase;
    longint unsigned response_cycle;
    longint stop_end;
    int responses;
    int index;
    string name;
    name = $sformatf("%s at L = %0d", kind_name(bank), latency);
    job = make_job(bank);
    msv_tb_report::check(msv_tb_schedule::export_bursts(job, bank) == 1, $sformatf(
                         "%s: %0d bursts, expected one", name,
                         msv_tb_schedule::export_bursts(job, bank)));
    env.memory.knobs.write_latency_min = latency - 1;
    env.memory.knobs.write_latency_max = latency - 1;
    env.memory.write_response_latency_max = 0;
    jobs.push_back(job);
    place_earliest(jobs, env.now() + env.earliest_lead() + 200);
    env.firmware.post(jobs);
    env.wait_records(last_finish(jobs) - env.now() + 20_000);

    stop_end = reservation_end(job, bank);
    index = first_aw(job, bank, producer_finish(job, bank));
    delay = (index < 0) ? -1 : longint'(aw_timebase[index]) - producer_finish(job, bank);
    msv_tb_report::check(env.memory.write_response_latency_max == latency, $sformatf(
                         "%s: longest response latency %0d", name,
                         env.memory.write_response_latency_max));
    msv_tb_report::check(job.done && job.outcome == OUTCOME_OK && job.flags == 4'b0000,
                         $sformatf("%s: %s outcome %0d flags %04b, expected a complete export",
                                   name, job.describe(), job.outcome, job.flags));
    if (bank_response(job, bank, response_timebase, response_cycle, responses)) begin
      msv_tb_report::note($sformatf(
                          "%s: first AW %0d cycles after the finish, response at F - %0d", name,
                          delay, stop_end - longint'(response_timebase)));
      msv_tb_report::check(responses == 1 && longint'(response_timebase) <=
                           stop_end - 19 + longint'(latency) - longint'(ALLOW), $sformatf(
                           "%s: %0d responses, the last at F - %0d, expected by F - %0d", name,
                           responses, stop_end - longint'(response_timebase),
                           19 - (latency - int'(ALLOW))));
    end else begin
      msv_tb_report::fail($sformatf("%s: no write response", name));
    end
  endtask

  // The one answered burst of an export in the write log, or null
  function msv_tb_write_burst logged_burst(msv_tb_job job, int bank, output int count);
    msv_tb_write_burst found;
    found = null;
    count = 0;
    foreach (env.memory.write_log[i]) begin
      if (export_at(job, env.memory.write_log[i].addr) == bank) begin
        found = env.memory.write_log[i];
        count++;
      end
    end
    return found;
  endfunction

  // U at t and Gram at t + 1, one burst each. U is requested in t + 2 and joins in t + 3,
  // Gram is requested in t + 3 and joins in t + 4, so the U burst is granted first, at the
  // delay of a lone export. The Gram burst is granted as the last U beat is read, so its
  // beat follows that beat on W with no idle cycle, its address comes after the U address and
  // no later than its beat, and the responses come in the order of the addresses.
  task pair(longint lone_delay);
    msv_tb_job u;
    msv_tb_job gram;
    msv_tb_job jobs[$];
    msv_tb_write_burst u_burst;
    msv_tb_write_burst gram_burst;
    longint release_time;
    longint u_finish;
    int u_count;
    int gram_count;
    u = make_job(2);
    gram = make_job(0);
    env.memory.knobs.write_latency_min = 1;
    env.memory.knobs.write_latency_max = 4;
    jobs.push_back(u);
    place_earliest(jobs, env.now() + env.earliest_lead() + 200);
    release_time = producer_finish(u, 2) + 1 - longint'(msv_tb_schedule::stage_latency(gram, 1));
    msv_tb_report::check(env.schedule.admissible(gram, release_time), $sformatf(
                         "Gram job not admissible at %0d (earliest %0d)", release_time,
                         env.schedule.earliest_release(gram, release_time)));
    env.set_release(gram, release_time);
    env.schedule.admit(gram, release_time);
    jobs.push_back(gram);
    env.memory.write_log.delete();
    env.memory.log_writes = 1;
    env.firmware.post(jobs);
    u_finish = producer_finish(u, 2);
    env.wait_records(last_finish(jobs) - env.now() + 20_000);
    env.memory.log_writes = 0;

    u_burst = logged_burst(u, 2, u_count);
    gram_burst = logged_burst(gram, 0, gram_count);
    msv_tb_report::check(u_count == 1 && gram_count == 1, $sformatf(
                         "U at t, Gram at t + 1: %0d U and %0d Gram bursts, expected one each",
                         u_count, gram_count));
    if (u_burst == null || gram_burst == null) return;
    msv_tb_report::note($sformatf(
                        "U at t, Gram at t + 1: U AW %0d, beats %0d to %0d, B %0d; Gram AW %0d, beat %0d, B %0d (cycles after U's finish)",
                        after(u_burst.aw_cycle, u_finish), after(u_burst.first_beat_cycle, u_finish),
                        after(u_burst.last_beat_cycle, u_finish), after(u_burst.b_cycle, u_finish),
                        after(gram_burst.aw_cycle, u_finish),
                        after(gram_burst.first_beat_cycle, u_finish),
                        after(gram_burst.b_cycle, u_finish)));
    msv_tb_report::check(after(u_burst.aw_cycle, u_finish) == lone_delay, $sformatf(
                         "U at t, Gram at t + 1: U AW %0d cycles after its finish, a lone export's %0d",
                         after(u_burst.aw_cycle, u_finish), lone_delay));
    msv_tb_report::check(u_burst.last_beat_cycle - u_burst.first_beat_cycle ==
                         longint'(u_burst.beats - 1), $sformatf(
                         "U at t, Gram at t + 1: U beats over %0d cycles, %0d beats",
                         u_burst.last_beat_cycle - u_burst.first_beat_cycle + 1, u_burst.beats));
    msv_tb_report::check(gram_burst.first_beat_cycle == u_burst.last_beat_cycle + 1, $sformatf(
                         "U at t, Gram at t + 1: Gram beat in cycle %0d, the last U beat in %0d",
                         gram_burst.first_beat_cycle, u_burst.last_beat_cycle));
    msv_tb_report::check(gram_burst.aw_cycle > u_burst.aw_cycle &&
                         gram_burst.aw_cycle <= gram_burst.first_beat_cycle, $sformatf(
                         "U at t, Gram at t + 1: Gram AW in cycle %0d, U AW in %0d, Gram beat in %0d",
                         gram_burst.aw_cycle, u_burst.aw_cycle, gram_burst.first_beat_cycle));
    msv_tb_report::check(u_burst.b_cycle > u_burst.last_beat_cycle &&
                         gram_burst.b_cycle > u_burst.b_cycle &&
                         gram_burst.b_cycle > gram_burst.last_beat_cycle, $sformatf(
                         "U at t, Gram at t + 1: responses in cycles %0d and %0d",
                         u_burst.b_cycle, gram_burst.b_cycle));
    msv_tb_report::check(u.done && u.flags == 4'b0000 && gram.done && gram.flags == 4'b0000,
                         $sformatf("U at t, Gram at t + 1: flags %04b and %04b", u.flags,
                                   gram.flags));
  endtask

  task body();
    longint gram_delay;
    longint delay;
    watch_aw();
    lone(0, ALLOW, gram_delay);
    msv_tb_report::check(gram_delay > 0, "lone Gram export without AW");
    for (int latency = ALLOW; latency <= ALLOW + 1; latency++) begin
      if (latency > ALLOW) begin
        lone(0, latency, delay);
        msv_tb_report::check(delay == gram_delay, $sformatf(
                             "Gram at L = %0d: first AW %0d cycles after the finish, %0d at L = %0d",
                             latency, delay, gram_delay, ALLOW));
      end
      for (int bank = 1; bank < 3; bank++) begin
        lone(bank, latency, delay);
        msv_tb_report::check(delay == gram_delay, $sformatf(
                             "%s at L = %0d: first AW %0d cycles after the finish, a lone Gram export's %0d",
                             kind_name(bank), latency, delay, gram_delay));
      end
    end
    pair(gram_delay);
  endtask
endclass

// Design review X1, X3, X4 and X10: every place of the write port held by a stopped export
// that waits for its responses, and requests that wait for a place. Four holder jobs with
// SIGMA and V (9 bursts) and U in FP32 (8 bursts) run with every write response held, so each
// export sends the five bursts of its share, is stopped at its reservation end F and keeps
// its place, 40 bursts in all. A fifth job with SIGMA and V and an int16 U export finishes
// stage 4 after every holder's F, so its requests wait. The responses of the first holder
// export to be answered in full are then let go, the rest 600 cycles later (300 in the second
// round).
//
// In the first round they go 200 cycles after the waiting request, before its F. That place
// frees in the third cycle after the holder's last response r and the request takes it, so
// its first AW comes at r + 1 plus the cycles of a lone export of its kind. The int16 U
// request takes the next place that frees the same way. In the second round they go after
// the waiting request's F. Its export is flagged and never sends a burst. It takes the place
// at r + 3 and is stopped in r + 4, and the place frees again in r + 6 for the U request,
// whose first AW then comes at r + 4 plus the cycles of a lone int16 U export.
class msv_tb_test_place_wait extends msv_tb_ctrl_test;
  localparam int unsigned ALLOW = 64;
  localparam int unsigned HOLD = 1_000_000;

  function new(msv_tb_env env);
    super.new(env);
  endfunction

  task setup();
    env.write_allow = ALLOW;
    env.max_cycles = 600_000;
  endtask

  function msv_tb_job make_job(bit u_int16);
    msv_tb_job job;
    job = env.fixed_job(build_m(64), build_k(8), build_k(8), 1, 4'b0111, 0, CHANNEL_RANDOM,
                        u_int16);
    job.sv_addr = page(256 + 32 * job.k_quads() * job.t);
    job.u_stride = u_int16 ? 32 * ((job.m + 7) / 8) : 8 * job.m;
    job.u_addr = page(32 + longint'(job.u_stride) * job.t);
    return job;
  endfunction

  // Export of an owner key of the memory model, numbered job id times 3 plus bank
  static function int export_of(int key);
    return (key / 8) * 3 + bank_of(key % 8);
  endfunction

  // Cycles from a lone job's producer finishes to the first AW of its SIGMA and V and int16 U
  // exports on an idle port
  task lone(output longint sv_delay, output longint u_delay);
    msv_tb_job job;
    msv_tb_job jobs[$];
    int index;
    job = make_job(1);
    jobs.push_back(job);
    place_earliest(jobs, env.now() + env.earliest_lead() + 200);
    env.firmware.post(jobs);
    env.wait_records(last_finish(jobs) - env.now() + 20_000);
    index = first_aw(job, 1, producer_finish(job, 1));
    sv_delay = (index < 0) ? -1 : longint'(aw_timebase[index]) - producer_finish(job, 1);
    index = first_aw(job, 2, producer_finish(job, 2));
    u_delay = (index < 0) ? -1 : longint'(aw_timebase[index]) - producer_finish(job, 2);
    msv_tb_report::note($sformatf(
                        "lone exports: first AW %0d cycles after the finish for SIGMA and V, %0d for int16 U",
                        sv_delay, u_delay));
    msv_tb_report::check(sv_delay > 0 && u_delay > 0, "lone export without AW");
  endtask

  // Responses of the queue from its front up to the last burst of the first export that is
  // then answered in full, one a cycle, and every later one rest_after cycles later
  function int release_first(int rest_after);
    int last_index[int];
    int first_export;
    int first_last;
    first_last = -1;
    first_export = -1;
    foreach (env.memory.responses[i]) begin
      foreach (env.memory.responses[i].owners[j]) begin
        last_index[export_of(env.memory.responses[i].owners[j])] = i;
      end
    end
    foreach (last_index[e]) begin
      if (first_last < 0 || last_index[e] < first_last) begin
        first_last = last_index[e];
        first_export = e;
      end
    end
    foreach (env.memory.responses[i]) begin
      env.memory.responses[i].ready_cycle = env.memory.cycle + 1 + i +
          ((i > first_last) ? rest_after : 0);
    end
    return first_export;
  endfunction

  // Last response of an export, by timebase
  function longint unsigned export_last_response(int export_id);
    longint unsigned latest = 0;
    foreach (env.memory.owner_last_b_timebase[key]) begin
      if (export_of(key) == export_id && env.memory.owner_last_b_timebase[key] > latest)
        latest = env.memory.owner_last_b_timebase[key];
    end
    return latest;
  endfunction

  task round(bit past_f, longint sv_delay, longint u_delay);
    msv_tb_job holders[$];
    msv_tb_job jobs[$];
    msv_tb_job waiter;
    longint latest_f;
    longint release_time;
    longint sv_request;
    longint u_request;
    longint u_taken;
    longint sv_end;
    longint u_end;
    longint release_at;
    longint unsigned first_response;
    longint unsigned second_response;
    longint expected_sv;
    longint expected_u;
    int sv_index;
    int u_index;
    int first_export;
    int held_exports[int];
    int held;
    int peak_before;
    string name;

    name = past_f ? "wait past F" : "wait before F";
    for (int i = 0; i < 4; i++) begin
      holders.push_back(make_job(0));
      holders[i].allowed_flags = 4'b0101;
    end
    place_earliest(holders, env.now() + env.earliest_lead() + 200);
    latest_f = 0;
    foreach (holders[i]) begin
      for (int bank = 1; bank < 3; bank++) begin
        if (reservation_end(holders[i], bank) > latest_f)
          latest_f = reservation_end(holders[i], bank);
      end
    end

    // The waiter's SIGMA and V producer finishes 100 cycles after the last holder's F
    waiter = make_job(1);
    waiter.allowed_flags = 4'b0101;
    release_time = env.schedule.earliest_release(waiter, latest_f + 100 -
                                                 msv_tb_schedule::stage_offset(waiter, 5));
    env.set_release(waiter, release_time);
    env.schedule.admit(waiter, release_time);
    sv_request = producer_finish(waiter, 1) + 2;
    u_request = producer_finish(waiter, 2) + 2;
    sv_end = reservation_end(waiter, 1);
    u_end = reservation_end(waiter, 2);
    jobs = holders;
    jobs.push_back(waiter);

    peak_before = env.memory.writes_outstanding_peak;
    env.memory.writes_outstanding_peak = 0;
    env.memory.knobs.write_latency_min = HOLD;
    env.memory.knobs.write_latency_max = HOLD;
    env.firmware.post(jobs);
    foreach (jobs[i]) msv_tb_report::note($sformatf("%s: %s", name, jobs[i].describe()));
    msv_tb_report::note($sformatf(
                        "%s: last holder F %0d, waiter SIGMA and V request %0d F %0d, U request %0d F %0d",
                        name, latest_f, sv_request, sv_end, u_request, u_end));

    // Every place held by a stopped export with its share outstanding
    release_at = past_f ? sv_end + 20 : sv_request + 200;
    env.time_generator.wait_until(release_at);
    foreach (env.memory.responses[i]) begin
      foreach (env.memory.responses[i].owners[j]) held_exports[export_of(env.memory.responses[i].owners[j])]++;
    end
    held = 0;
    foreach (held_exports[e]) if (held_exports[e] == 5) held++;
    msv_tb_report::check(held == 8 && held_exports.num() == 8 &&
                         env.memory.responses.size() == 40, $sformatf(
                         "%s: %0d exports with five bursts outstanding, %0d with any, %0d responses due, expected 8, 8 and 40",
                         name, held, held_exports.num(), env.memory.responses.size()));
    msv_tb_report::check(env.memory.writes_outstanding_peak > 32 &&
                         env.memory.writes_outstanding_peak <= 42, $sformatf(
                         "%s: %0d write bursts outstanding at most, expected 33 to 42", name,
                         env.memory.writes_outstanding_peak));
    msv_tb_report::check(first_aw(waiter, 1, 0) < 0 && first_aw(waiter, 2, 0) < 0, $sformatf(
                         "%s: the waiting exports sent an address while every place was held",
                         name));
    if (held == 8 && first_aw(waiter, 1, 0) < 0) msv_tb_report::hit("export_place_wait");

    msv_tb_report::note($sformatf(
                        "%s: at %0d, %0d exports hold %0d bursts, %0d write bursts outstanding at most",
                        name, release_at, held_exports.num(), env.memory.responses.size(),
                        env.memory.writes_outstanding_peak));
    env.memory.knobs.write_latency_min = 1;
    env.memory.knobs.write_latency_max = 4;
    first_export = release_first(past_f ? 300 : 600);
    env.wait_records(u_end - env.now() + 20_000);

    // Place of the first answered holder export, then the waiting requests in order
    first_response = export_last_response(first_export);
    sv_index = first_aw(waiter, 1, 0);
    u_index = first_aw(waiter, 2, 0);
    if (past_f) begin
      expected_u = longint'(first_response) + 4 + u_delay;
      msv_tb_report::check(sv_index < 0, $sformatf(
                           "%s: the SIGMA and V export waiting at its F sent an address", name));
      msv_tb_report::check(waiter.done && waiter.flags[FLAG_WRITE_OVERRUN], $sformatf(
                           "%s: %s flags %04b, expected WRITE_OVERRUN", name, waiter.describe(),
                           waiter.flags));
    end else begin
      int second_export;
      expected_sv = longint'(first_response) + 1 + sv_delay;
      msv_tb_report::check(sv_index >= 0 && longint'(aw_timebase[sv_index]) == expected_sv,
                           $sformatf(
                           "%s: first AW of the waiting SIGMA and V export at %0d, expected %0d (holder's last response %0d)",
                           name, (sv_index >= 0) ? aw_timebase[sv_index] : 0, expected_sv,
                           first_response));
      // The next holder export answered in full frees the U request's place
      second_response = 0;
      foreach (holders[i]) begin
        for (int bank = 1; bank < 3; bank++) begin
          longint unsigned response;
          if (holders[i].id * 3 + bank == first_export) continue;
          response = export_last_response(holders[i].id * 3 + bank);
          if (second_response == 0 || response < second_response) second_response = response;
        end
      end
      u_taken = longint'(second_response) + 3;
      msv_tb_report::check(u_taken > u_request, $sformatf(
                           "%s: the next place frees at %0d, before the U request at %0d, the test missed its case",
                           name, u_taken, u_request));
      if (u_request > u_taken) u_taken = u_request;
      expected_u = u_taken + u_delay - 2;
    end
    msv_tb_report::note($sformatf(
                        "%s: first holder export answered in full at %0d, waiting AWs SIGMA and V %0d, U %0d",
                        name, first_response, (sv_index >= 0) ? aw_timebase[sv_index] : 0,
                        (u_index >= 0) ? aw_timebase[u_index] : 0));
    msv_tb_report::check(u_index >= 0 && longint'(aw_timebase[u_index]) == expected_u, $sformatf(
                         "%s: first AW of the waiting int16 U export at %0d, expected %0d", name,
                         (u_index >= 0) ? aw_timebase[u_index] : 0, expected_u));

    // Stopped holders end at their last response, after F
    foreach (holders[i]) begin
      longint unsigned latest;
      latest = export_last_response(holders[i].id * 3 + 1);
      if (export_last_response(holders[i].id * 3 + 2) > latest)
        latest = export_last_response(holders[i].id * 3 + 2);
      msv_tb_report::check(holders[i].done && holders[i].outcome == OUTCOME_OK &&
                           holders[i].flags[FLAG_WRITE_OVERRUN] &&
                           holders[i].record[3] == latest, $sformatf(
                           "%s: holder %s flags %04b wb_time %0d, expected WRITE_OVERRUN and the last response %0d",
                           name, holders[i].describe(), holders[i].flags, holders[i].record[3],
                           latest));
    end
    if (env.memory.writes_outstanding_peak < peak_before)
      env.memory.writes_outstanding_peak = peak_before;
  endtask

  task body();
    longint sv_delay;
    longint u_delay;
    watch_aw();
    lone(sv_delay, u_delay);
    round(0, sv_delay, u_delay);
    round(1, sv_delay, u_delay);
  endtask
endclass

// Requests that wait at their own reservation end F, and the next export of the same bank.
// Small jobs (M = 4, K = 1, T = 1) at the earliest releases on one ring, every export write
// answered `response` cycles after its last beat and every record write 5 cycles after it.
// The response comes long after every F, so each export is stopped at F and holds its place
// of the write port until it is answered, all eight places fill, and a request of an older
// job can still wait when a newer job of its bank finishes its producer.
//
// A request still waiting at its F ends there and never sends a burst, so from the
// specification every export sends its last beat by F + 20, and one with a response after
// F - 3 or a burst never sent carries WRITE_OVERRUN. A byte that a job's export wrote must hold that job's own result.
// Every job gets one record, and the block must be idle with nothing open on AXI once every
// export has had its response and the records are written, by the latest F plus 20 cycles,
// the response, 42 queued responses and 120 cycles a record.
class msv_tb_takeover_test extends msv_tb_ctrl_test;
  localparam int unsigned RECORD_RESPONSE = 5;
  localparam int unsigned RECORD_TURN = 120;

  int job_count;
  int unsigned allow;
  int response;
  bit [3:0] out_mask;

  msv_tb_job jobs[$];
  bit all_posted;
  bit [7:0] expected_byte[longint unsigned];
  int byte_export[longint unsigned];

  function new(msv_tb_env env);
    super.new(env);
  endfunction

  task setup();
    env.prefetch_allow = 200;
    env.write_allow = allow;
    dring_size = 32;
    cring_size = 32;
    env.memory.knobs.write_latency_min = response - 1;
    env.memory.knobs.write_latency_max = response - 1;
    env.memory.knobs.owner_write_latency[1_000_000] = RECORD_RESPONSE - 1;
    env.memory.log_timebase = 1;
    env.memory.log_writes = 1;
  endtask

  // Every byte of the job's exports with its value, by the model, before the record frees it
  function void expect_bytes(msv_tb_job job, int index);
    longint unsigned addrs[$];
    bit [63:0] values[$];
    int sizes[$];
    env.scoreboard.predict(job);
    for (int kind = 0; kind < 4; kind++) begin
      if (!job.out_mask[msv_tb_scoreboard::export_bit(kind)]) continue;
      env.scoreboard.export_words(job, kind, addrs, values, sizes);
      foreach (addrs[i]) begin
        int size;
        size = (sizes[i] < 0) ? -sizes[i] : sizes[i];
        for (int b = 0; b < size; b++) begin
          expected_byte[addrs[i]+b] = values[i][8*b+:8];
          byte_export[addrs[i]+b] = index * 3 + bank_of(kind);
        end
      end
    end
  endfunction

  // Job index and bank of a burst address, or -1
  function int export_of_address(longint unsigned addr);
    foreach (jobs[i]) begin
      int bank;
      bank = export_at(jobs[i], addr);
      if (bank >= 0) return i * 3 + bank;
    end
    return -1;
  endfunction

  function longint export_end_bound();
    longint latest = 0;
    foreach (jobs[i]) begin
      for (int bank = 0; bank < 3; bank++) begin
        if (env.schedule.wants_export(jobs[i], bank) && reservation_end(jobs[i], bank) > latest)
          latest = reservation_end(jobs[i], bank);
      end
    end
    return latest + 20 + response + 42;
  endfunction

  function bit transfers_open();
    return env.memory.write_addresses.size() > 0 || env.memory.write_beat_data.size() > 0 ||
        env.memory.responses.size() > 0 || env.memory.pending_reads.size() > 0 ||
        env.axi_vif.cb.awvalid === 1'b1 || env.axi_vif.cb.wvalid === 1'b1 ||
        env.axi_vif.cb.arvalid === 1'b1;
  endfunction

  virtual task post_jobs();
    place_earliest(jobs, env.now() + env.earliest_lead() + 200);
    env.firmware.post(jobs);
    all_posted = 1;
  endtask

  // Bursts of every export from AW, its responses and last beats from the write log
  task check_exports();
    int bursts[int];
    int answered[int];
    longint unsigned last_response[int];
    longint unsigned last_beat[int];
    int unsent;
    foreach (aw_addr[i]) begin
      int export_id;
      export_id = export_of_address(aw_addr[i]);
      if (export_id < 0) continue;
      if (!bursts.exists(export_id)) begin
        bursts[export_id] = 0;
        answered[export_id] = 0;
        last_response[export_id] = 0;
        last_beat[export_id] = 0;
      end
      bursts[export_id]++;
    end
    foreach (env.memory.write_log[i]) begin
      msv_tb_write_burst burst;
      int export_id;
      burst = env.memory.write_log[i];
      export_id = export_of_address(burst.addr);
      if (export_id < 0 || !bursts.exists(export_id)) continue;
      answered[export_id]++;
      if (env.memory.timebase_at(burst.b_cycle) > last_response[export_id])
        last_response[export_id] = env.memory.timebase_at(burst.b_cycle);
      if (env.memory.timebase_at(burst.last_beat_cycle) > last_beat[export_id])
        last_beat[export_id] = env.memory.timebase_at(burst.last_beat_cycle);
    end

    unsent = 0;
    foreach (jobs[i]) begin
      bit overrun;
      overrun = 0;
      for (int bank = 0; bank < 3; bank++) begin
        int export_id;
        int expected_bursts;
        longint stop_end;
        if (!env.schedule.wants_export(jobs[i], bank)) continue;
        export_id = i * 3 + bank;
        expected_bursts = msv_tb_schedule::export_bursts(jobs[i], bank);
        stop_end = reservation_end(jobs[i], bank);
        if (!bursts.exists(export_id)) begin
          unsent++;
          overrun = 1;
          msv_tb_report::note($sformatf("%s: bank %0d F %0d, no burst", jobs[i].describe(), bank,
                                        stop_end));
          continue;
        end
        msv_tb_report::note($sformatf(
                            "%s: bank %0d F %0d, %0d of %0d bursts, last beat at F %0s %0d, last response at F + %0d",
                            jobs[i].describe(), bank, stop_end, bursts[export_id],
                            expected_bursts, (longint'(last_beat[export_id]) > stop_end) ? "+" : "-",
                            (longint'(last_beat[export_id]) > stop_end) ?
                            longint'(last_beat[export_id]) - stop_end :
                            stop_end - longint'(last_beat[export_id]),
                            longint'(last_response[export_id]) - stop_end));
        msv_tb_report::check(bursts[export_id] <= expected_bursts, $sformatf(
                             "%s: bank %0d sent %0d bursts, the export has %0d",
                             jobs[i].describe(), bank, bursts[export_id], expected_bursts));
        msv_tb_report::check(longint'(last_beat[export_id]) <= stop_end + 20, $sformatf(
                             "%s: bank %0d sent a beat at %0d, %0d cycles after its F %0d, expected by F + 20",
                             jobs[i].describe(), bank, last_beat[export_id],
                             longint'(last_beat[export_id]) - stop_end, stop_end));
        if (answered[export_id] < expected_bursts ||
            longint'(last_response[export_id]) > stop_end - 3)
          overrun = 1;
      end
      if (jobs[i].done) begin
        msv_tb_report::check(jobs[i].flags[FLAG_WRITE_OVERRUN] == overrun, $sformatf(
                             "%s: flags %04b, expected WRITE_OVERRUN %0d", jobs[i].describe(),
                             jobs[i].flags, overrun));
      end
    end
    msv_tb_report::check(unsent > 0,
                         "every export sent a burst, so no request waited to its F and the test missed its case");
  endtask

  // Every written byte of an export holds its own job's result
  function void check_bytes();
    int wrong[int];
    string first[int];
    foreach (expected_byte[addr]) begin
      int export_id;
      export_id = byte_export[addr];
      if (!env.memory.byte_written(addr)) continue;
      if (env.memory.read_byte(addr) != expected_byte[addr]) begin
        if (!wrong.exists(export_id)) begin
          wrong[export_id] = 0;
          first[export_id] = $sformatf("0x%0h holds %02h, expected %02h", addr,
                                       env.memory.read_byte(addr), expected_byte[addr]);
        end
        wrong[export_id]++;
      end
    end
    foreach (jobs[i]) begin
      for (int bank = 0; bank < 3; bank++) begin
        int export_id;
        export_id = i * 3 + bank;
        if (wrong.exists(export_id)) begin
          msv_tb_report::fail($sformatf("%s: bank %0d, %0d written bytes not its own result, %s",
                                        jobs[i].describe(), bank, wrong[export_id],
                                        first[export_id]));
        end
      end
    end
  endfunction

  task body();
    longint idle_by;
    bit [31:0] status;
    bit [31:0] head;
    bit open;
    int records;

    for (int i = 0; i < job_count; i++) begin
      jobs.push_back(env.fixed_job(4, 1, 1, 1, out_mask));
      jobs[i].allowed_flags = 4'b0101;
      expect_bytes(jobs[i], i);
    end

    // SIGMA tells the jobs apart, V of K = 1 does not
    foreach (jobs[i]) begin
      for (int j = 0; j < i; j++) begin
        msv_tb_report::check(jobs[i].sigma[0] != jobs[j].sigma[0], $sformatf(
                             "jobs %0d and %0d have the same SIGMA", j, i));
      end
    end

    watch_aw();
    post_jobs();
    idle_by = export_end_bound() + RECORD_TURN * job_count;
    env.max_cycles = env.cycle + longint'(idle_by - longint'(env.now())) + 5000;
    msv_tb_report::note($sformatf("idle by %0d, %0d cycles from now", idle_by,
                                  idle_by - longint'(env.now())));
    while (!all_posted) @(env.sys.cb);
    foreach (jobs[i]) msv_tb_report::note(jobs[i].describe());
    env.wait_records((idle_by > longint'(env.now())) ? idle_by - longint'(env.now()) : 0);
    forever begin
      env.apb.read(REG_STATUS, status);
      open = transfers_open();
      if ((status[0] && !open) || longint'(env.now()) > idle_by) break;
      repeat (20) @(env.sys.cb);
    end
    msv_tb_report::check(status[0] && !open, $sformatf(
                         "STATUS %08h with %0s at %0d, expected IDLE and nothing open by %0d",
                         status, open ? "an AXI transfer open" : "no AXI transfer open",
                         env.now(), idle_by));
    msv_tb_report::note($sformatf("STATUS %08h at %0d, bound %0d", status, env.now(), idle_by));

    // Nothing further once idle
    records = env.scoreboard.records;
    repeat (500) @(env.sys.cb);
    env.apb.read(ring_reg(0, RING_CRING_HEAD), head);
    msv_tb_report::check(env.scoreboard.records == job_count && records == job_count &&
                         int'(head) == job_count % cring_size, $sformatf(
                         "%0d records, CRING_HEAD %0d, expected %0d", env.scoreboard.records,
                         head, job_count));
    check_exports();
    check_bytes();
  endtask
endclass

// Six jobs with every export at the reset WRITE_ALLOW, answered 3,000 cycles late
class msv_tb_test_place_takeover extends msv_tb_takeover_test;
  function new(msv_tb_env env);
    super.new(env);
    job_count = 6;
    allow = 256;
    response = 3000;
    out_mask = 4'b1111;
  endfunction
endclass

// Eight jobs at WRITE_ALLOW 2,000, answered 6,000 cycles late, so an old request can be taken
// after the next job of its bank has filled the export buffer
class msv_tb_test_place_takeover_data extends msv_tb_takeover_test;
  function new(msv_tb_env env);
    super.new(env);
    job_count = 8;
    allow = 2000;
    response = 6000;
    out_mask = 4'b1111;
  endfunction
endclass

// Twelve jobs with SIGMA, V and U at WRITE_ALLOW 0, answered 800 cycles late. More jobs than
// job slots, so each is posted once the record eight places earlier is read.
class msv_tb_test_place_takeover_stream extends msv_tb_takeover_test;
  function new(msv_tb_env env);
    super.new(env);
    job_count = 12;
    allow = 0;
    response = 800;
    out_mask = 4'b0111;
  endfunction

  task post_jobs();
    place_rings(jobs, env.now() + env.earliest_lead() + 200);
    fork
      begin
        env.firmware.post_in_order(jobs);
        all_posted = 1;
      end
    join_none
  endtask
endclass

// Further rules of the interface specification: a slot-relative release is corrected by a
// timebase jump only until the job is admitted. Two jobs name the slot of a strobe at
// 100,000, B at offset 1,500 and A at the first admissible offset from 3,000. Both are
// admitted soon after the strobe, B starts at 101,500, and a jump of +5,000 follows 102,000.
// A has not started, so it retires with TIMEBASE_JUMP and the release and deadline_time it
// was admitted with. B is in flight and carries TIMEBASE_JUMP with its own release, and its
// deadline of its latency plus 2,000 cycles counts from that release, so the jump makes it
// miss. A release corrected by the jump would put B's deadline_time 5,000 later and avoid the
// miss.
class msv_tb_test_slot_jump_admitted extends msv_tb_test;
  localparam longint unsigned STROBE = 100_000;
  localparam longint unsigned JUMP_AFTER = 102_000;
  localparam longint signed JUMP = 5000;

  function new(msv_tb_env env);
    super.new(env);
  endfunction

  task setup();
    env.timebase_start = 95_000;
    env.admit_window   = 2000;
  endtask

  function msv_tb_job slot_job(bit [7:0] slot, longint unsigned offset, int unsigned deadline);
    msv_tb_job job;
    job = env.fixed_job(16, build_k(4), build_k(4), 4, 4'hf);
    job.slot_rel = 1;
    job.slot_id = slot;
    job.release_field = offset;
    job.release_time = STROBE + offset;
    job.release_known = 1;
    job.deadline = deadline;
    return job;
  endfunction

  task body();
    msv_tb_job early;
    msv_tb_job late;
    msv_tb_job jobs[$];
    bit [31:0] count;
    longint release_time;
    env.time_generator.set_strobes(STROBE, 0);
    env.apb.read(REG_SLOT_COUNT, count);

    early = slot_job(8'(count + 1), 1500, 0);
    early.deadline = msv_tb_schedule::total_latency(early) + 2000;
    early.allowed_flags = 4'b1001;
    env.schedule.admit(early, longint'(early.release_time));
    release_time = env.schedule.earliest_release(early, STROBE + 3000);
    late = slot_job(8'(count + 1), release_time - STROBE, 3000);
    late.expect_outcome(OUTCOME_TIMEBASE_JUMP);
    env.schedule.admit(late, release_time);
    msv_tb_report::check(late.release_time - env.admit_window > STROBE + 100 &&
                         late.release_time - env.admit_window + 100 < JUMP_AFTER &&
                         early.release_time + 100 < JUMP_AFTER &&
                         late.release_time > JUMP_AFTER, $sformatf(
                         "releases %0d and %0d do not frame the jump after %0d",
                         early.release_time, late.release_time, JUMP_AFTER));
    jobs = '{early, late};
    env.firmware.post(jobs);
    env.time_generator.schedule_jump(JUMP_AFTER, JUMP);
    env.time_generator.wait_until(STROBE + 1);
    env.time_generator.stop_strobes();
    env.wait_records(30_000);

    msv_tb_report::check(early.done && early.outcome == OUTCOME_OK &&
                         early.flags == 4'b1001 && early.record[5] == STROBE + 1500 &&
                         early.record[6] == STROBE + 1500 + early.deadline, $sformatf(
                         "%s: outcome %0d flags %04b release_time %0d deadline_time %0d, expected TIMEBASE_JUMP and DEADLINE_MISS against the release as admitted",
                         early.describe(), early.outcome, early.flags, early.record[5],
                         early.record[6]));
    msv_tb_report::check(early.record[3] > early.record[6] &&
                         early.record[3] < early.record[6] + longint'(JUMP), $sformatf(
                         "%s: wb_time %0d, expected past deadline_time %0d by less than the jump",
                         early.describe(), early.record[3], early.record[6]));
    msv_tb_report::check(late.done && late.outcome == OUTCOME_TIMEBASE_JUMP &&
                         late.record[5] == late.release_time &&
                         late.record[6] == late.release_time + late.deadline, $sformatf(
                         "%s: outcome %0d release_time %0d deadline_time %0d, expected TIMEBASE_JUMP with the release as admitted",
                         late.describe(), late.outcome, late.record[5], late.record[6]));
  endtask
endclass

function automatic msv_tb_test create_wport_test(string name, msv_tb_env env);
  msv_tb_test_column_first column_first;
  msv_tb_test_place_wait place_wait;
  msv_tb_test_slot_jump_admitted slot_jump_admitted;
  msv_tb_test_place_takeover place_takeover;
  msv_tb_test_place_takeover_data place_takeover_data;
  msv_tb_test_place_takeover_stream place_takeover_stream;
  case (name)
    "column_first": begin
      column_first = new(env);
      return column_first;
    end
    "place_wait": begin
      place_wait = new(env);
      return place_wait;
    end
    "slot_jump_admitted": begin
      slot_jump_admitted = new(env);
      return slot_jump_admitted;
    end
    "place_takeover": begin
      place_takeover = new(env);
      return place_takeover;
    end
    "place_takeover_data": begin
      place_takeover_data = new(env);
      return place_takeover_data;
    end
    "place_takeover_stream": begin
      place_takeover_stream = new(env);
      return place_takeover_stream;
    end
    default: return create_ctrl_test(name, env);
  endcase
endfunction
