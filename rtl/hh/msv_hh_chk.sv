// Householder stage checker
// The assertions sample rst_n through disable iff, which Verilator counts as a synchronous
// use of the asynchronous reset. No flop is involved.
/* verilator lint_off SYNCASYNCNET */
module msv_hh_chk
  import msv_pkg::*;
  import msv_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                       gram_hh_start,
    input msv_job_t                   gram_hh_job,
    input logic                       gram_hh_wr_valid,
    input logic                       gram_hh_wr_bank,
    input logic                       hh_dc_start,
    input msv_job_t                   hh_dc_job,
    input logic                       hh_dc_wr_valid,
    input logic                       hh_dc_wr_bank,
    input logic                       hh_refl_wr_valid,
    input logic     [            1:0] hh_refl_wr_slot,
    input logic     [REFL_ADDR_W-1:0] hh_refl_wr_addr,

    // Internal schedule events
    input logic matvec_read,
    input logic update_read,
    input logic row_first_valid,
    input logic corr_start,
    input logic corr_out_valid,
    input logic diag_first_valid,
    input logic diag_update_valid,
    input logic alpha_valid,
    input logic x_from_prologue,
    input logic refl_delta_write,
    input logic refl_beta_write,
    input logic refl_u_write,
    input logic tree_norm_valid,
    input logic tree_row_valid
);

  // Job in the stage from the input pulse up to the output pulse
  logic        busy_q;
  logic        holding;
  msv_job_t    job_q;
  int unsigned elapsed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q    <= 1'b0;
      elapsed_q <= 0;
      job_q     <= '0;
    end else if (gram_hh_start) begin
      busy_q    <= 1'b1;
      elapsed_q <= 1;
      job_q     <= gram_hh_job;
    end else if (busy_q) begin
      elapsed_q <= elapsed_q + 1;
      if (elapsed_q >= lat_hh(int'(job_q.k))) busy_q <= 1'b0;
    end
  end

  assign holding = busy_q && (elapsed_q < lat_hh(int'(job_q.k)));

  // Hand-off
  a_job_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      gram_hh_start |-> (gram_hh_job.k >= K_W'(1)) && (gram_hh_job.k <= K_W'(K_MAX)))
  else $error("%m: job with K = %0d", gram_hh_job.k);

  a_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) gram_hh_start |-> !holding)
  else $error("%m: start pulse while the stage holds a job");

  a_done_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      hh_dc_start |-> busy_q && (elapsed_q == lat_hh(
      int'(job_q.k)
  )))
  else
    $error(
        "%m: output pulse after %0d cycles, schedule says %0d", elapsed_q, lat_hh(int'(job_q.k))
    );

  a_done_not_late :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q && (elapsed_q == lat_hh(
      int'(job_q.k)
  )) |-> hh_dc_start)
  else $error("%m: no output pulse at the scheduled cycle");

  a_done_job :
  assert property (@(posedge clk) disable iff (!rst_n) hh_dc_start |-> (hh_dc_job == job_q))
  else $error("%m: job context changed in the stage");

  // Writes stay inside the occupancy and in the job's own buffers
  a_t_write_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      hh_dc_wr_valid |-> holding && (hh_dc_wr_bank == job_bank(
      job_q
  )))
  else $error("%m: T write outside the job or to the wrong bank");

  a_refl_write_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      hh_refl_wr_valid |-> holding && (hh_refl_wr_slot == job_refl_slot(
      job_q
  )))
  else $error("%m: reflector write outside the job or to the wrong slot");

  a_refl_write_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      hh_refl_wr_valid |-> (32'(hh_refl_wr_addr) < REFL_SLOT_WORDS))
  else $error("%m: reflector word %0d outside the slot", hh_refl_wr_addr);

  a_gram_other_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      gram_hh_wr_valid && holding |-> (gram_hh_wr_bank != job_bank(
      job_q
  )))
  else $error("%m: Gram stage writes the bank the stage is working on");

  // Shared resources of the schedule are never claimed twice
  a_row_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(matvec_read && update_read))
  else $error("%m: matrix-vector and update reads in one cycle");

  a_first_cmac :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {row_first_valid, corr_start, corr_out_valid}
  ))
  else $error("%m: two operations on the first multiply-add");

  a_tree :
  assert property (@(posedge clk) disable iff (!rst_n) !(tree_norm_valid && tree_row_valid))
  else $error("%m: two sums entering the lane tree");

  a_t_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {diag_first_valid, diag_update_valid, alpha_valid}
  ))
  else $error("%m: two T writes in one cycle");

  a_refl_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {x_from_prologue, refl_delta_write, refl_beta_write, refl_u_write}
  ))
  else $error("%m: two reflector writes in one cycle");

endmodule

bind msv_hh msv_hh_chk u_hh_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .gram_hh_start    (gram_hh_start),
    .gram_hh_job      (gram_hh_job),
    .gram_hh_wr_valid (gram_hh_wr_valid),
    .gram_hh_wr_bank  (gram_hh_wr_bank),
    .hh_dc_start      (hh_dc_start),
    .hh_dc_job        (hh_dc_job),
    .hh_dc_wr_valid   (hh_dc_wr_valid),
    .hh_dc_wr_bank    (hh_dc_wr_bank),
    .hh_refl_wr_valid (hh_refl_wr_valid),
    .hh_refl_wr_slot  (hh_refl_wr_slot),
    .hh_refl_wr_addr  (hh_refl_wr_addr),
    .matvec_read      (matvec_read),
    .update_read      (update_read),
    .row_first_valid  (row_op_valid),
    .corr_start       (corr_start),
    .corr_out_valid   (corr_out_valid),
    .diag_first_valid (diag_first_valid),
    .diag_update_valid(diag_update_valid),
    .alpha_valid      (alpha_valid),
    .x_from_prologue  (x_from_prologue),
    .refl_delta_write (refl_delta_write),
    .refl_beta_write  (refl_beta_write),
    .refl_u_write     (refl_u_write),
    .tree_norm_valid  (tree_norm_in),
    .tree_row_valid   (tree_row_in)
);
