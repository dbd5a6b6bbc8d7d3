// U builder checker
module msv_ubuild_chk
  import msv_pkg::*;
  import msv_sched_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     back_ub_start,
    input msv_job_t                 back_ub_job,
    input logic                     back_ub_wr_valid,
    input logic                     back_ub_wr_bank,
    input logic     [   KIDX_W-1:0] back_ub_wr_row,
    input logic     [   KIDX_W-1:0] back_ub_wr_col,
    input logic                     back_ub_wr_sigma,
    input logic     [          3:0] back_ub_wr_word_en,
    input logic                     ub_chbuf_rd_valid,
    input logic                     ub_xbuf_wr_valid,
    input logic                     ub_xbuf_wr_bank,
    input logic     [U_XADDR_W-1:0] ub_xbuf_wr_addr,
    input logic     [          3:0] ub_xbuf_wr_word_en,
    input logic                     ub_cmd_done,
    input logic                     pipe_sample_valid,
    input logic                     sample_valid_all,
    input logic                     sample_valid_any,
    input logic                     pipe_product_valid,
    input logic                     product_valid_all,
    input logic                     product_valid_any,
    input logic                     pipe_tree_valid,
    input logic                     tree_valid,
    input logic                     pipe_scale_valid,
    input logic                     scale_valid_all,
    input logic                     scale_valid_any,
    input logic                     pack_flush,
    input logic                     pack_pass_last,
    input logic     [          2:0] pack_drain_left,
    input logic     [          2:0] pack_read_cols_left,
    input logic                     pack_read_column_end
);

  logic busy;
  msv_job_t job;
  logic [LAT_W-1:0] cycles;
  logic [LAT_W-1:0] writes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy   <= 1'b0;
      cycles <= '0;
      writes <= '0;
    end else if (back_ub_start) begin
      busy   <= 1'b1;
      cycles <= LAT_W'(1);
      writes <= '0;
    end else begin
      if (ub_cmd_done) busy <= 1'b0;
      cycles <= cycles + 1'b1;
      if (ub_xbuf_wr_valid) writes <= writes + LAT_W'($countones(ub_xbuf_wr_word_en));
    end
  end

  always_ff @(posedge clk) begin
    if (back_ub_start) job <= back_ub_job;
  end

  // Job parameters
  a_job_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    back_ub_start |-> (back_ub_job.k >= 1) && (32'(back_ub_job.k) <= K_MAX)
                      && (back_ub_job.t >= 1) && (back_ub_job.t <= back_ub_job.k)
                      && (back_ub_job.m >= M_W'(back_ub_job.k)) && (32'(back_ub_job.m) <= M_MAX))
  else
    $error("%m: job M=%0d K=%0d T=%0d out of range", back_ub_job.m, back_ub_job.k, back_ub_job.t);

  // One job at a time, the next one no earlier than the done pulse
  a_start_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) back_ub_start |-> (!busy || ub_cmd_done))
  else $error("%m: start while the stage holds a job");

  a_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ub_cmd_done |-> busy)
  else $error("%m: done without a job");

  a_done_latency :
  assert property (@(posedge clk) disable iff (!rst_n) ub_cmd_done |-> (32'(cycles) == lat_ub(
      32'(job.m), 32'(job.k), 32'(job.t)
  )))
  else
    $error(
        "%m: done after %0d cycles, schedule says %0d",
        cycles,
        lat_ub(
            32'(job.m), 32'(job.k), 32'(job.t)
        )
    );

  a_done_not_late :
  assert property (@(posedge clk) disable iff (!rst_n) busy && (32'(cycles) == lat_ub(
      32'(job.m), 32'(job.k), 32'(job.t)
  )) |-> ub_cmd_done)
  else $error("%m: no done at the table latency");

  a_done_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
    ub_cmd_done |-> (32'(writes) == (!job.out_mask[OUT_U] ? 0 : job.u_int16 ? 32'(job.t) * ((32'(job.m) + 1) >> 1) + 4
                                                 : 32'(job.m) * 32'(job.t))))
  else $error("%m: %0d U words written, M=%0d T=%0d", writes, job.m, job.t);

  // The producer fills the other bank while we hold a job
  a_input_other_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    (back_ub_wr_valid && busy && !ub_cmd_done) |-> (back_ub_wr_bank != job_bank(
      job
  )))
  else $error("%m: msv_back writes bank %0d, which the running job reads", back_ub_wr_bank);

  a_input_known :
  assert property (@(posedge clk) disable iff (!rst_n) back_ub_wr_valid |-> !$isunknown(
      {back_ub_wr_bank, back_ub_wr_row, back_ub_wr_col}
  ))
  else $error("%m: input buffer write address is unknown");

  // A V write is a group of rows from a multiple of four, a singular value is word 0
  a_input_beat :
  assert property (@(posedge clk) disable iff (!rst_n) back_ub_wr_valid |->
      (back_ub_wr_sigma ? (back_ub_wr_word_en == 4'b0001 && back_ub_wr_row == '0)
                        : (back_ub_wr_row[1:0] == 2'd0 && back_ub_wr_word_en[0])))
  else $error("%m: input row %0d, word enables %b", back_ub_wr_row, back_ub_wr_word_en);

  // Reads and writes inside the job window
  a_reads_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ub_chbuf_rd_valid |-> busy)
  else $error("%m: channel read without a job");

  a_writes_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ub_xbuf_wr_valid |-> busy && !ub_cmd_done)
  else $error("%m: write outside the job window");

  a_write_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    ub_xbuf_wr_valid |-> (ub_xbuf_wr_bank == job_bank(
      job
  )))
  else $error("%m: export write to the wrong bank");

  a_write_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    ub_xbuf_wr_valid |-> (ub_xbuf_wr_addr[1:0] == 2'd0) && (ub_xbuf_wr_word_en != '0)
                         && (32'(ub_xbuf_wr_addr) < U_WORDS))
  else $error("%m: export beat at word %0d, enables %b", ub_xbuf_wr_addr, ub_xbuf_wr_word_en);

  // Operator outputs line up with the entry pipeline
  a_samples_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) (sample_valid_all == pipe_sample_valid)
                                                    && (sample_valid_any == pipe_sample_valid))
  else $error("%m: converter output out of step");

  a_products_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) (product_valid_all == pipe_product_valid)
                                                    && (product_valid_any == pipe_product_valid))
  else $error("%m: lane product out of step");

  a_tree_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) tree_valid == pipe_tree_valid)
  else $error("%m: adder tree out of step");

  a_scale_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) (scale_valid_all == pipe_scale_valid)
                                                    && (scale_valid_any == pipe_scale_valid))
  else $error("%m: scale multiply out of step");

  // Every group of four rows hands over its beats only once the previous ones are written, and
  // every pass starts its read-back no earlier than the last read of the previous pass
  a_drain_free :
  assert property (@(posedge clk) disable iff (!rst_n) pack_flush |-> (pack_drain_left <= 3'd1))
  else $error("%m: FP32 beats of the previous rows still held");

  a_read_back_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pack_flush && pack_pass_last) |-> (pack_read_cols_left == '0)
                                       || ((pack_read_cols_left == 3'd1) && pack_read_column_end))
  else $error("%m: read-back of the previous pass not finished");

endmodule

bind msv_ubuild msv_ubuild_chk u_ubuild_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .back_ub_start       (back_ub_start),
    .back_ub_job         (back_ub_job),
    .back_ub_wr_valid    (back_ub_wr_valid),
    .back_ub_wr_bank     (back_ub_wr_bank),
    .back_ub_wr_row      (back_ub_wr_row),
    .back_ub_wr_col      (back_ub_wr_col),
    .back_ub_wr_sigma    (back_ub_wr_sigma),
    .back_ub_wr_word_en  (back_ub_wr_word_en),
    .ub_chbuf_rd_valid   (ub_chbuf_rd_valid),
    .ub_xbuf_wr_valid    (ub_xbuf_wr_valid),
    .ub_xbuf_wr_bank     (ub_xbuf_wr_bank),
    .ub_xbuf_wr_addr     (ub_xbuf_wr_addr),
    .ub_xbuf_wr_word_en  (ub_xbuf_wr_word_en),
    .ub_cmd_done         (ub_cmd_done),
    .pipe_sample_valid   (ctrl[S_CMAC].valid),
    .sample_valid_all    ((&sample_re_valid) && (&sample_im_valid)),
    .sample_valid_any    ((|sample_re_valid) || (|sample_im_valid)),
    .pipe_product_valid  (ctrl[S_TREE].valid),
    .product_valid_all   (&product_valid),
    .product_valid_any   (|product_valid),
    .pipe_tree_valid     (ctrl[S_MUL].valid),
    .tree_valid          (tree_valid),
    .pipe_scale_valid    (ctrl[S_OUT].valid),
    .scale_valid_all     ((&scale_re_valid) && (&scale_im_valid)),
    .scale_valid_any     ((|scale_re_valid) || (|scale_im_valid)),
    .pack_flush          (u_pack.flush),
    .pack_pass_last      (u_pack.entry_pass_last),
    .pack_drain_left     (u_pack.drain_left),
    .pack_read_cols_left (u_pack.read_cols_left),
    .pack_read_column_end(u_pack.read_beat_index == u_pack.read_beat_last)
);
