// Reflector store checker
// The assertions sample rst_n through disable iff, which Verilator counts as a synchronous
// use of the asynchronous reset. No flop is involved.
/* verilator lint_off SYNCASYNCNET */
module msv_reflstore_chk
  import msv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic hh_refl_wr_valid,
    input logic [1:0] hh_refl_wr_slot,
    input logic [REFL_ADDR_W-1:0] hh_refl_wr_addr,
    input logic back_refl_rd_valid,
    input logic [1:0] back_refl_rd_slot,
    input logic [REFL_ADDR_W-1:0] back_refl_rd_addr
);

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {hh_refl_wr_valid, back_refl_rd_valid}
  ))
  else $error("%m: unknown reflector store enable");

  a_write_range :
  assert property (@(posedge clk) disable iff (!rst_n) hh_refl_wr_valid |-> !$isunknown(
      {hh_refl_wr_slot, hh_refl_wr_addr}
  ) && (32'(hh_refl_wr_addr) < REFL_SLOT_WORDS))
  else $error("%m: reflector write to word %0d", hh_refl_wr_addr);

  a_read_range :
  assert property (@(posedge clk) disable iff (!rst_n) back_refl_rd_valid |-> !$isunknown(
      {back_refl_rd_slot, back_refl_rd_addr}
  ) && (32'(back_refl_rd_addr) < REFL_SLOT_WORDS))
  else $error("%m: reflector read of word %0d", back_refl_rd_addr);

  // Stage 2 writes the newest job's slot and stage 4 reads an older one
  a_slot_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      hh_refl_wr_valid && back_refl_rd_valid |-> (hh_refl_wr_slot != back_refl_rd_slot))
  else $error("%m: slot %0d read and written in one cycle", hh_refl_wr_slot);

endmodule

bind msv_reflstore msv_reflstore_chk u_reflstore_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .hh_refl_wr_valid  (hh_refl_wr_valid),
    .hh_refl_wr_slot   (hh_refl_wr_slot),
    .hh_refl_wr_addr   (hh_refl_wr_addr),
    .back_refl_rd_valid(back_refl_rd_valid),
    .back_refl_rd_slot (back_refl_rd_slot),
    .back_refl_rd_addr (back_refl_rd_addr)
);
