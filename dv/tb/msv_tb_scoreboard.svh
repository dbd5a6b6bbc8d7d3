// Expected results from the reference model, and the checks of every record and export

class msv_tb_scoreboard;
  msv_tb_axi_memory memory;
  msv_tb_schedule schedule;

  msv_tb_job pending[4][$];
  msv_tb_job jobs[$];
  int next_id;
  int records;

  // Tallies for the counters
  int count_ran;
  int count_conflict;
  int count_deadline_miss;
  longint count_deflations;
  longint count_truncations;
  int count_param_error;
  int count_lost;

  // Model scratch, sized for the largest job
  int h_words[msv_pkg::M_MAX*msv_pkg::K_MAX];
  int gram_words[msv_pkg::K_MAX*(msv_pkg::K_MAX+1)];
  int sigma_words[msv_pkg::K_MAX];
  int inv_sigma_words[msv_pkg::K_MAX];
  int v_words[2*msv_pkg::K_MAX*msv_pkg::K_MAX];
  int u_words[2*msv_pkg::M_MAX*msv_pkg::K_MAX];
  int u_scale_words[msv_pkg::K_MAX];

  function new(msv_tb_axi_memory memory);
    this.memory = memory;
    msv_tb_report::check(msv_model_set_build(msv_pkg::M_MAX, msv_pkg::K_MAX) == MSV_MODEL_OK,
                         "the model does not accept the build");
  endfunction

  // Owner keys of the memory model
  static function int owner_key(msv_tb_job job, int kind);
    return job.id * 8 + kind;
  endfunction

  function void predict(msv_tb_job job);
    int rank;
    int ndefl;
    int status;
    int gram_count;
    if (!(job.k >= 1 && job.k <= msv_pkg::K_MAX && job.m >= job.k && job.m <= msv_pkg::M_MAX &&
          job.t >= 1 && job.t <= job.k && job.iters >= 1 && job.iters <= 31)) begin
      job.model_status = MSV_MODEL_BAD_ARGS;
      return;
    end
    for (int i = 0; i < job.m * job.k; i++) h_words[i] = job.h[i];
    gram_count = job.k * (job.k + 1);
    status = msv_model_stage_gram(job.m, job.k, h_words, gram_words);
    job.gram = new[gram_count];
    for (int i = 0; i < gram_count; i++) job.gram[i] = gram_words[i];
    status = msv_model_job(
        job.m,
        job.k,
        job.t,
        job.iters,
        trunc_frac,
        int'(job.u_int16),
        h_words,
        gram_words,
        sigma_words,
        inv_sigma_words,
        v_words,
        u_words,
        u_scale_words,
        rank,
        ndefl
    );
    job.model_status = status;
    job.latency = msv_model_latency(job.m, job.k, job.t, job.iters, 0);
    msv_tb_report::check(job.latency == int'(msv_tb_schedule::total_latency(job)), $sformatf(
                         "%s: model latency %0d, schedule package %0d",
                         job.describe(),
                         job.latency,
                         msv_tb_schedule::total_latency(
                             job
                         )
                         ));
    if (status != MSV_MODEL_OK) return;
    job.sigma = new[job.t];
    job.inv_sigma = new[job.t];
    job.v = new[2 * job.k * job.t];
    job.u = new[2 * job.m * job.t];
    job.u_scale = new[job.t];
    for (int i = 0; i < job.t; i++) begin
      job.sigma[i] = sigma_words[i];
      job.inv_sigma[i] = inv_sigma_words[i];
      job.u_scale[i] = u_scale_words[i];
    end
    for (int i = 0; i < 2 * job.k * job.t; i++) job.v[i] = v_words[i];
    for (int i = 0; i < 2 * job.m * job.t; i++) job.u[i] = u_words[i];
    job.rank  = rank;
    job.ndefl = ndefl;
  endfunction

  bit [31:0] trunc_frac;

  // Export regions, column by column
  function void for_regions(msv_tb_job job, bit allow);
    if (job.out_mask[OUT_GRAM]) begin
      memory.permit(job.gram_addr, 8 * job.k * (job.k + 1) / 2, owner_key(job, 0), allow);
    end
    if (job.out_mask[OUT_SIGMA]) begin
      memory.permit(job.sv_addr, 8 * job.t, owner_key(job, 1), allow);
    end
    if (job.out_mask[OUT_V]) begin
      for (int column = 0; column < job.t; column++) begin
        memory.permit(job.sv_addr + 256 + 32 * job.k_quads() * column, 8 * job.k, owner_key(job, 2),
                      allow);
      end
    end
    if (job.out_mask[OUT_U]) begin
      if (job.u_int16) memory.permit(job.u_addr, 32, owner_key(job, 3), allow);
      for (int column = 0; column < job.t; column++) begin
        memory.permit(job.u_column_addr(column), job.u_column_bytes(), owner_key(job, 3), allow);
      end
    end
  endfunction

  function void add(msv_tb_job job);
    job.id = next_id++;
    predict(job);
    for_regions(job, 1);
    pending[job.ring].push_back(job);
    jobs.push_back(job);
  endfunction

  // Expected words of one export as address, value and size. The padding of the int16 layout
  // may be left unwritten, so its size is negative, and if written it must be zero.
  function void export_words(msv_tb_job job, int kind, ref longint unsigned addrs[$],
                             ref bit [63:0] values[$], ref int sizes[$]);
    addrs.delete();
    values.delete();
    sizes.delete();
    case (kind)
      0: begin
        for (int w = 0; w < job.k * (job.k + 1) / 2; w++) begin
          addrs.push_back(job.gram_addr + 8 * w);
          values.push_back({job.gram[2*w+1], job.gram[2*w]});
          sizes.push_back(8);
        end
      end
      1: begin
        for (int column = 0; column < job.t; column++) begin
          addrs.push_back(job.sv_addr + 8 * column);
          values.push_back({job.inv_sigma[column], job.sigma[column]});
          sizes.push_back(8);
        end
      end
      2: begin
        for (int column = 0; column < job.t; column++) begin
          for (int row = 0; row < job.k; row++) begin
            int index;
            index = 2 * (column * job.k + row);
            addrs.push_back(job.sv_addr + 256 + 32 * job.k_quads() * column + 8 * row);
            values.push_back({job.v[index+1], job.v[index]});
            sizes.push_back(8);
          end
        end
      end
      default: begin
        if (job.u_int16) begin
          // Shift beat, with zero in the bytes of columns at or above T
          for (int column = 0; column < 32; column++) begin
            addrs.push_back(job.u_addr + column);
            values.push_back((column < job.t) ? 64'(8'(job.u_scale[column])) : 64'h0);
            sizes.push_back((column < job.t) ? 1 : -1);
          end
        end
        for (int column = 0; column < job.t; column++) begin
          for (int row = 0; row < job.m; row++) begin
            int index;
            index = 2 * (column * job.m + row);
            if (job.u_int16) begin
              addrs.push_back(job.u_column_addr(column) + 4 * row);
              values.push_back({32'h0, 16'(job.u[index+1]), 16'(job.u[index])});
              sizes.push_back(4);
            end else begin
              addrs.push_back(job.u_column_addr(column) + 8 * row);
              values.push_back({job.u[index+1], job.u[index]});
              sizes.push_back(8);
            end
          end
          // Odd M leaves the upper half of the column's last word zero
          if (job.u_int16 && job.m % 2 != 0) begin
            addrs.push_back(job.u_column_addr(column) + 4 * job.m);
            values.push_back(64'h0);
            sizes.push_back(-4);
          end
        end
      end
    endcase
  endfunction

  static function string export_name(int kind);
    case (kind)
      0: return "GRAM";
      1: return "SIGMA";
      2: return "V";
      default: return "U";
    endcase
  endfunction

  static function int export_bit(int kind);
    case (kind)
      0: return OUT_GRAM;
      1: return OUT_SIGMA;
      2: return OUT_V;
      default: return OUT_U;
    endcase
  endfunction

  // Bytes of every export of the job that the block wrote
  function int written_bytes(msv_tb_job job, int kind);
    longint unsigned addrs[$];
    bit [63:0] values[$];
    int count = 0;
    // Addresses only, so the model results are not needed
    case (kind)
      0: count = memory.count_written(job.gram_addr, 8 * job.k * (job.k + 1) / 2);
      1: count = memory.count_written(job.sv_addr, 8 * job.t);
      2: begin
        for (int column = 0; column < job.t; column++) begin
          count += memory.count_written(job.sv_addr + 256 + 32 * job.k_quads() * column,
                                        32 * job.k_quads());
        end
      end
      default: begin
        if (job.u_int16) count = memory.count_written(job.u_addr, 32);
        for (int column = 0; column < job.t; column++) begin
          count += memory.count_written(job.u_column_addr(column),
                                        (job.u_column_bytes() + 31) / 32 * 32);
        end
      end
    endcase
    return count;
  endfunction

  function void check_exports(msv_tb_job job, bit partial_ok);
    longint unsigned addrs[$];
    bit [63:0] values[$];
    int sizes[$];
    for (int kind = 0; kind < 4; kind++) begin
      int mismatches;
      int missing;
      int special;
      string first;
      if (!job.out_mask[export_bit(kind)]) begin
        msv_tb_report::check(written_bytes(job, kind) == 0, $sformatf(
                             "%s: unrequested %s export written", job.describe(), export_name(kind)
                             ));
        continue;
      end
      if (kind != 0 && job.model_status != MSV_MODEL_OK) begin
        msv_tb_report::fail($sformatf(
                            "%s: %s export not checked, the model returned %0d",
                            job.describe(),
                            export_name(
                                kind
                            ),
                            job.model_status
                            ));
        continue;
      end
      export_words(job, kind, addrs, values, sizes);
      mismatches = 0;
      missing = 0;
      special = 0;
      first = "";
      foreach (addrs[i]) begin
        bit [63:0] seen;
        int bytes;
        int size;
        size  = (sizes[i] < 0) ? -sizes[i] : sizes[i];
        bytes = memory.count_written(addrs[i], size);
        seen  = memory.read_word64(addrs[i]);
        if (size < 8) seen &= (64'h1 << (8 * size)) - 1;
        if (sizes[i] < 0) begin
          if (bytes != 0 && (bytes != size || seen != values[i])) begin
            if (mismatches == 0)
              first = $sformatf(
                  "padding at 0x%0h: %0d of %0d bytes written, %0h", addrs[i], bytes, size, seen
              );
            mismatches++;
          end
          continue;
        end
        if (bytes != size) begin
          missing++;
          if (bytes != 0 && !partial_ok) mismatches++;
          if (first == "")
            first = $sformatf(
                "word %0d at 0x%0h has %0d of %0d bytes written", i, addrs[i], bytes, size
            );
          continue;
        end
        if (size == 8 && (msv_pkg::fp32_is_nan(
                seen[31:0]
            ) || msv_pkg::fp32_is_nan(
                seen[63:32]
            ) || seen[30:23] == 8'hff || seen[62:55] == 8'hff)) begin
          special++;
        end
        if (seen != values[i]) begin
          if (mismatches == 0)
            first = $sformatf(
                "word %0d at 0x%0h: expected %016h, seen %016h", i, addrs[i], values[i], seen
            );
          mismatches++;
        end
      end
      msv_tb_report::check(mismatches == 0 && (partial_ok || missing == 0), $sformatf(
                           "%s: %s export, %0d of %0d words wrong, %0d missing; %s",
                           job.describe(),
                           export_name(
                               kind
                           ),
                           mismatches,
                           addrs.size(),
                           missing,
                           first
                           ));
      msv_tb_report::check(special == 0, $sformatf(
                           "%s: %s export holds %0d NaN or infinite words",
                           job.describe(),
                           export_name(
                               kind
                           ),
                           special
                           ));
    end
  endfunction

  function void check_nothing_written(msv_tb_job job);
    for (int kind = 0; kind < 4; kind++) begin
      msv_tb_report::check(
          written_bytes(job, kind) == 0, $sformatf(
          "%s: %s export written by a job that did not run", job.describe(), export_name(kind)));
    end
  endfunction

  // Latest write response of the job's exports, or 0 when none arrived
  function longint unsigned last_response(msv_tb_job job, output bit any, output bit error);
    longint unsigned latest = 0;
    any   = 0;
    error = 0;
    for (int kind = 0; kind < 4; kind++) begin
      int key;
      key = owner_key(job, kind);
      if (job.out_mask[export_bit(kind)] && memory.owner_b_count.exists(key)) begin
        any = 1;
        if (memory.owner_b_error[key]) error = 1;
        if (memory.owner_last_b_timebase[key] > latest) latest = memory.owner_last_b_timebase[key];
      end
    end
    return latest;
  endfunction

  // wb_time of a job with WRITE_OVERRUN. An export ends at its last write response, or at the
  // later of that and its reservation end when the overrun stopped it. The record does not say
  // which export was stopped, so an export with every response before its reservation end may
  // end at either, and one with no response must have been stopped.
  function bit overrun_wb_time_ok(msv_tb_job job, longint unsigned start_time,
                                  longint unsigned wb_time, output longint unsigned low,
                                  output longint unsigned high);
    bit candidate = 0;
    low  = 0;
    high = 0;
    for (int bank = 0; bank < 3; bank++) begin
      int stage;
      longint unsigned reservation_end;
      longint unsigned response;
      longint unsigned end_low;
      longint unsigned end_high;
      bit any;
      if (!schedule.wants_export(job, bank)) continue;
      stage = msv_tb_schedule::producer_stage(bank);
      reservation_end = start_time + msv_tb_schedule::stage_offset(job, stage) +
          msv_tb_schedule::stage_latency(job, stage) + schedule.admitted_drain_bound(job, bank);
      any = 0;
      response = 0;
      for (int kind = 0; kind < 4; kind++) begin
        int key;
        if (((kind == 0) ? 0 : (kind == 3) ? 2 : 1) != bank) continue;
        key = owner_key(job, kind);
        if (!job.out_mask[export_bit(kind)] || !memory.owner_b_count.exists(key)) continue;
        any = 1;
        if (memory.owner_last_b_timebase[key] > response) response = memory.owner_last_b_timebase[key];
      end
      end_low  = any ? response : reservation_end;
      end_high = (response > reservation_end) ? response : reservation_end;
      if (end_low > low) low = end_low;
      if (end_high > high) high = end_high;
      if (wb_time == end_low || wb_time == end_high) candidate = 1;
    end
    return candidate && wb_time >= low && wb_time <= high;
  endfunction

  function void sample_cover(msv_tb_job job, int outcome, bit [3:0] flags, bit phase);
    string outcome_names[6];
    string flag_names[4];
    outcome_names = '{
        "ok",
        "param_error",
        "release_conflict",
        "late_input",
        "input_bus_error",
        "timebase_jump"
    };
    flag_names = '{"deadline_miss", "write_bus_error", "write_overrun", "timebase_jump"};
    if (outcome < 6) msv_tb_report::hit({"outcome_", outcome_names[outcome]});
    for (int i = 0; i < 4; i++) begin
      if (flags[i]) msv_tb_report::hit({"flag_", flag_names[i]});
    end
    msv_tb_report::hit($sformatf("ring_%0d", job.ring));
    if (!phase) msv_tb_report::hit("record_phase_0");
    if (outcome != OUTCOME_OK) return;
    msv_tb_report::hit($sformatf("out_mask_%0d", job.out_mask));
    msv_tb_report::hit((job.k <= 4) ? $sformatf("k_%0d", job.k
                       ) : (job.k <= 8) ? "k_5_to_8" : (job.k <= 16) ? "k_9_to_16" : "k_17_to_32");
    if (job.m == job.k) msv_tb_report::hit("m_equal_k");
    if (job.m == msv_pkg::M_MAX) msv_tb_report::hit("m_max");
    if (job.t == 1) msv_tb_report::hit("t_1");
    if (job.t == job.k) msv_tb_report::hit("t_equal_k");
    if (job.iters == 1) msv_tb_report::hit("iters_1");
    if (job.iters == 31) msv_tb_report::hit("iters_31");
    msv_tb_report::hit($sformatf("channel_%s", job.channel.name()));
    if (job.rank < job.t) msv_tb_report::hit("rank_below_t");
    if (job.ndefl > 0) msv_tb_report::hit("deflation");
    if (job.k == msv_pkg::K_MAX) msv_tb_report::hit("k_max");
    if (job.m % 4 != 0) msv_tb_report::hit("m_not_multiple_of_4");
    else if (job.m % 8 != 0) msv_tb_report::hit("m_multiple_of_4_not_8");
    if (job.m % 2 != 0) msv_tb_report::hit("m_odd");
    if (job.u_int16 && job.out_mask[OUT_U] && job.model_status == MSV_MODEL_OK) begin
      msv_tb_report::hit("u_int16");
      foreach (job.u_scale[column]) begin
        if (job.u_scale[column] == 0) msv_tb_report::hit("u_int16_zero_column");
      end
      foreach (job.u[i]) begin
        if (job.u[i] == 32767) msv_tb_report::hit("u_int16_positive_full_scale");
        if (job.u[i] == -32768) msv_tb_report::hit("u_int16_negative_full_scale");
      end
    end
  endfunction

  // A record read by the firmware at the ring's tail
  function void on_record(int ring, bit [63:0] words[8], bit expected_phase, bit lost);
    msv_tb_job job;
    bit [31:0] tag;
    int outcome;
    bit [3:0] flags;
    longint unsigned start_time;
    longint unsigned finish_time;
    longint unsigned wb_time;
    int rank;
    int ndefl;
    records++;
    if (pending[ring].size() == 0) begin
      msv_tb_report::fail(
          $sformatf("ring %0d: record with tag %08h and nothing outstanding", ring, words[0][31:0]
          ));
      return;
    end
    job = pending[ring].pop_front();
    if (lost) begin
      // The write of this record failed, so only its place in the order is known
      msv_tb_report::check(job.record_may_be_lost, $sformatf("%s: record lost", job.describe()));
      job.done = 1;
      count_lost++;
      return;
    end
    tag = words[0][31:0];
    if (tag != job.tag) begin
      int found = -1;
      foreach (pending[ring][i]) if (pending[ring][i].tag == tag) found = i;
      msv_tb_report::fail($sformatf(
                          "ring %0d: record tag %08h, expected %s%s",
                          ring,
                          tag,
                          job.describe(),
                          (found >= 0) ?
                                    " (a later job's record came first)" :
                                    " (tag unknown or repeated)"
                          ));
      pending[ring].push_front(job);
      if (found >= 0) begin
        job = pending[ring][found];
        pending[ring].delete(found);
      end else begin
        return;
      end
    end
    job.done = 1;
    job.record = words;
    outcome = int'(words[0][43:40]);
    flags = words[0][51:48];
    start_time = words[1];
    finish_time = words[2];
    wb_time = words[3];
    rank = int'(words[4][7:0]);
    ndefl = int'(words[4][31:16]);
    job.outcome = outcome;
    job.flags = flags;
    sample_cover(job, outcome, flags, words[0][63]);
    job.observed_latency = int'(finish_time - start_time);

    msv_tb_report::check(words[0][33:32] == 2'(ring), $sformatf(
                         "%s: record ring %0d", job.describe(), words[0][33:32]));
    msv_tb_report::check(
        words[0][63] == expected_phase, $sformatf(
        "%s: record phase %0d, expected %0d", job.describe(), words[0][63], expected_phase));
    msv_tb_report::check(
        words[0][39:34] == 0 && words[0][47:44] == 0 && words[0][62:52] == 0 &&
                         words[4][15:8] == 0 && words[4][63:32] == 0 && words[7] == 0,
        $sformatf("%s: reserved record bits set", job.describe()));
    msv_tb_report::check(
        job.allowed_outcomes[outcome], $sformatf(
        "%s: outcome %0d, allowed %08b", job.describe(), outcome, job.allowed_outcomes));
    if (outcome == OUTCOME_RELEASE_CONFLICT || outcome == OUTCOME_LATE_INPUT) count_conflict++;
    if (outcome == OUTCOME_PARAM_ERROR) count_param_error++;
    if (flags[FLAG_DEADLINE_MISS]) count_deadline_miss++;

    if (outcome == OUTCOME_OK) begin
      bit any_response;
      bit response_error;
      longint unsigned last_b;
      count_ran++;
      count_deflations += ndefl;
      count_truncations += job.t - rank;
      if (job.release_known) begin
        msv_tb_report::check(
            start_time == job.release_time, $sformatf(
            "%s: start_time %0d, release %0d", job.describe(), start_time, job.release_time));
      end
      msv_tb_report::check(
          words[5] == start_time || !job.release_known, $sformatf(
          "%s: release_time %0d, start_time %0d", job.describe(), words[5], start_time));
      if (job.check_latency && !flags[FLAG_TIMEBASE_JUMP]) begin
        msv_tb_report::check(
            finish_time - start_time == longint'(job.latency), $sformatf(
            "%s: latency %0d, table %0d", job.describe(), finish_time - start_time, job.latency));
      end
      last_b = last_response(job, any_response, response_error);
      if (!flags[FLAG_TIMEBASE_JUMP]) begin
        if (job.out_mask == 0) begin
          msv_tb_report::check(wb_time == finish_time, $sformatf(
                               "%s: wb_time %0d, finish_time %0d with no export",
                               job.describe(),
                               wb_time,
                               finish_time
                               ));
        end else if (flags[FLAG_WRITE_OVERRUN]) begin
          longint unsigned low;
          longint unsigned high;
          msv_tb_report::check(overrun_wb_time_ok(job, start_time, wb_time, low, high),
                               $sformatf(
                               "%s: wb_time %0d with WRITE_OVERRUN, expected an export end from %0d to %0d",
                               job.describe(), wb_time, low, high));
        end else begin
          msv_tb_report::check(
              any_response && wb_time == last_b, $sformatf(
              "%s: wb_time %0d, last export response at %0d", job.describe(), wb_time, last_b));
        end
      end
      msv_tb_report::check(flags[FLAG_WRITE_BUS_ERROR] == response_error, $sformatf(
                           "%s: WRITE_BUS_ERROR %0d, export error responses %0d",
                           job.describe(),
                           flags[FLAG_WRITE_BUS_ERROR],
                           response_error
                           ));
      if (job.check_deadline_flag) begin
        bit missed;
        missed = job.deadline != 0 && wb_time > words[5] + job.deadline;
        msv_tb_report::check(flags[FLAG_DEADLINE_MISS] == missed, $sformatf(
                             "%s: DEADLINE_MISS %0d, deadline %0d, wb %0d",
                             job.describe(),
                             flags[FLAG_DEADLINE_MISS],
                             job.deadline,
                             wb_time - words[5]
                             ));
      end
      msv_tb_report::check((flags & ~(job.allowed_flags | 4'b0011)) == 0, $sformatf(
                           "%s: flags %04b, allowed %04b", job.describe(), flags, job.allowed_flags
                           ));
      msv_tb_report::check(words[6] == ((job.deadline != 0) ? words[5] + job.deadline : 0),
                           $sformatf(
                           "%s: deadline_time %0d, release %0d deadline %0d",
                           job.describe(),
                           words[6],
                           words[5],
                           job.deadline
                           ));
      if (job.model_status == MSV_MODEL_OK) begin
        msv_tb_report::check(rank == job.rank && ndefl == job.ndefl, $sformatf(
                             "%s: rank %0d ndefl %0d, model %0d and %0d",
                             job.describe(),
                             rank,
                             ndefl,
                             job.rank,
                             job.ndefl
                             ));
      end else begin
        msv_tb_report::fail($sformatf(
                            "%s: rank and ndefl not checked, the model returned %0d",
                            job.describe(),
                            job.model_status
                            ));
      end
      if (job.check_data) begin
        check_exports(job, flags[FLAG_WRITE_BUS_ERROR] || flags[FLAG_WRITE_OVERRUN]);
      end
    end else begin
      msv_tb_report::check(
          start_time == 0 && finish_time == 0 && wb_time == 0 && rank == 0 && ndefl == 0, $sformatf(
          "%s: outcome %0d with start %0d finish %0d wb %0d rank %0d ndefl %0d",
          job.describe(),
          outcome,
          start_time,
          finish_time,
          wb_time,
          rank,
          ndefl
          ));
      if (outcome == OUTCOME_PARAM_ERROR) begin
        msv_tb_report::check(words[5] == 0, $sformatf(
                             "%s: release_time %0d with PARAM_ERROR", job.describe(), words[5]));
      end else if (job.release_known) begin
        msv_tb_report::check(
            words[5] == job.release_time, $sformatf(
            "%s: release_time %0d, expected %0d", job.describe(), words[5], job.release_time));
      end
      msv_tb_report::check((flags & 4'b0110) == 0, $sformatf(
                           "%s: flags %04b on a job that did not run", job.describe(), flags));
      check_nothing_written(job);
    end
    for_regions(job, 0);
    job.h.delete();
    job.u.delete();
    job.v.delete();
  endfunction

  // Jobs taken before a reset never post a record
  function void abort_all();
    for (int ring = 0; ring < 4; ring++) begin
      while (pending[ring].size() > 0) begin
        msv_tb_job job;
        job = pending[ring].pop_front();
        job.aborted = 1;
        for_regions(job, 0);
      end
    end
    count_ran = 0;
    count_conflict = 0;
    count_deadline_miss = 0;
    count_deflations = 0;
    count_truncations = 0;
    count_param_error = 0;
  endfunction

  function int outstanding();
    int count = 0;
    for (int ring = 0; ring < 4; ring++) count += pending[ring].size();
    return count;
  endfunction

  function void final_check();
    for (int ring = 0; ring < 4; ring++) begin
      foreach (pending[ring][i]) begin
        msv_tb_report::fail($sformatf("%s: no record", pending[ring][i].describe()));
      end
    end
  endfunction
endclass
