// Double-buffered result banks of one D&C engine, Lambda and the rows of Q_D
//
// Each bank holds K_MAX rows of Q_D and one Lambda row, one K_MAX-word row per
// RAM word. Rows at or beyond the job's k are never written, so the read side
// returns +0 for them from the k kept per bank.
module msv_dc_outbank
  import msv_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       wr_valid,
    input  logic                       wr_bank,
    input  logic                       wr_lambda,
    input  logic          [KIDX_W-1:0] wr_row,
    input  msv_fp32_row_t              wr_data,
    input  logic                       wr_k_valid,
    input  logic          [   K_W-1:0] wr_k,
    input  logic                       rd_valid,
    input  logic                       rd_bank,
    input  logic                       rd_lambda,
    input  logic          [KIDX_W-1:0] rd_row,
    output msv_fp32_row_t              rd_data
);

  localparam int unsigned BANK_WORDS = K_MAX + 1;
  localparam int unsigned DEPTH = 2 * BANK_WORDS;
  localparam int unsigned RAM_ADDR_W = $clog2(DEPTH);

  logic          [       K_W-1:0] bank_k_q    [2];
  logic          [RAM_ADDR_W-1:0] wr_addr;
  logic          [RAM_ADDR_W-1:0] rd_addr;
  logic                           rd_zero_q;
  msv_fp32_row_t                  ram_rd_data;

  function automatic logic [RAM_ADDR_W-1:0] word_addr(input logic bank, input logic lambda,
                                                      input logic [KIDX_W-1:0] row);
    logic [RAM_ADDR_W-1:0] local_addr;
    local_addr = lambda ? RAM_ADDR_W'(K_MAX) : RAM_ADDR_W'(row);
    return bank ? local_addr + RAM_ADDR_W'(BANK_WORDS) : local_addr;
  endfunction

  assign wr_addr = word_addr(wr_bank, wr_lambda, wr_row);
  assign rd_addr = word_addr(rd_bank, rd_lambda, rd_row);

  msv_ram_1r1w #(
      .WIDTH($bits(msv_fp32_row_t)),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_valid),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_valid),
      .rd_addr(rd_addr),
      .rd_data(ram_rd_data)
  );

  // Job size per bank
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_k_q[0] <= '0;
      bank_k_q[1] <= '0;
    end else if (wr_k_valid) begin
      bank_k_q[wr_bank] <= wr_k;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_zero_q <= 1'b0;
    end else if (rd_valid) begin
      rd_zero_q <= !rd_lambda && (K_W'(rd_row) >= bank_k_q[rd_bank]);
    end
  end

  assign rd_data = rd_zero_q ? '0 : ram_rd_data;

endmodule
