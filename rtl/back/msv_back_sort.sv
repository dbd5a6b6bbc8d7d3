// Descending sort of the eigenvalues on a Batcher odd-even merge network.
// Every eigenvalue becomes an unsigned key in which larger means earlier, with all zeros
// equal, a NaN level with -inf and the padding positions K and up below everything. The key
// is extended by the inverted position, so equal values keep their D&C order and the order
// is strict. Two comparator stages share a register stage.
module msv_back_sort
  import msv_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  in_valid,
    input  logic          [  K_W-1:0]             in_k,
    input  msv_fp32_row_t                         in_lambda,
    output logic                                  out_valid,
    output logic          [K_MAX-1:0][KIDX_W-1:0] out_index,
    output msv_fp32_row_t                         out_lambda
);

  localparam int unsigned LEVELS = $clog2(K_MAX);
  localparam int unsigned STAGES = LEVELS * (LEVELS + 1) / 2;
  localparam int unsigned ELEM_W = 32 + KIDX_W;
  localparam logic [31:0] KEY_ZERO = 32'h8000_0000;
  localparam logic [31:0] KEY_NEG_INF = 32'h007f_ffff;
  localparam logic [31:0] KEY_PAD = 32'h0000_0000;

  typedef logic [ELEM_W-1:0] elem_t;

  // Partner of a position in one comparator stage, the position itself when it has none
  function automatic int unsigned partner(input int unsigned stage, input int unsigned pos);
    int unsigned count;
    int unsigned first;
    count = 0;
    for (int unsigned p = 1; p < K_MAX; p = p * 2) begin
      for (int unsigned span = p; span >= 1; span = span / 2) begin
        if (count == stage) begin
          first = span % p;
          if (pos >= first && ((pos - first) % (2 * span)) < span && pos + span < K_MAX &&
              (pos / (2 * p)) == ((pos + span) / (2 * p)))
            return pos + span;
          if (pos >= first + span && ((pos - span - first) % (2 * span)) < span &&
              ((pos - span) / (2 * p)) == (pos / (2 * p)))
            return pos - span;
          return pos;
        end
        count++;
      end
    end
    return pos;
  endfunction

  function automatic logic [31:0] sort_key(input msv_fp32_t value);
    if (fp32_is_nan(value)) return KEY_NEG_INF;
    if (fp32_is_zero(value)) return KEY_ZERO;
    if (value[31]) return {1'b0, ~value[30:0]};
    return {1'b1, value[30:0]};
  endfunction

  elem_t [K_MAX-1:0] key_elem;

  // Keys
  for (genvar pos = 0; pos < K_MAX; pos++) begin : g_key
    logic [31:0] key;
    assign key = ({1'b0, in_k} > (K_W + 1)'(pos)) ? sort_key(in_lambda[pos]) : KEY_PAD;
    assign key_elem[pos] = {key, ~KIDX_W'(pos)};
  end

  // Comparator stages, each reading the one before
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    localparam bit REGISTERED = (stage % 2 == 1) || (stage == STAGES - 1);
    elem_t [K_MAX-1:0] stage_in;
    logic              stage_in_valid;
    elem_t [K_MAX-1:0] result;
    elem_t [K_MAX-1:0] stage_out;
    logic              stage_out_valid;

    if (stage == 0) begin : g_first
      assign stage_in       = key_elem;
      assign stage_in_valid = in_valid;
    end else begin : g_next
      assign stage_in       = g_stage[stage-1].stage_out;
      assign stage_in_valid = g_stage[stage-1].stage_out_valid;
    end

    for (genvar pos = 0; pos < K_MAX; pos++) begin : g_pos
      localparam int unsigned OTHER = partner(stage, pos);
      if (OTHER == pos) begin : g_pass
        assign result[pos] = stage_in[pos];
      end else if (OTHER > pos) begin : g_low
        assign result[pos] = (stage_in[pos] > stage_in[OTHER]) ? stage_in[pos] : stage_in[OTHER];
      end else begin : g_high
        assign result[pos] = (stage_in[OTHER] > stage_in[pos]) ? stage_in[pos] : stage_in[OTHER];
      end
    end

    if (REGISTERED) begin : g_reg
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) stage_out_valid <= 1'b0;
        else stage_out_valid <= stage_in_valid;
      end

      always_ff @(posedge clk) begin
        if (stage_in_valid) stage_out <= result;
      end
    end else begin : g_comb
      assign stage_out_valid = stage_in_valid;
      assign stage_out       = result;
    end
  end

  // Sorted indices and the clamped values lam_t
  for (genvar pos = 0; pos < K_MAX; pos++) begin : g_out
    logic [31:0] key;
    assign key = g_stage[STAGES-1].stage_out[pos][ELEM_W-1:KIDX_W];
    assign out_index[pos] = ~g_stage[STAGES-1].stage_out[pos][KIDX_W-1:0];
    assign out_lambda[pos] = (key[31] && key != KEY_ZERO) ? {1'b0, key[30:0]} : FP32_ZERO;
  end
  assign out_valid = g_stage[STAGES-1].stage_out_valid;

endmodule
