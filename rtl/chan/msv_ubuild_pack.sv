// U builder export beats.
// Entries arrive as C columns of one row a cycle, and four consecutive rows of each column form a
// beat. In the FP32 format the C beats of every fourth row are held and written one a cycle. In
// the int16 format they go to a column buffer instead, and at the end of each pass we read the
// pass's columns back a beat a cycle, convert them with the column's shift and write two packed
// words per beat, then after the last pass the scale beat. The read-back also runs in the FP32
// format with its writes suppressed, so that the last write comes at the same cycle in both.
module msv_ubuild_pack
  import msv_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        job_start,
    input  logic                        job_u_int16,
    input  logic       [       M_W-1:0] job_m,
    input  logic       [       K_W-1:0] job_t,
    input  logic       [         K_W:0] group_count,
    input  logic       [      MIDX_W:0] pass_rows,
    input  logic                        entry_valid,
    input  logic                        entry_live,
    input  logic                        entry_first,
    input  logic                        entry_row_last,
    input  logic                        entry_pass_last,
    input  logic                        entry_job_last,
    input  logic                        entry_parity,
    input  logic       [    MIDX_W-1:0] entry_row,
    input  logic       [    KIDX_W-1:0] entry_col,
    input  logic       [ U_XADDR_W-1:0] entry_addr,
    input  msv_cfp32_t [           3:0] entry_value,
    output logic                        pack_wr_valid,
    output logic       [ U_XADDR_W-1:0] pack_wr_addr,
    output logic       [AXI_DATA_W-1:0] pack_wr_data,
    output logic       [           3:0] pack_wr_word_en,
    output logic                        pack_wr_last
);

  localparam int unsigned GROUPS_MAX = 4;
  localparam int unsigned BEAT_WORDS = 4;
  localparam int unsigned COL_BEATS = M_MAX / BEAT_WORDS;
  localparam int unsigned BEAT_INDEX_W = $clog2(COL_BEATS);
  localparam int unsigned BUFFER_DEPTH = 2 * COL_BEATS;
  localparam int unsigned COUNT_W = 3;
  localparam int unsigned EXP_W = 8;
  localparam int unsigned TOP_EXP = 141;
  localparam int unsigned SHIFT_MAX = 127;
  localparam int unsigned PACK_STAGES = 1 + LAT_F2I;

  typedef logic signed [7:0] shift_t;
  typedef msv_cfp32_t [BEAT_WORDS-1:0] beat_t;

  typedef struct packed {
    logic                 valid;
    logic                 scale;
    logic                 hi_present;
    logic                 odd_lo_present;
    logic                 odd_hi_present;
    logic                 upper_half;
    logic [1:0]           slot;
    logic [U_XADDR_W-1:0] addr;
    shift_t               shift;
  } pack_ctrl_t;

  // Columns of the entry's pass below T
  logic [K_W:0] cols_remaining;
  logic [COUNT_W-1:0] live_cols;

  // Beat collection
  msv_cfp32_t [GROUPS_MAX-1:0][BEAT_WORDS-2:0] collect;
  beat_t [GROUPS_MAX-1:0] beat;
  logic [BEAT_WORDS-1:0] beat_word_en;
  logic [MIDX_W:0] beat_row;
  logic flush;

  // FP32 beats
  beat_t [GROUPS_MAX-1:0] hold;
  logic [BEAT_WORDS-1:0] hold_word_en;
  logic [COUNT_W-1:0] drain_left;
  logic [1:0] drain_slot;
  logic [U_XADDR_W-1:0] drain_addr;
  logic drain_valid;

  // Column exponents and shifts
  logic [GROUPS_MAX-1:0][EXP_W-1:0] entry_exp;
  logic [GROUPS_MAX-1:0][EXP_W-1:0] column_exp;
  logic [GROUPS_MAX-1:0][EXP_W-1:0] running_exp;
  shift_t [GROUPS_MAX-1:0] column_shift;
  shift_t [K_MAX-1:0] shift_table;

  // Read-back sequence
  beat_t [GROUPS_MAX-1:0] buffer_rd_data;
  beat_t read_beat;
  logic [U_XADDR_W-1:0] int_pitch;
  logic [U_XADDR_W-1:0] read_base;
  logic [COUNT_W-1:0] read_cols_left;
  logic [1:0] read_slot;
  logic [KIDX_W-1:0] read_col;
  logic [BEAT_INDEX_W-1:0] read_beat_index;
  logic [BEAT_INDEX_W-1:0] read_beat_last;
  logic [MIDX_W:0] read_row;
  logic read_parity;
  logic read_job_last;
  logic scale_pending;
  pack_ctrl_t issue_ctrl;
  pack_ctrl_t [PACK_STAGES:1] ctrl;

  // Converters
  logic signed [BEAT_WORDS-1:0][1:0][15:0] converted;
  // The pack pipeline carries its own valid, so the converters' copies are left open
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BEAT_WORDS-1:0][1:0] convert_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [63:0] lo_word;
  logic [63:0] hi_word;
  logic [AXI_DATA_W-1:0] int_data;
  logic [BEAT_WORDS-1:0] int_word_en;
  logic [AXI_DATA_W-1:0] scale_beat;

  assign cols_remaining = (K_W + 1)'(job_t) - (K_W + 1)'(entry_col);
  assign live_cols = (cols_remaining < group_count) ? COUNT_W'(cols_remaining)
                                                    : COUNT_W'(group_count);

  // Four rows of every column, the last one straight from the entry
  assign flush = entry_valid && (entry_row[1:0] == 2'd3);
  assign beat_row = {1'b0, entry_row[MIDX_W-1:2], 2'b00};

  always_ff @(posedge clk) begin
    if (entry_valid && entry_live && (entry_row[1:0] != 2'd3)) begin
      for (int group = 0; group < GROUPS_MAX; group++) begin
        collect[group][entry_row[1:0]] <= entry_value[group];
      end
    end
  end

  always_comb begin
    for (int group = 0; group < GROUPS_MAX; group++) begin
      beat[group] = {entry_value[group], collect[group]};
    end
    for (int word = 0; word < BEAT_WORDS; word++) begin
      beat_word_en[word] = (32'(beat_row) + word < 32'(job_m));
    end
  end

  // FP32 beats, held and written one column a cycle
  always_ff @(posedge clk) begin
    if (flush) begin
      hold         <= beat;
      hold_word_en <= beat_word_en;
      drain_addr   <= entry_addr & ~U_XADDR_W'(BEAT_WORDS - 1);
    end else if (drain_left != '0) begin
      drain_addr <= drain_addr + U_XADDR_W'(pass_rows);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_left <= '0;
      drain_slot <= '0;
    end else if (job_start) begin
      drain_left <= '0;
      drain_slot <= '0;
    end else if (flush) begin
      drain_left <= live_cols;
      drain_slot <= '0;
    end else if (drain_left != '0) begin
      drain_left <= drain_left - 1'b1;
      drain_slot <= drain_slot + 1'b1;
    end
  end

  assign drain_valid = (drain_left != '0) && !job_u_int16;

  // Largest exponent field of each column, and the shift that puts it in [2^14, 2^15)
  always_comb begin
    for (int group = 0; group < GROUPS_MAX; group++) begin
      entry_exp[group] = (entry_value[group].re[30:23] > entry_value[group].im[30:23])
                       ? entry_value[group].re[30:23] : entry_value[group].im[30:23];
      column_exp[group] = (entry_first || (entry_exp[group] > running_exp[group]))
                        ? entry_exp[group] : running_exp[group];
      if (column_exp[group] == '0) column_shift[group] = '0;
      else if (column_exp[group] < EXP_W'(TOP_EXP - SHIFT_MAX))
        column_shift[group] = shift_t'(SHIFT_MAX);
      else column_shift[group] = shift_t'(10'(TOP_EXP) - 10'(column_exp[group]));
    end
  end

  always_ff @(posedge clk) begin
    for (int group = 0; group < GROUPS_MAX; group++) begin
      if (entry_valid && entry_live) running_exp[group] <= column_exp[group];
      if (entry_valid && entry_row_last && (group < 32'(live_cols))) begin
        shift_table[entry_col+KIDX_W'(group)] <= column_shift[group];
      end
    end
  end

  // Column buffer, one RAM per column of the pass and a half per pass parity
  for (genvar group = 0; group < GROUPS_MAX; group++) begin : g_buffer
    msv_ram_1r1w #(
        .WIDTH(AXI_DATA_W),
        .DEPTH(BUFFER_DEPTH)
    ) u_column_ram (
        .clk    (clk),
        .wr_en  (flush && job_u_int16),
        .wr_addr({entry_parity, entry_row[MIDX_W-1:2]}),
        .wr_data(beat[group]),
        .rd_en  (issue_ctrl.valid && !issue_ctrl.scale && job_u_int16 && (read_slot == group)),
        .rd_addr({read_parity, read_beat_index}),
        .rd_data(buffer_rd_data[group])
    );
  end

  // Read-back of each pass, started by its last beat
  assign int_pitch = U_XADDR_W'(((32'(job_m) + 7) >> 3) << 2);
  assign read_beat_last = BEAT_INDEX_W'(pass_rows[MIDX_W:2] - 1'b1);
  assign read_row = {1'b0, read_beat_index, 2'b00};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_cols_left <= '0;
      scale_pending  <= 1'b0;
    end else if (job_start) begin
      read_cols_left <= '0;
      scale_pending  <= 1'b0;
    end else if (flush && entry_pass_last) begin
      read_cols_left <= live_cols;
    end else if (read_cols_left != '0) begin
      if (read_beat_index == read_beat_last) begin
        read_cols_left <= read_cols_left - 1'b1;
        if ((read_cols_left == COUNT_W'(1)) && read_job_last) scale_pending <= 1'b1;
      end
    end else begin
      scale_pending <= 1'b0;
    end
  end

  // A pass of four columns can start its read-back in the cycle of the previous pass's last read,
  // so the column base advances apart from the rest of the sequence.
  always_ff @(posedge clk) begin
    if (job_start) begin
      read_base <= '0;
    end else if ((read_cols_left != '0) && (read_beat_index == read_beat_last)) begin
      read_base <= read_base + int_pitch;
    end
  end

  always_ff @(posedge clk) begin
    if (flush && entry_pass_last) begin
      read_slot       <= '0;
      read_col        <= entry_col;
      read_beat_index <= '0;
      read_parity     <= entry_parity;
      read_job_last   <= entry_job_last;
    end else if (read_cols_left != '0) begin
      if (read_beat_index == read_beat_last) begin
        read_beat_index <= '0;
        read_slot       <= read_slot + 1'b1;
        read_col        <= read_col + 1'b1;
      end else begin
        read_beat_index <= read_beat_index + 1'b1;
      end
    end
  end

  always_comb begin
    issue_ctrl.valid = (read_cols_left != '0) || scale_pending;
    issue_ctrl.scale = (read_cols_left == '0);
    issue_ctrl.hi_present = (32'(read_row) + 2 < 32'(job_m));
    issue_ctrl.odd_lo_present = (32'(read_row) + 1 < 32'(job_m));
    issue_ctrl.odd_hi_present = (32'(read_row) + 3 < 32'(job_m));
    issue_ctrl.upper_half = read_beat_index[0];
    issue_ctrl.slot = read_slot;
    issue_ctrl.addr = (read_cols_left != '0)
                    ? read_base + U_XADDR_W'({read_beat_index[BEAT_INDEX_W-1:1], 2'b00})
                    : U_XADDR_W'(U_WORDS - BEAT_WORDS);
    issue_ctrl.shift = shift_table[read_col];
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
  assign read_beat = buffer_rd_data[ctrl[1].slot];

  for (genvar word = 0; word < BEAT_WORDS; word++) begin : g_convert
    msv_fp_f2i16 u_re (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (ctrl[1].valid),
        .in_a      (read_beat[word].re),
        .in_shift  (ctrl[1].shift),
        .out_valid (convert_valid[word][0]),
        .out_result(converted[word][0])
    );

    msv_fp_f2i16 u_im (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (ctrl[1].valid),
        .in_a      (read_beat[word].im),
        .in_shift  (ctrl[1].shift),
        .out_valid (convert_valid[word][1]),
        .out_result(converted[word][1])
    );
  end

  // Two packed words per beat, in the lower or upper half of the export beat
  assign lo_word = {
    ctrl[PACK_STAGES].odd_lo_present ? {converted[1][1], converted[1][0]} : 32'd0,
    converted[0][1],
    converted[0][0]
  };
  assign hi_word = {
    ctrl[PACK_STAGES].odd_hi_present ? {converted[3][1], converted[3][0]} : 32'd0,
    converted[2][1],
    converted[2][0]
  };

  always_comb begin
    if (ctrl[PACK_STAGES].upper_half) begin
      int_data    = {hi_word, lo_word, 128'd0};
      int_word_en = {ctrl[PACK_STAGES].hi_present, 1'b1, 2'b00};
    end else begin
      int_data    = {128'd0, hi_word, lo_word};
      int_word_en = {2'b00, ctrl[PACK_STAGES].hi_present, 1'b1};
    end
  end

  // Shift bytes of the columns below T, zero above
  always_comb begin
    scale_beat = '0;
    for (int column = 0; column < K_MAX; column++) begin
      if (column < 32'(job_t)) scale_beat[8*column+:8] = shift_table[column];
    end
  end

  // Export write in the job's format
  always_comb begin
    if (job_u_int16) begin
      pack_wr_valid   = ctrl[PACK_STAGES].valid;
      pack_wr_addr    = ctrl[PACK_STAGES].addr;
      pack_wr_data    = ctrl[PACK_STAGES].scale ? scale_beat : int_data;
      pack_wr_word_en = ctrl[PACK_STAGES].scale ? 4'hf : int_word_en;
    end else begin
      pack_wr_valid   = drain_valid;
      pack_wr_addr    = drain_addr;
      pack_wr_data    = hold[drain_slot];
      pack_wr_word_en = hold_word_en;
    end
  end

  assign pack_wr_last = ctrl[PACK_STAGES].valid && ctrl[PACK_STAGES].scale;

endmodule
