// Export padding: the bytes of every export against a canary pattern around and between them

// Bytes of one export area that the specification lets the block write
class msv_tb_padding_area;
  string name;
  longint unsigned low;
  longint unsigned high;
  bit specified[longint unsigned];
endclass

// Design review R3-5: the padding after every segment of an export is never written. Every
// export area of a job lies in pages of its own, filled with a canary pattern from 128 bytes
// before its first segment to 128 bytes after its last. Columns are spaced wider than they are
// long, and one column (or the Gram matrix, or SIGMA) of each export crosses a 4 KB boundary.
// After the job, every byte of the address table in the Exports section has been written and
// no other byte of the area has been, and each of those still holds its canary.
class msv_tb_test_export_padding extends msv_tb_test;
  localparam longint unsigned MARGIN = 128;
  int areas_checked;
  int bytes_checked;

  function new(msv_tb_env env);
    super.new(env);
  endfunction

  static function bit [7:0] canary(longint unsigned addr);
    return 8'hC3 ^ 8'(addr * 8'h5B) ^ 8'(addr >> 8);
  endfunction

  // Start that leaves lead beats of a segment of beats ahead of the next 4 KB boundary
  function longint unsigned across(longint unsigned boundary, int beats);
    int lead;
    lead = (beats > 1) ? $urandom_range(1, beats - 1) : 1;
    return boundary - 32 * longint'(lead);
  endfunction

  // Start of an export area of size bytes, in pages of its own, whose segment at offset
  // starts a random number of beats before a 4 KB boundary
  function longint unsigned area_start(longint unsigned offset, longint unsigned size, int beats);
    longint unsigned base;
    longint unsigned boundary;
    base = env.firmware.allocate(2 * size + 2 * MARGIN + 8192, 4096);
    boundary = base + (offset + MARGIN + 32 * longint'(beats) + 4095) / 4096 * 4096;
    return across(boundary, beats) - offset;
  endfunction

  // Export addresses around 4 KB boundaries, and U columns spaced wider than a column
  function void place_exports(msv_tb_job job);
    longint unsigned sv_size;
    longint unsigned u_size;
    int column;

    job.gram_addr = area_start(0, 32 * job.gram_beats(), job.gram_beats());

    sv_size = 256 + 32 * job.k_quads() * job.t;
    column = $urandom_range(0, job.t - 1);
    if ($urandom_range(0, 3) == 0) begin
      job.sv_addr = area_start(0, sv_size, job.sigma_beats());
    end else begin
      job.sv_addr = area_start(256 + 32 * job.k_quads() * column, sv_size, job.k_quads());
    end

    job.u_stride = 32 * (job.u_column_beats() + $urandom_range(1, 3));
    u_size = 32 + longint'(job.u_stride) * job.t;
    column = $urandom_range(0, job.t - 1);
    job.u_addr = area_start((job.u_int16 ? 32 : 0) + longint'(job.u_stride) * column, u_size,
                            job.u_column_beats());
  endfunction

  function void mark(msv_tb_padding_area area, longint unsigned addr, longint unsigned bytes);
    for (longint unsigned a = addr; a < addr + bytes; a++) area.specified[a] = 1'b1;
  endfunction

  // Areas of the three export banks, with the bytes of the address table of each requested one
  function void areas_of(msv_tb_job job, ref msv_tb_padding_area areas[$]);
    msv_tb_padding_area area;
    longint unsigned columns_start;

    area = new();
    area.name = "GRAM";
    area.low = job.gram_addr - MARGIN;
    area.high = job.gram_addr + 32 * job.gram_beats() + MARGIN;
    if (job.out_mask[OUT_GRAM]) mark(area, job.gram_addr, 8 * job.k * (job.k + 1) / 2);
    areas.push_back(area);

    area = new();
    area.name = "SIGMA and V";
    area.low = job.sv_addr - MARGIN;
    area.high = job.sv_addr + 256 + 32 * job.k_quads() * job.t + MARGIN;
    if (job.out_mask[OUT_SIGMA]) mark(area, job.sv_addr, 8 * job.t);
    if (job.out_mask[OUT_V]) begin
      for (int t = 0; t < job.t; t++) begin
        mark(area, job.sv_addr + 256 + 32 * job.k_quads() * t, 8 * job.k);
      end
    end
    areas.push_back(area);

    area = new();
    area.name = job.u_int16 ? "U int16" : "U FP32";
    columns_start = job.u_addr + (job.u_int16 ? 32 : 0);
    area.low = job.u_addr - MARGIN;
    area.high = columns_start + longint'(job.u_stride) * job.t + MARGIN;
    if (job.out_mask[OUT_U]) begin
      for (int t = 0; t < job.t; t++) begin
        if (job.u_int16) begin
          mark(area, job.u_addr + t, 1);
          mark(area, columns_start + longint'(job.u_stride) * t, 4 * job.m);
        end else begin
          mark(area, columns_start + longint'(job.u_stride) * t, 8 * job.m);
        end
      end
    end
    areas.push_back(area);
  endfunction

  function void fill(msv_tb_padding_area areas[$]);
    foreach (areas[i]) begin
      for (longint unsigned a = areas[i].low; a < areas[i].high; a++) begin
        env.memory.write_byte(a, canary(a));
      end
    end
  endfunction

  function void check_area(msv_tb_job job, msv_tb_padding_area area);
    int missing;
    int written;
    int changed;
    longint unsigned first_missing;
    longint unsigned first_written;
    string first_changed;
    missing = 0;
    written = 0;
    changed = 0;
    for (longint unsigned a = area.low; a < area.high; a++) begin
      bit is_written;
      is_written = env.memory.byte_written(a);
      if (area.specified.exists(a)) begin
        if (!is_written) begin
          if (missing == 0) first_missing = a;
          missing++;
        end
        continue;
      end
      if (is_written) begin
        if (written == 0) first_written = a;
        written++;
      end
      if (env.memory.read_byte(a) != canary(a)) begin
        if (changed == 0)
          first_changed = $sformatf("0x%0h holds %02h", a, env.memory.read_byte(a));
        changed++;
      end
    end
    areas_checked++;
    bytes_checked += int'(area.high - area.low);
    msv_tb_report::check(missing == 0, $sformatf(
                         "%s: %s export, %0d of its %0d bytes not written, first at 0x%0h",
                         job.describe(), area.name, missing, area.specified.size(),
                         first_missing));
    msv_tb_report::check(written == 0, $sformatf(
                         "%s: %s area, %0d padding bytes written, first at 0x%0h (%s)",
                         job.describe(), area.name, written, first_written,
                         (written > 0) ? place_of(job, first_written) : ""));
    msv_tb_report::check(changed == 0, $sformatf(
                         "%s: %s area, %0d padding bytes lost their canary, first at %s",
                         job.describe(), area.name, changed, first_changed));
  endfunction

  // Where a byte of an export area lies, for the message
  static function string place_of(msv_tb_job job, longint unsigned addr);
    longint unsigned columns_start;
    longint unsigned v_start;
    v_start = job.sv_addr + 256;
    columns_start = job.u_addr + (job.u_int16 ? 32 : 0);
    if (addr >= job.gram_addr && addr < job.gram_addr + 32 * job.gram_beats())
      return $sformatf("Gram byte %0d, %0d bytes specified", addr - job.gram_addr,
                       8 * job.k * (job.k + 1) / 2);
    if (addr >= job.sv_addr && addr < v_start)
      return $sformatf("SIGMA byte %0d, %0d bytes specified", addr - job.sv_addr, 8 * job.t);
    if (addr >= v_start && addr < v_start + 32 * job.k_quads() * job.t)
      return $sformatf("V column %0d byte %0d, %0d bytes specified",
                       (addr - v_start) / (32 * job.k_quads()),
                       (addr - v_start) % (32 * job.k_quads()), 8 * job.k);
    if (job.u_int16 && addr >= job.u_addr && addr < columns_start)
      return $sformatf("shift byte %0d, T = %0d", addr - job.u_addr, job.t);
    if (addr >= columns_start && addr < columns_start + longint'(job.u_stride) * job.t)
      return $sformatf("U column %0d byte %0d, %0d bytes specified",
                       (addr - columns_start) / job.u_stride, (addr - columns_start) % job.u_stride,
                       (job.u_int16 ? 4 : 8) * job.m);
    return "outside every export";
  endfunction

  // Shapes with padding in every export: M odd or off a multiple of 4 and 8, K off a multiple
  // of 4, T off a multiple of 4, and each int16 shape beside an FP32 one
  function msv_tb_job make_job(int m, int k, int t, bit [3:0] out_mask, bit u_int16);
    msv_tb_job job;
    job = env.fixed_job(build_m(m), build_k(k), (t < build_k(k)) ? t : build_k(k), 2, out_mask,
                        0, CHANNEL_RANDOM, u_int16);
    place_exports(job);
    return job;
  endfunction

  task body();
    msv_tb_job jobs[$];
    msv_tb_padding_area areas[$][$];
    jobs.push_back(make_job(13, 7, 6, 4'hf, 0));
    jobs.push_back(make_job(21, 13, 13, 4'hf, 1));
    jobs.push_back(make_job(37, msv_pkg::K_MAX, $urandom_range(1, msv_pkg::K_MAX), 4'hf, 0));
    jobs.push_back(make_job(12, 5, 3, 4'hf, 1));
    jobs.push_back(make_job(msv_pkg::M_MAX - 1, 6, 5, 4'b0101, 1));
    jobs.push_back(make_job(9, 3, 2, 4'b0010, 0));
    jobs.push_back(make_job(30, 10, 9, 4'b1001, 0));
    place_earliest(jobs, env.now() + env.earliest_lead());
    foreach (jobs[i]) begin
      msv_tb_padding_area job_areas[$];
      areas_of(jobs[i], job_areas);
      fill(job_areas);
      areas.push_back(job_areas);
    end
    env.firmware.post(jobs);
    foreach (jobs[i]) begin
      msv_tb_report::note($sformatf("%s: gram_addr 0x%0h sv_addr 0x%0h u_addr 0x%0h u_stride %0d",
                                    jobs[i].describe(), jobs[i].gram_addr, jobs[i].sv_addr,
                                    jobs[i].u_addr, jobs[i].u_stride));
    end
    env.wait_records(last_finish(jobs) - env.now() + 30_000);
    foreach (jobs[i]) begin
      msv_tb_report::check(jobs[i].done && jobs[i].outcome == OUTCOME_OK && jobs[i].flags == 0,
                           $sformatf("%s: done %0d outcome %0d flags %04b", jobs[i].describe(),
                                     jobs[i].done, jobs[i].outcome, jobs[i].flags));
      foreach (areas[i][a]) check_area(jobs[i], areas[i][a]);
    end
    msv_tb_report::note($sformatf("%0d export areas of %0d jobs, %0d bytes checked",
                                  areas_checked, jobs.size(), bytes_checked));
  endtask
endclass

function automatic msv_tb_test create_padding_test(string name, msv_tb_env env);
  msv_tb_test_export_padding export_padding;
  case (name)
    "export_padding": begin
      export_padding = new(env);
      return export_padding;
    end
    default: return create_wport_test(name, env);
  endcase
endfunction
