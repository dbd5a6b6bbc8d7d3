// Admission rules of the specification, on the timebase, for tests that place releases exactly

class msv_tb_schedule;
  int unsigned prefetch_allow = 1024;
  int unsigned write_allow = 256;
  int unsigned m_max = msv_pkg::M_MAX;

  longint stage_free[6];
  longint engine_free[2];
  longint granule_free[8];
  int granule_next;
  int admitted;
  longint bank_free[3][2];

  function void clear();
    foreach (stage_free[i]) stage_free[i] = 0;
    foreach (engine_free[i]) engine_free[i] = 0;
    foreach (granule_free[i]) granule_free[i] = 0;
    foreach (bank_free[i, j]) bank_free[i][j] = 0;
    granule_next = 0;
    admitted = 0;
  endfunction

  static function int unsigned stage_latency(msv_tb_job job, int stage);
    case (stage)
      1: return msv_sched_pkg::lat_gram(job.m, job.k);
      2: return msv_sched_pkg::lat_hh(job.k);
      3: return msv_sched_pkg::lat_dc(job.k, job.iters);
      4: return msv_sched_pkg::lat_back(job.k, job.t);
      default: return msv_sched_pkg::lat_ub(job.m, job.k, job.t);
    endcase
  endfunction

  static function int unsigned total_latency(msv_tb_job job);
    return msv_sched_pkg::lat_total(job.m, job.k, job.t, job.iters);
  endfunction

  // Start of a stage relative to the release
  static function longint stage_offset(msv_tb_job job, int stage);
    longint offset = 0;
    for (int s = 1; s < stage; s++) offset += stage_latency(job, s);
    return offset;
  endfunction

  function int granule_count(msv_tb_job job);
    int granule_rows;
    granule_rows = m_max / 4;
    return (job.m + granule_rows - 1) / granule_rows;
  endfunction

  // Write bursts of one segment of n beats at addr, in order. A burst stops at a 4 KB
  // boundary or after 16 beats, so the part before each boundary is cut on its own.
  static function void segment_bursts(longint unsigned addr, int beats, ref int sizes[$]);
    while (beats > 0) begin
      int to_boundary;
      int taken;
      to_boundary = int'((4096 - (addr % 4096)) / 32);
      taken = (to_boundary < beats) ? to_boundary : beats;
      for (int left = taken; left > 0; left -= 16) sizes.push_back((left < 16) ? left : 16);
      beats -= taken;
      addr += 32 * longint'(taken);
    end
  endfunction

  // Bursts that the write port forms for one export bank (0 Gram, 1 Σ and V, 2 U)
  static function void export_burst_sizes(msv_tb_job job, int kind, ref int sizes[$]);
    sizes.delete();
    case (kind)
      0: if (job.out_mask[OUT_GRAM]) segment_bursts(job.gram_addr, job.gram_beats(), sizes);
      1: begin
        if (job.out_mask[OUT_SIGMA]) segment_bursts(job.sv_addr, job.sigma_beats(), sizes);
        if (job.out_mask[OUT_V]) begin
          for (int column = 0; column < job.t; column++) begin
            segment_bursts(job.sv_addr + 256 + 32 * job.k_quads() * column, job.k_quads(), sizes);
          end
        end
      end
      default: begin
        if (job.out_mask[OUT_U]) begin
          if (job.u_int16) segment_bursts(job.u_addr, 1, sizes);
          for (int column = 0; column < job.t; column++) begin
            segment_bursts(job.u_column_addr(column), job.u_column_beats(), sizes);
          end
        end
      end
    endcase
  endfunction

  static function int export_bursts(msv_tb_job job, int kind);
    int sizes[$];
    export_burst_sizes(job, kind, sizes);
    return sizes.size();
  endfunction

  // D = 112 N + WRITE_ALLOW + floor((N - 1) / 5) max(0, WRITE_ALLOW - 448)
  static function longint spec_drain(int bursts, longint allow);
    longint rounds;
    rounds = (bursts > 0) ? (bursts - 1) / 5 : 0;
    return 112 * longint'(bursts) + allow + rounds * ((allow > 448) ? allow - 448 : 0);
  endfunction

  function longint drain_bound(msv_tb_job job, int kind);
    return spec_drain(export_bursts(job, kind), write_allow);
  endfunction

  // The bound as admission took it, with the WRITE_ALLOW that the job read at its check
  function longint admitted_drain_bound(msv_tb_job job, int kind);
    return spec_drain(export_bursts(job, kind),
                      (job.write_allow >= 0) ? job.write_allow : write_allow);
  endfunction

  // Σ and V share one bank, so their beats are counted together
  function int export_beats(msv_tb_job job, int kind);
    case (kind)
      0: return job.gram_beats();
      1:
      return (job.out_mask[OUT_SIGMA] ? job.sigma_beats() : 0) +
          (job.out_mask[OUT_V] ? job.v_beats() : 0);
      default: return job.u_beats();
    endcase
  endfunction

  function bit wants_export(msv_tb_job job, int kind);
    case (kind)
      0: return job.out_mask[OUT_GRAM];
      1: return job.out_mask[OUT_SIGMA] || job.out_mask[OUT_V];
      default: return job.out_mask[OUT_U];
    endcase
  endfunction

  static function int producer_stage(int kind);
    return (kind == 0) ? 1 : (kind == 1) ? 4 : 5;
  endfunction

  // Earliest release that admission accepts, given the jobs admitted so far
  function longint earliest_release(msv_tb_job job, longint not_before);
    longint release_time;
    int bank;
    int engine;
    release_time = not_before;
    bank = admitted % 2;
    engine = admitted % 2;
    for (int s = 1; s <= 5; s++) begin
      longint limit;
      limit = (s == 3) ? engine_free[engine] : stage_free[s];
      if (limit - stage_offset(job, s) > release_time) release_time = limit - stage_offset(job, s);
    end
    for (int g = 0; g < granule_count(job); g++) begin
      longint limit;
      limit = granule_free[(granule_next+g)%8] + prefetch_allow;
      if (limit > release_time) release_time = limit;
    end
    for (int kind = 0; kind < 3; kind++) begin
      if (wants_export(job, kind)) begin
        longint limit;
        limit = bank_free[kind][bank] - stage_offset(job, producer_stage(kind));
        if (limit > release_time) release_time = limit;
      end
    end
    return release_time;
  endfunction

  // The constraints that hold a release exactly at its limit, for reading a rejection
  function string binding(msv_tb_job job, longint release_time);
    string names;
    int bank;
    int engine;
    names = "";
    bank = admitted % 2;
    engine = admitted % 2;
    for (int s = 1; s <= 5; s++) begin
      longint limit;
      limit = ((s == 3) ? engine_free[engine] : stage_free[s]) - stage_offset(job, s);
      if (limit == release_time) begin
        names = {names, (s == 3) ? $sformatf(" engine %0d", engine) : $sformatf(" stage %0d", s)};
      end
    end
    for (int g = 0; g < granule_count(job); g++) begin
      if (granule_free[(granule_next+g)%8] + prefetch_allow == release_time) begin
        names = {names, $sformatf(" granule %0d", (granule_next + g) % 8)};
      end
    end
    for (int kind = 0; kind < 3; kind++) begin
      if (wants_export(job, kind) &&
          bank_free[kind][bank] - stage_offset(job, producer_stage(kind)) == release_time) begin
        names = {names, $sformatf(" export %0d bank %0d", kind, bank)};
      end
    end
    return (names == "") ? " none" : names;
  endfunction

  // Last cycle up to which the admission rules let a job hold its job slot: its stage 5 finish
  // or the end of its last export bank reservation, when an unfinished export is aborted
  function longint slot_hold_end(msv_tb_job job, longint release_time);
    longint hold_end;
    hold_end = release_time + total_latency(job);
    for (int kind = 0; kind < 3; kind++) begin
      if (wants_export(job, kind)) begin
        longint bank_end;
        int stage;
        stage = producer_stage(kind);
        bank_end = release_time + stage_offset(job, stage) + stage_latency(job, stage) +
            drain_bound(job, kind);
        if (bank_end > hold_end) hold_end = bank_end;
      end
    end
    return hold_end;
  endfunction

  function msv_tb_schedule copy();
    msv_tb_schedule state;
    state = new this;
    return state;
  endfunction

  function bit admissible(msv_tb_job job, longint release_time);
    return earliest_release(job, release_time) == release_time;
  endfunction

  function void admit(msv_tb_job job, longint release_time);
    int bank;
    int engine;
    bank   = admitted % 2;
    engine = admitted % 2;
    for (int s = 1; s <= 5; s++) begin
      longint finish;
      finish = release_time + stage_offset(job, s) + stage_latency(job, s);
      if (s == 3) engine_free[engine] = finish;
      else stage_free[s] = finish;
    end
    for (int g = 0; g < granule_count(job); g++) begin
      granule_free[(granule_next+g)%8] = release_time + total_latency(job);
    end
    granule_next = (granule_next + granule_count(job)) % 8;
    for (int kind = 0; kind < 3; kind++) begin
      if (wants_export(job, kind)) begin
        int stage;
        stage = producer_stage(kind);
        bank_free[kind][bank] = release_time + stage_offset(job, stage) +
            stage_latency(job, stage) + drain_bound(job, kind);
      end
    end
    job.write_allow = write_allow;
    admitted++;
  endfunction
endclass
