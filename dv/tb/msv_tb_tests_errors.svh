// Bus error and slow-memory tests, with every export checked against a marker pattern

// One expected piece of an export: a 64-bit word, an int16 sample or a shift byte
class msv_tb_export_unit;
  longint unsigned addr;
  int bytes;
  bit [63:0] value;
endclass

// Expected exports of one job, taken when the job is posted
class msv_tb_export_ledger;
  msv_tb_job job;
  msv_tb_export_unit entries[4][$];
  int missing[4];
  int missing_in_error[4];
  int wrong;
  int partial;
  bit checked;
  string first_problem;
  int wrong_kind;
  int wrong_index;
  bit [63:0] wrong_seen;

  // Model scratch for the int16 U export
  int h_words[msv_pkg::M_MAX*msv_pkg::K_MAX];
  int v_words[2*msv_pkg::K_MAX*msv_pkg::K_MAX];
  int inv_sigma_words[msv_pkg::K_MAX];
  int u_words[2*msv_pkg::M_MAX*msv_pkg::K_MAX];
  int u_scale_words[msv_pkg::K_MAX];

  static function bit [7:0] marker_byte(longint unsigned addr);
    return 8'hA5 ^ 8'(addr * 8'h3B);
  endfunction

  function void add_unit(int kind, longint unsigned addr, int bytes, bit [63:0] value);
    msv_tb_export_unit unit;
    unit = new();
    unit.addr = addr;
    unit.bytes = bytes;
    unit.value = value;
    entries[kind].push_back(unit);
  endfunction

  // Expected words from the model results that the scoreboard holds after posting
  function void take(msv_tb_job posted);
    job = posted;
    if (job.model_status != MSV_MODEL_OK) return;
    if (job.out_mask[OUT_GRAM]) begin
      for (int w = 0; w < job.k * (job.k + 1) / 2; w++) begin
        add_unit(0, job.gram_addr + 8 * w, 8, {job.gram[2*w+1], job.gram[2*w]});
      end
    end
    if (job.out_mask[OUT_SIGMA]) begin
      for (int column = 0; column < job.t; column++) begin
        add_unit(1, job.sv_addr + 8 * column, 8, {job.inv_sigma[column], job.sigma[column]});
      end
    end
    if (job.out_mask[OUT_V]) begin
      for (int column = 0; column < job.t; column++) begin
        for (int row = 0; row < job.k; row++) begin
          int index;
          index = 2 * (column * job.k + row);
          add_unit(2, job.sv_addr + 256 + 32 * job.k_quads() * column + 8 * row, 8,
                   {job.v[index+1], job.v[index]});
        end
      end
    end
    if (job.out_mask[OUT_U] && !job.u_int16) begin
      for (int column = 0; column < job.t; column++) begin
        for (int row = 0; row < job.m; row++) begin
          int index;
          index = 2 * (column * job.m + row);
          add_unit(3, job.u_addr + longint'(job.u_stride) * column + 8 * row, 8,
                   {job.u[index+1], job.u[index]});
        end
      end
    end
    if (job.out_mask[OUT_U] && job.u_int16) take_u_int16();
  endfunction

  // The scoreboard predicts the FP32 U, so the int16 form comes from the model here
  function void take_u_int16();
    int status;
    for (int i = 0; i < job.m * job.k; i++) h_words[i] = job.h[i];
    for (int i = 0; i < 2 * job.k * job.t; i++) v_words[i] = job.v[i];
    for (int i = 0; i < job.t; i++) inv_sigma_words[i] = job.inv_sigma[i];
    status = msv_model_stage_ub(job.m, job.k, job.t, 1, h_words, v_words, inv_sigma_words,
                                u_words, u_scale_words);
    msv_tb_report::check(status == MSV_MODEL_OK, $sformatf(
                         "%s: the model returned %0d for the int16 U", job.describe(), status));
    for (int column = 0; column < job.t; column++) begin
      add_unit(3, job.u_addr + column, 1, 64'(u_scale_words[column][7:0]));
      for (int row = 0; row < job.m; row++) begin
        int index;
        index = 2 * (column * job.m + row);
        add_unit(3, job.u_addr + 32 + longint'(job.u_stride) * column + 4 * row, 4,
                 64'({u_words[index+1][15:0], u_words[index][15:0]}));
      end
    end
  endfunction

  function void fill_marker(msv_tb_axi_memory memory);
    foreach (entries[kind, i]) begin
      for (int b = 0; b < entries[kind][i].bytes; b++) begin
        memory.write_byte(entries[kind][i].addr + b, marker_byte(entries[kind][i].addr + b));
      end
    end
  endfunction

  // The scoreboard permits the FP32 layout of U, so an int16 job gets its own bytes instead
  function void permit_u_int16(msv_tb_axi_memory memory);
    int key;
    if (!(job.out_mask[OUT_U] && job.u_int16)) return;
    key = msv_tb_scoreboard::owner_key(job, 3);
    for (int column = 0; column < job.t; column++) begin
      memory.permit(job.u_addr + longint'(job.u_stride) * column, 8 * job.m, key, 0);
    end
    foreach (entries[3][i]) memory.permit(entries[3][i].addr, entries[3][i].bytes, key, 1);
  endfunction

  function void revoke(msv_tb_axi_memory memory);
    int key;
    key = msv_tb_scoreboard::owner_key(job, 3);
    foreach (entries[3][i]) memory.permit(entries[3][i].addr, entries[3][i].bytes, key, 0);
  endfunction

  static function bit in_error_burst(msv_tb_axi_memory memory, longint unsigned addr);
    foreach (memory.error_events[i]) begin
      if (memory.error_events[i].is_write && addr >= memory.error_events[i].addr &&
          addr < memory.error_events[i].addr + 32 * memory.error_events[i].beats)
        return 1;
    end
    return 0;
  endfunction

  // Every unit holds the model value or its marker, never a mix or another value
  function void audit(msv_tb_axi_memory memory);
    wrong = 0;
    partial = 0;
    first_problem = "";
    wrong_kind = -1;
    foreach (entries[kind]) begin
      missing[kind] = 0;
      missing_in_error[kind] = 0;
      foreach (entries[kind][i]) begin
        msv_tb_export_unit unit;
        bit [63:0] seen;
        bit [63:0] marker;
        int written;
        unit = entries[kind][i];
        written = memory.count_written(unit.addr, unit.bytes);
        seen = '0;
        marker = '0;
        for (int b = 0; b < unit.bytes; b++) begin
          seen[8*b+:8]   = memory.read_byte(unit.addr + b);
          marker[8*b+:8] = marker_byte(unit.addr + b);
        end
        if (written == 0) begin
          missing[kind]++;
          if (in_error_burst(memory, unit.addr)) missing_in_error[kind]++;
          if (seen != marker) begin
            wrong++;
            if (first_problem == "")
              first_problem = $sformatf("unwritten %0d bytes at 0x%0h changed to %0h", unit.bytes,
                                        unit.addr, seen);
          end
        end else if (written != unit.bytes) begin
          partial++;
          if (first_problem == "")
            first_problem = $sformatf("%0d of %0d bytes at 0x%0h written", written, unit.bytes,
                                      unit.addr);
        end else if (seen != unit.value) begin
          wrong++;
          if (wrong_kind < 0) begin
            wrong_kind  = kind;
            wrong_index = i;
            wrong_seen  = seen;
          end
          if (first_problem == "")
            first_problem = $sformatf("%s unit %0d at 0x%0h: expected %0h, seen %0h",
                                      msv_tb_scoreboard::export_name(kind), i, unit.addr,
                                      unit.value, seen);
        end
      end
    end
  endfunction

  function int total_missing();
    int count = 0;
    foreach (missing[kind]) count += missing[kind];
    return count;
  endfunction

  function int total_missing_outside_errors();
    int count = 0;
    foreach (missing[kind]) count += missing[kind] - missing_in_error[kind];
    return count;
  endfunction

  function int total_units();
    int count = 0;
    foreach (entries[kind]) count += entries[kind].size();
    return count;
  endfunction
endclass

// Posting with ledgers, and the checks that every test here ends with
class msv_tb_test_errors extends msv_tb_test;
  msv_tb_export_ledger ledgers[$];
  int overruns;
  bit relocated[msv_tb_job];

  function new(msv_tb_env env);
    super.new(env);
  endfunction

  // An int16 U starts its columns 32 bytes in, so it gets a region of its own. The drain
  // bound counts the bursts at the export's addresses, so this comes before placement.
  function void place_u_int16(msv_tb_job job);
    if (!job.u_int16 || relocated.exists(job)) return;
    job.u_addr = env.firmware.allocate(longint'(job.u_stride) * job.t + 32);
    relocated[job] = 1;
  endfunction

  // The scoreboard still checks records and order, and the ledgers replace its export check
  task post_tracked(msv_tb_job jobs[$]);
    foreach (jobs[i]) begin
      jobs[i].check_data = 0;
      place_u_int16(jobs[i]);
    end
    env.firmware.post(jobs);
    foreach (jobs[i]) begin
      msv_tb_export_ledger ledger;
      ledger = new();
      ledger.take(jobs[i]);
      msv_tb_report::check(jobs[i].model_status == MSV_MODEL_OK, $sformatf(
                           "%s: no model results, the model returned %0d", jobs[i].describe(),
                           jobs[i].model_status));
      ledger.fill_marker(env.memory);
      ledger.permit_u_int16(env.memory);
      ledgers.push_back(ledger);
    end
  endtask

  function msv_tb_export_ledger ledger_of(msv_tb_job job);
    foreach (ledgers[i]) if (ledgers[i].job == job) return ledgers[i];
    return null;
  endfunction

  // An export counts as being written until its last write response, so WRITE_OVERRUN must
  // be set when words are missing or a response came after the reservation end, and must be
  // clear when every export had all its words and responses before it. Responses within two
  // cycles of the end may go either way.
  function int overrun_expected(msv_tb_export_ledger ledger, int missing_outside);
    msv_tb_job job;
    bit late;
    bit early;
    job = ledger.job;
    if (missing_outside > 0) return 1;
    late  = 0;
    early = 1;
    for (int kind = 0; kind < 4; kind++) begin
      int key;
      longint finish;
      if (!job.out_mask[msv_tb_scoreboard::export_bit(kind)]) continue;
      key = msv_tb_scoreboard::owner_key(job, kind);
      finish = reservation_end(job, (kind == 0) ? 0 : (kind == 3) ? 2 : 1);
      if (!env.memory.owner_b_count.exists(key)) begin
        early = 0;
        continue;
      end
      if (longint'(env.memory.owner_last_b_timebase[key]) > finish + 1) late = 1;
      if (longint'(env.memory.owner_last_b_timebase[key]) > finish - 2) early = 0;
    end
    return late ? 1 : early ? 0 : -1;
  endfunction

  // Missing words are allowed only inside a failed burst or with WRITE_OVERRUN
  function void check_ledger(msv_tb_export_ledger ledger);
    msv_tb_job job;
    int outside;
    int expected;
    job = ledger.job;
    if (!job.done || ledger.checked) return;
    ledger.checked = 1;
    ledger.audit(env.memory);
    if (job.outcome != OUTCOME_OK) begin
      msv_tb_report::check(ledger.total_missing() == ledger.total_units() && ledger.wrong == 0,
                           $sformatf("%s: outcome %0d with %0d of %0d export entries written; %s",
                                     job.describe(), job.outcome,
                                     ledger.total_units() - ledger.total_missing(),
                                     ledger.total_units(), ledger.first_problem));
      ledger.revoke(env.memory);
      return;
    end
    outside = ledger.total_missing_outside_errors();
    msv_tb_report::check(ledger.wrong == 0 && ledger.partial == 0, $sformatf(
                         "%s: %0d export entries wrong, %0d partly written; %s%s", job.describe(),
                         ledger.wrong, ledger.partial, ledger.first_problem,
                         owner_of_word(ledger)));
    expected = overrun_expected(ledger, outside);
    msv_tb_report::check(expected < 0 || job.flags[FLAG_WRITE_OVERRUN] == expected, $sformatf(
                         "%s: WRITE_OVERRUN %0d with %0d entries missing outside failed bursts, expected %0d",
                         job.describe(), job.flags[FLAG_WRITE_OVERRUN], outside, expected));
    if (job.flags[FLAG_WRITE_OVERRUN]) overruns++;
    msv_tb_report::note($sformatf(
                        "%s: flags %04b, missing GRAM %0d SIGMA %0d V %0d U %0d (%0d in failed bursts)",
                        job.describe(), job.flags, ledger.missing[0], ledger.missing[1],
                        ledger.missing[2], ledger.missing[3],
                        ledger.total_missing() - outside));
    ledger.revoke(env.memory);
  endfunction

  // Which other job's export holds the first wrong word, at the same place in its export
  function string owner_of_word(msv_tb_export_ledger ledger);
    int kind;
    int index;
    kind  = ledger.wrong_kind;
    index = ledger.wrong_index;
    if (kind < 0) return "";
    foreach (ledgers[i]) begin
      if (ledgers[i] != ledger && index < ledgers[i].entries[kind].size() &&
          ledgers[i].entries[kind][index].value == ledger.wrong_seen)
        return $sformatf(" (the same word of job %0d)", ledgers[i].job.id);
    end
    return " (no other job of the test has this word there)";
  endfunction

  function void check_ledgers();
    foreach (ledgers[i]) check_ledger(ledgers[i]);
  endfunction

  // Bus error capture registers against the memory model's latest error of that kind
  task check_capture(string what, int source, int ring, bit [1:0] resp,
                     longint unsigned burst_addr);
    bit [31:0] info;
    bit [31:0] addr_lo;
    bit [31:0] addr_hi;
    env.apb.read(REG_BUSERR_INFO, info);
    env.apb.read(REG_BUSERR_ADDR_LO, addr_lo);
    env.apb.read(REG_BUSERR_ADDR_HI, addr_hi);
    msv_tb_report::check(info[31] && info[1:0] == 2'(source) && info[3:2] == 2'(ring) &&
                         info[5:4] == resp && info[30:6] == 0, $sformatf(
                         "%s: BUSERR_INFO %08h, expected source %0d ring %0d response %0d",
                         what, info, source, ring, resp));
    msv_tb_report::check({addr_hi, addr_lo} == burst_addr, $sformatf(
                         "%s: BUSERR_ADDR %0h, expected burst address %0h", what,
                         {addr_hi, addr_lo}, burst_addr));
  endtask

  task check_bus_error_irq(string what);
    bit [31:0] status;
    env.apb.read(REG_IRQ_STATUS, status);
    msv_tb_report::check(status[IRQ_BUS_ERROR], $sformatf(
                         "%s: IRQ_STATUS %02h without BUS_ERROR", what, status));
    env.apb.write(REG_IRQ_STATUS, 32'(1 << IRQ_BUS_ERROR));
  endtask

  // Latest error event of the memory model on the read or the write side
  function msv_tb_error_event latest_error(bit is_write);
    for (int i = env.memory.error_events.size() - 1; i >= 0; i--) begin
      if (env.memory.error_events[i].is_write == is_write) return env.memory.error_events[i];
    end
    return null;
  endfunction

  // Bank reservation of one export, as admission computes it (kind 0 Gram, 1 Σ/V, 2 U)
  function longint reservation_end(msv_tb_job job, int kind);
    int stage;
    stage = msv_tb_schedule::producer_stage(kind);
    return longint'(job.release_time) + msv_tb_schedule::stage_offset(job, stage) +
        msv_tb_schedule::stage_latency(job, stage) + env.schedule.admitted_drain_bound(job, kind);
  endfunction

  function longint producer_start(msv_tb_job job, int kind);
    return longint'(job.release_time) +
        msv_tb_schedule::stage_offset(job, msv_tb_schedule::producer_stage(kind));
  endfunction
endclass

// One export kind overrunning its bank, with the producer of the job two places later
// writing that bank from the cycle the reservation ends. WRITE_ALLOW is raised just enough
// for the bank to decide those releases, and every write beat is followed by a gap that
// makes the drain take twice the drain bound.
class msv_tb_test_overrun extends msv_tb_test_errors;
  int kind;
  bit u_int16;

  function new(msv_tb_env env, int kind, bit u_int16 = 0);
    super.new(env);
    this.kind = kind;
    this.u_int16 = u_int16;
  endfunction

  // Schedule kind of the export bank (0 Gram, 1 Σ/V, 2 U)
  function int bank_kind();
    return (kind == 0) ? 0 : (kind == 1) ? 1 : 2;
  endfunction

  // One granule per job, so granules never decide a release
  function msv_tb_job make_job();
    msv_tb_job job;
    int m;
    int k;
    m = msv_pkg::M_MAX / 4;
    k = (kind == 3) ? ((msv_pkg::K_MAX < 4) ? msv_pkg::K_MAX : 4) :
        ((msv_pkg::K_MAX < m) ? msv_pkg::K_MAX : m);
    job = env.fixed_job(m, k, k, 1, (kind == 0) ? 4'b1000 : (kind == 1) ? 4'b0011 : 4'b0100);
    job.u_int16 = u_int16;
    place_u_int16(job);
    job.allowed_flags = 4'b0101;
    return job;
  endfunction

  // Smallest WRITE_ALLOW at which the bank, not a stage, places the job two later
  function int bank_write_allow(msv_tb_job jobs[$], longint not_before);
    msv_tb_schedule scratch;
    longint releases[$];
    longint release_time;
    longint needed;
    int stage;
    scratch = new();
    scratch.prefetch_allow = env.prefetch_allow;
    scratch.write_allow = 0;
    release_time = not_before;
    foreach (jobs[i]) begin
      release_time = scratch.earliest_release(jobs[i], release_time);
      scratch.admit(jobs[i], release_time);
      releases.push_back(release_time);
    end
    stage = msv_tb_schedule::producer_stage(bank_kind());
    needed = 0;
    for (int i = 0; i + 2 < jobs.size(); i++) begin
      longint gap;
      gap = (releases[i+2] + msv_tb_schedule::stage_offset(jobs[i+2], stage)) -
          (releases[i] + msv_tb_schedule::stage_offset(jobs[i], stage) +
           msv_tb_schedule::stage_latency(jobs[i], stage)) -
          scratch.drain_bound(jobs[i], bank_kind());
      if (gap > needed) needed = gap;
    end
    return int'(needed);
  endfunction

  task body();
    msv_tb_job jobs[$];
    longint not_before;
    int write_allow;
    int beats;
    int contested;
    int contested_overruns;
    for (int i = 0; i < 6; i++) jobs.push_back(make_job());
    not_before = longint'(env.now() + env.earliest_lead() + 500);
    write_allow = bank_write_allow(jobs, not_before);
    env.write_allow = write_allow;
    env.schedule.write_allow = write_allow;
    env.apb.write(REG_WRITE_ALLOW, write_allow);
    beats = env.schedule.export_beats(jobs[0], bank_kind());
    env.memory.knobs.w_beat_gap =
        int'((2 * env.schedule.drain_bound(jobs[0], bank_kind()) + beats - 1) / beats);
    msv_tb_report::note($sformatf("%s export of %0d beats in %0d bursts: WRITE_ALLOW %0d, drain bound %0d, %0d idle cycles after every write beat",
                                  msv_tb_scoreboard::export_name(kind), beats,
                                  msv_tb_schedule::export_bursts(jobs[0], bank_kind()), write_allow,
                                  env.schedule.drain_bound(jobs[0], bank_kind()),
                                  env.memory.knobs.w_beat_gap));
    env.schedule.clear();
    place_earliest(jobs, not_before);
    post_tracked(jobs);
    env.wait_records(last_finish(jobs) - env.now() +
                     longint'(jobs.size() * (env.memory.knobs.w_beat_gap + 1) * (beats + 8)) +
                     20_000);
    check_ledgers();

    // Pairs that share a bank, where the newer producer starts as the older reservation ends
    contested = 0;
    contested_overruns = 0;
    for (int i = 0; i + 2 < jobs.size(); i++) begin
      if (producer_start(jobs[i+2], bank_kind()) == reservation_end(jobs[i], bank_kind())) begin
        contested++;
        if (jobs[i].done && jobs[i].flags[FLAG_WRITE_OVERRUN]) contested_overruns++;
      end
    end
    msv_tb_report::note($sformatf("%s export: %0d of %0d jobs overran, %0d bank hand-overs at the reservation end, %0d of them overran",
                                  msv_tb_scoreboard::export_name(kind),
                                  overruns, jobs.size(), contested, contested_overruns));
    msv_tb_report::check(contested_overruns > 0, $sformatf(
                         "%s export: no overrun met the next producer of its bank, the test missed its case",
                         msv_tb_scoreboard::export_name(kind)));
  endtask
endclass

// Memory that stalls one write channel only (AW, W or B), with random jobs and outputs
class msv_tb_test_stall extends msv_tb_test_errors;
  string channel;

  function new(msv_tb_env env, string channel);
    super.new(env);
    this.channel = channel;
  endfunction

  task setup();
    case (channel)
      "aw": env.memory.knobs.aw_ready_percent = 3;
      "w": env.memory.knobs.w_ready_percent = 3;
      default: begin
        env.memory.knobs.write_latency_min = 1500;
        env.memory.knobs.write_latency_max = 3000;
      end
    endcase
    env.write_allow = 0;
  endtask

  task body();
    msv_tb_job jobs[$];
    int count;
    count = 8;
    void'($value$plusargs("JOBS=%d", count));
    for (int i = 0; i < count; i++) begin
      msv_tb_job job;
      int k;
      k = $urandom_range(1, (msv_pkg::K_MAX < 8) ? msv_pkg::K_MAX : 8);
      job = env.fixed_job($urandom_range(k, msv_pkg::M_MAX), k, $urandom_range(1, k),
                          $urandom_range(1, 4), ($urandom_range(0, 1) != 0) ? 4'hf :
                          4'($urandom_range(1, 15)));
      job.u_int16 = $urandom_range(0, 1);
      place_u_int16(job);
      job.allowed_flags = 4'b0101;
      jobs.push_back(job);
    end
    place_earliest(jobs, env.now() + env.earliest_lead());
    post_tracked(jobs);
    env.wait_records(last_finish(jobs) - env.now() + 80_000);
    check_ledgers();
    msv_tb_report::note($sformatf("%s stalled: %0d of %0d jobs overran", channel, overruns,
                                  jobs.size()));
    if (channel != "b") begin
      msv_tb_report::check(overruns > 0, $sformatf(
                           "%s stalled: no export overran, the test missed its case", channel));
    end
  endtask
endclass

// A channel read error and an export write error on each ring in turn
class msv_tb_test_bus_error_rings extends msv_tb_test_errors;
  function new(msv_tb_env env);
    super.new(env);
    rings_used = 4;
  endfunction

  function msv_tb_job small_job(int ring);
    int k;
    k = $urandom_range(1, (msv_pkg::K_MAX < 8) ? msv_pkg::K_MAX : 8);
    return env.fixed_job($urandom_range((k > 8) ? k : 8, 48), k, $urandom_range(1, k),
                         $urandom_range(1, 4), 4'hf, ring);
  endfunction

  task run_alone(msv_tb_job job);
    msv_tb_job jobs[$];
    jobs.push_back(job);
    env.schedule.clear();
    place_earliest(jobs, env.now() + env.earliest_lead() + 200);
    post_tracked(jobs);
    env.wait_records(last_finish(jobs) - env.now() + 20_000);
    check_ledger(ledger_of(job));
  endtask

  task body();
    for (int ring = 0; ring < 4; ring++) begin
      msv_tb_job reader;
      msv_tb_job writer;
      msv_tb_error_event seen;
      longint unsigned row_addr;
      longint unsigned target;
      bit [1:0] resp;
      string what;

      // Channel read error on one row
      resp = (ring % 2 == 0) ? RESP_SLVERR : RESP_DECERR;
      reader = small_job(ring);
      row_addr = reader.in_addr + longint'(reader.in_stride) * $urandom_range(0, reader.m - 1);
      env.memory.add_error_region(row_addr, 32, resp, 1, 0);
      reader.expect_outcome(OUTCOME_INPUT_BUS_ERROR);
      run_alone(reader);
      what = $sformatf("ring %0d channel read error", ring);
      seen = latest_error(0);
      msv_tb_report::check(seen != null && seen.addr == row_addr, $sformatf(
                           "%s: no error read at the row address %0h", what, row_addr));
      check_capture(what, 1, ring, resp, row_addr);
      check_bus_error_irq(what);
      env.memory.error_regions.delete();

      // Export write error: Gram, V, FP32 U and int16 U on rings 0 to 3
      resp = (ring % 2 == 0) ? RESP_DECERR : RESP_SLVERR;
      writer = small_job(ring);
      writer.u_int16 = (ring == 3);
      place_u_int16(writer);
      case (ring)
        0: target = writer.gram_addr;
        1: target = writer.sv_addr + 256;
        2: target = writer.u_addr + longint'(writer.u_stride) * (writer.t - 1);
        default: target = writer.u_addr + 32;
      endcase
      env.memory.add_error_region(target, 32, resp, 0, 1);
      writer.allowed_flags = 4'b0011;
      run_alone(writer);
      what = $sformatf("ring %0d export write error", ring);
      seen = latest_error(1);
      msv_tb_report::check(
          seen != null && target >= seen.addr && target < seen.addr + 32 * seen.beats,
          $sformatf("%s: no failed write burst over %0h", what, target));
      msv_tb_report::check(writer.done && writer.flags[FLAG_WRITE_BUS_ERROR], $sformatf(
                           "%s: %s without WRITE_BUS_ERROR", what, writer.describe()));
      if (seen != null) check_capture(what, 2, ring, resp, seen.addr);
      check_bus_error_irq(what);
      env.memory.error_regions.delete();
    end
  endtask
endclass

// A channel read error and an export write error accepted by the block in one cycle
class msv_tb_test_error_same_cycle extends msv_tb_test_errors;
  function new(msv_tb_env env);
    super.new(env);
    rings_used = 4;
  endfunction

  task setup();
    env.memory.knobs.pair_errors = 1;
  endtask

  // The read error is held until the write error is ready, so the reader's release must
  // come after the writer's export
  task pair(int writer_ring, int reader_ring, int export_kind, bit [1:0] write_resp,
            bit [1:0] read_resp);
    msv_tb_job writer;
    msv_tb_job reader;
    msv_tb_job jobs[$];
    longint unsigned row_addr;
    longint unsigned target;
    longint export_ready;
    int pairs_before;
    msv_tb_error_event seen;
    string what;
    writer = env.fixed_job(32, 4, 4, 2, 4'hf, writer_ring);
    reader = env.fixed_job(32, 4, 4, 2, 4'hf, reader_ring);
    target = (export_kind == 0) ? writer.gram_addr : writer.u_addr;
    env.memory.add_error_region(target, 32, write_resp, 0, 1);
    writer.allowed_flags = 4'b0011;
    row_addr = reader.in_addr + 3 * longint'(reader.in_stride);
    env.memory.add_error_region(row_addr, 32, read_resp, 1, 0);
    reader.expect_outcome(OUTCOME_INPUT_BUS_ERROR);

    env.schedule.clear();
    jobs.push_back(writer);
    place_earliest(jobs, env.now() + env.earliest_lead() + 200);
    export_ready = producer_start(writer, (export_kind == 0) ? 0 : 2) +
        msv_tb_schedule::stage_latency(writer, msv_tb_schedule::producer_stage(
                                       (export_kind == 0) ? 0 : 2));
    jobs.delete();
    jobs.push_back(reader);
    place_earliest(jobs, export_ready + 2500);
    jobs.push_front(writer);
    pairs_before = env.memory.paired_errors;
    post_tracked(jobs);
    env.wait_records(last_finish(jobs) - env.now() + 20_000);
    check_ledgers();

    what = $sformatf("read error on ring %0d with %s write error on ring %0d", reader_ring,
                     msv_tb_scoreboard::export_name((export_kind == 0) ? 0 : 3), writer_ring);
    msv_tb_report::check(env.memory.paired_errors == pairs_before + 1, $sformatf(
                         "%s: the two errors did not meet in one cycle", what));
    seen = latest_error(1);
    msv_tb_report::check(writer.done && writer.outcome == OUTCOME_OK &&
                         writer.flags[FLAG_WRITE_BUS_ERROR], $sformatf(
                         "%s: writer %s without WRITE_BUS_ERROR", what, writer.describe()));
    msv_tb_report::check(reader.done && reader.outcome == OUTCOME_INPUT_BUS_ERROR, $sformatf(
                         "%s: reader %s outcome %0d", what, reader.describe(), reader.outcome));

    // Only the write is captured when both fail in one cycle
    if (seen != null) check_capture(what, 2, writer_ring, write_resp, seen.addr);
    check_bus_error_irq(what);
    env.memory.error_regions.delete();
  endtask

  task body();
    pair(1, 2, 0, RESP_SLVERR, RESP_DECERR);
    pair(0, 3, 2, RESP_DECERR, RESP_SLVERR);
  endtask
endclass

// Read data of descriptor fetches and channel rows interleaved beat by beat. A ring fetches
// its next descriptor when its head is taken, and the job taken starts its prefetch then, or
// at the latest ADMIT_WINDOW - PREFETCH_ALLOW cycles later, so the descriptor read meets the
// rows of that job. The R channel is the slower side, which keeps rows ready behind every
// descriptor beat, a ready burst of the other ID mostly takes the next beat in the middle of a
// burst, and the descriptor latency is drawn up to that wait plus the time that the rows of the
// smallest job take at that rate on this build. PREFETCH_ALLOW covers the rows of the largest
// job twice, and the window only just exceeds it, so few admitted jobs wait for their release
// and a job slot is free when a head is taken.
class msv_tb_test_read_interleave extends msv_tb_test;
  localparam int R_VALID_PERCENT = 35;
  // ADMIT_WINDOW - PREFETCH_ALLOW, the longest wait of a prefetch for its granules after the
  // head is taken. The smallest window that admits a head known before it enters the window is
  // PREFETCH_ALLOW + 95 (interface specification, Admission), and 12 cycles are kept beyond it.
  localparam int PREFETCH_LAG = 107;
  int job_count = 24;
  int minimum = 8;

  function new(msv_tb_env env);
    super.new(env);
  endfunction

  static function int k_low();
    return (msv_pkg::K_MAX + 1) / 2;
  endfunction

  // Cycles that the R channel takes for the rows of m rows of k samples
  static function int rows_cycles(int m, int k);
    return m * ((k + 7) / 8) * 100 / R_VALID_PERCENT;
  endfunction

  task setup();
    int window;
    void'($value$plusargs("JOBS=%d", job_count));
    void'($value$plusargs("MINIMUM=%d", minimum));
    window = rows_cycles(msv_pkg::M_MAX / 4, k_low());
    env.memory.knobs.read_interleave_percent = 100;
    env.memory.knobs.read_switch_percent = 90;
    env.memory.knobs.r_valid_percent = R_VALID_PERCENT;
    env.memory.knobs.id_latency_min[0] = 16;
    env.memory.knobs.id_latency_max[0] = PREFETCH_LAG + window;
    env.memory.knobs.id_latency_min[1] = 4;
    env.memory.knobs.id_latency_max[1] = 40;
    env.prefetch_allow = 2 * rows_cycles(msv_pkg::M_MAX / 2, msv_pkg::K_MAX) + 200;
    if (env.prefetch_allow < 1024) env.prefetch_allow = 1024;
    env.admit_window = env.prefetch_allow + PREFETCH_LAG;
    msv_tb_report::note($sformatf(
                        "R valid %0d percent, descriptor latency 16 to %0d, row latency 4 to 40, PREFETCH_ALLOW %0d, ADMIT_WINDOW %0d",
                        R_VALID_PERCENT, PREFETCH_LAG + window, env.prefetch_allow,
                        env.admit_window));
  endtask

  // K in the upper half of the build's range, so rows have several beats where the build
  // allows it, and one or two granules of rows
  function msv_tb_job make_job();
    int k;
    int m;
    k = $urandom_range(k_low(), msv_pkg::K_MAX);
    m = $urandom_range(msv_pkg::M_MAX / 4, msv_pkg::M_MAX / 2);
    if (m < k) m = k;
    return env.fixed_job(m, k, $urandom_range(1, k), $urandom_range(1, 4),
                         4'($urandom_range(0, 15)), 0, CHANNEL_RANDOM, 1'($urandom_range(0, 1)));
  endfunction

  task body();
    msv_tb_job jobs[$];
    for (int i = 0; i < job_count; i++) jobs.push_back(make_job());
    place_earliest(jobs, env.now() + env.earliest_lead() + 1000);
    env.firmware.post(jobs);
    env.wait_records(last_finish(jobs) - env.now() + 40_000);
    msv_tb_report::note($sformatf("%0d read beats of one burst came between beats of another",
                                  env.memory.read_interleaves));
    msv_tb_report::check(env.memory.read_interleaves >= minimum, $sformatf(
                         "%0d interleaved read beats, fewer than the %0d the test needs",
                         env.memory.read_interleaves, minimum));
  endtask
endclass

// Cycle of the BUS_ERROR interrupt against the failing handshake at the AXI port. A failing
// burst is taken in the cycle after its handshake, and BUSERR_INFO and BUS_ERROR read new from
// the cycle after that. IRQ_ENABLE holds BUS_ERROR only, so irq, one register behind the bit,
// is first sampled high three cycles after the handshake.
class msv_tb_test_buserr_irq extends msv_tb_test_errors;
  longint unsigned irq_rises[$];
  longint unsigned irq_falls[$];
  localparam int IRQ_DELAY = 3;

  function new(msv_tb_env env);
    super.new(env);
  endfunction

  // Timebase of every edge that sees irq rise or fall
  task watch_irq();
    bit high;
    high = 0;
    forever begin
      @(env.sys.cb);
      if (env.sys.cb.irq === 1'b1 && !high) irq_rises.push_back(env.sys.cb.timebase_seen);
      if (env.sys.cb.irq !== 1'b1 && high) irq_falls.push_back(env.sys.cb.timebase_seen);
      high = (env.sys.cb.irq === 1'b1);
    end
  endtask

  function longint first_rise_after(longint unsigned after_time);
    foreach (irq_rises[i]) if (irq_rises[i] > after_time) return longint'(irq_rises[i]);
    return -1;
  endfunction

  function int rises_after(longint unsigned after_time);
    int count = 0;
    foreach (irq_rises[i]) if (irq_rises[i] > after_time) count++;
    return count;
  endfunction

  // A write of 1 to BUS_ERROR in the access phase at at_time or, with the APB busy, later
  task clear_bus_error_at(longint unsigned at_time, output longint unsigned done_time);
    bit [31:0] unused;
    bit slverr;
    int waits;
    while (env.sys.cb.timebase_seen + 2 < at_time) @(env.sys.cb);
    env.apb.transfer(1'b1, REG_IRQ_STATUS, 32'(1 << IRQ_BUS_ERROR), unused, slverr, waits, 1);
    done_time = env.sys.cb.timebase_seen;
  endtask

  // BUSERR_INFO read back to back until it differs from old_info
  task watch_capture(bit [31:0] old_info, longint unsigned limit, output longint unsigned seen_time,
                     output bit [31:0] info);
    longint unsigned start;
    bit slverr;
    int waits;
    start = env.sys.cb.timebase_seen;
    seen_time = 0;
    forever begin
      env.apb.transfer(1'b0, REG_BUSERR_INFO, '0, info, slverr, waits, 1);
      if (info != old_info) begin
        seen_time = env.sys.cb.timebase_seen;
        return;
      end
      if (env.sys.cb.timebase_seen - start > limit) return;
    end
  endtask

  // A record write error first. A descriptor with T = 0 gets PARAM_ERROR without running, so
  // the lost record leaves every counter as it is and only the record write is on the bus.
  task check_record_error(int ring);
    msv_tb_job job;
    msv_tb_job jobs[$];
    msv_tb_error_event seen;
    longint unsigned slot;
    longint unsigned clear_time;
    longint unsigned capture_time;
    bit [31:0] old_info;
    bit [31:0] info;
    job = env.fixed_job(8, 4, 1, 1, 4'b0000, ring);
    job.t = 0;
    job.expect_outcome(OUTCOME_PARAM_ERROR);
    job.record_may_be_lost = 1;
    slot = env.firmware.rings[ring].cring_base + 64 * env.firmware.rings[ring].cring_tail;
    env.memory.add_error_region(slot, 64, RESP_SLVERR, 0, 1);
    env.set_release(job, env.now() + env.earliest_lead());
    jobs.push_back(job);
    env.apb.read(REG_BUSERR_INFO, old_info);
    env.firmware.post(jobs);
    watch_capture(old_info, 20_000, capture_time, info);
    env.wait_records(20_000);
    repeat (100) @(env.sys.cb);
    env.memory.error_regions.delete();

    seen = latest_error(1);
    if (seen == null || seen.addr != slot) begin
      msv_tb_report::fail($sformatf("record error: no failed record write at %0h", slot));
      return;
    end
    void'(check_rise("record error", seen.timebase, capture_time));
    check_capture("record error", 3, ring, RESP_SLVERR, slot);
    clear_bus_error_at(env.sys.cb.timebase_seen, clear_time);
    repeat (10) @(env.sys.cb);
    msv_tb_report::check(env.sys.cb.irq === 1'b0, "record error: irq still high after the clear");
  endtask

  // The first rise after the handshake at error_time, and the first BUSERR_INFO read that shows
  // the burst, whose access phase is at capture_time
  function longint check_rise(string what, longint unsigned error_time,
                              longint unsigned capture_time);
    longint rise;
    rise = first_rise_after(error_time);
    if (rise < 0) begin
      msv_tb_report::fail($sformatf("%s: no BUS_ERROR interrupt by %0d cycles after the failed response",
                                    what, env.sys.cb.timebase_seen - error_time));
      return rise;
    end
    msv_tb_report::note($sformatf(
                        "%s: irq rose %0d cycles after the failed response, capture read %0d cycles after it",
                        what, rise - longint'(error_time), capture_time - error_time));
    msv_tb_report::check(rise == longint'(error_time) + IRQ_DELAY, $sformatf(
                         "%s: irq rose %0d cycles after the failed response, expected %0d",
                         what, rise - longint'(error_time), IRQ_DELAY));
    msv_tb_report::check(capture_time >= error_time + 2 && rise <= longint'(capture_time) + 1,
                         $sformatf("%s: BUSERR_INFO first read with the burst %0d cycles after the failed response, irq rose %0d cycles after it",
                                   what, capture_time - error_time, rise - longint'(error_time)));
    return rise;
  endfunction

  task wait_issued(longint unsigned addr, longint unsigned not_after);
    bit issued;
    issued = 0;
    while (!issued && env.now() < not_after) begin
      @(env.sys.cb);
      foreach (env.memory.pending_reads[i]) begin
        if (env.memory.pending_reads[i].addr == addr) issued = 1;
      end
    end
  endtask

  // irq low from two edges after the clear to the end, with no second rise
  function void check_stays_clear(string what, longint unsigned clear_time);
    msv_tb_report::check(rises_after(clear_time) == 0, $sformatf(
                         "%s: BUS_ERROR set %0d cycles after the clear, %0d times in all",
                         what, (rises_after(clear_time) > 0) ?
                         first_rise_after(clear_time) - longint'(clear_time) : 0,
                         rises_after(clear_time)));
    msv_tb_report::check(irq_falls.size() > 0 && irq_falls[$] > clear_time - 2 &&
                         irq_falls[$] <= clear_time + 3 && env.sys.cb.irq === 1'b0,
                         $sformatf("%s: irq did not fall after the clear at %0h and stay low",
                                   what, clear_time));
  endfunction

  task check_status_clear(string what);
    bit [31:0] status;
    env.apb.read(REG_IRQ_STATUS, status);
    msv_tb_report::check(!status[IRQ_BUS_ERROR], $sformatf(
                         "%s: IRQ_STATUS %02h at the end, BUS_ERROR set after the clear", what, status));
  endtask
endclass

// The specification's example: a SLVERR on the first channel row of a ring 2 job and a
// DECERR on the Gram burst of a ring 0 job in one cycle X, the ring 2 job's last row held until
// X + 300, and BUS_ERROR cleared at X + 10. One interrupt, set at X. Without the writer the
// channel read error comes alone, as soon as the prefetch reads the first row.
class msv_tb_test_buserr_irq_pair extends msv_tb_test_buserr_irq;
  bit with_writer;

  function new(msv_tb_env env, bit with_writer);
    super.new(env);
    this.with_writer = with_writer;
    rings_used = 3;
  endfunction

  task body();
    msv_tb_job writer;
    msv_tb_job reader;
    msv_tb_job jobs[$];
    longint unsigned first_row;
    longint unsigned last_row;
    longint unsigned gram_finish;
    longint unsigned error_cycle;
    longint unsigned error_time;
    longint unsigned capture_time;
    longint unsigned clear_time;
    longint rise;
    bit [31:0] old_info;
    bit [31:0] info;
    bit last_row_waiting;
    int pairs_before;
    msv_tb_error_event read_error;
    msv_tb_error_event write_error;
    string what;
    what = with_writer ? "read and write error in one cycle" : "channel read error";
    env.apb.write(REG_IRQ_ENABLE, 32'(1 << IRQ_BUS_ERROR));
    fork
      watch_irq();
    join_none
    check_record_error(0);

    reader = env.fixed_job(8, 4, 4, 2, 4'hf, 2);
    first_row = reader.in_addr;
    last_row = reader.in_addr + 7 * longint'(reader.in_stride);
    env.memory.add_error_region(first_row, 32, RESP_SLVERR, 1, 0);
    env.memory.hold_read(last_row);
    reader.expect_outcome(OUTCOME_INPUT_BUS_ERROR);
    env.schedule.clear();
    if (with_writer) begin
      writer = env.fixed_job(8, 4, 4, 2, 4'b1000, 0);
      env.memory.add_error_region(writer.gram_addr, 32, RESP_DECERR, 0, 1);
      writer.allowed_flags = 4'b0011;
      jobs.push_back(writer);
      place_earliest(jobs, env.now() + env.earliest_lead() + 200);
      jobs.delete();
      jobs.push_back(reader);
      place_earliest(jobs, writer.release_time + 3000);
      msv_tb_report::check(reader.release_time == writer.release_time + 3000, $sformatf(
                           "%s: ring 2 release %0d cycles after ring 0, not 3000", what,
                           reader.release_time - writer.release_time));
      jobs.push_front(writer);
      env.memory.knobs.pair_errors = 1;
    end else begin
      jobs.push_back(reader);
      place_earliest(jobs, env.now() + env.earliest_lead() + 200);
    end
    env.apb.read(REG_BUSERR_INFO, old_info);
    pairs_before = env.memory.paired_errors;
    if (!with_writer) env.memory.hold_read(first_row);
    post_tracked(jobs);

    // With the writer the read error waits for the Gram response, at the end of stage 1. Alone
    // it waits until the last row has been issued.
    if (with_writer) begin
      gram_finish = writer.release_time + msv_tb_schedule::stage_latency(writer, 1);
      env.time_generator.wait_until(gram_finish - 20);
    end else begin
      wait_issued(last_row, reader.release_time - 400);
      env.memory.release_read(first_row, env.memory.cycle + 1);
    end
    watch_capture(old_info, 4000, capture_time, info);
    read_error = latest_error(0);
    write_error = latest_error(1);
    if (with_writer) begin
      msv_tb_report::check(env.memory.paired_errors == pairs_before + 1, $sformatf(
                           "%s: the two errors did not meet in one cycle", what));
    end
    if (read_error == null || read_error.addr != first_row) begin
      msv_tb_report::fail($sformatf("%s: no failed read of the first row %0h", what, first_row));
      env.wait_records(last_finish(jobs) - env.now() + 20_000);
      return;
    end
    error_cycle = read_error.cycle;
    error_time = read_error.timebase;
    last_row_waiting = 0;
    foreach (env.memory.pending_reads[i]) begin
      if (env.memory.pending_reads[i].addr == last_row) last_row_waiting = 1;
    end
    msv_tb_report::check(last_row_waiting, $sformatf(
                         "%s: the last channel row was not outstanding at the error cycle", what));
    env.memory.release_read(last_row, error_cycle + 300);
    clear_bus_error_at(error_time + 10, clear_time);
    msv_tb_report::note($sformatf(
                        "%s: error at timebase %0h, last row due 300 cycles later, clear %0d cycles after the error",
                        what, error_time, clear_time - error_time));
    msv_tb_report::check(error_time + 300 < reader.release_time, $sformatf(
                         "%s: the last row is due after the ring 2 release", what));

    env.wait_records(last_finish(jobs) - env.now() + 20_000);
    repeat (1000) @(env.sys.cb);
    check_ledgers();

    rise = check_rise(what, error_time, capture_time);
    msv_tb_report::check(rise < 0 || rise <= longint'(clear_time), $sformatf(
                         "%s: BUS_ERROR was not set before the clear", what));
    check_stays_clear(what, clear_time);
    check_status_clear(what);
    msv_tb_report::check(reader.done && reader.outcome == OUTCOME_INPUT_BUS_ERROR, $sformatf(
                         "%s: ring 2 job %s outcome %0d", what, reader.describe(), reader.outcome));
    if (with_writer) begin
      msv_tb_report::check(writer.done && writer.outcome == OUTCOME_OK &&
                           writer.flags[FLAG_WRITE_BUS_ERROR], $sformatf(
                           "%s: ring 0 job %s without WRITE_BUS_ERROR", what, writer.describe()));
      if (write_error != null) check_capture(what, 2, 0, RESP_DECERR, write_error.addr);
    end else begin
      check_capture(what, 1, 2, RESP_SLVERR, first_row);
    end
    env.memory.error_regions.delete();
  endtask
endclass

// A U export in FP32 of four 16-beat bursts at WRITE_ALLOW 2000. Burst 1 is answered with
// SLVERR 5 cycles after its last beat and the others 300 cycles after theirs, so BUS_ERROR
// must come with burst 1, long before the export ends.
class msv_tb_test_buserr_irq_export extends msv_tb_test_buserr_irq;
  function new(msv_tb_env env);
    super.new(env);
  endfunction

  task setup();
    env.write_allow = 2000;
  endtask

  task body();
    msv_tb_job job;
    msv_tb_job jobs[$];
    longint unsigned u_finish;
    longint unsigned capture_time;
    longint unsigned clear_time;
    longint unsigned error_time;
    longint rise;
    bit [31:0] old_info;
    bit [31:0] info;
    msv_tb_error_event write_error;
    string what;
    what = "U export error on burst 1";
    env.apb.write(REG_IRQ_ENABLE, 32'(1 << IRQ_BUS_ERROR));
    fork
      watch_irq();
    join_none
    check_record_error(0);

    job = env.fixed_job(64, 4, 4, 2, 4'b0100, 0);
    job.u_stride = 512;
    job.u_addr = env.firmware.allocate(4 * 512, 4096);
    for (int column = 0; column < 4; column++) begin
      env.memory.write_latency_at[job.u_addr + 512 * column] = (column == 0) ? 5 : 300;
    end
    env.memory.add_error_region(job.u_addr, 32, RESP_SLVERR, 0, 1);
    job.allowed_flags = 4'b0011;
    msv_tb_report::check(msv_tb_schedule::export_bursts(job, 2) == 4, $sformatf(
                         "%s: the U export has %0d bursts, not 4", what,
                         msv_tb_schedule::export_bursts(job, 2)));

    env.schedule.clear();
    jobs.push_back(job);
    place_earliest(jobs, env.now() + env.earliest_lead() + 200);
    env.apb.read(REG_BUSERR_INFO, old_info);
    post_tracked(jobs);

    u_finish = job.release_time + msv_tb_schedule::stage_offset(job, 5) +
        msv_tb_schedule::stage_latency(job, 5);
    env.time_generator.wait_until(u_finish - 20);
    watch_capture(old_info, 4000, capture_time, info);
    write_error = latest_error(1);
    if (write_error == null || write_error.addr != job.u_addr) begin
      msv_tb_report::fail($sformatf("%s: no failed write at the first U burst %0h", what,
                                    job.u_addr));
      error_time = capture_time;
    end else begin
      error_time = write_error.timebase;
    end
    env.time_generator.wait_until(error_time + 10);
    rise = check_rise(what, error_time, capture_time);
    clear_bus_error_at(((rise > 0) ? longint'(rise) : longint'(error_time)) + 10, clear_time);

    env.wait_records(last_finish(jobs) - env.now() + 20_000);
    repeat (1000) @(env.sys.cb);
    check_ledgers();
    check_stays_clear(what, clear_time);
    check_status_clear(what);
    msv_tb_report::check(job.done && job.outcome == OUTCOME_OK && job.flags[FLAG_WRITE_BUS_ERROR],
                         $sformatf("%s: %s without WRITE_BUS_ERROR", what, job.describe()));
    if (write_error != null) check_capture(what, 2, 0, RESP_SLVERR, job.u_addr);
    env.memory.error_regions.delete();
  endtask
endclass

function automatic msv_tb_test create_error_test(string name, msv_tb_env env);
  msv_tb_test_overrun overrun;
  msv_tb_test_stall stall;
  msv_tb_test_bus_error_rings bus_error_rings;
  msv_tb_test_error_same_cycle error_same_cycle;
  msv_tb_test_read_interleave read_interleave;
  msv_tb_test_buserr_irq_pair buserr_irq_pair;
  msv_tb_test_buserr_irq_export buserr_irq_export;
  case (name)
    "overrun_gram": begin
      overrun = new(env, 0);
      return overrun;
    end
    "overrun_sigma_v": begin
      overrun = new(env, 1);
      return overrun;
    end
    "overrun_u": begin
      overrun = new(env, 3);
      return overrun;
    end
    "overrun_u_int16": begin
      overrun = new(env, 3, 1);
      return overrun;
    end
    "stall_aw": begin
      stall = new(env, "aw");
      return stall;
    end
    "stall_w": begin
      stall = new(env, "w");
      return stall;
    end
    "stall_b": begin
      stall = new(env, "b");
      return stall;
    end
    "bus_error_rings": begin
      bus_error_rings = new(env);
      return bus_error_rings;
    end
    "error_same_cycle": begin
      error_same_cycle = new(env);
      return error_same_cycle;
    end
    "read_interleave": begin
      read_interleave = new(env);
      return read_interleave;
    end
    "buserr_irq_pair": begin
      buserr_irq_pair = new(env, 1);
      return buserr_irq_pair;
    end
    "buserr_irq_read": begin
      buserr_irq_pair = new(env, 0);
      return buserr_irq_pair;
    end
    "buserr_irq_export": begin
      buserr_irq_export = new(env);
      return buserr_irq_export;
    end
    default: return create_drain_test(name, env);
  endcase
endfunction
