// Formal harness of the schedule calculator: answer time, stage starts and finish against the
// schedule table
module msv_cmd_calc_formal
  import msv_pkg::*;
  import msv_sched_pkg::*;
  import msv_ctrl_pkg::*;
#(
    // The steps task proves, from any state, that each latency step adds exactly its table
    // latency. The sched task assumes that and proves the sequence from reset.
    parameter bit CHECK_STEPS = 1'b0
) (
    input logic                     clk,
    input logic                     calc_flush,
    input logic                     admit_calc_valid,
    input msv_desc_t                admit_calc_desc,
    input logic       [CYCLE_W-1:0] admit_calc_release,
    input logic       [       31:0] admit_calc_prefetch_allow,
    input logic       [       31:0] admit_calc_write_allow
);

  // Cycles from a request to its schedule (interface specification, Admission)
  localparam int unsigned CALC_CYCLES = 14;
  localparam int unsigned LEAD_MARGIN = 79;
  // Step numbers of msv_cmd_calc, whose enum cannot be named across the hierarchy. Step s runs
  // in the s-th cycle after the request.
  localparam int unsigned STEP_GRAM = 1;
  localparam int unsigned STEP_HH = 2;
  localparam int unsigned STEP_DC = 3;
  localparam int unsigned STEP_BACK = 4;
  localparam int unsigned STEP_UB = 5;
  localparam int unsigned STEP_PREFETCH = 6;
  localparam int unsigned STEP_LEAD = 7;
  localparam int unsigned STEP_LAST = CALC_CYCLES - 1;

  logic rst_n;
  logic init_q = 1'b1;
  logic calc_admit_valid;
  msv_sched_t calc_admit_sched;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = CHECK_STEPS || !init_q;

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

  // The job in flight and the cycles since its request
  typedef struct packed {
    logic [CYCLE_W-1:0] release_time;
    logic [31:0] prefetch_allow;
    logic [7:0] m;
    logic [7:0] k;
    logic [7:0] t;
    logic [4:0] iters;
    logic [3:0] out_mask;
  } job_t;

  job_t job_q;
  logic pending_q;
  logic [4:0] age_q;

  always_ff @(posedge clk) begin
    if (!rst_n || calc_flush) begin
      pending_q <= 1'b0;
    end else if (admit_calc_valid) begin
      pending_q <= 1'b1;
    end else if (calc_admit_valid) begin
      pending_q <= 1'b0;
    end
    if (admit_calc_valid) begin
      age_q <= 5'd1;
    end else if (age_q != '1) begin
      age_q <= age_q + 5'd1;
    end
    if (admit_calc_valid) begin
      job_q <= '{admit_calc_release, admit_calc_prefetch_allow, admit_calc_desc.m,
                 admit_calc_desc.k, admit_calc_desc.t, admit_calc_desc.iters,
                 admit_calc_desc.out_mask};
    end
  end

  // msv_cmd_admit sends only parameters that passed its check, and one request at a time
  always_comb begin
    if (!rst_n || CHECK_STEPS) assume (!admit_calc_valid);
    if (admit_calc_valid) begin
      assume ((admit_calc_desc.k >= 8'd1) && (admit_calc_desc.k <= 8'(K_MAX))
          && (admit_calc_desc.m >= admit_calc_desc.k) && (admit_calc_desc.m <= 8'(M_MAX))
          && (admit_calc_desc.t >= 8'd1) && (admit_calc_desc.t <= admit_calc_desc.k)
          && (admit_calc_desc.iters != '0));
      assume (!pending_q || calc_admit_valid);
    end
  end

  // The latencies are taken from the calculator's own descriptor register, which is checked
  // against the harness copy, and each is kept in a harness register from the cycle of its
  // step. Comparing times with latencies computed again in a later cycle would make the solver
  // match the latency logic of two cycles, which took minutes a cycle.
  logic [CYCLE_W-1:0] lat1;
  logic [CYCLE_W-1:0] lat2;
  logic [CYCLE_W-1:0] lat3;
  logic [CYCLE_W-1:0] lat4;
  logic [CYCLE_W-1:0] lat5;
  msv_sched_t s;
  msv_sched_t c;

  assign lat1 = CYCLE_W'(lat_gram(int'(u_calc.desc_q.m), int'(u_calc.desc_q.k)));
  assign lat2 = CYCLE_W'(lat_hh(int'(u_calc.desc_q.k)));
  assign lat3 = CYCLE_W'(lat_dc(int'(u_calc.desc_q.k), int'(u_calc.desc_q.iters)));
  assign lat4 = CYCLE_W'(lat_back(int'(u_calc.desc_q.k), int'(u_calc.desc_q.t)));
  assign lat5 = CYCLE_W'(lat_ub(int'(u_calc.desc_q.m), int'(u_calc.desc_q.k),
                                int'(u_calc.desc_q.t)));
  assign s = calc_admit_sched;
  assign c = u_calc.sched_q;

  // What a latency step adds to the accumulator, and whether it is that step's table latency
  logic [CYCLE_W-1:0] increment;
  logic desc_valid;
  logic step_fits;

  assign increment = u_calc.mac_addend + CYCLE_W'(u_calc.mac_product);
  assign desc_valid = (u_calc.desc_q.k >= 8'd1) && (u_calc.desc_q.k <= 8'(K_MAX))
      && (u_calc.desc_q.m >= u_calc.desc_q.k) && (u_calc.desc_q.m <= 8'(M_MAX))
      && (u_calc.desc_q.t >= 8'd1) && (u_calc.desc_q.t <= u_calc.desc_q.k)
      && (u_calc.desc_q.iters != '0);

  always_comb begin
    unique case (int'(u_calc.step_q))
      STEP_GRAM: step_fits = (increment == lat1);
      STEP_HH: step_fits = (increment == lat2);
      STEP_DC: step_fits = (increment == lat3);
      STEP_BACK: step_fits = (increment == lat4);
      STEP_UB: step_fits = (increment == lat5);
      default: step_fits = 1'b1;
    endcase
  end

  always_comb begin
    if (CHECK_STEPS) begin
      if (desc_valid) assert (step_fits);
    end else begin
      if (desc_valid) assume (step_fits);
    end
  end

  logic [5:1][CYCLE_W-1:0] lat_q;

  always_ff @(posedge clk) begin
    unique case (int'(u_calc.step_q))
      STEP_GRAM: lat_q[1] <= lat1;
      STEP_HH: lat_q[2] <= lat2;
      STEP_DC: lat_q[3] <= lat3;
      STEP_BACK: lat_q[4] <= lat4;
      STEP_UB: lat_q[5] <= lat5;
      default: ;
    endcase
  end

  always_comb begin
    if (rst_n && !CHECK_STEPS) begin
      // Step and answer follow the age of the request
      if (!pending_q) begin
        assert ((u_calc.step_q == '0) && !u_calc.done_q);
      end else begin
        assert ((age_q >= 5'd1) && (age_q <= 5'(CALC_CYCLES)));
        assert (u_calc.step_q == ((age_q <= 5'(STEP_LAST)) ? 4'(age_q) : 4'd0));
        assert (u_calc.done_q == (age_q == 5'(CALC_CYCLES)));
        assert ((u_calc.desc_q.m == job_q.m) && (u_calc.desc_q.k == job_q.k)
            && (u_calc.desc_q.t == job_q.t) && (u_calc.desc_q.iters == job_q.iters)
            && (u_calc.desc_q.out_mask == job_q.out_mask)
            && (u_calc.prefetch_allow_q == job_q.prefetch_allow));

        // Every time written so far, and the accumulator holding the last one
        assert (c.stage1_start == job_q.release_time);
        if (age_q == 5'(STEP_GRAM)) assert (u_calc.acc_q == c.stage1_start);
        if (age_q > 5'(STEP_GRAM)) begin
          assert (c.stage2_start == c.stage1_start + lat_q[1]);
          assert (c.granules == 3'((job_q.m + 8'(GRANULE_ROWS - 1)) / 8'(GRANULE_ROWS)));
          assert ((c.want_gram == job_q.out_mask[OUT_GRAM]) && (c.want_u == job_q.out_mask[OUT_U])
              && (c.want_sv == (job_q.out_mask[OUT_SIGMA] || job_q.out_mask[OUT_V])));
        end
        if (age_q == 5'(STEP_HH)) assert (u_calc.acc_q == c.stage2_start);
        if (age_q > 5'(STEP_HH)) assert (c.stage3_start == c.stage2_start + lat_q[2]);
        if (age_q == 5'(STEP_DC)) assert (u_calc.acc_q == c.stage3_start);
        if (age_q > 5'(STEP_DC)) assert (c.stage4_start == c.stage3_start + lat_q[3]);
        if (age_q == 5'(STEP_BACK)) assert (u_calc.acc_q == c.stage4_start);
        if (age_q > 5'(STEP_BACK)) assert (c.stage5_start == c.stage4_start + lat_q[4]);
        if (age_q == 5'(STEP_UB)) assert (u_calc.acc_q == c.stage5_start);
        if (age_q > 5'(STEP_UB)) assert (c.stage5_finish == c.stage5_start + lat_q[5]);
        if (age_q > 5'(STEP_PREFETCH)) begin
          assert (c.prefetch_limit == job_q.release_time - CYCLE_W'(job_q.prefetch_allow));
        end
        if (age_q == 5'(STEP_LEAD)) assert (u_calc.acc_q == c.prefetch_limit);
        if (age_q > 5'(STEP_LEAD)) begin
          assert (c.lead_limit == c.prefetch_limit - CYCLE_W'(LEAD_MARGIN));
        end
      end

      // The answer, exactly CALC_CYCLES cycles after the request, with stage 1 at the release
      // and each further stage after the previous one's table latency
      if (calc_admit_valid) begin
        assert (pending_q && (age_q == 5'(CALC_CYCLES)));
        assert (s.stage1_start == job_q.release_time);
        assert (s.stage2_start - s.stage1_start == lat_q[1]);
        assert (s.stage3_start - s.stage2_start == lat_q[2]);
        assert (s.stage4_start - s.stage3_start == lat_q[3]);
        assert (s.stage5_start - s.stage4_start == lat_q[4]);
        assert (s.stage5_finish - s.stage5_start == lat_q[5]);
        assert (s.prefetch_limit == job_q.release_time - CYCLE_W'(job_q.prefetch_allow));
        assert (s.lead_limit == s.prefetch_limit - CYCLE_W'(LEAD_MARGIN));
      end
    end
  end

  // A request that follows a flushed one
  logic flushed_q = 1'b0;

  always_ff @(posedge clk) begin
    if (rst_n && calc_flush && pending_q) flushed_q <= 1'b1;
  end

  always_comb begin
    if (rst_n && !CHECK_STEPS) begin
      cover (calc_admit_valid && (job_q.k == 8'(K_MAX)) && (job_q.m == 8'(M_MAX)));
      cover (calc_admit_valid && flushed_q);
    end
  end

endmodule
