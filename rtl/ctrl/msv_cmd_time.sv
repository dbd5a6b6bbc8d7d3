// Timebase continuity check, slot strobe tracking and the internal cycle counter.
// The internal counter only ever counts clocks, so admission reservations survive any
// step of the timebase. A discontinuity is a timebase that is not the previous one plus
// one, and its size is added to the slot time so slot-relative releases keep their offset.
module msv_cmd_time
  import msv_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic [CYCLE_W-1:0] timebase,
    input  logic               slot_strobe,
    output logic [CYCLE_W-1:0] time_now,
    output logic [CYCLE_W-1:0] time_offset,
    output logic               time_jump,
    output logic [CYCLE_W-1:0] time_jump_size,
    output logic [CYCLE_W-1:0] time_jump_old,
    output logic [CYCLE_W-1:0] time_jump_new,
    output logic [       31:0] time_slot_count,
    output logic [CYCLE_W-1:0] time_slot_time
);

  logic               checked_q;
  logic [CYCLE_W-1:0] expected_q;
  logic [CYCLE_W-1:0] now_q;
  logic [CYCLE_W-1:0] offset_q;
  logic [CYCLE_W-1:0] jump_old_q;
  logic [CYCLE_W-1:0] jump_new_q;
  logic [       31:0] slot_count_q;
  logic [CYCLE_W-1:0] slot_time_q;

  // Continuity check, skipped in the first cycle after reset
  assign time_jump = checked_q && (timebase != expected_q);
  assign time_jump_size = timebase - expected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checked_q <= 1'b0;
      expected_q <= '0;
      now_q <= '0;
      offset_q <= '0;
    end else begin
      checked_q <= 1'b1;
      expected_q <= timebase + 1'b1;
      now_q <= now_q + 1'b1;
      offset_q <= now_q - timebase;
    end
  end

  // Offset from the timebase to the internal counter, valid one cycle after a jump
  assign time_now = now_q;
  assign time_offset = offset_q;

  // Discontinuity capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jump_old_q <= '0;
      jump_new_q <= '0;
    end else if (time_jump) begin
      jump_old_q <= expected_q;
      jump_new_q <= timebase;
    end
  end

  assign time_jump_old = jump_old_q;
  assign time_jump_new = jump_new_q;

  // Slot strobes, a strobe in the jump cycle captures the new timebase uncorrected
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_count_q <= '0;
      slot_time_q  <= '0;
    end else if (slot_strobe) begin
      slot_count_q <= slot_count_q + 1'b1;
      slot_time_q  <= timebase;
    end else if (time_jump) begin
      slot_time_q <= slot_time_q + time_jump_size;
    end
  end

  assign time_slot_count = slot_count_q;
  assign time_slot_time  = slot_time_q;

endmodule
