// Check counts, cover points and the final line

// Cover points of the test plan as one covergroup, which lands in the coverage data of an
// instrumented build. The bins follow dv/tb/cover_points.list in order.
class msv_tb_plan_cover;
  static string names[73] = '{
      "outcome_ok",
      "outcome_param_error",
      "outcome_release_conflict",
      "outcome_late_input",
      "outcome_input_bus_error",
      "outcome_timebase_jump",
      "flag_deadline_miss",
      "flag_write_bus_error",
      "flag_write_overrun",
      "flag_timebase_jump",
      "ring_0",
      "ring_1",
      "ring_2",
      "ring_3",
      "record_phase_0",
      "out_mask_0",
      "out_mask_1",
      "out_mask_2",
      "out_mask_3",
      "out_mask_4",
      "out_mask_5",
      "out_mask_6",
      "out_mask_7",
      "out_mask_8",
      "out_mask_9",
      "out_mask_10",
      "out_mask_11",
      "out_mask_12",
      "out_mask_13",
      "out_mask_14",
      "out_mask_15",
      "k_1",
      "k_2",
      "k_3",
      "k_4",
      "k_5_to_8",
      "k_9_to_16",
      "k_17_to_32",
      "m_equal_k",
      "m_max",
      "t_1",
      "t_equal_k",
      "iters_1",
      "iters_31",
      "channel_CHANNEL_RANDOM",
      "channel_CHANNEL_SMALL",
      "channel_CHANNEL_ZERO",
      "channel_CHANNEL_RANK_DEFICIENT",
      "channel_CHANNEL_MIN_COLUMNS",
      "channel_CHANNEL_ORTHOGONAL",
      "channel_CHANNEL_ZERO_LAST_COLUMN",
      "channel_CHANNEL_SATURATED",
      "channel_CHANNEL_DOMINANT_ENTRY",
      "rank_below_t",
      "deflation",
      "k_max",
      "m_not_multiple_of_4",
      "m_multiple_of_4_not_8",
      "m_odd",
      "u_int16",
      "u_int16_zero_column",
      "u_int16_positive_full_scale",
      "u_int16_negative_full_scale",
      "read_burst_ends_at_4k",
      "write_burst_ends_at_4k",
      "read_error_response",
      "write_error_response",
      "write_burst_16_beats",
      "write_partial_strobe",
      "reads_outstanding_16",
      "read_interleave",
      "writes_outstanding_over_32",
      "export_place_wait"
  };

  covergroup plan_points with function sample(int point);
    coverpoint point {
      bins outcome_ok = {0};
      bins outcome_param_error = {1};
      bins outcome_release_conflict = {2};
      bins outcome_late_input = {3};
      bins outcome_input_bus_error = {4};
      bins outcome_timebase_jump = {5};
      bins flag_deadline_miss = {6};
      bins flag_write_bus_error = {7};
      bins flag_write_overrun = {8};
      bins flag_timebase_jump = {9};
      bins ring_0 = {10};
      bins ring_1 = {11};
      bins ring_2 = {12};
      bins ring_3 = {13};
      bins record_phase_0 = {14};
      bins out_mask_0 = {15};
      bins out_mask_1 = {16};
      bins out_mask_2 = {17};
      bins out_mask_3 = {18};
      bins out_mask_4 = {19};
      bins out_mask_5 = {20};
      bins out_mask_6 = {21};
      bins out_mask_7 = {22};
      bins out_mask_8 = {23};
      bins out_mask_9 = {24};
      bins out_mask_10 = {25};
      bins out_mask_11 = {26};
      bins out_mask_12 = {27};
      bins out_mask_13 = {28};
      bins out_mask_14 = {29};
      bins out_mask_15 = {30};
      bins k_1 = {31};
      bins k_2 = {32};
      bins k_3 = {33};
      bins k_4 = {34};
      bins k_5_to_8 = {35};
      bins k_9_to_16 = {36};
      bins k_17_to_32 = {37};
      bins m_equal_k = {38};
      bins m_max = {39};
      bins t_1 = {40};
      bins t_equal_k = {41};
      bins iters_1 = {42};
      bins iters_31 = {43};
      bins channel_CHANNEL_RANDOM = {44};
      bins channel_CHANNEL_SMALL = {45};
      bins channel_CHANNEL_ZERO = {46};
      bins channel_CHANNEL_RANK_DEFICIENT = {47};
      bins channel_CHANNEL_MIN_COLUMNS = {48};
      bins channel_CHANNEL_ORTHOGONAL = {49};
      bins channel_CHANNEL_ZERO_LAST_COLUMN = {50};
      bins channel_CHANNEL_SATURATED = {51};
      bins channel_CHANNEL_DOMINANT_ENTRY = {52};
      bins rank_below_t = {53};
      bins deflation = {54};
      bins k_max = {55};
      bins m_not_multiple_of_4 = {56};
      bins m_multiple_of_4_not_8 = {57};
      bins m_odd = {58};
      bins u_int16 = {59};
      bins u_int16_zero_column = {60};
      bins u_int16_positive_full_scale = {61};
      bins u_int16_negative_full_scale = {62};
      bins read_burst_ends_at_4k = {63};
      bins write_burst_ends_at_4k = {64};
      bins read_error_response = {65};
      bins write_error_response = {66};
      bins write_burst_16_beats = {67};
      bins write_partial_strobe = {68};
      bins reads_outstanding_16 = {69};
      bins read_interleave = {70};
      bins writes_outstanding_over_32 = {71};
      bins export_place_wait = {72};
    }
  endgroup

  function new();
    plan_points = new();
  endfunction
endclass


class msv_tb_report;
  static int passed;
  static int failed;
  static int shown;
  static int show_limit = 100;

  static function void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (shown < show_limit) begin
        $display("[%0t] FAIL %s", $time, what);
      end
      shown++;
    end
  endfunction

  static function void fail(string what);
    check(1'b0, what);
  endfunction

  static function void note(string what);
    $display("[%0t] %s", $time, what);
  endfunction

  // Cover points of the test plan, printed with their hit counts
  static int cover_hits[string];
  static int cover_index[string];
  static msv_tb_plan_cover plan;

  static function void hit(string name);
    if (plan == null) begin
      plan = new();
      foreach (msv_tb_plan_cover::names[point]) cover_index[msv_tb_plan_cover::names[point]] = point;
    end
    if (!cover_index.exists(name)) begin
      fail($sformatf("cover point %s is not in the test plan", name));
      return;
    end
    plan.plan_points.sample(cover_index[name]);
    if (!cover_hits.exists(name)) cover_hits[name] = 0;
    cover_hits[name]++;
  endfunction

  static function void cover_summary();
    foreach (cover_hits[name]) begin
      $display("cover %s %0d", name, cover_hits[name]);
    end
  endfunction

  static function void summary();
    cover_summary();
    if (shown > show_limit) begin
      $display("%0d further failures not shown", shown - show_limit);
    end
    $display("%0d passed, %0d failed", passed, failed);
  endfunction
endclass
