// Stage 5, U builder.
// We compute one U entry a cycle, column t in the outer loop and row m in the inner one. Each
// cycle reads one H row, converts its samples to FP32, multiplies them with column t of V in
// K_MAX complex lanes, sums the lanes in a pairwise adder tree and scales the sum by 1/sigma_t.
// FP32 entries go straight to the export buffer, one word a cycle, and msv_ubuild_pack turns
// finished columns into the int16 format.
module msv_ubuild
  import msv_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         back_ub_start,
    input  msv_job_t                     back_ub_job,
    input  logic                         back_ub_wr_valid,
    input  logic                         back_ub_wr_bank,
    input  logic                         back_ub_wr_sigma,
    input  logic       [     KIDX_W-1:0] back_ub_wr_row,
    input  logic       [     KIDX_W-1:0] back_ub_wr_col,
    input  msv_cfp32_t                   back_ub_wr_data,
    output logic                         ub_chbuf_rd_valid,
    output logic       [CHBUF_ROW_W-1:0] ub_chbuf_rd_row,
    input  msv_h_row_t                   chbuf_ub_rd_data,
    output logic                         ub_xbuf_wr_valid,
    output logic                         ub_xbuf_wr_bank,
    output logic       [  U_XADDR_W-1:0] ub_xbuf_wr_addr,
    output logic       [           63:0] ub_xbuf_wr_data,
    output logic                         ub_cmd_done,
    output msv_job_t                     ub_cmd_job
);

  localparam int unsigned TREE_LEVELS = $clog2(K_MAX);
  localparam int unsigned BUF_DEPTH = 2 * K_MAX;
  localparam int unsigned BUF_ADDR_W = $clog2(BUF_DEPTH);

  // Stages counted from the row issue
  localparam int unsigned S_H = CHBUF_RD_LAT;
  localparam int unsigned S_CMAC = S_H + LAT_I2F;
  localparam int unsigned S_TREE = S_CMAC + LAT_CMAC;
  localparam int unsigned S_MUL = S_TREE + TREE_LEVELS * LAT_ADD;
  localparam int unsigned S_OUT = S_MUL + LAT_MUL;

  typedef struct packed {
    logic                 valid;
    logic                 first;
    logic                 row_last;
    logic                 col_last;
    logic [MIDX_W-1:0]    row;
    logic [KIDX_W-1:0]    col;
    logic [U_XADDR_W-1:0] addr;
  } entry_ctrl_t;

  // Job registers
  msv_job_t job_q;
  logic [K_MAX-1:0] lane_on;
  logic [U_XADDR_W-1:0] col_pitch;

  // Entry issue
  logic issue_busy;
  logic [KIDX_W-1:0] issue_col;
  logic [MIDX_W-1:0] issue_row;
  logic [U_XADDR_W-1:0] col_base;
  logic issue_col_last;
  logic issue_row_last;
  entry_ctrl_t issue_ctrl;
  entry_ctrl_t [S_OUT:1] ctrl;

  // Datapath
  msv_cfp32_t [K_MAX-1:0] sample_fp;
  msv_cfp32_t [K_MAX-1:0] v_entry;
  msv_cfp32_t [K_MAX-1:0] product;
  msv_cfp32_t [K_MAX-1:0] leaf;
  logic [K_MAX-1:0] sample_re_valid;
  logic [K_MAX-1:0] sample_im_valid;
  logic [K_MAX-1:0] product_valid;
  logic tree_valid;
  msv_cfp32_t dot;
  msv_fp32_t rinv;
  logic [LAT_MUL:0] rinv_zero;
  logic scale_re_valid;
  logic scale_im_valid;
  msv_fp32_t scaled_re;
  msv_fp32_t scaled_im;
  logic [BUF_ADDR_W-1:0] wr_addr;
  msv_cfp32_t entry_value;
  logic fp32_wr_valid;
  logic pack_wr_valid;
  logic [U_XADDR_W-1:0] pack_wr_addr;
  logic [63:0] pack_wr_data;
  logic pack_wr_last;
  logic final_write;

  // Job capture
  always_ff @(posedge clk) begin
    if (back_ub_start) begin
      job_q     <= back_ub_job;
      col_pitch <= U_XADDR_W'((32'(back_ub_job.m) + 3) & ~32'd3);
      for (int lane = 0; lane < K_MAX; lane++) lane_on[lane] <= (lane < 32'(back_ub_job.k));
    end
  end

  // Entry issue, m inner and t outer
  assign issue_col_last = (32'(issue_col) == 32'(job_q.t) - 1);
  assign issue_row_last = (32'(issue_row) == 32'(job_q.m) - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_busy <= 1'b0;
      issue_col  <= '0;
      issue_row  <= '0;
      col_base   <= '0;
    end else if (back_ub_start) begin
      issue_busy <= 1'b1;
      issue_col  <= '0;
      issue_row  <= '0;
      col_base   <= '0;
    end else if (issue_busy) begin
      if (issue_row_last) begin
        issue_row <= '0;
        issue_col <= issue_col + 1'b1;
        col_base  <= col_base + col_pitch;
        if (issue_col_last) issue_busy <= 1'b0;
      end else begin
        issue_row <= issue_row + 1'b1;
      end
    end
  end

  always_comb begin
    issue_ctrl.valid    = issue_busy;
    issue_ctrl.first    = (issue_row == '0);
    issue_ctrl.row_last = issue_row_last;
    issue_ctrl.col_last = issue_col_last;
    issue_ctrl.row      = issue_row;
    issue_ctrl.col      = issue_col;
    issue_ctrl.addr     = col_base + U_XADDR_W'(issue_row);
  end

  assign ub_chbuf_rd_valid = issue_busy;
  assign ub_chbuf_rd_row   = CHBUF_ROW_W'(32'(job_q.granule) * GRANULE_ROWS + 32'(issue_row));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl <= '0;
    end else begin
      ctrl[1] <= issue_ctrl;
      for (int stage = 2; stage <= S_OUT; stage++) ctrl[stage] <= ctrl[stage-1];
    end
  end

  // Input buffer, V by lane and 1/sigma, both addressed by bank and column
  assign wr_addr = {back_ub_wr_bank, back_ub_wr_col};

  for (genvar lane = 0; lane < K_MAX; lane++) begin : g_lane
    msv_ram_1r1w #(
        .WIDTH(64),
        .DEPTH(BUF_DEPTH)
    ) u_v_ram (
        .clk    (clk),
        .wr_en  (back_ub_wr_valid && !back_ub_wr_sigma && (32'(back_ub_wr_row) == lane)),
        .wr_addr(wr_addr),
        .wr_data(back_ub_wr_data),
        .rd_en  (ctrl[S_CMAC-1].valid && ctrl[S_CMAC-1].first),
        .rd_addr({job_bank(job_q), ctrl[S_CMAC-1].col}),
        .rd_data(v_entry[lane])
    );

    // H samples are int16, so the conversion is exact
    msv_fp_i2f u_i2f_re (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (ctrl[S_H].valid),
        .in_a      (40'(chbuf_ub_rd_data[lane].re)),
        .out_valid (sample_re_valid[lane]),
        .out_result(sample_fp[lane].re)
    );

    msv_fp_i2f u_i2f_im (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (ctrl[S_H].valid),
        .in_a      (40'(chbuf_ub_rd_data[lane].im)),
        .out_valid (sample_im_valid[lane]),
        .out_result(sample_fp[lane].im)
    );

    msv_fp_cmac u_cmac (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (ctrl[S_CMAC].valid),
        .in_acc    ('0),
        .in_a      (sample_fp[lane]),
        .in_b      (v_entry[lane]),
        .in_conj_b (1'b0),
        .in_sub    (1'b0),
        .out_valid (product_valid[lane]),
        .out_result(product[lane])
    );

    // Lanes at or past K enter the tree as -0, which leaves every partial sum unchanged
    assign leaf[lane] = lane_on[lane] ? product[lane] : '{im: 32'h8000_0000, re: 32'h8000_0000};
  end

  msv_ubuild_tree #(
      .LEAVES(K_MAX)
  ) u_tree (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ctrl[S_TREE].valid),
      .in_leaf  (leaf),
      .out_valid(tree_valid),
      .out_sum  (dot)
  );

  // Scale by 1/sigma_t
  msv_ram_1r1w #(
      .WIDTH(32),
      .DEPTH(BUF_DEPTH)
  ) u_rinv_ram (
      .clk    (clk),
      .wr_en  (back_ub_wr_valid && back_ub_wr_sigma),
      .wr_addr(wr_addr),
      .wr_data(back_ub_wr_data.im),
      .rd_en  (ctrl[S_MUL-1].valid),
      .rd_addr({job_bank(job_q), ctrl[S_MUL-1].col}),
      .rd_data(rinv)
  );

  msv_fp_mul u_scale_re (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (ctrl[S_MUL].valid),
      .in_a      (dot.re),
      .in_b      (rinv),
      .out_valid (scale_re_valid),
      .out_result(scaled_re)
  );

  msv_fp_mul u_scale_im (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (ctrl[S_MUL].valid),
      .in_a      (dot.im),
      .in_b      (rinv),
      .out_valid (scale_im_valid),
      .out_result(scaled_im)
  );

  // A truncated column is selected to +0, so its sign never depends on the sum
  assign rinv_zero[0] = fp32_is_zero(rinv);

  always_ff @(posedge clk) begin
    for (int stage = 1; stage <= LAT_MUL; stage++) rinv_zero[stage] <= rinv_zero[stage-1];
  end

  // Scaled entry, FP32 words or the int16 packing
  assign entry_value   = rinv_zero[LAT_MUL] ? '0 : '{im: scaled_im, re: scaled_re};
  assign fp32_wr_valid = ctrl[S_OUT].valid && !job_q.u_int16;

  msv_ubuild_pack u_pack (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_u_int16   (job_q.u_int16),
      .job_m         (job_q.m),
      .job_t         (job_q.t),
      .entry_valid   (ctrl[S_OUT].valid),
      .entry_value   (entry_value),
      .entry_row     (ctrl[S_OUT].row),
      .entry_col     (ctrl[S_OUT].col),
      .entry_first   (ctrl[S_OUT].first),
      .entry_row_last(ctrl[S_OUT].row_last),
      .entry_col_last(ctrl[S_OUT].col_last),
      .pack_wr_valid (pack_wr_valid),
      .pack_wr_addr  (pack_wr_addr),
      .pack_wr_data  (pack_wr_data),
      .pack_wr_last  (pack_wr_last)
  );

  // Export write, and done the cycle after the last one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ub_xbuf_wr_valid <= 1'b0;
      final_write      <= 1'b0;
      ub_cmd_done      <= 1'b0;
    end else begin
      ub_xbuf_wr_valid <= fp32_wr_valid || pack_wr_valid;
      final_write      <= pack_wr_last;
      ub_cmd_done      <= final_write;
    end
  end

  always_ff @(posedge clk) begin
    if (fp32_wr_valid) begin
      ub_xbuf_wr_addr <= ctrl[S_OUT].addr;
      ub_xbuf_wr_data <= entry_value;
    end else if (pack_wr_valid) begin
      ub_xbuf_wr_addr <= pack_wr_addr;
      ub_xbuf_wr_data <= pack_wr_data;
    end
  end

  assign ub_xbuf_wr_bank = job_bank(job_q);
  assign ub_cmd_job = job_q;

endmodule
