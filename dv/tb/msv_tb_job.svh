// One job: parameters, channel, addresses and what the test expects of its record

typedef enum int {
  CHANNEL_RANDOM,
  CHANNEL_SMALL,
  CHANNEL_ZERO,
  CHANNEL_RANK_DEFICIENT,
  CHANNEL_MIN_COLUMNS,
  CHANNEL_ORTHOGONAL,
  CHANNEL_ZERO_LAST_COLUMN,
  CHANNEL_SATURATED,
  CHANNEL_DOMINANT_ENTRY
} msv_tb_channel_e;

class msv_tb_job;
  rand int unsigned m;
  rand int unsigned k;
  rand int unsigned t;
  rand int unsigned iters;
  rand bit [3:0] out_mask;
  rand int unsigned stride_extra_beats;
  rand int unsigned deadline;

  int unsigned k_limit = msv_pkg::K_MAX;
  int unsigned m_limit = msv_pkg::M_MAX;

  constraint parameters_c {
    k inside {[1 : k_limit]};
    m inside {[k : m_limit]};
    t inside {[1 : k]};
    iters inside {[1 : 31]};
    stride_extra_beats inside {[0 : 3]};
    deadline dist {
      0 := 2,
      [1 : 20000] := 1
    };
  }

  int id;
  int ring;
  bit [31:0] tag;
  bit u_int16;
  bit slot_rel;
  bit [7:0] slot_id;
  longint unsigned release_field;
  longint unsigned release_time;
  bit release_known;
  bit [63:0] descriptor_raw[8];
  bit use_raw_descriptor;

  longint unsigned in_addr;
  int unsigned in_stride;
  int unsigned u_stride;
  longint unsigned sv_addr;
  longint unsigned u_addr;
  longint unsigned gram_addr;

  // WRITE_ALLOW that admission takes for the job, -1 until the schedule admits it
  longint write_allow = -1;

  msv_tb_channel_e channel;
  int h[];

  // What the test allows in the record
  bit [7:0] allowed_outcomes;
  bit [3:0] allowed_flags;
  bit check_deadline_flag;
  bit check_latency;
  bit check_data;
  bit record_may_be_lost;

  // Model results
  int model_status;
  int gram[];
  int sigma[];
  int inv_sigma[];
  int v[];
  int u[];
  int u_scale[];
  int rank;
  int ndefl;
  int latency;

  // Observed
  bit done;
  bit aborted;
  int outcome;
  bit [3:0] flags;
  int observed_latency;
  bit [63:0] record[8];

  function new();
    allowed_outcomes = 8'b1 << OUTCOME_OK;
    allowed_flags = 4'b0001;
    check_deadline_flag = 1;
    check_latency = 1;
    check_data = 1;
  endfunction

  function void expect_outcome(int outcome_value);
    allowed_outcomes = 8'b1 << outcome_value;
  endfunction

  function void allow_outcome(int outcome_value);
    allowed_outcomes |= 8'b1 << outcome_value;
  endfunction

  function int k_quads();
    return (k + 3) / 4;
  endfunction

  function int m_quads();
    return (m + 3) / 4;
  endfunction

  function int gram_beats();
    return (k * (k + 1) + 7) / 8;
  endfunction

  function int sigma_beats();
    return (t + 3) / 4;
  endfunction

  function int v_beats();
    return t * k_quads();
  endfunction

  // The int16 format adds one beat of column shifts
  function int u_beats();
    return u_int16 ? 1 + t * ((m + 7) / 8) : t * m_quads();
  endfunction

  function int u_column_beats();
    return u_int16 ? (m + 7) / 8 : (m + 3) / 4;
  endfunction

  function int u_column_bytes();
    return u_int16 ? 8 * ((m + 1) / 2) : 8 * m;
  endfunction

  function longint unsigned u_column_addr(int column);
    return u_addr + (u_int16 ? 32 : 0) + longint'(u_stride) * column;
  endfunction

  function string describe();
    return $sformatf(
        "job %0d tag %08h ring %0d M=%0d K=%0d T=%0d iters=%0d out=%04b%s release %0d",
        id,
        tag,
        ring,
        m,
        k,
        t,
        iters,
        out_mask,
        u_int16 ? " int16" : "",
        release_time
    );
  endfunction

  // Descriptor words as in memory
  function void pack(output bit [63:0] words[8]);
    if (use_raw_descriptor) begin
      words = descriptor_raw;
      return;
    end
    words[0] = {3'b0, 5'(iters), 8'(t), 8'(k), 8'(m), tag};
    words[1] = {deadline, 16'b0, slot_id, 2'b0, slot_rel, u_int16, out_mask};
    words[2] = release_field;
    words[3] = in_addr;
    words[4] = {u_stride, in_stride};
    words[5] = sv_addr;
    words[6] = u_addr;
    words[7] = gram_addr;
  endfunction

  function bit [31:0] sample (int row, int column);
    return h[row*k+column];
  endfunction

  function void set_sample(int row, int column, int re, int im);
    h[row*k+column] = {16'(im), 16'(re)};
  endfunction

  // Channel by kind
  function void make_channel(msv_tb_channel_e kind);
    int rank_kept;
    channel = kind;
    h = new[m * k];
    for (int row = 0; row < m; row++) begin
      for (int column = 0; column < k; column++) begin
        int re;
        int im;
        re = int'($urandom_range(0, 65535)) - 32768;
        im = int'($urandom_range(0, 65535)) - 32768;
        case (kind)
          CHANNEL_SMALL: begin
            re = re / 4096;
            im = im / 4096;
          end
          CHANNEL_ZERO: begin
            re = 0;
            im = 0;
          end
          CHANNEL_MIN_COLUMNS: begin
            re = -32768;
            im = -32768;
          end
          CHANNEL_SATURATED: begin
            re = ($urandom_range(0, 1) != 0) ? 32767 : -32768;
            im = ($urandom_range(0, 1) != 0) ? 32767 : -32768;
          end
          default: begin
          end
        endcase
        set_sample(row, column, re, im);
      end
    end

    // Derived columns
    case (kind)
      CHANNEL_RANK_DEFICIENT: begin
        rank_kept = (k > 1) ? int'($urandom_range(1, k - 1)) : 1;
        for (int row = 0; row < m; row++) begin
          for (int column = rank_kept; column < k; column++) begin
            bit [31:0] source;
            source = sample (row, column % rank_kept);
            set_sample(row, column, int'($signed(source[15:0])) / 2, int'($signed(source[31:16]
                       )) / 2);
          end
        end
      end
      CHANNEL_ORTHOGONAL: begin
        // Columns of a Walsh-Hadamard pattern, so every column has the same norm
        for (int row = 0; row < m; row++) begin
          for (int column = 0; column < k; column++) begin
            int sign;
            sign = ($countones(row & column) % 2 != 0) ? -1 : 1;
            set_sample(row, column, 8192 * sign, 0);
          end
        end
      end
      CHANNEL_ZERO_LAST_COLUMN: begin
        for (int row = 0; row < m; row++) begin
          set_sample(row, k - 1, 0, 0);
        end
      end
      // One entry per column on its own row, just below full scale with a small imaginary
      // part, so every U column has a part within 2^-16 of a power of two and its int16
      // scale saturates on the positive side
      CHANNEL_DOMINANT_ENTRY: begin
        for (int row = 0; row < m; row++) begin
          for (int column = 0; column < k; column++) begin
            set_sample(row, column, 0, 0);
          end
        end
        for (int column = 0; column < k; column++) begin
          int re;
          re = 32767 - 8 * column;
          if (column % 3 == 2) re = -re;
          set_sample(column, column, re, 100 + column);
        end
      end
      default: begin
      end
    endcase
  endfunction
endclass
