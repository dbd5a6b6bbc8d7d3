// Householder stage types and schedule constants
package msv_hh_pkg;
  import msv_pkg::*;

  // Operation of a lane's first multiply-add
  typedef enum logic [2:0] {
    HH_OP_NONE = 3'd0,
    HH_OP_MATVEC = 3'd1,
    HH_OP_CORR = 3'd2,
    HH_OP_W = 3'd3,
    HH_OP_UPDATE = 3'd4
  } hh_op_e;

  // Step schedule, in cycles from the first cycle of a step
  localparam int unsigned TREE_LAT = 2 * $clog2(LANES);
  localparam int unsigned CHAIN_START = (TREE_LAT + 13 > 23) ? TREE_LAT + 13 : 23;
  localparam int unsigned MATVEC_READ = CHAIN_START + 3;
  localparam int unsigned STEP_BASE = CHAIN_START + 41 + 2 * TREE_LAT;
  localparam int unsigned STEP_W = 8;

endpackage
