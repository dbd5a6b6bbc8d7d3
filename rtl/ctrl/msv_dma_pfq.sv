// Channel prefetch queue and row issuer.
// Prefetches are queued in request order, and the issuer walks the rows of the oldest one,
// offering one read burst per row (two where the row crosses a 4 KB page) to the read
// scheduler. Each entry counts its bursts in flight, and the oldest entry answers once it
// has finished issuing and every burst has returned, so responses leave in request order.
module msv_dma_pfq
  import msv_pkg::*;
  import msv_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Requests from msv_cmd
    input  msv_pf_req_t              cmd_dma_pf_req,
    input  logic                     cmd_dma_pf_req_valid,
    output logic                     dma_cmd_pf_req_ready,
    input  logic                     cmd_dma_pf_cancel_valid,
    input  logic        [SLOT_W-1:0] cmd_dma_pf_cancel_slot,
    output msv_pf_rsp_t              dma_cmd_pf_rsp,
    output logic                     dma_cmd_pf_rsp_valid,

    // Burst offered to the read scheduler
    output logic                        pfq_rd_valid,
    output logic           [ADDR_W-1:0] pfq_rd_addr,
    output logic           [       7:0] pfq_rd_len,
    output msv_dma_rinfo_t              pfq_rd_info,
    input  logic                        rd_pfq_grant,

    // Bursts returned
    input logic                rd_pfq_done_valid,
    input logic [PF_IDX_W-1:0] rd_pfq_done_entry,
    input logic                rd_pfq_done_error
);

  localparam int unsigned PTR_W = PF_IDX_W + 1;
  localparam int unsigned GRANULE_SHIFT = $clog2(GRANULE_ROWS);
  // K rounded up to whole beats, wider than K_W below K_MAX 8
  localparam int unsigned ROUND_W = $clog2(K_MAX + SAMPLES_PER_BEAT);

  // Queue entries
  logic                            entry_valid       [PF_ENTRIES];
  logic                            entry_cancelled   [PF_ENTRIES];
  logic                            entry_error       [PF_ENTRIES];
  logic        [OUTSTANDING_W-1:0] entry_inflight    [PF_ENTRIES];
  msv_pf_req_t                     entry_req         [PF_ENTRIES];

  logic        [        PTR_W-1:0] wr_ptr;
  logic        [        PTR_W-1:0] issue_ptr;
  logic        [        PTR_W-1:0] rsp_ptr;

  logic                            intake_on;
  logic                            push;
  logic        [     PF_IDX_W-1:0] wr_idx;
  logic        [     PF_IDX_W-1:0] issue_idx;
  logic        [     PF_IDX_W-1:0] rsp_idx;

  // Issuer state
  logic                            issue_loaded;
  logic        [          M_W-1:0] issue_row;
  logic        [       ADDR_W-1:0] issue_row_addr;
  logic                            issue_second_half;
  logic        [  ROW_BEATS_W-1:0] issue_first_beats;
  logic        [  ROW_BEATS_W-1:0] issue_row_beats;

  logic                            issue_pending;
  logic                            issue_cancel_now;
  logic                            issue_stop;
  logic        [ PAGE_BEATS_W-1:0] beats_to_page;
  logic                            row_splits;
  logic        [  ROW_BEATS_W-1:0] burst_beats;
  logic                            burst_ends_row;
  logic                            last_row;
  logic                            rsp_fire;

  assign wr_idx = wr_ptr[PF_IDX_W-1:0];
  assign issue_idx = issue_ptr[PF_IDX_W-1:0];
  assign rsp_idx = rsp_ptr[PF_IDX_W-1:0];

  // Intake closed in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_on <= 1'b0;
    end else begin
      intake_on <= 1'b1;
    end
  end

  // Request intake
  assign dma_cmd_pf_req_ready = intake_on && (wr_ptr ^ rsp_ptr) != {1'b1, {PF_IDX_W{1'b0}}};
  assign push = cmd_dma_pf_req_valid && dma_cmd_pf_req_ready;

  // Current burst of the issuer
  assign issue_pending = issue_ptr != wr_ptr;
  assign issue_cancel_now = cmd_dma_pf_cancel_valid &&
      (cmd_dma_pf_cancel_slot == entry_req[issue_idx].slot);
  assign issue_stop = entry_cancelled[issue_idx] || issue_cancel_now;
  assign beats_to_page = PAGE_BEATS_W'(PAGE_BEATS) -
      PAGE_BEATS_W'(issue_row_addr[PAGE_SHIFT-1:BEAT_SHIFT]);
  assign row_splits = PAGE_BEATS_W'(issue_row_beats) > beats_to_page;
  assign last_row = (issue_row + M_W'(1)) == entry_req[issue_idx].m;

  always_comb begin
    if (issue_second_half) begin
      burst_beats = issue_row_beats - issue_first_beats;
      pfq_rd_addr = {
        issue_row_addr[ADDR_W-1:PAGE_SHIFT] + (ADDR_W - PAGE_SHIFT)'(1), PAGE_SHIFT'(0)
      };
      burst_ends_row = 1'b1;
    end else begin
      burst_beats = row_splits ? ROW_BEATS_W'(beats_to_page) : issue_row_beats;
      pfq_rd_addr = issue_row_addr;
      burst_ends_row = !row_splits;
    end
  end

  assign pfq_rd_valid = issue_loaded && !issue_stop;
  assign pfq_rd_len = 8'(burst_beats - ROW_BEATS_W'(1));
  assign pfq_rd_info.ring = entry_req[issue_idx].ring;
  assign pfq_rd_info.entry = issue_idx;
  assign pfq_rd_info.row = CHBUF_ROW_W'((CHBUF_ROW_W'(entry_req[issue_idx].granule) << GRANULE_SHIFT)
      + CHBUF_ROW_W'(issue_row));
  assign pfq_rd_info.part = issue_second_half ? ROW_PART_W'(issue_first_beats) : '0;

  // Issuer walk over rows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_loaded      <= 1'b0;
      issue_ptr         <= '0;
      issue_row         <= '0;
      issue_row_addr    <= '0;
      issue_second_half <= 1'b0;
      issue_first_beats <= '0;
      issue_row_beats   <= '0;
    end else if (!issue_loaded) begin
      if (issue_pending) begin
        issue_loaded <= 1'b1;
        issue_row <= '0;
        issue_row_addr <= entry_req[issue_idx].in_addr;
        issue_second_half <= 1'b0;
        issue_row_beats <= ROW_BEATS_W'((ROUND_W'(entry_req[issue_idx].k) + ROUND_W'(
            SAMPLES_PER_BEAT - 1
        )) >> $clog2(
            SAMPLES_PER_BEAT
        ));
      end
    end else if (issue_stop || (rd_pfq_grant && burst_ends_row && last_row)) begin
      issue_loaded <= 1'b0;
      issue_ptr    <= issue_ptr + PTR_W'(1);
    end else if (rd_pfq_grant) begin
      if (burst_ends_row) begin
        issue_row         <= issue_row + M_W'(1);
        issue_row_addr    <= issue_row_addr + ADDR_W'(entry_req[issue_idx].in_stride);
        issue_second_half <= 1'b0;
      end else begin
        issue_second_half <= 1'b1;
        issue_first_beats <= burst_beats;
      end
    end
  end

  // Queue pointers and responses
  assign rsp_fire = (rsp_ptr != issue_ptr) && (entry_inflight[rsp_idx] == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rsp_ptr <= '0;
      dma_cmd_pf_rsp_valid <= 1'b0;
    end else begin
      if (push) wr_ptr <= wr_ptr + PTR_W'(1);
      if (rsp_fire) rsp_ptr <= rsp_ptr + PTR_W'(1);
      dma_cmd_pf_rsp_valid <= rsp_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_fire) begin
      dma_cmd_pf_rsp.slot      <= entry_req[rsp_idx].slot;
      dma_cmd_pf_rsp.bus_error <= entry_error[rsp_idx];
      dma_cmd_pf_rsp.cancelled <= entry_cancelled[rsp_idx];
    end
  end

  // Entry state
  for (genvar e = 0; e < PF_ENTRIES; e++) begin : g_entry
    logic issued_here;
    logic done_here;

    assign issued_here = rd_pfq_grant && (issue_idx == e[PF_IDX_W-1:0]);
    assign done_here   = rd_pfq_done_valid && (rd_pfq_done_entry == e[PF_IDX_W-1:0]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_valid[e]     <= 1'b0;
        entry_cancelled[e] <= 1'b0;
        entry_error[e]     <= 1'b0;
        entry_inflight[e]  <= '0;
      end else if (push && (wr_idx == e[PF_IDX_W-1:0])) begin
        entry_valid[e]     <= 1'b1;
        entry_cancelled[e] <= 1'b0;
        entry_error[e]     <= 1'b0;
        entry_inflight[e]  <= '0;
      end else begin
        if (rsp_fire && (rsp_idx == e[PF_IDX_W-1:0])) begin
          entry_valid[e] <= 1'b0;
        end else if (entry_valid[e] && cmd_dma_pf_cancel_valid &&
                     (cmd_dma_pf_cancel_slot == entry_req[e].slot)) begin
          entry_cancelled[e] <= 1'b1;
        end
        if (done_here && rd_pfq_done_error) entry_error[e] <= 1'b1;
        if (issued_here != done_here) begin
          entry_inflight[e] <= issued_here ? entry_inflight[e] + OUTSTANDING_W'(1)
                                           : entry_inflight[e] - OUTSTANDING_W'(1);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (push && (wr_idx == e[PF_IDX_W-1:0])) entry_req[e] <= cmd_dma_pf_req;
    end
  end

endmodule
