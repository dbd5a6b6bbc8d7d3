// U builder int16 packing.
// Each finished FP32 column waits in a column buffer (two halves, one filling while the other
// drains) along with the largest exponent seen in it. When a column ends, we read it back two rows
// a cycle, convert the four parts with the column's shift and emit one packed word a cycle, and
// after the last column the four scale words. The sequence also runs in the FP32 format with its
// writes suppressed, so that the done pulse comes at the same cycle in both formats.
module msv_ubuild_pack
  import msv_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       job_u_int16,
    input  logic       [      M_W-1:0] job_m,
    input  logic       [      K_W-1:0] job_t,
    input  logic                       entry_valid,
    input  msv_cfp32_t                 entry_value,
    input  logic       [   MIDX_W-1:0] entry_row,
    input  logic       [   KIDX_W-1:0] entry_col,
    input  logic                       entry_first,
    input  logic                       entry_row_last,
    input  logic                       entry_col_last,
    output logic                       pack_wr_valid,
    output logic       [U_XADDR_W-1:0] pack_wr_addr,
    output logic       [         63:0] pack_wr_data,
    output logic                       pack_wr_last
);

  localparam int unsigned PAIR_W = (MIDX_W > 1) ? MIDX_W - 1 : 1;
  localparam int unsigned SCALE_WORDS = 4;
  localparam int unsigned SCALE_INDEX_W = $clog2(SCALE_WORDS);
  localparam int unsigned EXP_W = 8;
  localparam int unsigned TOP_EXP = 141;
  localparam int unsigned SHIFT_MAX = 127;

  typedef logic signed [7:0] shift_t;

  typedef struct packed {
    logic                     valid;
    logic                     scale;
    logic                     last;
    logic                     odd_present;
    logic [SCALE_INDEX_W-1:0] scale_index;
    logic [U_XADDR_W-1:0]     addr;
    shift_t                   shift;
  } pack_ctrl_t;

  localparam int unsigned PACK_STAGES = 1 + LAT_F2I;

  // Column exponent and shift
  logic [EXP_W-1:0] entry_exp;
  logic [EXP_W-1:0] column_exp;
  logic [EXP_W-1:0] running_exp;
  shift_t column_shift;
  shift_t [K_MAX-1:0] shift_table;

  // Column buffer
  logic [MIDX_W-1:0] buffer_wr_addr;
  logic [MIDX_W-1:0] buffer_rd_addr;
  msv_cfp32_t even_value;
  msv_cfp32_t odd_value;

  // Read sequence
  logic [U_XADDR_W-1:0] word_pitch;
  logic [U_XADDR_W-1:0] next_base;
  logic [U_XADDR_W-1:0] read_addr;
  logic [PAIR_W:0] pair_count;
  logic [PAIR_W:0] pairs_left;
  logic [PAIR_W-1:0] pair_index;
  logic [SCALE_INDEX_W:0] scales_left;
  logic read_parity;
  logic read_last_pair;
  shift_t read_shift;
  pack_ctrl_t issue_ctrl;
  pack_ctrl_t [PACK_STAGES:1] ctrl;

  // Converters
  logic signed [15:0] even_re;
  logic signed [15:0] even_im;
  logic signed [15:0] odd_re;
  logic signed [15:0] odd_im;
  // The pack pipeline carries its own valid, so the converters' copies are left open
  /* verilator lint_off UNUSEDSIGNAL */
  logic [3:0] convert_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [63:0] scale_word;

  // Largest exponent field of the column, and the shift that puts it in [2^14, 2^15)
  assign entry_exp = (entry_value.re[30:23] > entry_value.im[30:23]) ? entry_value.re[30:23]
                                                                       : entry_value.im[30:23];
  assign column_exp = (entry_first || (entry_exp > running_exp)) ? entry_exp : running_exp;

  always_comb begin
    if (column_exp == '0) column_shift = '0;
    else if (column_exp < EXP_W'(TOP_EXP - SHIFT_MAX)) column_shift = shift_t'(SHIFT_MAX);
    else column_shift = shift_t'(10'(TOP_EXP) - 10'(column_exp));
  end

  always_ff @(posedge clk) begin
    if (entry_valid) running_exp <= column_exp;
    if (entry_valid && entry_row_last) shift_table[entry_col] <= column_shift;
  end

  // Column buffer, even rows and odd rows, each in two halves by column parity
  assign buffer_wr_addr = {entry_col[0], entry_row[MIDX_W-1:1]};
  assign pair_index = PAIR_W'(pair_count - pairs_left);
  assign buffer_rd_addr = {read_parity, pair_index};

  msv_ram_1r1w #(
      .WIDTH(64),
      .DEPTH(M_MAX)
  ) u_even_ram (
      .clk    (clk),
      .wr_en  (entry_valid && job_u_int16 && !entry_row[0]),
      .wr_addr(buffer_wr_addr),
      .wr_data(entry_value),
      .rd_en  (issue_ctrl.valid && !issue_ctrl.scale && job_u_int16),
      .rd_addr(buffer_rd_addr),
      .rd_data(even_value)
  );

  msv_ram_1r1w #(
      .WIDTH(64),
      .DEPTH(M_MAX)
  ) u_odd_ram (
      .clk    (clk),
      .wr_en  (entry_valid && job_u_int16 && entry_row[0]),
      .wr_addr(buffer_wr_addr),
      .wr_data(entry_value),
      .rd_en  (issue_ctrl.valid && !issue_ctrl.scale && job_u_int16),
      .rd_addr(buffer_rd_addr),
      .rd_data(odd_value)
  );

  // Read sequence, started by the end of every column
  assign word_pitch = U_XADDR_W'(((32'(job_m) + 7) >> 3) << 2);
  assign pair_count = (PAIR_W + 1)'((32'(job_m) + 1) >> 1);
  assign read_last_pair = (pairs_left == (PAIR_W + 1)'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pairs_left  <= '0;
      scales_left <= '0;
    end else if (entry_valid && entry_row_last) begin
      pairs_left  <= pair_count;
      scales_left <= entry_col_last ? (SCALE_INDEX_W + 1)'(SCALE_WORDS) : '0;
    end else if (pairs_left != '0) begin
      pairs_left <= pairs_left - 1'b1;
    end else if (scales_left != '0) begin
      scales_left <= scales_left - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (entry_valid && entry_row_last) begin
      read_parity <= entry_col[0];
      read_shift  <= column_shift;
      read_addr   <= (entry_col == '0) ? '0 : next_base;
      next_base   <= ((entry_col == '0) ? '0 : next_base) + word_pitch;
    end else if (pairs_left != '0) begin
      read_addr <= read_addr + 1'b1;
    end
  end

  always_comb begin
    issue_ctrl.valid = (pairs_left != '0) || (scales_left != '0);
    issue_ctrl.scale = (pairs_left == '0);
    issue_ctrl.last = (pairs_left == '0) && (scales_left == (SCALE_INDEX_W + 1)'(1));
    issue_ctrl.odd_present = !(read_last_pair && job_m[0]);
    issue_ctrl.scale_index = SCALE_INDEX_W'(SCALE_WORDS - 32'(scales_left));
    issue_ctrl.addr = (pairs_left != '0) ? read_addr : U_XADDR_W'(U_WORDS - 32'(scales_left));
    issue_ctrl.shift = read_shift;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl <= '0;
    end else begin
      ctrl[1] <= issue_ctrl;
      for (int stage = 2; stage <= PACK_STAGES; stage++) ctrl[stage] <= ctrl[stage-1];
    end
  end

  // Conversions
  msv_fp_f2i16 u_even_re (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (ctrl[1].valid),
      .in_a      (even_value.re),
      .in_shift  (ctrl[1].shift),
      .out_valid (convert_valid[0]),
      .out_result(even_re)
  );

  msv_fp_f2i16 u_even_im (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (ctrl[1].valid),
      .in_a      (even_value.im),
      .in_shift  (ctrl[1].shift),
      .out_valid (convert_valid[1]),
      .out_result(even_im)
  );

  msv_fp_f2i16 u_odd_re (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (ctrl[1].valid),
      .in_a      (odd_value.re),
      .in_shift  (ctrl[1].shift),
      .out_valid (convert_valid[2]),
      .out_result(odd_re)
  );

  msv_fp_f2i16 u_odd_im (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (ctrl[1].valid),
      .in_a      (odd_value.im),
      .in_shift  (ctrl[1].shift),
      .out_valid (convert_valid[3]),
      .out_result(odd_im)
  );

  // Shift bytes of the columns below T, zero above
  always_comb begin
    scale_word = '0;
    for (int byte_index = 0; byte_index < 8; byte_index++) begin
      int unsigned column;
      column = 8 * 32'(ctrl[PACK_STAGES].scale_index) + byte_index;
      if (column < 32'(job_t) && column < K_MAX) begin
        scale_word[8*byte_index+:8] = shift_table[KIDX_W'(column)];
      end
    end
  end

  // Word to the export port, written only in the int16 format
  assign pack_wr_valid = ctrl[PACK_STAGES].valid && job_u_int16;
  assign pack_wr_addr = ctrl[PACK_STAGES].addr;
  assign pack_wr_data  = ctrl[PACK_STAGES].scale ? scale_word
                       : {ctrl[PACK_STAGES].odd_present ? {odd_im, odd_re} : 32'd0, even_im, even_re};
  assign pack_wr_last = ctrl[PACK_STAGES].valid && ctrl[PACK_STAGES].last;

endmodule
