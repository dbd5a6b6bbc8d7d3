// Block geometry and operator-request decode of one solver lane, a cycle ahead
//
// Both depend only on the sequencer state and on the lane's split position,
// which is settled long before its first use, so we form them from the
// sequencer's next state and register them. The lane's path from a flop to its
// operators is then the request select alone.
module msv_dcsec_decode
  import msv_pkg::*;
  import msv_dc_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic           [KIDX_W-1:0] lane,
    input  dc_ahead_t                   ahead,
    input  logic           [ POS_W-1:0] split,
    output logic           [STEP_W-1:0] block,
    output logic           [   K_W-1:0] base,
    output logic           [ POS_W-1:0] offset,
    output logic           [   K_W-1:0] size,
    output logic                        active,
    output dc_sec_decode_t              decode
);

  logic [STEP_W-1:0] next_block;
  logic [K_W-1:0] next_base;
  logic [POS_W-1:0] next_offset;
  logic [K_W-1:0] next_size;
  logic next_active;
  logic [K_W-1:0] half;
  logic merged;

  dc_sec_decode_t next_decode;
  dc_sec_decode_t decode_q;

  msv_dc_geom_ahead u_geom (
      .clk        (clk),
      .rst_n      (rst_n),
      .lane       (lane),
      .level      (ahead.level),
      .k          (ahead.k),
      .next_block (next_block),
      .next_base  (next_base),
      .next_offset(next_offset),
      .next_size  (next_size),
      .next_active(next_active),
      .block      (block),
      .base       (base),
      .offset     (offset),
      .size       (size),
      .half       (half),
      .merged     (merged),
      .active     (active)
  );

  logic unused_geom;
  assign unused_geom = ^{
    next_base[K_W-1:KIDX_W], next_offset, next_active, half, merged, ahead.sub, ahead.tree
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_q <= '0;
    end else begin
      decode_q <= next_decode;
    end
  end

  assign decode = decode_q;

  function automatic logic [KIDX_W-1:0] next_index(input logic [KIDX_W-1:0] j);
    return KIDX_W'(next_base) | j;
  endfunction

  // Request decode of the next cycle. The lane writes split in origin step 0 and
  // reads it from evaluation step 14 on, so the compares with it see the final value.
  always_comb begin
    logic [STEP_W-1:0] step;
    logic [STEP_W-1:0] block_next;
    logic [STEP_W-1:0] eval_next;
    logic defl;
    logic origin;
    logic iter;
    step = ahead.step;
    block_next = next_block;
    defl = ahead.phase == PH_DEFL;
    origin = ahead.phase == PH_ORIGIN;
    iter = ahead.phase == PH_ITER;
    eval_next = origin ? step - STEP_W'(4) : step;
    next_decode = '0;

    next_decode.defl_first = defl && (step == STEP_W'(0));
    next_decode.defl_second = defl && (step == STEP_W'(2));
    next_decode.defl_sum = defl && (step >= STEP_W'(5)) && (step < block_next + STEP_W'(5));
    next_decode.defl_sum_start = step - STEP_W'(5) < STEP_W'(2);
    next_decode.defl_sum_in = step - STEP_W'(5) < STEP_W'(next_size);
    next_decode.defl_fold = defl && (step == block_next + STEP_W'(6));
    next_decode.defl_slack = defl && (step == block_next + STEP_W'(8));
    next_decode.defl_index = next_index(KIDX_W'(step - STEP_W'(5)));

    next_decode.origin_first = origin && (step == STEP_W'(0));
    next_decode.origin_second = origin && (step == STEP_W'(2));
    next_decode.origin_pick = origin && (step == block_next + STEP_W'(25));
    next_decode.origin_half = origin && (step == block_next + STEP_W'(27));

    // Evaluation window
    next_decode.eval_on = (origin && (step >= STEP_W'(4))) || iter;
    next_decode.eval_origin = origin && (step >= STEP_W'(4));
    next_decode.eval_diff = eval_next < block_next;
    next_decode.eval_shift = (eval_next >= STEP_W'(2)) && (eval_next < block_next + STEP_W'(2));
    next_decode.eval_recip = (eval_next >= STEP_W'(4)) && (eval_next < block_next + STEP_W'(4));
    next_decode.eval_weight = (eval_next >= STEP_W'(12)) && (eval_next < block_next + STEP_W'(12));
    next_decode.eval_psi = (eval_next >= STEP_W'(14)) && (eval_next < block_next + STEP_W'(14));
    next_decode.eval_psi_start = eval_next - STEP_W'(14) < STEP_W'(2);
    next_decode.eval_psi_low = eval_next - STEP_W'(14) <= STEP_W'(split);
    next_decode.eval_dpsi = (eval_next >= STEP_W'(16)) && (eval_next < block_next + STEP_W'(16));
    next_decode.eval_dpsi_start = eval_next - STEP_W'(16) < STEP_W'(2);
    next_decode.eval_dpsi_low = eval_next - STEP_W'(16) <= STEP_W'(split);
    next_decode.eval_even = eval_next == block_next + STEP_W'(15);
    next_decode.eval_odd = eval_next == block_next + STEP_W'(17);
    next_decode.eval_one = eval_next == block_next + STEP_W'(19);
    next_decode.eval_index = next_index(KIDX_W'(eval_next));
    next_decode.weight_index = next_index(KIDX_W'(eval_next - STEP_W'(12)));
    next_decode.psi_index = next_index(KIDX_W'(eval_next - STEP_W'(14)));
    next_decode.dpsi_index = next_index(KIDX_W'(eval_next - STEP_W'(16)));

    // Middle-way step
    next_decode.iter_sum = iter && (step == block_next + STEP_W'(4));
    next_decode.iter_prod = iter && (step == block_next + STEP_W'(12));
    next_decode.iter_four = iter && (step == block_next + STEP_W'(14));
    next_decode.iter_deltas = iter && (step == block_next + STEP_W'(19));
    next_decode.iter_f = iter && (step == block_next + STEP_W'(21));
    next_decode.iter_quad = iter && (step == block_next + STEP_W'(22));
    next_decode.iter_c = iter && (step == block_next + STEP_W'(23));
    next_decode.iter_bc = iter && (step == block_next + STEP_W'(25));
    next_decode.iter_two = iter && (step == block_next + STEP_W'(26));
    next_decode.iter_disc = iter && (step == block_next + STEP_W'(27));
    next_decode.iter_sqrt = iter && (step == block_next + STEP_W'(29));
    next_decode.iter_root = iter && (step == block_next + STEP_W'(37));
    next_decode.iter_div = iter && (step == block_next + STEP_W'(39));
    next_decode.iter_step = iter && (step == block_next + STEP_W'(47));
  end

endmodule
