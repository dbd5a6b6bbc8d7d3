// Stage 1, Gram matrix.
// GRAM_LANES lanes each accumulate one upper-triangle entry of B = H^H H exactly over the M rows
// of H, one row a cycle, and a job takes ceil(K(K+1)/2 / GRAM_LANES) such passes. At the end of a
// pass the accumulators are copied into a shift register that drains one entry a cycle through
// two int40 to FP32 converters into the Householder input buffer and the Gram export buffer,
// while the next pass accumulates. A pass starts every max(M, GRAM_LANES) cycles so that the
// drain always finishes before the next copy.
module msv_gram
  import msv_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          cmd_gram_start,
    input  msv_job_t                      cmd_gram_job,
    output logic                          gram_chbuf_rd_valid,
    output logic       [ CHBUF_ROW_W-1:0] gram_chbuf_rd_row,
    input  msv_h_row_t                    chbuf_gram_rd_data,
    output logic                          gram_hh_wr_valid,
    output logic                          gram_hh_wr_bank,
    output logic       [      KIDX_W-1:0] gram_hh_wr_row,
    output logic       [      KIDX_W-1:0] gram_hh_wr_col,
    output msv_cfp32_t                    gram_hh_wr_data,
    output logic                          gram_xbuf_wr_valid,
    output logic                          gram_xbuf_wr_bank,
    output logic       [GRAM_XADDR_W-1:0] gram_xbuf_wr_addr,
    output logic       [            63:0] gram_xbuf_wr_data,
    output logic                          gram_hh_start,
    output msv_job_t                      gram_hh_job
);

  localparam int unsigned ACC_W = 40;
  localparam int unsigned LANE_W = $clog2(GRAM_LANES + 1);
  localparam int unsigned GROUP_W = LANE_W + 2;
  localparam int unsigned POS_W = K_W + 1;
  localparam int unsigned ENTRY_W = $clog2(GRAM_WORDS + GRAM_LANES + 1);
  localparam int unsigned PERIOD_W = $clog2(((M_MAX > GRAM_LANES) ? M_MAX : GRAM_LANES) + 1);
  localparam int unsigned CTRL_STAGES = 6;

  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [LANE_W-1:0] lane_count_t;
  typedef logic [K_MAX:0][GROUP_W-1:0] group_table_t;
  typedef logic [K_MAX:0][POS_W-1:0] pos_table_t;

  typedef struct packed {
    logic        valid;
    logic        first;
    logic        last;
    logic        job_last;
    lane_count_t drain_count;
  } row_ctrl_t;

  typedef struct packed {
    logic signed [ACC_W-1:0] acc_re;
    logic signed [ACC_W-1:0] acc_im;
    logic [KIDX_W-1:0]       row;
    logic [KIDX_W-1:0]       col;
  } result_t;

  // Entry e = g * K + q, as constant tables over K for lane numbers and for the pass step
  function automatic group_table_t group_table(input int unsigned number);
    group_table_t table_out;
    table_out[0] = '0;
    for (int unsigned k = 1; k <= K_MAX; k++) begin
      int unsigned quotient;
      int unsigned remainder;
      quotient  = 0;
      remainder = number;
      while (remainder >= k) begin
        remainder -= k;
        quotient++;
      end
      table_out[k] = GROUP_W'(quotient);
    end
    return table_out;
  endfunction

  function automatic pos_table_t pos_table(input int unsigned number);
    pos_table_t table_out;
    table_out[0] = '0;
    for (int unsigned k = 1; k <= K_MAX; k++) begin
      int unsigned remainder;
      remainder = number;
      while (remainder >= k) remainder -= k;
      table_out[k] = POS_W'(remainder);
    end
    return table_out;
  endfunction

  localparam group_table_t STEP_GROUP = group_table(GRAM_LANES);
  localparam pos_table_t STEP_POS = pos_table(GRAM_LANES);

  // Job registers
  msv_job_t job_q;
  logic [K_W-1:0] job_k;
  logic [M_W-1:0] job_m;
  entry_t entries;
  logic [PERIOD_W-1:0] period;
  group_t step_group;
  pos_t step_pos;

  // Row issue
  logic issue_busy;
  logic [PERIOD_W-1:0] slot;
  entry_t entry_base;
  logic last_pass;
  logic issue_row;
  row_ctrl_t issue_ctrl;
  row_ctrl_t [CTRL_STAGES:1] ctrl;
  logic load_s1;

  // Lanes
  logic [GRAM_LANES-1:0][KIDX_W-1:0] lane_row;
  logic [GRAM_LANES-1:0][KIDX_W-1:0] lane_col;
  logic [GRAM_LANES-1:0][KIDX_W-1:0] lane_row_prev;
  logic [GRAM_LANES-1:0][KIDX_W-1:0] lane_col_prev;
  logic signed [GRAM_LANES-1:0][ACC_W-1:0] acc_re_s6;
  logic signed [GRAM_LANES-1:0][ACC_W-1:0] acc_im_s6;

  // Drain
  result_t [GRAM_LANES-1:0] result;
  lane_count_t drain_left;
  logic drain_job_last;
  logic drain_valid;
  logic drain_last;
  logic [1:0] out_valid;
  logic [1:0] out_last;
  logic [KIDX_W-1:0] out_row_d1;
  logic [KIDX_W-1:0] out_col_d1;
  logic [KIDX_W-1:0] out_row_d2;
  logic [KIDX_W-1:0] out_col_d2;
  logic [GRAM_XADDR_W:0] row_base_d1;
  logic [GRAM_XADDR_W:0] row_skip_d1;
  logic [GRAM_XADDR_W-1:0] addr_d2;
  msv_fp32_t entry_re;
  msv_fp32_t entry_im;
  logic i2f_re_valid;
  logic i2f_im_valid;

  // Job capture
  always_ff @(posedge clk) begin
    if (cmd_gram_start) begin
      job_q <= cmd_gram_job;
      job_k <= cmd_gram_job.k;
      job_m <= cmd_gram_job.m;
      entries <= ENTRY_W'((32'(cmd_gram_job.k) * (32'(cmd_gram_job.k) + 1)) >> 1);
      period     <= (32'(cmd_gram_job.m) > GRAM_LANES) ? PERIOD_W'(cmd_gram_job.m)
                                                       : PERIOD_W'(GRAM_LANES);
      step_group <= STEP_GROUP[cmd_gram_job.k];
      step_pos <= STEP_POS[cmd_gram_job.k];
    end
  end

  // Row issue
  assign last_pass = (32'(entry_base) + GRAM_LANES) >= 32'(entries);
  assign issue_row = issue_busy && (32'(slot) < 32'(job_m));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_busy <= 1'b0;
      slot       <= '0;
      entry_base <= '0;
      load_s1    <= 1'b0;
    end else begin
      load_s1 <= cmd_gram_start;
      if (cmd_gram_start) begin
        issue_busy <= 1'b1;
        slot       <= '0;
        entry_base <= '0;
      end else if (issue_busy) begin
        if (last_pass && (32'(slot) == 32'(job_m) - 1)) begin
          issue_busy <= 1'b0;
        end else if (slot == period - 1'b1) begin
          slot       <= '0;
          entry_base <= entry_base + ENTRY_W'(GRAM_LANES);
        end else begin
          slot <= slot + 1'b1;
        end
      end
    end
  end

  always_comb begin
    issue_ctrl.valid       = issue_row;
    issue_ctrl.first       = (slot == '0);
    issue_ctrl.last        = (32'(slot) == 32'(job_m) - 1);
    issue_ctrl.job_last    = last_pass;
    issue_ctrl.drain_count = last_pass ? LANE_W'(entries - entry_base) : LANE_W'(GRAM_LANES);
  end

  assign gram_chbuf_rd_valid = issue_row;
  assign gram_chbuf_rd_row   = CHBUF_ROW_W'(32'(job_q.granule) * GRANULE_ROWS + 32'(slot));

  // Row control pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl <= '0;
    end else begin
      ctrl[1] <= issue_ctrl;
      for (int stage = 2; stage <= CTRL_STAGES; stage++) ctrl[stage] <= ctrl[stage-1];
    end
  end

  // Lane assignment, one entry per lane and pass
  for (genvar lane = 0; lane < GRAM_LANES; lane++) begin : g_lane
    localparam group_table_t GROUP_START = group_table(lane);
    localparam pos_table_t POS_START = pos_table(lane);

    group_t group;
    pos_t pos;
    group_t group_next;
    pos_t pos_next;
    pos_t pos_sum;
    logic [KIDX_W-1:0] row_next;
    logic [KIDX_W-1:0] col_next;

    // Folded triangle, row g then row K - g
    always_comb begin
      if ((32'(group) + 32'(pos)) < 32'(job_k)) begin
        row_next = KIDX_W'(group);
        col_next = KIDX_W'(32'(group) + 32'(pos));
      end else begin
        row_next = KIDX_W'(32'(job_k) - 32'(group));
        col_next = KIDX_W'(pos);
      end
    end

    // Next pass, GRAM_LANES entries on
    always_comb begin
      pos_sum = pos + step_pos;
      if (32'(pos_sum) >= 32'(job_k)) begin
        pos_next   = pos_sum - POS_W'(job_k);
        group_next = group + step_group + 1'b1;
      end else begin
        pos_next   = pos_sum;
        group_next = group + step_group;
      end
    end

    always_ff @(posedge clk) begin
      if (cmd_gram_start) begin
        group <= GROUP_START[cmd_gram_job.k];
        pos   <= POS_START[cmd_gram_job.k];
      end else if (load_s1 || (ctrl[2].valid && ctrl[2].last)) begin
        group <= group_next;
        pos   <= pos_next;
      end
    end

    always_ff @(posedge clk) begin
      if (load_s1 || (ctrl[2].valid && ctrl[2].last)) begin
        lane_row[lane]      <= row_next;
        lane_col[lane]      <= col_next;
        lane_row_prev[lane] <= lane_row[lane];
        lane_col_prev[lane] <= lane_col[lane];
      end
    end

    msv_gram_lane #(
        .ACC_W(ACC_W)
    ) u_lane (
        .clk         (clk),
        .chbuf_row_s2(chbuf_gram_rd_data),
        .lane_row    (lane_row[lane]),
        .lane_col    (lane_col[lane]),
        .valid_s2    (ctrl[2].valid),
        .valid_s3    (ctrl[3].valid),
        .valid_s4    (ctrl[4].valid),
        .valid_s5    (ctrl[5].valid),
        .first_s5    (ctrl[5].first),
        .acc_re_s6   (acc_re_s6[lane]),
        .acc_im_s6   (acc_im_s6[lane])
    );
  end

  // Result copy and drain
  always_ff @(posedge clk) begin
    if (ctrl[6].valid && ctrl[6].last) begin
      for (int lane = 0; lane < GRAM_LANES; lane++) begin
        result[lane].acc_re <= acc_re_s6[lane];
        result[lane].acc_im <= acc_im_s6[lane];
        result[lane].row    <= lane_row_prev[lane];
        result[lane].col    <= lane_col_prev[lane];
      end
    end else if (drain_valid) begin
      for (int lane = 0; lane < GRAM_LANES - 1; lane++) result[lane] <= result[lane+1];
    end
  end

  assign drain_valid = (drain_left != '0);
  assign drain_last  = drain_job_last && (drain_left == LANE_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_left     <= '0;
      drain_job_last <= 1'b0;
    end else if (ctrl[6].valid && ctrl[6].last) begin
      drain_left     <= ctrl[6].drain_count;
      drain_job_last <= ctrl[6].job_last;
    end else if (drain_valid) begin
      drain_left <= drain_left - 1'b1;
    end
  end

  // Conversion, with the address computed alongside
  msv_fp_i2f u_i2f_re (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (drain_valid),
      .in_a      (result[0].acc_re),
      .out_valid (i2f_re_valid),
      .out_result(entry_re)
  );

  msv_fp_i2f u_i2f_im (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (drain_valid),
      .in_a      (result[0].acc_im),
      .out_valid (i2f_im_valid),
      .out_result(entry_im)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= '0;
      out_last  <= '0;
    end else begin
      out_valid <= {out_valid[0], drain_valid};
      out_last  <= {out_last[0], drain_valid && drain_last};
    end
  end

  always_ff @(posedge clk) begin
    if (drain_valid) begin
      out_row_d1  <= result[0].row;
      out_col_d1  <= result[0].col;
      row_base_d1 <= (GRAM_XADDR_W + 1)'(32'(result[0].row) * 32'(job_k));
      row_skip_d1 <= (GRAM_XADDR_W + 1)'((32'(result[0].row) * (32'(result[0].row) + 1)) >> 1);
    end
    if (out_valid[0]) begin
      out_row_d2 <= out_row_d1;
      out_col_d2 <= out_col_d1;
      addr_d2    <= GRAM_XADDR_W'(row_base_d1 - row_skip_d1 + (GRAM_XADDR_W + 1)'(out_col_d1));
    end
  end

  // Writes
  assign gram_hh_wr_valid = out_valid[1];
  assign gram_hh_wr_bank = job_bank(job_q);
  assign gram_hh_wr_row = out_row_d2;
  assign gram_hh_wr_col = out_col_d2;
  assign gram_hh_wr_data = '{im: entry_im, re: entry_re};

  assign gram_xbuf_wr_valid = out_valid[1] && job_q.out_mask[OUT_GRAM];
  assign gram_xbuf_wr_bank = job_bank(job_q);
  assign gram_xbuf_wr_addr = addr_d2;
  assign gram_xbuf_wr_data = {entry_im, entry_re};

  // Hand-off, the cycle after the last write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) gram_hh_start <= 1'b0;
    else gram_hh_start <= out_last[1];
  end

  assign gram_hh_job = job_q;

endmodule
