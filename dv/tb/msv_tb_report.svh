// Check counts and the final line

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

  static function void hit(string name);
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
