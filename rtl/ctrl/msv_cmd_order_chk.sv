// Job table checker: records in decision order with their own fields, deadline flag and count
/* verilator lint_off UNUSEDSIGNAL */
module msv_cmd_order_chk
  import msv_pkg::*;
  import msv_ctrl_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          admit_jobs_valid,
    input msv_decision_t                 admit_jobs_decision,
    input msv_rec_req_t                  cmd_dma_rec_req,
    input logic                          cmd_dma_rec_req_valid,
    input logic                          dma_cmd_rec_req_ready,
    input logic                          rec_done,
    input msv_record_t                   rec_held,
    input logic                          jobs_cnt_deadline_inc,
    input logic          [JOB_SLOTS-1:0] entry_valid
);

  localparam int unsigned DEPTH = JOB_SLOTS;
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = INDEX_W + 1;

  typedef struct packed {
    logic [31:0] tag;
    logic [RING_W-1:0] ring;
    logic [CYCLE_W-1:0] release_time;
    logic [CYCLE_W-1:0] deadline_time;
  } expect_t;

  expect_t [DEPTH-1:0] expect_q;
  logic [COUNT_W-1:0] wr_q;
  logic [COUNT_W-1:0] rd_q;
  logic [COUNT_W-1:0] live;
  logic [COUNT_W-1:0] valid_count;
  logic rec_accept;
  expect_t head;
  msv_record_t rec;

  assign rec_accept = cmd_dma_rec_req_valid && dma_cmd_rec_req_ready;
  assign rec = cmd_dma_rec_req.record;
  assign head = expect_q[rd_q[INDEX_W-1:0]];
  assign live = wr_q - rd_q;

  // Expected records in decision order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_q <= '0;
      rd_q <= '0;
      expect_q <= '0;
    end else begin
      if (admit_jobs_valid) begin
        expect_q[wr_q[INDEX_W-1:0]].tag <= admit_jobs_decision.desc.tag;
        expect_q[wr_q[INDEX_W-1:0]].ring <= admit_jobs_decision.ring;
        expect_q[wr_q[INDEX_W-1:0]].release_time <= admit_jobs_decision.release_time;
        expect_q[wr_q[INDEX_W-1:0]].deadline_time <= ((admit_jobs_decision.desc.deadline == '0)
            || !admit_jobs_decision.release_known) ? '0 :
            admit_jobs_decision.release_time + CYCLE_W'(admit_jobs_decision.desc.deadline);
        wr_q <= wr_q + 1'b1;
      end
      if (rec_done) rd_q <= rd_q + 1'b1;
    end
  end

  always_comb begin
    valid_count = '0;
    for (int s = 0; s < JOB_SLOTS; s++) valid_count = valid_count + COUNT_W'(entry_valid[s]);
  end

  // Every decided job holds a slot until its record ends, none is lost or duplicated
  a_live :
  assert property (@(posedge clk) disable iff (!rst_n) live == valid_count)
  else $error("%m: %0d jobs without a record, %0d slots held", live, valid_count);

  // A record only for the oldest decision, with its own tag, ring, release and deadline
  a_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_accept |-> (live != '0) && (rec.tag == head.tag) && (cmd_dma_rec_req.ring == head.ring)
                   && (rec.ring == head.ring) && (rec.release_time == head.release_time)
                   && (rec.deadline_time == head.deadline_time))
  else
    $error(
        "%m: record of tag %0h with release %0d and deadline %0d, expected tag %0h with %0d and %0d",
        rec.tag,
        rec.release_time,
        rec.deadline_time,
        head.tag,
        head.release_time,
        head.deadline_time
    );

  // A record is sent once and ends before the next one is sent
  logic outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) outstanding_q <= 1'b0;
    else if (rec_accept) outstanding_q <= 1'b1;
    else if (rec_done) outstanding_q <= 1'b0;
  end

  a_record_once :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_dma_rec_req_valid |-> !outstanding_q)
  else $error("%m: a record sent before the previous one ended");

  a_record_end :
  assert property (@(posedge clk) disable iff (!rst_n) rec_done |-> outstanding_q)
  else $error("%m: a record ended that was not sent");

  a_record_stable :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q && !rec_done |=> $stable(
      rec_held
  ))
  else $error("%m: record changed before its response");

  // Deadline flag exactly when the results were late
  a_deadline_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_accept |-> rec.flags[FLAG_DEADLINE_MISS] == ((rec.outcome == OUTCOME_OK)
                   && (rec.deadline_time != '0) && (rec.wb_time > rec.deadline_time)))
  else
    $error(
        "%m: deadline flag %0b, wb_time %0d, deadline_time %0d",
        rec.flags[FLAG_DEADLINE_MISS],
        rec.wb_time,
        rec.deadline_time
    );

  // The miss counter counts a flagged record once, when it ends
  a_deadline_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    jobs_cnt_deadline_inc == (rec_done && rec_held.flags[FLAG_DEADLINE_MISS]))
  else $error("%m: deadline count %0b with record end %0b", jobs_cnt_deadline_inc, rec_done);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind msv_cmd_jobs msv_cmd_order_chk u_msv_cmd_order_chk (
    .clk(clk),
    .rst_n(rst_n),
    .admit_jobs_valid(admit_jobs_valid),
    .admit_jobs_decision(admit_jobs_decision),
    .cmd_dma_rec_req(cmd_dma_rec_req),
    .cmd_dma_rec_req_valid(cmd_dma_rec_req_valid),
    .dma_cmd_rec_req_ready(dma_cmd_rec_req_ready),
    .rec_done(rec_done),
    .rec_held(rec_req_q.record),
    .jobs_cnt_deadline_inc(jobs_cnt_deadline_inc),
    .entry_valid(valid_q)
);
