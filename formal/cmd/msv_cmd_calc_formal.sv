// Formal harness of the schedule calculator: stage starts and finish against the schedule table
module msv_cmd_calc_formal
  import msv_pkg::*;
  import msv_sched_pkg::*;
  import msv_ctrl_pkg::*;
(
    input logic                     clk,
    input logic                     calc_flush,
    input logic                     admit_calc_valid,
    input msv_desc_t                admit_calc_desc,
    input logic       [CYCLE_W-1:0] admit_calc_release,
    input logic       [       31:0] admit_calc_prefetch_allow,
    input logic       [       31:0] admit_calc_write_allow
);

  localparam int unsigned STAGES = 5;

  logic rst_n;
  logic init_q = 1'b1;
  logic calc_admit_valid;
  msv_sched_t calc_admit_sched;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  msv_cmd_calc u_calc (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .calc_flush               (calc_flush),
      .admit_calc_valid         (admit_calc_valid),
      .admit_calc_desc          (admit_calc_desc),
      .admit_calc_release       (admit_calc_release),
      .admit_calc_prefetch_allow(admit_calc_prefetch_allow),
      .admit_calc_write_allow   (admit_calc_write_allow),
      .calc_admit_valid         (calc_admit_valid),
      .calc_admit_sched         (calc_admit_sched)
  );

  // msv_cmd_admit sends only parameters that passed its check
  always_comb begin
    if (!rst_n) assume (!admit_calc_valid);
    if (admit_calc_valid) begin
      assume ((admit_calc_desc.k >= 8'd1) && (admit_calc_desc.k <= 8'(K_MAX))
          && (admit_calc_desc.m >= admit_calc_desc.k) && (admit_calc_desc.m <= 8'(M_MAX))
          && (admit_calc_desc.t >= 8'd1) && (admit_calc_desc.t <= admit_calc_desc.k)
          && (admit_calc_desc.iters != '0));
    end
  end

  // Expected schedule of each job in flight, carried beside the calculator's own stages
  typedef struct packed {
    logic [CYCLE_W-1:0] release_time;
    logic [7:0] m;
    logic [7:0] k;
    logic [7:0] t;
    logic [4:0] iters;
  } job_t;

  job_t [STAGES:1] job_q;
  logic [STAGES:1] valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n || calc_flush) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-1:1], admit_calc_valid};
    end
    job_q[1] <= '{admit_calc_release, admit_calc_desc.m, admit_calc_desc.k, admit_calc_desc.t,
                  admit_calc_desc.iters};
    for (int s = 2; s <= STAGES; s++) job_q[s] <= job_q[s-1];
  end

  // The latencies are read at stage 1 from the calculator's own descriptor register, which is
  // checked against the harness copy. Two copies of the latency multipliers, one on each side,
  // cost the solver minutes a cycle, while the same cells on one register merge.
  logic [CYCLE_W-1:0] lat1_s2;
  logic [CYCLE_W-1:0] lat2_s2;
  logic [CYCLE_W-1:0] lat3_s2;
  logic [CYCLE_W-1:0] lat4_s2;
  logic [CYCLE_W-1:0] lat5_s2;
  logic [STAGES:3][4:0][CYCLE_W-1:0] lat_q;
  msv_sched_t s;
  job_t j;

  always_ff @(posedge clk) begin
    lat1_s2 <= CYCLE_W'(lat_gram(int'(u_calc.desc_s1.m), int'(u_calc.desc_s1.k)));
    lat2_s2 <= CYCLE_W'(lat_hh(int'(u_calc.desc_s1.k)));
    lat3_s2 <= CYCLE_W'(lat_dc(int'(u_calc.desc_s1.k), int'(u_calc.desc_s1.iters)));
    lat4_s2 <= CYCLE_W'(lat_back(int'(u_calc.desc_s1.k), int'(u_calc.desc_s1.t)));
    lat5_s2 <= CYCLE_W'(lat_ub(int'(u_calc.desc_s1.m), int'(u_calc.desc_s1.k),
                               int'(u_calc.desc_s1.t)));
    lat_q[3] <= {lat5_s2, lat4_s2, lat3_s2, lat2_s2, lat1_s2};
    lat_q[4] <= lat_q[3];
    lat_q[5] <= lat_q[4];
  end

  assign s = calc_admit_sched;
  assign j = job_q[STAGES];

  always_comb begin
    if (rst_n) begin
      assert (valid_q == u_calc.valid_q);
      if (valid_q[1]) begin
        assert ((u_calc.desc_s1.m == job_q[1].m) && (u_calc.desc_s1.k == job_q[1].k)
            && (u_calc.desc_s1.t == job_q[1].t) && (u_calc.desc_s1.iters == job_q[1].iters)
            && (u_calc.release_s1 == job_q[1].release_time));
      end

      // Each register stage of the calculator holds its part of the expected schedule
      if (valid_q[2]) begin
        assert (u_calc.lat_s2.release_time == job_q[2].release_time);
        assert ((CYCLE_W'(u_calc.lat_s2.lat1) == lat1_s2) && (CYCLE_W'(u_calc.lat_s2.lat2) == lat2_s2)
            && (CYCLE_W'(u_calc.lat_s2.lat3) == lat3_s2) && (CYCLE_W'(u_calc.lat_s2.lat4) == lat4_s2)
            && (CYCLE_W'(u_calc.lat_s2.lat5) == lat5_s2));
      end
      if (valid_q[3]) begin
        assert (u_calc.part_s3.release_time == job_q[3].release_time);
        assert (CYCLE_W'(u_calc.part_s3.off2) == lat_q[3][0]);
        assert (CYCLE_W'(u_calc.part_s3.off3) == lat_q[3][0] + lat_q[3][1]);
        assert (CYCLE_W'(u_calc.part_s3.off4) == lat_q[3][2]);
        assert (CYCLE_W'(u_calc.part_s3.off5) == lat_q[3][2] + lat_q[3][3]);
        assert (CYCLE_W'(u_calc.part_s3.off_finish) == lat_q[3][4]);
      end
      if (valid_q[4]) begin
        assert (u_calc.off_s4.release_time == job_q[4].release_time);
        assert (CYCLE_W'(u_calc.off_s4.off2) == lat_q[4][0]);
        assert (CYCLE_W'(u_calc.off_s4.off3) == lat_q[4][0] + lat_q[4][1]);
        assert (CYCLE_W'(u_calc.off_s4.off4) == lat_q[4][0] + lat_q[4][1] + lat_q[4][2]);
        assert (CYCLE_W'(u_calc.off_s4.off5) == lat_q[4][0] + lat_q[4][1] + lat_q[4][2] + lat_q[4][3]);
        assert (CYCLE_W'(u_calc.off_s4.off_finish) == lat_q[4][0] + lat_q[4][1] + lat_q[4][2]
            + lat_q[4][3] + lat_q[4][4]);
      end

      // Stage 1 starts at the release, each stage after the previous one's latency
      if (calc_admit_valid) begin
        assert (s.stage1_start == j.release_time);
        assert (s.stage2_start - s.stage1_start == lat_q[STAGES][0]);
        assert (s.stage3_start - s.stage2_start == lat_q[STAGES][1]);
        assert (s.stage4_start - s.stage3_start == lat_q[STAGES][2]);
        assert (s.stage5_start - s.stage4_start == lat_q[STAGES][3]);
        assert (s.stage5_finish - s.stage5_start == lat_q[STAGES][4]);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (calc_admit_valid && (j.k == 8'(K_MAX)) && (j.m == 8'(M_MAX)));
      cover (calc_admit_valid && valid_q[STAGES-1]);
    end
  end

endmodule
