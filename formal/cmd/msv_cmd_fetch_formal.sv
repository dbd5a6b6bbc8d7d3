// Formal harness of descriptor fetch: heads taken in ring order, job slot credits
module msv_cmd_fetch_formal
  import msv_pkg::*;
  import msv_ctrl_pkg::*;
(
    input logic                        clk,
    input msv_regs_cfg_t               regs_cmd_cfg,
    input logic          [CYCLE_W-1:0] timebase,
    input logic                        time_jump,
    input logic          [CYCLE_W-1:0] time_jump_size,
    input logic          [        7:0] time_slot_low,
    input logic          [CYCLE_W-1:0] time_slot_time,
    input logic                        dma_cmd_desc_req_ready,
    input msv_desc_rsp_t               dma_cmd_desc_rsp,
    input logic                        dma_cmd_desc_rsp_valid,
    input logic                        admit_fetch_take,
    input logic          [ RING_W-1:0] admit_fetch_take_ring,
    input logic                        jobs_fetch_rec_done,
    input logic          [ RING_W-1:0] jobs_fetch_rec_ring
);

  localparam int unsigned FIFO_DEPTH = 8;
  localparam int unsigned FIFO_W = 3;
  localparam int unsigned COUNT_W = 6;

  logic rst_n;
  logic init_q = 1'b1;
  msv_desc_req_t cmd_dma_desc_req;
  logic cmd_dma_desc_req_valid;
  msv_head_t [RINGS-1:0] fetch_admit_head;
  logic [RINGS-1:0] fetch_admit_refilling;
  msv_ring_stat_t [RINGS-1:0] fetch_ring_stat;
  logic fetch_idle;
  logic fetch_halt_event;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  msv_cmd_fetch u_fetch (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_cmd_cfg          (regs_cmd_cfg),
      .timebase              (timebase),
      .time_jump             (time_jump),
      .time_jump_size        (time_jump_size),
      .time_slot_low         (time_slot_low),
      .time_slot_time        (time_slot_time),
      .cmd_dma_desc_req      (cmd_dma_desc_req),
      .cmd_dma_desc_req_valid(cmd_dma_desc_req_valid),
      .dma_cmd_desc_req_ready(dma_cmd_desc_req_ready),
      .dma_cmd_desc_rsp      (dma_cmd_desc_rsp),
      .dma_cmd_desc_rsp_valid(dma_cmd_desc_rsp_valid),
      .admit_fetch_take      (admit_fetch_take),
      .admit_fetch_take_ring (admit_fetch_take_ring),
      .jobs_fetch_rec_done   (jobs_fetch_rec_done),
      .jobs_fetch_rec_ring   (jobs_fetch_rec_ring),
      .fetch_admit_head      (fetch_admit_head),
      .fetch_admit_refilling (fetch_admit_refilling),
      .fetch_ring_stat       (fetch_ring_stat),
      .fetch_idle            (fetch_idle),
      .fetch_halt_event      (fetch_halt_event)
  );

  // Descriptor responses in request order
  logic [FIFO_DEPTH-1:0][RING_W-1:0] desc_ring_q;
  logic [FIFO_W:0] desc_wr_q;
  logic [FIFO_W:0] desc_rd_q;
  logic desc_accept;
  logic desc_taken;
  logic [RING_W-1:0] rsp_ring;

  // Reads in flight per ring, from the request to the response, and whether ENABLE was low or
  // DRING_HEAD was written since the request
  logic [RINGS-1:0][FIFO_W:0] reads_q;
  logic [RINGS-1:0] reading;
  logic [RINGS-1:0] stale_q;

  // Taken descriptors per ring, and jobs held past the head register per ring
  logic [RINGS-1:0][31:0] taken_tag_q;
  logic [RINGS-1:0] taken_q;
  logic [RINGS-1:0][COUNT_W-1:0] held_q;
  logic [COUNT_W-1:0] held_total;
  logic [COUNT_W-1:0] head_count;

  assign desc_accept = cmd_dma_desc_req_valid && dma_cmd_desc_req_ready;
  assign rsp_ring = dma_cmd_desc_rsp.ring;
  assign desc_taken = dma_cmd_desc_rsp_valid && regs_cmd_cfg.ring[rsp_ring].enable
      && !stale_q[rsp_ring]
      && !dma_cmd_desc_rsp.bus_error && (dma_cmd_desc_rsp.desc.rsvd0 == '0)
      && (dma_cmd_desc_rsp.desc.rsvd1 == '0) && (dma_cmd_desc_rsp.desc.rsvd1b == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_wr_q <= '0;
      desc_rd_q <= '0;
      taken_q <= '0;
      held_q <= '0;
      reads_q <= '0;
      stale_q <= '0;
    end else begin
      if (desc_accept) begin
        desc_ring_q[desc_wr_q[FIFO_W-1:0]] <= cmd_dma_desc_req.ring;
        desc_wr_q <= desc_wr_q + 1'b1;
      end
      if (dma_cmd_desc_rsp_valid) desc_rd_q <= desc_rd_q + 1'b1;
      for (int r = 0; r < RINGS; r++) begin
        if (desc_taken && (rsp_ring == RING_W'(r))) begin
          taken_q[r] <= 1'b1;
          taken_tag_q[r] <= dma_cmd_desc_rsp.desc.tag;
        end else if (admit_fetch_take && (admit_fetch_take_ring == RING_W'(r))) begin
          taken_q[r] <= 1'b0;
        end
        reads_q[r] <= reads_q[r] + (FIFO_W + 1)'(desc_accept && (cmd_dma_desc_req.ring == RING_W'(r)))
            - (FIFO_W + 1)'(dma_cmd_desc_rsp_valid && (rsp_ring == RING_W'(r)));
        if (dma_cmd_desc_rsp_valid && (rsp_ring == RING_W'(r))) begin
          stale_q[r] <= 1'b0;
        end else if (reading[r] && (!regs_cmd_cfg.ring[r].enable
            || regs_cmd_cfg.ring[r].dring_head_we)) begin
          stale_q[r] <= 1'b1;
        end
        held_q[r] <= held_q[r] + COUNT_W'(admit_fetch_take && (admit_fetch_take_ring == RING_W'(r)))
            - COUNT_W'(jobs_fetch_rec_done && (jobs_fetch_rec_ring == RING_W'(r)));
      end
    end
  end

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      reading[r] = (cmd_dma_desc_req_valid && (cmd_dma_desc_req.ring == RING_W'(r)))
          || (reads_q[r] != '0);
    end
  end

  always_comb begin
    held_total = '0;
    head_count = '0;
    for (int r = 0; r < RINGS; r++) begin
      held_total = held_total + held_q[r];
      head_count = head_count + COUNT_W'(u_fetch.head_state_q[r] != 2'd0);
    end
  end

  always_comb begin
    if (!rst_n) begin
      assume (!dma_cmd_desc_rsp_valid && !admit_fetch_take && !jobs_fetch_rec_done);
    end
    if (dma_cmd_desc_rsp_valid) begin
      assume ((desc_rd_q != desc_wr_q) && (rsp_ring == desc_ring_q[desc_rd_q[FIFO_W-1:0]]));
    end
    assume (desc_wr_q - desc_rd_q <= (FIFO_W + 1)'(FIFO_DEPTH - 1));
    if (admit_fetch_take) assume (fetch_admit_head[admit_fetch_take_ring].valid);
    if (jobs_fetch_rec_done) assume (held_q[jobs_fetch_rec_ring] != '0);
    for (int r = 0; r < RINGS; r++) begin
      if (regs_cmd_cfg.ring[r].dring_head_we || regs_cmd_cfg.ring[r].cring_head_we) begin
        assume (!regs_cmd_cfg.ring[r].enable);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // A head register holds exactly the last descriptor taken for its ring, until its decision
      for (int r = 0; r < RINGS; r++) begin
        assert (fetch_admit_head[r].valid == taken_q[r]);
        if (admit_fetch_take && (admit_fetch_take_ring == RING_W'(r))) begin
          assert (fetch_admit_head[r].desc.tag == taken_tag_q[r]);
        end
      end
      // A stale read flag lives only while its ring's read is in flight
      for (int r = 0; r < RINGS; r++) begin
        if (u_fetch.head_stale_q[r]) assert (u_fetch.head_state_q[r] == 2'd1);
        assert ((u_fetch.head_state_q[r] == 2'd1) == reading[r]);
      end
      // Job slots cover every head and every job until its record, never more than eight
      assert (u_fetch.taken_q == head_count + held_total);
      assert (u_fetch.taken_q <= 4'(JOB_SLOTS));
      // Completion ring places cover every record owed
      for (int r = 0; r < RINGS; r++) begin
        assert (u_fetch.pending_q[r] == (RING_IDX_W + 1)'(u_fetch.head_state_q[r] != 2'd0)
            + (RING_IDX_W + 1)'(held_q[r]));
      end
    end
  end

  // Induction invariants. Each ring has at most one read, either as the pending request or
  // in the response queue, and the queue holds exactly the rings with a read in flight.
  logic [RINGS-1:0][FIFO_W:0] queued;

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      queued[r] = '0;
      for (int i = 0; i < FIFO_DEPTH; i++) begin
        if (((FIFO_W + 1)'(i) - desc_rd_q) % (FIFO_W + 1)'(FIFO_DEPTH)
            < (desc_wr_q - desc_rd_q)) begin
          if (desc_ring_q[i] == RING_W'(r)) queued[r] += (FIFO_W + 1)'(1);
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (desc_wr_q - desc_rd_q <= (FIFO_W + 1)'(RINGS));
      if (u_fetch.req_valid_q) assert (reads_q[u_fetch.req_q.ring] == '0);
      for (int r = 0; r < RINGS; r++) begin
        assert (u_fetch.head_state_q[r] <= 2'd2);
        assert (reads_q[r] <= (FIFO_W + 1)'(1));
        assert (queued[r] == reads_q[r]);
        assert (u_fetch.head_stale_q[r] == stale_q[r]);
        assert (held_q[r] <= COUNT_W'(JOB_SLOTS));
        if (taken_q[r]) assert (u_fetch.head_desc_q[r].tag == taken_tag_q[r]);
      end
    end
  end

  // A fetch granted on a job slot that a record has just returned
  logic slots_full_q;

  always_ff @(posedge clk) slots_full_q <= rst_n && (u_fetch.taken_q == 4'(JOB_SLOTS));

  always_comb begin
    if (rst_n) begin
      cover (slots_full_q && (u_fetch.grant != '0));
      cover (admit_fetch_take);
      cover (jobs_fetch_rec_done);
      cover (dma_cmd_desc_rsp_valid && regs_cmd_cfg.ring[rsp_ring].enable && stale_q[rsp_ring]);
    end
  end

endmodule
