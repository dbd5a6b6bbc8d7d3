// Q and U RAMs of one merge lane with their port selects
module msv_dcvec_ram
  import msv_pkg::*;
  import msv_dc_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  dc_ctrl_t               ctrl,
    input  logic      [KIDX_W-1:0] lane,
    input  logic      [   K_W-1:0] base,
    input  logic      [ POS_W-1:0] offset,
    input  logic      [   K_W-1:0] size,
    input  logic      [   K_W-1:0] half,
    input  logic                   merged,
    input  logic                   active,
    input  logic                   live_q,
    input  logic                   q_bank_q,
    input  logic                   live         [K_MAX],
    input  logic      [ POS_W-1:0] rank         [K_MAX],
    input  logic                   mm_issue,
    input  logic                   mm_own_col,
    input  logic                   out_lane,
    input  logic      [ POS_W-1:0] mm_row,
    input  logic      [ POS_W-1:0] mm_col,
    input  logic                   mm_left_done,
    input  logic                   mm_right_done,
    input  logic      [ POS_W-1:0] mm_left_row,
    input  logic      [ POS_W-1:0] mm_right_row,
    input  msv_fp32_t              mm_left_sum,
    input  msv_fp32_t              mm_right_sum,
    input  msv_fp32_t              vec_quotient,
    input  msv_fp32_t              vec_scaled,
    input  logic                   undo_slot,
    input  logic                   undo_hit,
    input  logic      [ POS_W-1:0] undo_pos,
    input  logic      [ POS_W-1:0] undo_partner,
    input  logic                   undo_i_valid,
    input  logic                   undo_j_valid,
    input  logic      [ POS_W-1:0] undo_i,
    input  logic      [ POS_W-1:0] undo_j,
    input  msv_fp32_t              undo_i_sum,
    input  msv_fp32_t              undo_j_sum,
    output msv_fp32_t              q_rd,
    output logic                   u_rd_en,
    output msv_fp32_t              u_rd_a,
    output msv_fp32_t              u_rd_b
);

  localparam int unsigned Q_ADDR_W = KIDX_W + 1;

  logic [STEP_W-1:0] block;
  logic q_wr_en;
  logic [Q_ADDR_W-1:0] q_wr_addr;
  msv_fp32_t q_wr_data;
  logic q_rd_en;
  logic [Q_ADDR_W-1:0] q_rd_addr;
  logic u_wr_en;
  logic [KIDX_W-1:0] u_wr_addr;
  msv_fp32_t u_wr_data;
  logic u_rd_en_a;
  logic [KIDX_W-1:0] u_rd_addr_a;
  logic [KIDX_W-1:0] u_rd_addr_b;

  assign block = STEP_W'(1) << ctrl.level;

  // The reset serves only the bound checker, the RAMs and their selects have none
  logic unused_ctrl;
  assign unused_ctrl = ^{ctrl.sub, ctrl.tree, ctrl.last, rst_n};

  // Q RAM ports
  always_comb begin
    q_wr_en   = 1'b0;
    q_wr_addr = '0;
    q_wr_data = FP32_ZERO;
    q_rd_en   = 1'b0;
    q_rd_addr = '0;
    case (ctrl.phase)
      PH_LOAD: begin
        if (ctrl.step < STEP_W'(ctrl.k)) begin
          q_wr_en   = 1'b1;
          q_wr_addr = {1'b0, KIDX_W'(ctrl.step)};
          q_wr_data = (ctrl.step == STEP_W'(lane)) ? FP32_ONE : FP32_ZERO;
        end
      end
      PH_SORT: begin
        if (ctrl.step == STEP_W'(0) && active) begin
          q_rd_en = 1'b1;
          q_rd_addr = {
            q_bank_q, KIDX_W'(base + half - K_W'(1)) + ((K_W'(offset) < half) ? '0 : KIDX_W'(1))
          };
        end
      end
      PH_MMUL: begin
        // Every lane of the block issues each column step, and only the lane at that
        // column of its child reads, because the words of the others would be dropped
        if (mm_issue && merged) begin
          q_rd_en = mm_own_col;
          q_rd_addr = {
            q_bank_q, KIDX_W'(base) + ((K_W'(offset) < half) ? '0 : KIDX_W'(half)) + KIDX_W'(mm_row)
          };
        end
        if (mm_left_done && active) begin
          q_wr_en   = 1'b1;
          q_wr_addr = {!q_bank_q, KIDX_W'(base) + KIDX_W'(mm_left_row)};
          q_wr_data = mm_left_sum;
        end
        if (mm_right_done && active) begin
          q_wr_en   = 1'b1;
          q_wr_addr = {!q_bank_q, KIDX_W'(base) + KIDX_W'(half) + KIDX_W'(mm_right_row)};
          q_wr_data = mm_right_sum;
        end
      end
      PH_OUT: begin
        if ((ctrl.step >= STEP_W'(ctrl.k)) && (ctrl.step < (STEP_W'(ctrl.k) << 1))) begin
          q_rd_en   = out_lane;
          q_rd_addr = {q_bank_q, KIDX_W'(ctrl.step - STEP_W'(ctrl.k))};
        end
      end
      default: ;
    endcase
  end

  // The lane RAMs are below the flop limit but go to register-file macros, because the
  // 96 of an engine hold 131 kbit at K_MAX 32. The macros read in one cycle like the flops.
  msv_ram_1r1w #(
      .WIDTH(32),
      .DEPTH(2 * K_MAX),
      .FLOP_MAX_BITS(0)
  ) u_q_ram (
      .clk    (clk),
      .wr_en  (q_wr_en),
      .wr_addr(q_wr_addr),
      .wr_data(q_wr_data),
      .rd_en  (q_rd_en),
      .rd_addr(q_rd_addr),
      .rd_data(q_rd)
  );

  // U RAM ports, two copies for the two reads of a rotation
  //
  // The scaling pass of the eigenvectors reads copy a alone. Copy b stays idle there,
  // because a read of it would meet the write of row 0 in cycle B + 36.
  always_comb begin
    logic [STEP_W-1:0] jw;
    u_wr_en     = 1'b0;
    u_wr_addr   = '0;
    u_wr_data   = FP32_ZERO;
    u_rd_en     = 1'b0;
    u_rd_en_a   = 1'b0;
    u_rd_addr_a = '0;
    u_rd_addr_b = '0;
    jw          = '0;
    case (ctrl.phase)
      PH_VEC: begin
        if ((ctrl.step >= STEP_W'(12)) && (ctrl.step < block + STEP_W'(12)) && active) begin
          jw        = ctrl.step - STEP_W'(12);
          u_wr_en   = jw < STEP_W'(size);
          u_wr_addr = KIDX_W'(jw);
          if (live_q) u_wr_data = live[KIDX_W'(base)|KIDX_W'(jw)] ? vec_quotient : FP32_ZERO;
          else u_wr_data = (jw == STEP_W'(offset)) ? FP32_ONE : FP32_ZERO;
        end
        if ((ctrl.step >= block + STEP_W'(33)) && (ctrl.step < (block << 1) + STEP_W'(33))) begin
          u_rd_en_a   = active && live_q;
          u_rd_addr_a = KIDX_W'(ctrl.step - block - STEP_W'(33));
        end
        if ((ctrl.step >= block + STEP_W'(36)) && (ctrl.step < (block << 1) + STEP_W'(36)) &&
            active && live_q) begin
          jw        = ctrl.step - block - STEP_W'(36);
          u_wr_en   = jw < STEP_W'(size);
          u_wr_addr = KIDX_W'(jw);
          u_wr_data = vec_scaled;
        end
      end
      PH_UNDO: begin
        if (undo_slot && undo_hit && active) begin
          u_rd_en     = 1'b1;
          u_rd_en_a   = 1'b1;
          u_rd_addr_a = KIDX_W'(undo_pos);
          u_rd_addr_b = KIDX_W'(undo_partner);
        end
        if (undo_i_valid) begin
          u_wr_en   = 1'b1;
          u_wr_addr = KIDX_W'(undo_i);
          u_wr_data = undo_i_sum;
        end
        if (undo_j_valid) begin
          u_wr_en   = 1'b1;
          u_wr_addr = KIDX_W'(undo_j);
          u_wr_data = undo_j_sum;
        end
      end
      PH_MMUL: begin
        if (mm_issue && active) begin
          u_rd_en     = 1'b1;
          u_rd_en_a   = 1'b1;
          u_rd_addr_a = KIDX_W'(rank[KIDX_W'(base)+KIDX_W'(mm_col)]);
          u_rd_addr_b = KIDX_W'(rank[KIDX_W'(base)+KIDX_W'(half)+KIDX_W'(mm_col)]);
        end
      end
      default: ;
    endcase
  end

  msv_ram_1r1w #(
      .WIDTH(32),
      .DEPTH(K_MAX),
      .FLOP_MAX_BITS(0)
  ) u_u_ram_a (
      .clk    (clk),
      .wr_en  (u_wr_en),
      .wr_addr(u_wr_addr),
      .wr_data(u_wr_data),
      .rd_en  (u_rd_en_a),
      .rd_addr(u_rd_addr_a),
      .rd_data(u_rd_a)
  );

  msv_ram_1r1w #(
      .WIDTH(32),
      .DEPTH(K_MAX),
      .FLOP_MAX_BITS(0)
  ) u_u_ram_b (
      .clk    (clk),
      .wr_en  (u_wr_en),
      .wr_addr(u_wr_addr),
      .wr_data(u_wr_data),
      .rd_en  (u_rd_en),
      .rd_addr(u_rd_addr_b),
      .rd_data(u_rd_b)
  );

endmodule
