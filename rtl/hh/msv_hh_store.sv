// Householder working matrix and Gram input buffer, two job banks of LANES lane banks.
// Entry (r, c) of the upper triangle lives in lane bank (r + c) mod LANES, so every
// matrix row, mirrored half included, touches each lane bank exactly once. A row is
// read through a rotate by the row index into lane order and written back through the
// inverse rotate, each with its own lane enables. Entries below the diagonal come out
// conjugated.
module msv_hh_store
  import msv_pkg::*;
(
    input logic clk,

    // Gram stage writes, upper triangle
    input logic                    gram_hh_wr_valid,
    input logic                    gram_hh_wr_bank,
    input logic       [KIDX_W-1:0] gram_hh_wr_row,
    input logic       [KIDX_W-1:0] gram_hh_wr_col,
    input msv_cfp32_t              gram_hh_wr_data,

    // Row read, lane order two cycles later
    input  logic                    row_rd_valid,
    input  logic                    row_rd_bank,
    input  logic       [KIDX_W-1:0] row_rd_index,
    input  logic       [ LANES-1:0] row_rd_lane_en,
    output msv_cfp32_t [ LANES-1:0] row_rd_data_s2,

    // Row write from lane order
    input logic                    row_wr_valid,
    input logic                    row_wr_bank,
    input logic       [KIDX_W-1:0] row_wr_index,
    input logic       [ LANES-1:0] row_wr_lane_en,
    input msv_cfp32_t [ LANES-1:0] row_wr_data
);

  localparam int unsigned BANK_DEPTH = LANES / 2 + 1;
  localparam int unsigned WORD_W = $clog2(BANK_DEPTH);
  localparam int unsigned JOB_BANKS = 2;

  typedef logic [KIDX_W-1:0] lane_t;
  typedef logic [WORD_W-1:0] word_t;

  // Word of the entry of row t that sits in lane bank b
  function automatic word_t bank_word(input lane_t bank, input lane_t row);
    lane_t col;
    lane_t low;
    logic [KIDX_W:0] half_up;
    col = bank - row;
    low = (row < col) ? row : col;
    half_up = ({1'b0, bank} + 1'b1) >> 1;
    if (bank >= row) return word_t'(low);
    return word_t'({1'b0, low} - half_up);
  endfunction

  // Read address and enable per lane bank
  lane_t rd_index_s1;
  logic  rd_bank_s1;

  always_ff @(posedge clk) begin
    if (row_rd_valid) begin
      rd_index_s1 <= row_rd_index;
      rd_bank_s1  <= row_rd_bank;
    end
  end

  // Gram bank and word of the entry being written
  lane_t gram_lane_bank;
  word_t gram_word;

  assign gram_lane_bank = gram_hh_wr_row + gram_hh_wr_col;
  assign gram_word = bank_word(gram_lane_bank, gram_hh_wr_row);

  // Inverse rotate into bank order
  msv_cfp32_t [LANES-1:0] wr_bank_data;
  logic       [LANES-1:0] wr_bank_en;
  logic       [LANES-1:0] rd_bank_en;

  always_comb begin
    for (int bank = 0; bank < LANES; bank++) begin
      lane_t wr_lane;
      lane_t rd_lane;
      wr_lane = lane_t'(bank) - row_wr_index;
      rd_lane = lane_t'(bank) - row_rd_index;
      wr_bank_data[bank] = row_wr_data[wr_lane];
      wr_bank_en[bank] = row_wr_valid && row_wr_lane_en[wr_lane];
      rd_bank_en[bank] = row_rd_valid && row_rd_lane_en[rd_lane];
    end
  end

  // Lane bank ports
  logic       [JOB_BANKS-1:0][LANES-1:0] ram_wr_en;
  word_t      [JOB_BANKS-1:0][LANES-1:0] ram_wr_addr;
  msv_cfp32_t [JOB_BANKS-1:0][LANES-1:0] ram_wr_data;
  logic       [JOB_BANKS-1:0][LANES-1:0] ram_rd_en;
  word_t      [JOB_BANKS-1:0][LANES-1:0] ram_rd_addr;
  msv_cfp32_t [JOB_BANKS-1:0][LANES-1:0] ram_rd_data;

  for (genvar buffer = 0; buffer < JOB_BANKS; buffer++) begin : g_job_bank
    for (genvar bank = 0; bank < LANES; bank++) begin : g_lane_bank
      logic gram_hit;

      assign gram_hit = gram_hh_wr_valid && (gram_hh_wr_bank == buffer[0]) &&
          (gram_lane_bank == lane_t'(bank));

      // Gram and stage writes never meet in one job bank
      always_comb begin
        if (gram_hit) begin
          ram_wr_en[buffer][bank]   = 1'b1;
          ram_wr_addr[buffer][bank] = gram_word;
          ram_wr_data[buffer][bank] = gram_hh_wr_data;
        end else begin
          ram_wr_en[buffer][bank]   = wr_bank_en[bank] && (row_wr_bank == buffer[0]);
          ram_wr_addr[buffer][bank] = bank_word(lane_t'(bank), row_wr_index);
          ram_wr_data[buffer][bank] = wr_bank_data[bank];
        end
      end

      assign ram_rd_en[buffer][bank]   = rd_bank_en[bank] && (row_rd_bank == buffer[0]);
      assign ram_rd_addr[buffer][bank] = bank_word(lane_t'(bank), row_rd_index);

      // Every lane bank is a register-file macro although it is small, because the 64 banks
      // hold 70 kbit at K_MAX 32 and would otherwise be about 430,000 flop-array cells.
      msv_ram_1r1w #(
          .WIDTH($bits(msv_cfp32_t)),
          .DEPTH(BANK_DEPTH),
          .FLOP_MAX_BITS(0)
      ) u_ram (
          .clk    (clk),
          .wr_en  (ram_wr_en[buffer][bank]),
          .wr_addr(ram_wr_addr[buffer][bank]),
          .wr_data(ram_wr_data[buffer][bank]),
          .rd_en  (ram_rd_en[buffer][bank]),
          .rd_addr(ram_rd_addr[buffer][bank]),
          .rd_data(ram_rd_data[buffer][bank])
      );
    end
  end

  // Rotate into lane order, mirror below the diagonal
  msv_cfp32_t [LANES-1:0] rd_lane_data;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_t bank;
      msv_cfp32_t word;
      bank = lane_t'(lane) + rd_index_s1;
      word = ram_rd_data[rd_bank_s1][bank];
      if (lane_t'(lane) < rd_index_s1) word.im = fp32_neg(word.im);
      rd_lane_data[lane] = word;
    end
  end

  always_ff @(posedge clk) begin
    row_rd_data_s2 <= rd_lane_data;
  end

endmodule
