// Stage latencies of the schedule table, in cycles from a stage's start pulse to its done pulse
package msv_sched_pkg;
  import msv_pkg::*;

  localparam int unsigned LAT_W = 16;

  // ceil(log2(k)) for 1 <= k <= 64
  function automatic int unsigned clog2_small(input int unsigned k);
    int unsigned levels;
    levels = 0;
    for (int unsigned step = 0; step < 7; step++) begin
      if ((1 << step) < k) levels = step + 1;
    end
    return levels;
  endfunction

  // Stage 1, msv_gram
  function automatic int unsigned lat_gram(input int unsigned m, input int unsigned k);
    int unsigned entries;
    int unsigned passes;
    int unsigned period;
    entries = (k * (k + 1)) >> 1;
    passes  = 1;
    for (int unsigned pass = 1; pass < K_MAX; pass++) begin
      if (entries > pass * GRAM_LANES) passes = pass + 1;
    end
    period = (m > GRAM_LANES) ? m : GRAM_LANES;
    return (passes - 1) * period + m + (entries - (passes - 1) * GRAM_LANES) + 9;
  endfunction

  // Stage 2, msv_hh
  function automatic int unsigned lat_hh(input int unsigned k);
    if (k < 2) return 4;
    return 4 + (k - 1) * (64 + 4 * clog2_small(LANES)) + ((k * (k - 1)) >> 1);
  endfunction

  // Stage 3, one D&C engine
  function automatic int unsigned lat_dc(input int unsigned k, input int unsigned iters);
    int unsigned levels;
    int unsigned cycles;
    int unsigned block;
    levels = clog2_small(k);
    cycles = 3 * k + 10;
    for (int unsigned level = 1; level <= 6; level++) begin
      block = 1 << level;
      if (level <= levels) begin
        cycles += 7 * block + 105 + 22 * level + iters * (block + 48) + ((block * block) >> 2);
      end
    end
    return cycles;
  endfunction

  // Stage 4, msv_back
  function automatic int unsigned lat_back(input int unsigned k, input int unsigned t);
    int unsigned sort_cycles;
    int unsigned sorted;
    int unsigned first;
    int unsigned period;
    int unsigned out_start;
    int unsigned sort_levels;

    // Two comparator stages of the merge network to a register stage
    sort_levels = clog2_small(LANES);
    sort_cycles = (((sort_levels * (sort_levels + 1)) >> 1) + 1) >> 1;
    sorted = 2 + sort_cycles;
    first = (k + 6 > sorted) ? k + 6 : sorted;
    period = 17 + 2 * clog2_small(k);
    if (t > period) period = t;
    if (k + 1 > period) period = k + 1;
    out_start = first + (k - 1) * period;
    if (sorted + 17 + t > out_start) out_start = sorted + 17 + t;
    return out_start + t * ((k + 3) >> 2) + 4;
  endfunction

  // Stage 5, msv_ubuild
  function automatic int unsigned lat_ub(input int unsigned m, input int unsigned k,
                                         input int unsigned t);
    int unsigned rows;
    int unsigned group_log2;
    int unsigned passes;
    int unsigned last_groups;
    rows = (m + 3) & ~32'd3;
    group_log2 = (k > K_MAX / 2) ? 0 : (k > K_MAX / 4) ? 1 : 2;
    passes = (t + (1 << group_log2) - 1) >> group_log2;
    last_groups = t - ((passes - 1) << group_log2);
    return passes * rows + last_groups * (rows >> 2) + CHBUF_RD_LAT + LAT_I2F + LAT_CMAC + $clog2(
        K_MAX
    ) * LAT_ADD + LAT_MUL + LAT_F2I + 4;
  endfunction

  function automatic int unsigned lat_total(input int unsigned m, input int unsigned k,
                                            input int unsigned t, input int unsigned iters);
    return lat_gram(m, k) + lat_hh(k) + lat_dc(k, iters) + lat_back(k, t) + lat_ub(m, k, t);
  endfunction

endpackage
