// D&C stage types, constants and helpers
package msv_dc_pkg;
  import msv_pkg::*;

  localparam int unsigned LEVEL_W = 3;
  localparam int unsigned STEP_W = 12;
  localparam int unsigned POS_W = KIDX_W;

  // Copies of each merge lane's live flag, one per group of engine lanes
  localparam int unsigned LIVE_GROUP_LANES = 4;
  localparam int unsigned LIVE_GROUPS = (K_MAX + LIVE_GROUP_LANES - 1) / LIVE_GROUP_LANES;

  // Engine phases, in job order
  typedef enum logic [3:0] {
    PH_IDLE,
    PH_LOAD,
    PH_SORT,
    PH_TOL,
    PH_DEFL,
    PH_ORIGIN,
    PH_ITER,
    PH_ZHAT,
    PH_VEC,
    PH_UNDO,
    PH_MMUL,
    PH_OUT
  } dc_phase_e;

  // Sequencer state seen by the lanes
  typedef struct packed {
    dc_phase_e          phase;
    logic [STEP_W-1:0]  step;
    logic [STEP_W-1:0]  sub;
    logic [LEVEL_W-1:0] tree;
    logic [LEVEL_W-1:0] level;
    logic [K_W-1:0]     k;
    logic               last;
  } dc_ctrl_t;

  // Sequencer state of the next cycle, for lane control that is decoded a cycle early
  typedef struct packed {
    dc_phase_e          phase;
    logic [STEP_W-1:0]  step;
    logic [STEP_W-1:0]  sub;
    logic [LEVEL_W-1:0] tree;
    logic [LEVEL_W-1:0] level;
    logic [K_W-1:0]     k;
  } dc_ahead_t;

  // Request decode of one solver lane cycle, formed a cycle early
  typedef struct packed {
    logic              defl_first;
    logic              defl_second;
    logic              defl_sum;
    logic              defl_sum_start;
    logic              defl_sum_in;
    logic              defl_fold;
    logic              defl_slack;
    logic              origin_first;
    logic              origin_second;
    logic              origin_pick;
    logic              origin_half;
    logic              eval_on;
    logic              eval_origin;
    logic              eval_diff;
    logic              eval_shift;
    logic              eval_recip;
    logic              eval_weight;
    logic              eval_psi;
    logic              eval_psi_start;
    logic              eval_psi_low;
    logic              eval_dpsi;
    logic              eval_dpsi_start;
    logic              eval_dpsi_low;
    logic              eval_even;
    logic              eval_odd;
    logic              eval_one;
    logic              iter_sum;
    logic              iter_prod;
    logic              iter_four;
    logic              iter_deltas;
    logic              iter_f;
    logic              iter_quad;
    logic              iter_c;
    logic              iter_bc;
    logic              iter_two;
    logic              iter_disc;
    logic              iter_sqrt;
    logic              iter_root;
    logic              iter_div;
    logic              iter_step;
    logic [KIDX_W-1:0] defl_index;
    logic [KIDX_W-1:0] eval_index;
    logic [KIDX_W-1:0] weight_index;
    logic [KIDX_W-1:0] psi_index;
    logic [KIDX_W-1:0] dpsi_index;
  } dc_sec_decode_t;

  // Request decode of one merge lane cycle, formed a cycle early
  typedef struct packed {
    logic              load_diff;
    logic              load_tear;
    logic              tol_first;
    logic              tol_second;
    logic              defl_pair;
    logic              defl_square;
    logic              defl_root;
    logic              defl_scale;
    logic              defl_move;
    logic              origin_first;
    logic              origin_cs;
    logic              zhat_diff;
    logic              zhat_shift;
    logic              zhat_recip;
    logic              zhat_self;
    logic              zhat_prod;
    logic              zhat_prod_start;
    logic              zhat_fold;
    logic              zhat_ratio;
    logic              zhat_sqrt;
    logic              vec_sum;
    logic              vec_diff;
    logic              vec_shift;
    logic              vec_quot;
    logic              vec_square;
    logic              vec_norm;
    logic              vec_norm_start;
    logic              vec_fold;
    logic              vec_sqrt;
    logic              vec_inv;
    logic              vec_scale;
    logic              undo;
    logic              mmul;
    logic [KIDX_W-1:0] step_index;
    logic [KIDX_W-1:0] shift_index;
    logic [KIDX_W-1:0] quot_index;
    logic [KIDX_W-1:0] square_index;
    logic [KIDX_W-1:0] norm_index;
    logic [K_MAX-1:0]  pair_left;
    logic [K_MAX-1:0]  pair_right;
    logic              mm_own_col;
    logic              out_lane;
  } dc_vec_decode_t;

  // One operation request to a lane operator
  typedef struct packed {
    logic      valid;
    logic      sub;
    msv_fp32_t a;
    msv_fp32_t b;
  } dc_op_t;

  // Operator requests and results of the two units of a lane
  localparam int unsigned SEC_ADDERS = 6;
  localparam int unsigned SEC_MULTIPLIERS = 2;
  localparam int unsigned VEC_ADDERS = 4;
  localparam int unsigned VEC_MULTIPLIERS = 2;

  typedef struct packed {
    dc_op_t [SEC_ADDERS-1:0]      add;
    dc_op_t [SEC_MULTIPLIERS-1:0] mul;
    dc_op_t                       div;
    dc_op_t                       sqrt;
  } dc_sec_req_t;

  typedef struct packed {
    msv_fp32_t [SEC_ADDERS-1:0]      add;
    msv_fp32_t [SEC_MULTIPLIERS-1:0] mul;
    msv_fp32_t                       div;
    msv_fp32_t                       sqrt;
  } dc_sec_res_t;

  typedef struct packed {
    dc_op_t [VEC_ADDERS-1:0]      add;
    dc_op_t [VEC_MULTIPLIERS-1:0] mul;
    dc_op_t                       div;
    dc_op_t                       sqrt;
  } dc_vec_req_t;

  typedef struct packed {
    msv_fp32_t [VEC_ADDERS-1:0]      add;
    msv_fp32_t [VEC_MULTIPLIERS-1:0] mul;
    msv_fp32_t                       div;
    msv_fp32_t                       sqrt;
  } dc_vec_res_t;

  // Rotation recorded at the deflated position
  typedef struct packed {
    logic               valid;
    logic [LEVEL_W-1:0] tree;
    logic [POS_W-1:0]   partner;
    msv_fp32_t          c;
    msv_fp32_t          s;
  } dc_rot_t;

  localparam msv_fp32_t FP_HALF = 32'h3f00_0000;
  localparam msv_fp32_t FP_TWO = 32'h4000_0000;
  localparam msv_fp32_t FP_FOUR = 32'h4080_0000;
  localparam msv_fp32_t FP_TOL_C = 32'h3580_0000;
  localparam msv_fp32_t FP_SHRINK = 32'h3980_0000;
  localparam msv_fp32_t FP_SLACK = 32'h3f80_0800;

  localparam dc_op_t OP_NONE = '0;

  function automatic dc_op_t op_add(input msv_fp32_t a, input msv_fp32_t b);
    return '{valid: 1'b1, sub: 1'b0, a: a, b: b};
  endfunction

  function automatic dc_op_t op_sub(input msv_fp32_t a, input msv_fp32_t b);
    return '{valid: 1'b1, sub: 1'b1, a: a, b: b};
  endfunction

  function automatic logic fp32_le(input msv_fp32_t a, input msv_fp32_t b);
    return !fp32_lt(b, a);
  endfunction

  function automatic msv_fp32_t fp32_maxabs(input msv_fp32_t a, input msv_fp32_t b);
    return fp32_lt(fp32_abs(a), fp32_abs(b)) ? fp32_abs(b) : fp32_abs(a);
  endfunction

  // Block geometry of a lane at a level
  function automatic logic [K_W-1:0] block_size(input logic [LEVEL_W-1:0] level);
    return K_W'(1) << level;
  endfunction

  function automatic logic [K_W-1:0] block_base(input logic [K_W-1:0] lane,
                                                input logic [LEVEL_W-1:0] level);
    return lane & ~(block_size(level) - K_W'(1));
  endfunction

  // Levels of a job, ceil(log2 k)
  function automatic logic [LEVEL_W-1:0] job_levels(input logic [K_W-1:0] k);
    logic [LEVEL_W-1:0] levels;
    levels = '0;
    for (int unsigned level = 0; level < 7; level++) begin
      if ((32'd1 << level) < 32'(k)) levels = LEVEL_W'(level + 1);
    end
    return levels;
  endfunction

endpackage
