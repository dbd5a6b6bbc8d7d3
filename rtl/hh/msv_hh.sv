// Householder tridiagonalization of the Gram matrix, stage 2 of the job pipeline.
// The stage runs K - 1 reflector steps on a fixed schedule. Each step reads its column
// from the previous update, forms alpha, beta and u on the scalar chain, streams the
// trailing rows through the lanes for p = beta B u, forms w, and streams the rows again
// for the rank-2 update, whose first row becomes the next column. T goes to the D&C
// stage and the reflectors, scales and phases to the reflector store as they appear.
module msv_hh
  import msv_pkg::*;
  import msv_sched_pkg::*;
  import msv_hh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job hand-off from the Gram stage
    input logic     gram_hh_start,
    input msv_job_t gram_hh_job,

    // Gram input buffer writes
    input logic                    gram_hh_wr_valid,
    input logic                    gram_hh_wr_bank,
    input logic       [KIDX_W-1:0] gram_hh_wr_row,
    input logic       [KIDX_W-1:0] gram_hh_wr_col,
    input msv_cfp32_t              gram_hh_wr_data,

    // Tridiagonal T to the D&C stage
    output logic                   hh_dc_wr_valid,
    output logic                   hh_dc_wr_bank,
    output logic                   hh_dc_wr_offdiag,
    output logic      [KIDX_W-1:0] hh_dc_wr_index,
    output msv_fp32_t              hh_dc_wr_data,

    // Reflector store writes
    output logic                         hh_refl_wr_valid,
    output logic       [            1:0] hh_refl_wr_slot,
    output logic       [REFL_ADDR_W-1:0] hh_refl_wr_addr,
    output msv_cfp32_t                   hh_refl_wr_data,

    // Job hand-off to the D&C stage
    output logic     hh_dc_start,
    output msv_job_t hh_dc_job
);

  typedef logic [KIDX_W-1:0] lane_t;
  typedef logic [STEP_W-1:0] step_cycle_t;

  typedef enum logic [1:0] {
    HH_IDLE,
    HH_PROLOGUE,
    HH_STEP
  } hh_state_e;

  typedef enum logic [1:0] {
    ROW_PROLOGUE,
    ROW_MATVEC,
    ROW_UPDATE
  } row_kind_e;

  typedef enum logic [1:0] {
    TREE_NORM,
    TREE_MATVEC,
    TREE_CORR
  } tree_kind_e;

  typedef struct packed {
    logic      valid;
    row_kind_e kind;
    lane_t     row;
    logic      first;
  } row_token_t;

  typedef struct packed {
    logic       valid;
    tree_kind_e kind;
    lane_t      row;
  } tree_token_t;

  localparam int unsigned ROW_LAT = 2;
  localparam int unsigned PRODUCT_LAT = LAT_MUL;
  localparam msv_cfp32_t CFP32_ZERO = '0;

  // Word of block r in a reflector slot
  function automatic logic [REFL_ADDR_W-1:0] refl_block(input int unsigned row);
    return REFL_ADDR_W'((row * (row + 3)) / 2);
  endfunction

  logic [K_MAX-1:0][REFL_ADDR_W-1:0] refl_block_table;

  for (genvar row = 0; row < K_MAX; row++) begin : g_refl_block
    assign refl_block_table[row] = refl_block(row);
  end

  // Job and step state
  hh_state_e             state_q;
  msv_job_t              job_q;
  logic        [    1:0] prologue_q;
  lane_t                 step_q;
  step_cycle_t           cycle_q;
  logic                  done_q;

  logic        [K_W-1:0] job_k;
  lane_t                 step_length;
  step_cycle_t           step_end;
  logic                  step_last;
  logic                  prologue_end;
  logic                  job_bank_q;

  assign job_k = job_q.k;
  assign job_bank_q = job_bank(job_q);
  assign step_length = lane_t'(job_k - 1'b1 - step_q);
  assign step_end = step_cycle_t'(STEP_BASE) + step_cycle_t'(step_length) - 1'b1;
  assign step_last = (state_q == HH_STEP) && (cycle_q == step_end);
  assign prologue_end = (state_q == HH_PROLOGUE) && (prologue_q == 2'd2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= HH_IDLE;
      prologue_q <= '0;
      step_q     <= '0;
      cycle_q    <= '0;
      done_q     <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        HH_IDLE: begin
          if (gram_hh_start) begin
            state_q    <= HH_PROLOGUE;
            prologue_q <= '0;
          end
        end
        HH_PROLOGUE: begin
          prologue_q <= prologue_q + 1'b1;
          if (prologue_end) begin
            step_q  <= '0;
            cycle_q <= '0;
            if (job_k == K_W'(1)) begin
              state_q <= HH_IDLE;
              done_q  <= 1'b1;
            end else begin
              state_q <= HH_STEP;
            end
          end
        end
        HH_STEP: begin
          cycle_q <= cycle_q + 1'b1;
          if (step_last) begin
            cycle_q <= '0;
            step_q  <= step_q + 1'b1;
            if ({1'b0, step_q} == K_W'(job_k - 2'd2)) begin
              state_q <= HH_IDLE;
              done_q  <= 1'b1;
            end
          end
        end
        default: state_q <= HH_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (gram_hh_start && (state_q == HH_IDLE)) begin
      job_q <= gram_hh_job;
    end
  end

  assign hh_dc_start = done_q;
  assign hh_dc_job   = job_q;

  // Step events
  step_cycle_t corr_cycle;
  step_cycle_t update_cycle;
  logic        in_step;
  logic        norm_start;
  logic        chain_start;
  logic        matvec_read;
  logic        corr_start;
  logic        update_load;
  logic        refl_delta_write;
  logic        refl_beta_write;
  logic        refl_u_write;
  step_cycle_t refl_u_index;

  assign in_step = (state_q == HH_STEP);
  assign corr_cycle = step_cycle_t'(MATVEC_READ + 10 + TREE_LAT) + step_cycle_t'(step_length);
  assign update_cycle = corr_cycle + step_cycle_t'(13 + TREE_LAT);
  assign norm_start = in_step && (cycle_q == '0);
  assign chain_start = in_step && (cycle_q == step_cycle_t'(CHAIN_START));
  assign matvec_read = in_step && (cycle_q >= step_cycle_t'(MATVEC_READ)) &&
      (cycle_q < step_cycle_t'(MATVEC_READ) + step_cycle_t'(step_length));
  assign corr_start = in_step && (cycle_q == corr_cycle);
  assign update_load = in_step && (cycle_q == update_cycle - 1'b1);
  assign refl_delta_write = in_step && (cycle_q == step_cycle_t'(CHAIN_START + 12));
  assign refl_beta_write = in_step && (cycle_q == step_cycle_t'(CHAIN_START + 13));
  assign refl_u_index = cycle_q - step_cycle_t'(CHAIN_START + 14);
  assign refl_u_write = in_step && (cycle_q >= step_cycle_t'(CHAIN_START + 14)) &&
      (refl_u_index < step_cycle_t'(step_length));

  // Lanes of the trailing block
  logic [LANES-1:0] lane_active;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_active[lane] = (lane_t'(lane) > step_q) && (K_W'(lane) < job_k);
    end
  end

  // Row reads
  row_token_t rd_token;
  row_token_t [ROW_LAT:1] rd_token_pipe;
  lane_t matvec_row;
  lane_t update_row_q;
  logic [K_W-1:0] update_left_q;
  logic update_first_q;
  logic update_read;

  assign matvec_row  = step_q + 1'b1 + lane_t'(cycle_q - step_cycle_t'(MATVEC_READ));

  // The update reads run on past the end of their step for long vectors
  assign update_read = (update_left_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_row_q   <= '0;
      update_left_q  <= '0;
      update_first_q <= 1'b0;
    end else if (update_load) begin
      update_row_q   <= step_q + 1'b1;
      update_left_q  <= K_W'(step_length);
      update_first_q <= 1'b1;
    end else if (update_read) begin
      update_row_q   <= update_row_q + 1'b1;
      update_left_q  <= update_left_q - 1'b1;
      update_first_q <= 1'b0;
    end
  end

  always_comb begin
    rd_token = '0;
    if ((state_q == HH_PROLOGUE) && (prologue_q == 2'd0)) begin
      rd_token = '{valid: 1'b1, kind: ROW_PROLOGUE, row: '0, first: 1'b1};
    end else if (matvec_read) begin
      rd_token = '{valid: 1'b1, kind: ROW_MATVEC, row: matvec_row, first: 1'b0};
    end else if (update_read) begin
      rd_token = '{valid: 1'b1, kind: ROW_UPDATE, row: update_row_q, first: update_first_q};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_token_pipe <= '0;
    end else begin
      rd_token_pipe <= {rd_token_pipe[ROW_LAT-1:1], rd_token};
    end
  end

  row_token_t row_token_s2;
  assign row_token_s2 = rd_token_pipe[ROW_LAT];

  // A later update row reads only the lanes it writes back. Its lanes below the row are
  // the mirrored entries of earlier rows of the same update, and once a step is longer
  // than the update's write latency one of them is written in the cycle it would be read.
  // A matrix-vector row reads only the lanes of the trailing block, the only ones the lane
  // tree takes.
  logic [LANES-1:0] row_rd_lane_en;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      row_rd_lane_en[lane] = 1'b1;
      if ((rd_token.kind == ROW_UPDATE) && !rd_token.first) begin
        row_rd_lane_en[lane] = (lane_t'(lane) >= rd_token.row) && (K_W'(lane) < job_k);
      end else if (rd_token.kind == ROW_MATVEC) begin
        row_rd_lane_en[lane] = lane_active[lane];
      end
    end
  end

  // Update results going back to the matrix
  logic                   row_wr_valid;
  lane_t                  row_wr_index;
  logic       [LANES-1:0] row_wr_lane_en;
  msv_cfp32_t [LANES-1:0] row_wr_data;
  msv_cfp32_t [LANES-1:0] row_rd_data_s2;

  msv_hh_store u_store (
      .clk             (clk),
      .gram_hh_wr_valid(gram_hh_wr_valid),
      .gram_hh_wr_bank (gram_hh_wr_bank),
      .gram_hh_wr_row  (gram_hh_wr_row),
      .gram_hh_wr_col  (gram_hh_wr_col),
      .gram_hh_wr_data (gram_hh_wr_data),
      .row_rd_valid    (rd_token.valid),
      .row_rd_bank     (job_bank_q),
      .row_rd_index    (rd_token.row),
      .row_rd_lane_en  (row_rd_lane_en),
      .row_rd_data_s2  (row_rd_data_s2),
      .row_wr_valid    (row_wr_valid),
      .row_wr_bank     (job_bank_q),
      .row_wr_index    (row_wr_index),
      .row_wr_lane_en  (row_wr_lane_en),
      .row_wr_data     (row_wr_data)
  );

  // Lane array
  msv_fp32_t  [ LANES-1:0] lane_norm;
  msv_cfp32_t [ LANES-1:0] lane_x;
  msv_cfp32_t [ LANES-1:0] lane_u;
  msv_cfp32_t [ LANES-1:0] lane_w;
  msv_cfp32_t [ LANES-1:0] lane_first_out;
  msv_cfp32_t [ LANES-1:0] lane_second_out;

  // The lanes run in lockstep, so lane 0's valids stand for all of them
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [ LANES-1:0] lane_norm_valid;
  logic       [ LANES-1:0] lane_first_valid;
  logic       [ LANES-1:0] lane_second_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                    x_load;
  logic                    x_from_prologue;
  logic                    lead_u_valid;
  msv_cfp32_t              lead_u;
  logic                    zero_column;
  logic                    product_out_valid;
  msv_cfp32_t              product_out;
  lane_t                   product_row;
  logic                    corr_out_valid;
  msv_fp32_t               corr_out;

  logic                    first_valid;
  hh_op_e                  first_op;
  msv_cfp32_t              first_u_row;
  logic                    second_valid;
  msv_cfp32_t              second_w_row;
  row_token_t [LAT_CMAC:1] first_token_pipe;
  row_token_t [LAT_CMAC:1] second_token_pipe;
  row_token_t              first_token_out;
  // The kind of an update token is known, only its row and first flag are used
  /* verilator lint_off UNUSEDSIGNAL */
  row_token_t              second_token_out;
  /* verilator lint_on UNUSEDSIGNAL */

  // First multiply-add: rows, then the correction and w at their own cycles
  logic                    row_op_valid;

  assign row_op_valid = row_token_s2.valid && (row_token_s2.kind != ROW_PROLOGUE);

  always_comb begin
    first_valid = 1'b0;
    first_op    = HH_OP_NONE;
    if (row_token_s2.valid && (row_token_s2.kind == ROW_MATVEC)) begin
      first_valid = 1'b1;
      first_op    = HH_OP_MATVEC;
    end else if (row_token_s2.valid && (row_token_s2.kind == ROW_UPDATE)) begin
      first_valid = 1'b1;
      first_op    = HH_OP_UPDATE;
    end else if (corr_start) begin
      first_valid = 1'b1;
      first_op    = HH_OP_CORR;
    end else if (corr_out_valid) begin
      first_valid = 1'b1;
      first_op    = HH_OP_W;
    end
  end

  // The broadcast entries are picked a cycle ahead to keep the lane mux off the operator
  // inputs. u and w do not change while a row stream runs.
  always_ff @(posedge clk) begin
    first_u_row <= lane_u[rd_token_pipe[ROW_LAT-1].row];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_token_pipe  <= '0;
      second_token_pipe <= '0;
    end else begin
      first_token_pipe <= {
        first_token_pipe[LAT_CMAC-1:1], (first_op == HH_OP_UPDATE) ? row_token_s2 : row_token_t'('0)
      };
      second_token_pipe <= {second_token_pipe[LAT_CMAC-1:1], first_token_out};
    end
  end

  assign first_token_out  = first_token_pipe[LAT_CMAC];
  assign second_token_out = second_token_pipe[LAT_CMAC];
  assign second_valid     = first_token_out.valid;

  always_ff @(posedge clk) begin
    second_w_row <= lane_w[first_token_pipe[LAT_CMAC-1].row];
  end

  assign x_from_prologue = row_token_s2.valid && (row_token_s2.kind == ROW_PROLOGUE);
  assign x_load          = x_from_prologue || (second_token_out.valid && second_token_out.first);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic lead_lane;
    assign lead_lane = (lane_t'(lane) == step_q + 1'b1);

    msv_hh_lane u_lane (
        .clk             (clk),
        .rst_n           (rst_n),
        .x_load          (x_load),
        .x_row           (x_from_prologue ? row_rd_data_s2[lane] : lane_second_out[lane]),
        .u_load          (lead_u_valid),
        .u_take_lead     (lead_lane && !zero_column),
        .u_keep_x        (lane_active[lane] && !lead_lane && !zero_column),
        .u_lead          (lead_u),
        .p_load          (product_out_valid && (product_row == lane_t'(lane))),
        .p_value         (product_out),
        .lane_x          (lane_x[lane]),
        .lane_u          (lane_u[lane]),
        .lane_w          (lane_w[lane]),
        .norm_valid      (norm_start),
        .norm_out_valid  (lane_norm_valid[lane]),
        .norm_out        (lane_norm[lane]),
        .first_valid     (first_valid),
        .first_op        (first_op),
        .first_row       (row_rd_data_s2[lane]),
        .first_u_row     (first_u_row),
        .first_kk        (corr_out),
        .first_out_valid (lane_first_valid[lane]),
        .first_out       (lane_first_out[lane]),
        .second_valid    (second_valid),
        .second_w_row    (second_w_row),
        .second_out_valid(lane_second_valid[lane]),
        .second_out      (lane_second_out[lane])
    );
  end

  // Lane tree: norm terms, matrix-vector products and the correction
  hh_op_e [LAT_CMAC:1] tree_op_pipe;
  lane_t  [LAT_CMAC:1] tree_row_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_op_pipe <= {LAT_CMAC{HH_OP_NONE}};
    end else begin
      tree_op_pipe <= {tree_op_pipe[LAT_CMAC-1:1], first_op};
    end
  end

  always_ff @(posedge clk) begin
    tree_row_pipe <= {tree_row_pipe[LAT_CMAC-1:1], row_token_s2.row};
  end

  logic                     tree_in_valid;
  tree_token_t              tree_in_token;
  msv_cfp32_t  [ LANES-1:0] tree_leaf;
  logic                     tree_out_valid;
  msv_cfp32_t               tree_out;
  tree_token_t [TREE_LAT:1] tree_token_pipe;
  tree_token_t              tree_out_token;

  logic                     tree_norm_in;
  logic                     tree_row_in;

  assign tree_norm_in = lane_norm_valid[0];
  assign tree_row_in = lane_first_valid[0] &&
      ((tree_op_pipe[LAT_CMAC] == HH_OP_MATVEC) || (tree_op_pipe[LAT_CMAC] == HH_OP_CORR));

  always_comb begin
    tree_in_valid = 1'b0;
    tree_in_token = '0;
    tree_leaf     = '0;
    if (tree_norm_in) begin
      tree_in_valid = 1'b1;
      tree_in_token = '{valid: 1'b1, kind: TREE_NORM, row: '0};
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_active[lane]) tree_leaf[lane] = '{re: lane_norm[lane], im: FP32_ZERO};
      end
    end else if (tree_row_in) begin
      tree_in_valid = 1'b1;
      tree_in_token = '{
          valid: 1'b1,
          kind: (tree_op_pipe[LAT_CMAC] == HH_OP_MATVEC) ? TREE_MATVEC : TREE_CORR,
          row: tree_row_pipe[LAT_CMAC]
      };
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_active[lane]) tree_leaf[lane] = lane_first_out[lane];
      end
    end
  end

  localparam int unsigned TREE_LEVELS_W = $clog2($clog2(LANES) + 1);

  // The Householder schedule always waits for the full depth of the tree
  msv_fp_lane_tree u_tree (
      .clk      (clk),
      .rst_n    (rst_n),
      .job_k    (job_k),
      .levels   (TREE_LEVELS_W'($clog2(LANES))),
      .in_valid (tree_in_valid),
      .in_leaf  (tree_leaf),
      .out_valid(tree_out_valid),
      .out_sum  (tree_out)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_token_pipe <= '0;
    end else begin
      tree_token_pipe <= {tree_token_pipe[TREE_LAT-1:1], tree_in_token};
    end
  end

  assign tree_out_token = tree_token_pipe[TREE_LAT];

  // Scalar chain
  logic                       alpha_valid;
  msv_fp32_t                  alpha;
  msv_fp32_t                  beta;
  msv_cfp32_t                 delta;
  logic                       product_valid;
  logic                       corr_valid;
  lane_t      [PRODUCT_LAT:1] product_row_pipe;
  lane_t                      lead_index;

  assign lead_index = step_q + 1'b1;
  assign product_valid = tree_out_valid && tree_out_token.valid &&
      (tree_out_token.kind == TREE_MATVEC);
  assign corr_valid = tree_out_valid && tree_out_token.valid && (tree_out_token.kind == TREE_CORR);

  always_ff @(posedge clk) begin
    product_row_pipe <= {product_row_pipe[PRODUCT_LAT-1:1], tree_out_token.row};
  end

  assign product_row = product_row_pipe[PRODUCT_LAT];

  msv_hh_scalar u_scalar (
      .clk(clk),
      .rst_n(rst_n),
      .lead_norm_valid(lane_norm_valid[0]),
      .lead_norm(lane_norm[lead_index]),
      .norm_sum_valid(tree_out_valid && tree_out_token.valid && (tree_out_token.kind == TREE_NORM)),
      .norm_sum(tree_out.re),
      .lead_x(lane_x[lead_index]),
      .chain_start(chain_start),
      .delta_init(x_from_prologue),
      .alpha_valid(alpha_valid),
      .alpha(alpha),
      .zero_column(zero_column),
      .lead_u_valid(lead_u_valid),
      .lead_u(lead_u),
      .beta(beta),
      .delta(delta),
      .product_valid(product_valid),
      .product_in(tree_out),
      .product_out_valid(product_out_valid),
      .product_out(product_out),
      .corr_valid(corr_valid),
      .corr_in(tree_out.re),
      .corr_out_valid(corr_out_valid),
      .corr_out(corr_out)
  );

  // Update results, written back one cycle after they leave the second multiply-add
  logic                   row_out_valid;
  logic                   row_out_first;
  lane_t                  row_out_index;
  msv_cfp32_t [LANES-1:0] row_out_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_out_valid <= 1'b0;
      row_out_first <= 1'b0;
      row_out_index <= '0;
    end else begin
      row_out_valid <= second_token_out.valid;
      row_out_first <= second_token_out.first;
      row_out_index <= second_token_out.row;
    end
  end

  always_ff @(posedge clk) begin
    row_out_data <= lane_second_out;
  end

  // The first row of an update is the next column, held in x, so it is never written
  assign row_wr_valid = row_out_valid && !row_out_first;
  assign row_wr_index = row_out_index;
  assign row_wr_data  = row_out_data;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      row_wr_lane_en[lane] = (lane_t'(lane) >= row_out_index) && (K_W'(lane) < job_k);
    end
  end

  // T to the D&C stage
  logic  diag_first_valid;
  logic  diag_update_valid;
  lane_t diag_update_index;

  assign diag_first_valid  = x_from_prologue;
  assign diag_update_valid = second_token_out.valid && second_token_out.first;
  assign diag_update_index = second_token_out.row;

  always_comb begin
    hh_dc_wr_valid   = 1'b0;
    hh_dc_wr_offdiag = 1'b0;
    hh_dc_wr_index   = '0;
    hh_dc_wr_data    = FP32_ZERO;
    if (diag_first_valid) begin
      hh_dc_wr_valid = 1'b1;
      hh_dc_wr_data  = row_rd_data_s2[0].re;
    end else if (diag_update_valid) begin
      hh_dc_wr_valid = 1'b1;
      hh_dc_wr_index = diag_update_index;
      hh_dc_wr_data  = lane_second_out[diag_update_index].re;
    end else if (alpha_valid) begin
      hh_dc_wr_valid   = 1'b1;
      hh_dc_wr_offdiag = 1'b1;
      hh_dc_wr_index   = step_q;
      hh_dc_wr_data    = alpha;
    end
  end

  assign hh_dc_wr_bank = job_bank_q;

  // Reflector store: delta, beta, then the entries of u
  lane_t refl_u_row;

  assign refl_u_row = lead_index + lane_t'(refl_u_index);

  always_comb begin
    hh_refl_wr_valid = 1'b0;
    hh_refl_wr_addr  = '0;
    hh_refl_wr_data  = CFP32_ZERO;
    if (x_from_prologue) begin
      hh_refl_wr_valid = 1'b1;
      hh_refl_wr_data  = '{re: FP32_ONE, im: FP32_ZERO};
    end else if (refl_delta_write) begin
      hh_refl_wr_valid = 1'b1;
      hh_refl_wr_addr  = refl_block_table[lead_index];
      hh_refl_wr_data  = delta;
    end else if (refl_beta_write) begin
      hh_refl_wr_valid = 1'b1;
      hh_refl_wr_addr  = refl_block_table[step_q] + 1'b1;
      hh_refl_wr_data  = '{re: beta, im: FP32_ZERO};
    end else if (refl_u_write) begin
      hh_refl_wr_valid = 1'b1;
      hh_refl_wr_addr  = refl_block_table[refl_u_row] + REFL_ADDR_W'(2) + REFL_ADDR_W'(step_q);
      hh_refl_wr_data  = lane_u[refl_u_row];
    end
  end

  assign hh_refl_wr_slot = job_refl_slot(job_q);

endmodule
