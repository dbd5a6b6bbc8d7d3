// Prints the schedule table of the build it is compiled for, as reStructuredText rows
module msv_sched_table;
  import msv_pkg::*;
  import msv_sched_pkg::*;

  typedef struct {
    int unsigned m;
    int unsigned k;
    int unsigned t;
    int unsigned iters;
  } config_t;

  config_t configs[$];

  function automatic int unsigned max_of(input int unsigned a, input int unsigned b);
    return (a > b) ? a : b;
  endfunction

  initial begin
    configs.push_back('{4, 4, 4, 10});
    configs.push_back('{8, 8, 8, 10});
    configs.push_back('{64, 16, 16, 10});
    configs.push_back('{128, 16, 16, 10});
    configs.push_back('{32, 32, 16, 10});
    configs.push_back('{32, 32, 32, 10});
    configs.push_back('{128, 32, 32, 10});
    configs.push_back('{64, 16, 16, 31});

    $display(".. list-table:: M_MAX = %0d, K_MAX = %0d, LANES = %0d", M_MAX, K_MAX, LANES);
    $display("   :header-rows: 1");
    $display("");
    $display("   * - M, K, T, iters");
    $display("     - Gram");
    $display("     - Householder");
    $display("     - D&C");
    $display("     - Back");
    $display("     - U builder");
    $display("     - Latency");
    $display("     - Stage bound on the interval");
    foreach (configs[index]) begin
      config_t job;
      int unsigned lat1;
      int unsigned lat2;
      int unsigned lat3;
      int unsigned lat4;
      int unsigned lat5;
      int unsigned bound;
      job = configs[index];
      if (job.m > M_MAX || job.k > K_MAX) continue;
      lat1 = lat_gram(job.m, job.k);
      lat2 = lat_hh(job.k);
      lat3 = lat_dc(job.k, job.iters);
      lat4 = lat_back(job.k, job.t);
      lat5 = lat_ub(job.m, job.k, job.t);
      bound = max_of(max_of(max_of(lat1, lat2), max_of((lat3 + 1) / 2, lat4)), lat5);
      $display("   * - %0d, %0d, %0d, %0d", job.m, job.k, job.t, job.iters);
      $display("     - %0d", lat1);
      $display("     - %0d", lat2);
      $display("     - %0d", lat3);
      $display("     - %0d", lat4);
      $display("     - %0d", lat5);
      $display("     - %0d", lat_total(job.m, job.k, job.t, job.iters));
      $display("     - %0d", bound);
    end
    $display("");
    $finish;
  end
endmodule
