// Householder store checker: no lane bank is read at the word it writes
module msv_hh_store_chk
  import msv_pkg::*;
#(
    parameter int unsigned JOB_BANKS = 2,
    parameter int unsigned WORD_W = 5
) (
    input logic                                        clk,
    input logic [JOB_BANKS-1:0][LANES-1:0]             ram_wr_en,
    input logic [JOB_BANKS-1:0][LANES-1:0][WORD_W-1:0] ram_wr_addr,
    input logic [JOB_BANKS-1:0][LANES-1:0]             ram_rd_en,
    input logic [JOB_BANKS-1:0][LANES-1:0][WORD_W-1:0] ram_rd_addr
);

  // The lane banks are register-file macros, whose read word is not defined when the same
  // word is written in that cycle, so the stage must not read it at all.
  for (genvar buffer = 0; buffer < JOB_BANKS; buffer++) begin : g_job_bank
    for (genvar bank = 0; bank < LANES; bank++) begin : g_lane_bank
      a_no_collision :
      assert property (@(posedge clk) !(ram_wr_en[buffer][bank] && ram_rd_en[buffer][bank] &&
          (ram_wr_addr[buffer][bank] == ram_rd_addr[buffer][bank])))
      else
        $error(
            "%m: job bank %0d lane bank %0d read and written at word %0d in one cycle",
            buffer,
            bank,
            ram_rd_addr[buffer][bank]
        );
    end
  end

endmodule

bind msv_hh_store msv_hh_store_chk #(
    .JOB_BANKS(JOB_BANKS),
    .WORD_W   (WORD_W)
) u_hh_store_chk (
    .clk        (clk),
    .ram_wr_en  (ram_wr_en),
    .ram_wr_addr(ram_wr_addr),
    .ram_rd_en  (ram_rd_en),
    .ram_rd_addr(ram_rd_addr)
);
