// Channel patterns and the DMA loader shared by the chan testbenches

typedef enum int {
  H_RANDOM,
  H_ZERO,
  H_ALL_MIN,
  H_MIN_COLUMNS,
  H_RANK_DEFICIENT,
  H_SMALL,
  H_EXTREMES
} h_pattern_e;

localparam int H_PATTERNS = 7;

// Channel of one job, row-major over the build's full row width
typedef msv_pkg::msv_cint16_t h_matrix_t[msv_pkg::M_MAX][msv_pkg::K_MAX];

function automatic logic signed [15:0] random_sample(input int low, input int high);
  return 16'($urandom_range(32'(high - low)) + low);
endfunction

function automatic logic signed [15:0] random_extreme();
  return ($urandom_range(1) == 0) ? -16'sd32768 : 16'sd32767;
endfunction

// Columns at or past K always get random data, which the stage must ignore
task automatic make_channel(input int m, input int k, input h_pattern_e pattern,
                            output h_matrix_t h);
  int base_columns;
  int weight[msv_pkg::K_MAX];
  int source[msv_pkg::K_MAX];
  bit min_column[msv_pkg::K_MAX];

  base_columns = (k > 2) ? int'($urandom_range(32'(k - 1), 1)) : 1;
  for (int col = 0; col < msv_pkg::K_MAX; col++) begin
    weight[col] = int'($urandom_range(6)) - 3;
    source[col] = int'($urandom_range(32'(base_columns - 1)));
    min_column[col] = ($urandom_range(2) == 0);
  end

  for (int row = 0; row < msv_pkg::M_MAX; row++) begin
    for (int col = 0; col < msv_pkg::K_MAX; col++) begin
      h[row][col].re = random_sample(-32768, 32767);
      h[row][col].im = random_sample(-32768, 32767);
    end
  end

  for (int row = 0; row < m; row++) begin
    for (int col = 0; col < k; col++) begin
      case (pattern)
        H_ZERO: begin
          h[row][col] = '0;
        end
        H_ALL_MIN: begin
          h[row][col].re = -16'sd32768;
          h[row][col].im = -16'sd32768;
        end
        H_MIN_COLUMNS: begin
          if (min_column[col]) begin
            h[row][col].re = -16'sd32768;
            h[row][col].im = ($urandom_range(1) == 0) ? -16'sd32768 : 16'sd0;
          end
        end
        H_SMALL: begin
          h[row][col].re = random_sample(-3, 3);
          h[row][col].im = random_sample(-3, 3);
        end
        H_EXTREMES: begin
          h[row][col].re = random_extreme();
          h[row][col].im = random_extreme();
        end
        default: begin
        end
      endcase
    end

    // Later columns are small multiples of the first few
    if (pattern == H_RANK_DEFICIENT) begin
      for (int col = 0; col < base_columns; col++) begin
        h[row][col].re = random_sample(-8000, 8000);
        h[row][col].im = random_sample(-8000, 8000);
      end
      for (int col = base_columns; col < k; col++) begin
        h[row][col].re = 16'(weight[col] * int'(h[row][source[col]].re));
        h[row][col].im = 16'(weight[col] * int'(h[row][source[col]].im));
      end
    end
  end
endtask

function automatic string pattern_name(input h_pattern_e pattern);
  case (pattern)
    H_RANDOM: return "random";
    H_ZERO: return "zero";
    H_ALL_MIN: return "all -32768";
    H_MIN_COLUMNS: return "-32768 columns";
    H_RANK_DEFICIENT: return "rank-deficient";
    H_SMALL: return "small";
    H_EXTREMES: return "extremes";
    default: return "?";
  endcase
endfunction

function automatic int granules_of(input int m);
  return (m + int'(msv_pkg::GRANULE_ROWS) - 1) / int'(msv_pkg::GRANULE_ROWS);
endfunction

// Writes the M rows of a job through the DMA port, one part of a row a cycle
task automatic dma_load(input int m, input int granule, input h_matrix_t h);
  for (int row = 0; row < m; row++) begin
    for (int part = 0; part < int'(msv_pkg::ROW_PARTS); part++) begin
      logic [msv_pkg::AXI_DATA_W-1:0] beat;
      for (int sample = 0; sample < int'(msv_pkg::SAMPLES_PER_BEAT); sample ++) begin
        int col;
        col = part * int'(msv_pkg::SAMPLES_PER_BEAT) + sample;
        beat[32*sample+:32] = (col < int'(msv_pkg::K_MAX)) ? h[row][col] : 32'hdead_beef;
      end
      @(negedge clk);
      dma_chbuf_wr_valid <= 1'b1;
      dma_chbuf_wr_row   <= msv_pkg::CHBUF_ROW_W'(granule * int'(msv_pkg::GRANULE_ROWS) + row);
      dma_chbuf_wr_part  <= msv_pkg::ROW_PART_W'(part);
      dma_chbuf_wr_data  <= beat;
    end
  end
  @(negedge clk);
  dma_chbuf_wr_valid <= 1'b0;
endtask
