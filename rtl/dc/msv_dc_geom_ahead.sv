// Block geometry of one lane, formed from the level and k of the next cycle and registered
module msv_dc_geom_ahead
  import msv_pkg::*;
  import msv_dc_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic [ KIDX_W-1:0] lane,
    input  logic [LEVEL_W-1:0] level,
    input  logic [    K_W-1:0] k,
    output logic [ STEP_W-1:0] next_block,
    output logic [    K_W-1:0] next_base,
    output logic [  POS_W-1:0] next_offset,
    output logic [    K_W-1:0] next_size,
    output logic               next_active,
    output logic [ STEP_W-1:0] block,
    output logic [    K_W-1:0] base,
    output logic [  POS_W-1:0] offset,
    output logic [    K_W-1:0] size,
    output logic [    K_W-1:0] half,
    output logic               merged,
    output logic               active
);

  logic [K_W-1:0] next_half;
  logic next_merged;

  logic [STEP_W-1:0] block_q;
  logic [K_W-1:0] base_q;
  logic [POS_W-1:0] offset_q;
  logic [K_W-1:0] size_q;
  logic [K_W-1:0] half_q;
  logic merged_q;
  logic active_q;

  msv_dc_geom u_geom (
      .lane  (lane),
      .level (level),
      .k     (k),
      .base  (next_base),
      .offset(next_offset),
      .size  (next_size),
      .half  (next_half),
      .merged(next_merged),
      .active(next_active)
  );

  assign next_block = STEP_W'(1) << level;

  // The reset values are the geometry of level 0 and k 0, which the sequencer holds in
  // reset, except base, which would be the lane index there and resets to 0. The first
  // clock after reset loads it, and nothing reads it while the sequencer is idle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_q  <= STEP_W'(1);
      base_q   <= '0;
      offset_q <= '0;
      size_q   <= '0;
      half_q   <= '0;
      merged_q <= 1'b0;
      active_q <= 1'b0;
    end else begin
      block_q  <= next_block;
      base_q   <= next_base;
      offset_q <= next_offset;
      size_q   <= next_size;
      half_q   <= next_half;
      merged_q <= next_merged;
      active_q <= next_active;
    end
  end

  assign block  = block_q;
  assign base   = base_q;
  assign offset = offset_q;
  assign size   = size_q;
  assign half   = half_q;
  assign merged = merged_q;
  assign active = active_q;

endmodule
