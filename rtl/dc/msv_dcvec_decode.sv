// Block geometry and operator-request decode of one merge lane, a cycle ahead
//
// Both depend only on the sequencer state, so we form them from its next state
// and register them. The lane's path from a flop to its operators is then the
// request select alone.
module msv_dcvec_decode
  import msv_pkg::*;
  import msv_dc_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic           [KIDX_W-1:0] lane,
    input  dc_ahead_t                   ahead,
    output logic           [STEP_W-1:0] block,
    output logic           [   K_W-1:0] base,
    output logic           [ POS_W-1:0] offset,
    output logic           [   K_W-1:0] size,
    output logic           [   K_W-1:0] half,
    output logic                        merged,
    output logic                        active,
    output dc_vec_decode_t              decode
);

  logic [STEP_W-1:0] next_block;
  logic [K_W-1:0] next_base;
  logic [POS_W-1:0] next_offset;
  logic [K_W-1:0] next_size;
  logic next_active;

  logic [K_MAX-1:0] next_pair_left;
  logic [K_MAX-1:0] next_pair_right;

  dc_vec_decode_t next_decode;
  dc_vec_decode_t decode_q;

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

  // Request decode of the next cycle
  always_comb begin
    logic [STEP_W-1:0] step;
    logic [STEP_W-1:0] block_next;
    logic defl;
    logic zhat;
    logic vec;
    step = ahead.step;
    block_next = next_block;
    defl = (ahead.phase == PH_DEFL) && (ahead.tree < ahead.level);
    zhat = ahead.phase == PH_ZHAT;
    vec = ahead.phase == PH_VEC;
    next_decode = '0;

    next_decode.load_diff = (ahead.phase == PH_LOAD) && (step == STEP_W'(ahead.k));
    next_decode.load_tear = (ahead.phase == PH_LOAD) && (step == STEP_W'(ahead.k) + STEP_W'(2));
    next_decode.tol_first = (ahead.phase == PH_TOL) && (step == STEP_W'(0));
    next_decode.tol_second = (ahead.phase == PH_TOL) && (step == STEP_W'(2));

    // Close-pole tree
    next_decode.defl_pair = defl && (ahead.sub == STEP_W'(0));
    next_decode.defl_square = defl && (ahead.sub == STEP_W'(2));
    next_decode.defl_root = defl && (ahead.sub == STEP_W'(4));
    next_decode.defl_scale = defl && (ahead.sub == STEP_W'(12));
    next_decode.defl_move = defl && (ahead.sub == STEP_W'(14));

    next_decode.origin_first = (ahead.phase == PH_ORIGIN) && (step == STEP_W'(0));
    next_decode.origin_cs = (ahead.phase == PH_ORIGIN) && (step == STEP_W'(8));

    // Rank-one vector
    next_decode.zhat_diff = zhat && (step < block_next);
    next_decode.zhat_shift = zhat && (step >= STEP_W'(2)) && (step < block_next + STEP_W'(2));
    next_decode.zhat_recip = zhat && (step >= STEP_W'(4)) && (step < block_next + STEP_W'(4));
    next_decode.zhat_self = step - STEP_W'(4) == STEP_W'(next_offset);
    next_decode.zhat_prod = zhat && (step >= STEP_W'(12)) && (step < block_next + STEP_W'(12));
    next_decode.zhat_prod_start = step - STEP_W'(12) < STEP_W'(2);
    next_decode.zhat_fold = zhat && (step == block_next + STEP_W'(13));
    next_decode.zhat_ratio = zhat && (step == block_next + STEP_W'(15));
    next_decode.zhat_sqrt = zhat && (step == block_next + STEP_W'(23));

    // Eigenvectors
    next_decode.vec_sum = vec && (step == STEP_W'(0));
    next_decode.vec_diff = vec && (step < block_next);
    next_decode.vec_shift = vec && (step >= STEP_W'(2)) && (step < block_next + STEP_W'(2));
    next_decode.vec_quot = vec && (step >= STEP_W'(4)) && (step < block_next + STEP_W'(4));
    next_decode.vec_square = vec && (step >= STEP_W'(12)) && (step < block_next + STEP_W'(12));
    next_decode.vec_norm = vec && (step >= STEP_W'(14)) && (step < block_next + STEP_W'(14));
    next_decode.vec_norm_start = step - STEP_W'(14) < STEP_W'(2);
    next_decode.vec_fold = vec && (step == block_next + STEP_W'(15));
    next_decode.vec_sqrt = vec && (step == block_next + STEP_W'(17));
    next_decode.vec_inv = vec && (step == block_next + STEP_W'(25));
    next_decode.vec_scale = vec && (step >= block_next + STEP_W'(34)) &&
        (step < (block_next << 1) + STEP_W'(34));

    next_decode.undo = ahead.phase == PH_UNDO;
    next_decode.mmul = ahead.phase == PH_MMUL;

    // Bus positions of the streamed steps
    next_decode.step_index = next_index(KIDX_W'(step));
    next_decode.shift_index = next_index(KIDX_W'(step - STEP_W'(2)));
    next_decode.quot_index = next_index(KIDX_W'(step - STEP_W'(4)));
    next_decode.square_index = next_index(KIDX_W'(step - STEP_W'(12)));
    next_decode.norm_index = next_index(KIDX_W'(step - STEP_W'(14)));

    // Q reads whose word is taken: in the merge multiply the steps whose column is
    // this lane's position in its child, in the result write the lanes of the job
    next_decode.mm_own_col = next_active &&
        (POS_W'(step & ((block_next >> 1) - STEP_W'(1))) ==
         POS_W'(STEP_W'(next_offset) & ((block_next >> 1) - STEP_W'(1))));
    next_decode.out_lane = K_W'(lane) < ahead.k;

    next_decode.pair_left = next_pair_left;
    next_decode.pair_right = next_pair_right;
  end

  // Lanes of the two halves of this position's tree group, in bus order, which the
  // close-pole pair select masks with the live flags
  always_comb begin
    logic [K_W-1:0] group;
    logic [K_W-1:0] group_base;
    logic [K_W-1:0] half_start;
    logic [K_W-1:0] position;
    group = K_W'(2) << ahead.tree;
    group_base = K_W'(next_offset) & ~(group - K_W'(1));
    half_start = group_base + (group >> 1);
    for (int source = 0; source < K_MAX; source++) begin
      position = K_W'(source) - next_base;
      next_pair_left[source] = (K_W'(source) >= next_base) && (position >= group_base) &&
          (position < half_start) && (position < next_size);
      next_pair_right[source] = (K_W'(source) >= next_base) && (position >= half_start) &&
          (position < group_base + group) && (position < next_size);
    end
  end

endmodule
