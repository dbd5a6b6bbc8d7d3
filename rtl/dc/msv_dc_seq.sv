// D&C engine phase sequencer
//
// The sequencer walks one job through the load, the merge levels and the
// result write on a schedule that depends only on (k, iters). Every phase has
// a fixed length for the level's block size, and the tree phases count their
// tree steps in a sub-step and tree field so the lanes never divide. The
// origin and iteration phases end two cycles before their new tau lands,
// because the next pass reads tau only in its third cycle. The state of the
// next cycle also goes out on ahead, so the lanes can register their decode.
module msv_dc_seq
  import msv_pkg::*;
  import msv_dc_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    start,
    input  logic      [    K_W-1:0] start_k,
    input  logic      [ITERS_W-1:0] start_iters,
    output dc_ctrl_t                ctrl,
    output dc_ahead_t               ahead,
    output logic                    done
);

  dc_phase_e               phase_q;
  logic      [ STEP_W-1:0] step_q;
  logic      [ STEP_W-1:0] sub_q;
  logic      [LEVEL_W-1:0] tree_q;
  logic      [LEVEL_W-1:0] level_q;
  logic      [LEVEL_W-1:0] levels_q;
  logic      [    K_W-1:0] k_q;
  logic      [ITERS_W-1:0] iters_q;
  logic      [ITERS_W-1:0] iter_q;
  logic                    done_q;

  dc_phase_e               phase_d;
  logic      [ STEP_W-1:0] step_d;
  logic      [ STEP_W-1:0] sub_d;
  logic      [LEVEL_W-1:0] tree_d;
  logic      [LEVEL_W-1:0] level_d;
  logic      [LEVEL_W-1:0] levels_d;
  logic      [    K_W-1:0] k_d;
  logic      [ITERS_W-1:0] iters_d;
  logic      [ITERS_W-1:0] iter_d;

  logic      [ STEP_W-1:0] block;
  logic      [ STEP_W-1:0] sub_len;
  logic                    tree_up;
  logic                    phase_end;
  logic                    sub_end;
  dc_phase_e               phase_next;

  assign block = STEP_W'(1) << level_q;

  // Sub-step length of the tree phases
  always_comb begin
    tree_up = 1'b0;
    sub_len = '0;
    case (phase_q)
      PH_DEFL: begin
        tree_up = 1'b1;
        sub_len = STEP_W'(17);
      end
      PH_UNDO: sub_len = (block >> tree_q) + STEP_W'(5);
      default: ;
    endcase
  end

  assign sub_end = (sub_len != '0) && (sub_q == sub_len - STEP_W'(1));

  // Last cycle of each phase
  always_comb begin
    case (phase_q)
      PH_LOAD: phase_end = step_q == STEP_W'(k_q) + STEP_W'(4);
      PH_SORT: phase_end = step_q == block + STEP_W'(1);
      PH_TOL: phase_end = step_q == STEP_W'(4);
      PH_DEFL: phase_end = (tree_q == level_q - LEVEL_W'(1)) && sub_end;
      PH_ORIGIN: phase_end = step_q == block + STEP_W'(27);
      PH_ITER: phase_end = step_q == block + STEP_W'(47);
      PH_ZHAT: phase_end = step_q == block + STEP_W'(27);
      PH_VEC: phase_end = step_q == (block << 1) + STEP_W'(35);
      PH_UNDO: phase_end = (tree_q == '0) && sub_end;
      PH_MMUL:
      phase_end = step_q == (STEP_W'(1) << ((STEP_W'(level_q) << 1) - STEP_W'(2))) + STEP_W'(7);
      PH_OUT: phase_end = step_q == (STEP_W'(k_q) << 1) + STEP_W'(3);
      default: phase_end = 1'b0;
    endcase
  end

  always_comb begin
    phase_next = phase_q;
    case (phase_q)
      PH_LOAD:   phase_next = (levels_q == '0) ? PH_OUT : PH_SORT;
      PH_SORT:   phase_next = PH_TOL;
      PH_TOL:    phase_next = PH_DEFL;
      PH_DEFL:   phase_next = PH_ORIGIN;
      PH_ORIGIN: phase_next = PH_ITER;
      PH_ITER:   phase_next = (iter_q == iters_q - ITERS_W'(1)) ? PH_ZHAT : PH_ITER;
      PH_ZHAT:   phase_next = PH_VEC;
      PH_VEC:    phase_next = PH_UNDO;
      PH_UNDO:   phase_next = PH_MMUL;
      PH_MMUL:   phase_next = (level_q == levels_q) ? PH_OUT : PH_SORT;
      PH_OUT:    phase_next = PH_IDLE;
      default:   phase_next = PH_IDLE;
    endcase
  end

  // Next state
  always_comb begin
    phase_d  = phase_q;
    step_d   = step_q;
    sub_d    = sub_q;
    tree_d   = tree_q;
    level_d  = level_q;
    levels_d = levels_q;
    k_d      = k_q;
    iters_d  = iters_q;
    iter_d   = iter_q;
    if (start) begin
      phase_d  = PH_LOAD;
      step_d   = '0;
      sub_d    = '0;
      tree_d   = '0;
      level_d  = LEVEL_W'(1);
      levels_d = job_levels(start_k);
      k_d      = start_k;
      iters_d  = start_iters;
      iter_d   = '0;
    end else if (phase_q != PH_IDLE) begin
      if (phase_end) begin
        phase_d = phase_next;
        step_d  = '0;
        sub_d   = '0;
        tree_d  = (phase_next == PH_UNDO) ? level_q - LEVEL_W'(1) : '0;
        if (phase_q == PH_ITER) iter_d = (phase_next == PH_ITER) ? iter_q + ITERS_W'(1) : '0;
        if ((phase_q == PH_MMUL) && (phase_next == PH_SORT)) level_d = level_q + LEVEL_W'(1);
      end else begin
        step_d = step_q + STEP_W'(1);
        if (sub_end) begin
          sub_d  = '0;
          tree_d = tree_up ? tree_q + LEVEL_W'(1) : tree_q - LEVEL_W'(1);
        end else begin
          sub_d = sub_q + STEP_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q  <= PH_IDLE;
      step_q   <= '0;
      sub_q    <= '0;
      tree_q   <= '0;
      level_q  <= '0;
      levels_q <= '0;
      k_q      <= '0;
      iters_q  <= '0;
      iter_q   <= '0;
      done_q   <= 1'b0;
    end else begin
      phase_q  <= phase_d;
      step_q   <= step_d;
      sub_q    <= sub_d;
      tree_q   <= tree_d;
      level_q  <= level_d;
      levels_q <= levels_d;
      k_q      <= k_d;
      iters_q  <= iters_d;
      iter_q   <= iter_d;
      done_q   <= !start && (phase_q == PH_OUT) && phase_end;
    end
  end

  assign ctrl = '{
          phase: phase_q,
          step: step_q,
          sub: sub_q,
          tree: tree_q,
          level: level_q,
          k: k_q,
          last: phase_end
      };
  assign ahead = '{
          phase: phase_d,
          step: step_d,
          sub: sub_d,
          tree: tree_d,
          level: level_d,
          k: k_d
      };
  assign done = done_q;

endmodule
