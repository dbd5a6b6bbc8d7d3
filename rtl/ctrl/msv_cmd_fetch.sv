// Descriptor fetch into one head register per ring, and the ring head pointers.
// A ring fetches only after it has reserved a job slot and a completion ring place, and
// the lowest enabled ring that can fetch goes first. Slot-relative releases are resolved
// and latched in the head register when their slot begins, so a later strobe cannot move them.
module msv_cmd_fetch
  import msv_pkg::*;
  import msv_ctrl_pkg::*;
(
    // Struct ports are shared, and this module reads only some of their fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                         clk,
    input  logic                         rst_n,
    input  msv_regs_cfg_t                regs_cmd_cfg,
    input  logic           [CYCLE_W-1:0] timebase,
    input  logic                         time_jump,
    input  logic           [CYCLE_W-1:0] time_jump_size,
    input  logic           [        7:0] time_slot_low,
    input  logic           [CYCLE_W-1:0] time_slot_time,
    output msv_desc_req_t                cmd_dma_desc_req,
    output logic                         cmd_dma_desc_req_valid,
    input  logic                         dma_cmd_desc_req_ready,
    input  msv_desc_rsp_t                dma_cmd_desc_rsp,
    input  logic                         dma_cmd_desc_rsp_valid,
    input  logic                         admit_fetch_take,
    input  logic           [ RING_W-1:0] admit_fetch_take_ring,
    input  logic                         jobs_fetch_rec_done,
    input  logic           [ RING_W-1:0] jobs_fetch_rec_ring,
    output msv_head_t      [  RINGS-1:0] fetch_admit_head,
    output logic           [  RINGS-1:0] fetch_admit_refilling,
    output msv_ring_stat_t [  RINGS-1:0] fetch_ring_stat,
    output logic                         fetch_idle,
    output logic                         fetch_halt_event
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef enum logic [1:0] {
    HEAD_EMPTY,
    HEAD_FETCH,
    HEAD_FULL
  } head_state_e;

  localparam int unsigned SLOT_COUNT_W = 4;
  localparam int unsigned ROOM_W = RING_IDX_W + 2;
  localparam int unsigned SLOT_DIST_W = 8;

  head_state_e [RINGS-1:0] head_state_q;
  msv_desc_t [RINGS-1:0] head_desc_q;
  logic [RINGS-1:0] head_known_q;
  logic [RINGS-1:0] head_past_q;
  logic [RINGS-1:0] head_eligible_q;
  logic [RINGS-1:0] head_changed_q;
  logic [RINGS-1:0] head_stale_q;
  logic [RINGS-1:0][CYCLE_W-1:0] head_release_q;
  logic [CYCLE_W-1:0] horizon_q;

  logic [RINGS-1:0][RING_IDX_W-1:0] dring_head_q;
  logic [RINGS-1:0][RING_IDX_W-1:0] cring_head_q;
  logic [RINGS-1:0] phase_q;
  logic [RINGS-1:0] halted_q;
  logic [RINGS-1:0][3:0] error_q;
  logic [RINGS-1:0][RING_IDX_W:0] pending_q;
  logic [SLOT_COUNT_W-1:0] taken_q;

  logic req_valid_q;
  msv_desc_req_t req_q;

  logic [RINGS-1:0] want;
  logic [RINGS-1:0] grant;
  logic rsp_ok;
  logic rsp_fail;
  logic rsp_drop;
  logic rsp_malformed;
  logic [RING_W-1:0] rsp_ring;
  logic credit_return;

  // Room in each completion ring, counting unread records and records still owed
  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      msv_ring_cfg_t cfg;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [ROOM_W-1:0] unread;
      logic [ROOM_W-1:0] needed;
      cfg = regs_cmd_cfg.ring[r];
      if (cring_head_q[r] >= cfg.cring_tail) begin
        unread = ROOM_W'(cring_head_q[r]) - ROOM_W'(cfg.cring_tail);
      end else begin
        unread = ROOM_W'(cring_head_q[r]) + ROOM_W'(cfg.cring_size) - ROOM_W'(cfg.cring_tail);
      end
      needed = unread + ROOM_W'(pending_q[r]) + ROOM_W'(2);
      want[r] = cfg.enable && !halted_q[r] && (head_state_q[r] == HEAD_EMPTY)
          && (cfg.dring_size >= RING_IDX_W'(2)) && (cfg.cring_size >= RING_IDX_W'(2))
          && (dring_head_q[r] != cfg.dring_tail) && (needed <= ROOM_W'(cfg.cring_size))
          && (taken_q < SLOT_COUNT_W'(JOB_SLOTS)) && !req_valid_q;
    end
  end

  // Lowest ring first
  always_comb begin
    grant = '0;
    for (int r = RINGS - 1; r >= 0; r--) begin
      if (want[r]) grant = RINGS'(1) << r;
    end
  end

  // Fetch request, held until accepted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_q <= '0;
    end else if (|grant) begin
      req_valid_q <= 1'b1;
      for (int r = 0; r < RINGS; r++) begin
        if (grant[r]) begin
          req_q.ring <= RING_W'(r);
          req_q.addr <= regs_cmd_cfg.ring[r].dring_base + CYCLE_W'({dring_head_q[r], 6'd0});
        end
      end
    end else if (req_valid_q && dma_cmd_desc_req_ready) begin
      req_valid_q <= 1'b0;
    end
  end

  assign cmd_dma_desc_req = req_q;
  assign cmd_dma_desc_req_valid = req_valid_q;

  // Descriptor response
  assign rsp_ring = dma_cmd_desc_rsp.ring;
  assign rsp_malformed = (dma_cmd_desc_rsp.desc.rsvd0 != '0) || (dma_cmd_desc_rsp.desc.rsvd1 != '0)
      || (dma_cmd_desc_rsp.desc.rsvd1b != '0);
  assign rsp_drop = dma_cmd_desc_rsp_valid
      && (!regs_cmd_cfg.ring[rsp_ring].enable || head_stale_q[rsp_ring]);
  assign rsp_fail = dma_cmd_desc_rsp_valid && !rsp_drop
      && (dma_cmd_desc_rsp.bus_error || rsp_malformed);
  assign rsp_ok = dma_cmd_desc_rsp_valid && !rsp_drop && !rsp_fail;
  assign credit_return = rsp_drop || rsp_fail;

  assign fetch_halt_event = rsp_fail;

  // Job slots taken, from fetch to the record response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else begin
      taken_q <= taken_q + SLOT_COUNT_W'(|grant) - SLOT_COUNT_W'(credit_return)
          - SLOT_COUNT_W'(jobs_fetch_rec_done);
    end
  end

  assign fetch_idle = (taken_q == '0);

  // Ring pointers, halts and owed records
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dring_head_q <= '0;
      cring_head_q <= '0;
      phase_q <= '0;
      halted_q <= '0;
      error_q <= '0;
      pending_q <= '0;
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        /* verilator lint_off UNUSEDSIGNAL */
        msv_ring_cfg_t cfg;
        /* verilator lint_on UNUSEDSIGNAL */
        logic rec_here;
        logic rsp_here;
        cfg = regs_cmd_cfg.ring[r];
        rec_here = jobs_fetch_rec_done && (jobs_fetch_rec_ring == RING_W'(r));
        rsp_here = (rsp_ring == RING_W'(r));

        if (cfg.enable_set) begin
          halted_q[r] <= 1'b0;
          error_q[r]  <= RING_ERR_NONE;
          phase_q[r]  <= 1'b1;
        end else if (rsp_fail && rsp_here) begin
          halted_q[r] <= 1'b1;
          error_q[r]  <= dma_cmd_desc_rsp.bus_error ? RING_ERR_DESC_BUS : RING_ERR_MALFORMED;
        end

        if (cfg.dring_head_we) begin
          dring_head_q[r] <= cfg.head_wdata;
        end else if (rsp_ok && rsp_here) begin
          dring_head_q[r] <= (dring_head_q[r] + 1'b1 == cfg.dring_size) ? '0 :
              dring_head_q[r] + 1'b1;
        end

        // Phase flips when the record at the last entry has been written
        if (cfg.cring_head_we) begin
          cring_head_q[r] <= cfg.head_wdata;
        end else if (rec_here) begin
          if (cring_head_q[r] + 1'b1 == cfg.cring_size) begin
            cring_head_q[r] <= '0;
            if (!cfg.enable_set) phase_q[r] <= !phase_q[r];
          end else begin
            cring_head_q[r] <= cring_head_q[r] + 1'b1;
          end
        end

        pending_q[r] <= pending_q[r] + (RING_IDX_W + 1)'(grant[r])
            - (RING_IDX_W + 1)'(credit_return && rsp_here) - (RING_IDX_W + 1)'(rec_here);
      end
    end
  end

  // Eligibility horizon, one cycle ahead so it matches the timebase when used
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      horizon_q <= '0;
    end else begin
      horizon_q <= timebase + CYCLE_W'(regs_cmd_cfg.admit_window) + 1'b1;
    end
  end

  // Head registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_state_q <= {RINGS{HEAD_EMPTY}};
      head_known_q <= '0;
      head_past_q <= '0;
      head_eligible_q <= '0;
      head_changed_q <= '0;
      head_stale_q <= '0;
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        logic [SLOT_DIST_W-1:0] distance;
        logic landing;
        logic slot_pending;
        distance = head_desc_q[r].slot_id - time_slot_low;
        landing = dma_cmd_desc_rsp_valid && (rsp_ring == RING_W'(r));
        slot_pending = head_desc_q[r].slot_rel && !head_known_q[r] && !head_past_q[r];
        unique case (head_state_q[r])
          HEAD_EMPTY: begin
            if (grant[r]) head_state_q[r] <= HEAD_FETCH;
          end
          HEAD_FETCH: begin
            if (landing) begin
              head_state_q[r] <= rsp_ok ? HEAD_FULL : HEAD_EMPTY;
              head_known_q[r] <= !dma_cmd_desc_rsp.desc.slot_rel;
              head_past_q[r]  <= 1'b0;
              head_stale_q[r] <= 1'b0;
            end else if (!regs_cmd_cfg.ring[r].enable || regs_cmd_cfg.ring[r].dring_head_we) begin
              // The read was issued for the old ring state, so it is dropped when it lands
              // even if ENABLE is set again by then
              head_stale_q[r] <= 1'b1;
            end
          end
          HEAD_FULL: begin
            if (admit_fetch_take && (admit_fetch_take_ring == RING_W'(r))) begin
              head_state_q[r] <= HEAD_EMPTY;
              head_known_q[r] <= 1'b0;
              head_past_q[r]  <= 1'b0;
            end else if (slot_pending) begin
              if (distance == '0) head_known_q[r] <= 1'b1;
              else if (distance[SLOT_DIST_W-1]) head_past_q[r] <= 1'b1;
            end
          end
          default: begin
            head_state_q[r] <= HEAD_EMPTY;
            head_stale_q[r] <= 1'b0;
          end
        endcase
        head_eligible_q[r] <= (head_state_q[r] == HEAD_FULL) && head_known_q[r] && cycle_ge(
            horizon_q, head_release_q[r]
        );
        head_changed_q[r] <= ((head_state_q[r] == HEAD_FETCH) && landing)
            || ((head_state_q[r] == HEAD_FULL) && slot_pending && (distance == '0));
      end
    end
  end

  // Head data, a slot-relative release follows every later timebase jump
  always_ff @(posedge clk) begin
    for (int r = 0; r < RINGS; r++) begin
      logic [CYCLE_W-1:0] correction;
      logic [SLOT_DIST_W-1:0] distance;
      correction = time_jump ? time_jump_size : '0;
      distance   = head_desc_q[r].slot_id - time_slot_low;
      if (dma_cmd_desc_rsp_valid && (rsp_ring == RING_W'(r)) && (head_state_q[r] == HEAD_FETCH)) begin
        head_desc_q[r] <= dma_cmd_desc_rsp.desc;
        head_release_q[r] <= dma_cmd_desc_rsp.desc.release_time;
      end else if ((head_state_q[r] == HEAD_FULL) && head_desc_q[r].slot_rel) begin
        if (head_known_q[r]) begin
          head_release_q[r] <= head_release_q[r] + correction;
        end else if (distance == '0) begin
          head_release_q[r] <= time_slot_time + head_desc_q[r].release_time + correction;
        end
      end
    end
  end

  // Outputs
  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      fetch_admit_head[r].valid = (head_state_q[r] == HEAD_FULL);
      fetch_admit_head[r].known = head_known_q[r];
      fetch_admit_head[r].past_slot = head_past_q[r];
      fetch_admit_head[r].eligible = head_eligible_q[r] && head_known_q[r]
          && (head_state_q[r] == HEAD_FULL);
      fetch_admit_head[r].release_time = head_release_q[r];
      fetch_admit_head[r].desc = head_desc_q[r];
      // A ring that wants to fetch counts as refilling, so nothing is selected in the gap
      // between the take of a head and the grant of the ring's next fetch. While any request
      // is pending, its own ring is already in HEAD_FETCH. A head that has just landed or just
      // become known holds selection for one more cycle, because its eligibility is registered
      // and would otherwise miss the selection it may win.
      fetch_admit_refilling[r] = (regs_cmd_cfg.ring[r].enable && (head_state_q[r] == HEAD_FETCH))
          || want[r] || head_changed_q[r];
      fetch_ring_stat[r].dring_head = dring_head_q[r];
      fetch_ring_stat[r].cring_head = cring_head_q[r];
      fetch_ring_stat[r].halted = halted_q[r];
      fetch_ring_stat[r].error = error_q[r];
      fetch_ring_stat[r].phase = phase_q[r];
    end
  end

endmodule
