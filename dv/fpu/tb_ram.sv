// RAM wrapper test: macro tiling against the behavioral array
module tb_ram_1p_pair #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 256,
    parameter int unsigned SEED  = 1
) (
    input  logic clk,
    output int   checks,
    output int   errors,
    output logic done
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic en;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] flop_rdata;
  logic [WIDTH-1:0] macro_rdata;
  logic [WIDTH-1:0] expected;
  logic expect_valid;

  msv_ram_1p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_flop (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(flop_rdata)
  );

  msv_ram_1p_tiled #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_macro (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(macro_rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int i = 0; i < WIDTH; i += 32) word[i+:32] = $urandom;
    return word[WIDTH-1:0];
  endfunction

  logic [WIDTH-1:0] model[DEPTH];

  initial begin
    int unsigned state;
    state = $urandom(SEED);
    checks = 0;
    errors = 0;
    done = 1'b0;
    en = 1'b0;
    we = 1'b0;
    expect_valid = 1'b0;

    // Fill every word, then random reads, writes and idle cycles
    for (int i = 0; i < int'(DEPTH) + 3000; i++) begin
      if (i < int'(DEPTH)) begin
        en   = 1'b1;
        we   = 1'b1;
        addr = ADDR_W'(i);
      end else begin
        en   = ($urandom % 4) != 0;
        we   = ($urandom % 3) == 0;
        addr = ADDR_W'($urandom % DEPTH);
      end
      wdata = random_word();
      @(posedge clk);
      if (en && !we) begin
        expected = model[addr];
        expect_valid = 1'b1;
      end
      if (en && we) model[addr] = wdata;
      #1;
      if (expect_valid) begin
        checks += 2;
        if (flop_rdata !== expected) errors++;
        if (macro_rdata !== expected) errors++;
      end
    end
    en   = 1'b0;
    done = 1'b1;
  end

endmodule

module tb_ram_1r1w_pair #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 256,
    parameter int unsigned SEED  = 1
) (
    input  logic clk,
    output int   checks,
    output int   errors,
    output logic done
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic wr_en;
  logic rd_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ADDR_W-1:0] rd_addr;
  logic [WIDTH-1:0] wr_data;
  logic [WIDTH-1:0] flop_rd_data;
  logic [WIDTH-1:0] macro_rd_data;
  logic [WIDTH-1:0] expected;
  logic expect_valid;

  msv_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_flop (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(flop_rd_data)
  );

  msv_ram_1r1w_tiled #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_macro (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(macro_rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int i = 0; i < WIDTH; i += 32) word[i+:32] = $urandom;
    return word[WIDTH-1:0];
  endfunction

  logic [WIDTH-1:0] model[DEPTH];

  initial begin
    int unsigned state;
    state = $urandom(SEED);
    checks = 0;
    errors = 0;
    done = 1'b0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    expect_valid = 1'b0;

    // Fill, then random traffic without same-address collisions
    for (int i = 0; i < int'(DEPTH) + 3000; i++) begin
      if (i < int'(DEPTH)) begin
        wr_en   = 1'b1;
        rd_en   = 1'b0;
        wr_addr = ADDR_W'(i);
        rd_addr = '0;
      end else begin
        wr_en   = ($urandom % 2) != 0;
        rd_en   = ($urandom % 3) != 0;
        wr_addr = ADDR_W'($urandom % DEPTH);
        rd_addr = ADDR_W'($urandom % DEPTH);
        if (wr_en && rd_en && wr_addr == rd_addr) wr_en = 1'b0;
      end
      wr_data = random_word();
      @(posedge clk);
      if (rd_en) begin
        expected = model[rd_addr];
        expect_valid = 1'b1;
      end
      if (wr_en) model[wr_addr] = wr_data;
      #1;
      if (expect_valid) begin
        checks += 2;
        if (flop_rd_data !== expected) errors++;
        if (macro_rd_data !== expected) errors++;
      end
    end
    wr_en = 1'b0;
    rd_en = 1'b0;
    done  = 1'b1;
  end

endmodule

module tb_ram;

  localparam int unsigned CASES = 10;

  logic clk = 1'b0;
  int checks[CASES];
  int errors[CASES];
  logic [CASES-1:0] done;

  always #5 clk = ~clk;


  // Sizes chosen to reach every macro and a multi-bank depth
  tb_ram_1p_pair #(
      .WIDTH(96),
      .DEPTH(64),
      .SEED (11)
  ) u_p0 (
      .clk(clk),
      .checks(checks[0]),
      .errors(errors[0]),
      .done(done[0])
  );
  tb_ram_1p_pair #(
      .WIDTH(80),
      .DEPTH(100),
      .SEED (12)
  ) u_p1 (
      .clk(clk),
      .checks(checks[1]),
      .errors(errors[1]),
      .done(done[1])
  );
  tb_ram_1p_pair #(
      .WIDTH(100),
      .DEPTH(300),
      .SEED (13)
  ) u_p2 (
      .clk(clk),
      .checks(checks[2]),
      .errors(errors[2]),
      .done(done[2])
  );
  tb_ram_1p_pair #(
      .WIDTH(48),
      .DEPTH(256),
      .SEED (14)
  ) u_p3 (
      .clk(clk),
      .checks(checks[3]),
      .errors(errors[3]),
      .done(done[3])
  );
  tb_ram_1p_pair #(
      .WIDTH(33),
      .DEPTH(1000),
      .SEED (15)
  ) u_p4 (
      .clk(clk),
      .checks(checks[4]),
      .errors(errors[4]),
      .done(done[4])
  );
  tb_ram_1r1w_pair #(
      .WIDTH(40),
      .DEPTH(32),
      .SEED (21)
  ) u_r0 (
      .clk(clk),
      .checks(checks[5]),
      .errors(errors[5]),
      .done(done[5])
  );
  tb_ram_1r1w_pair #(
      .WIDTH(70),
      .DEPTH(64),
      .SEED (22)
  ) u_r1 (
      .clk(clk),
      .checks(checks[6]),
      .errors(errors[6]),
      .done(done[6])
  );
  tb_ram_1r1w_pair #(
      .WIDTH(64),
      .DEPTH(128),
      .SEED (23)
  ) u_r2 (
      .clk(clk),
      .checks(checks[7]),
      .errors(errors[7]),
      .done(done[7])
  );
  tb_ram_1r1w_pair #(
      .WIDTH(64),
      .DEPTH(300),
      .SEED (24)
  ) u_r3 (
      .clk(clk),
      .checks(checks[8]),
      .errors(errors[8]),
      .done(done[8])
  );
  // Householder lane bank, a depth that is not a power of two
  tb_ram_1r1w_pair #(
      .WIDTH(64),
      .DEPTH(17),
      .SEED (25)
  ) u_r4 (
      .clk(clk),
      .checks(checks[9]),
      .errors(errors[9]),
      .done(done[9])
  );

  // Reset synchronizer: asynchronous assert, release on the second edge
  logic sync_rst_n_in;
  logic sync_rst_n_out;
  int   sync_checks = 0;
  int   sync_errors = 0;
  logic sync_done = 1'b0;

  msv_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (sync_rst_n_in),
      .rst_n_out(sync_rst_n_out)
  );

  initial begin
    sync_rst_n_in = 1'b0;
    repeat (3) @(posedge clk);
    for (int round = 0; round < 20; round++) begin
      #2 sync_rst_n_in = 1'b1;
      for (int edge_count = 1; edge_count <= 4; edge_count++) begin
        @(posedge clk);
        #1;
        sync_checks++;
        if (sync_rst_n_out !== (edge_count >= 2)) sync_errors++;
      end
      repeat ($urandom_range(3)) @(posedge clk);
      repeat ($urandom_range(1, 8)) #1;
      sync_rst_n_in = 1'b0;
      #1;
      sync_checks++;
      if (sync_rst_n_out !== 1'b0) sync_errors++;
      repeat ($urandom_range(2)) @(posedge clk);
      @(posedge clk);
      #1;
      sync_checks++;
      if (sync_rst_n_out !== 1'b0) sync_errors++;
    end
    $display("reset sync: %0d checks, %0d errors", sync_checks, sync_errors);
    sync_done = 1'b1;
  end

  // Same-address read and write, only with +COLLIDE. The checker must stop that run.
  logic collide_wr_en = 1'b0;
  logic collide_rd_en = 1'b0;
  logic [3:0] collide_addr = '0;
  logic [7:0] collide_wr_data = '0;
  logic [7:0] collide_rd_data;
  int collide_errors = 0;
  logic collide_done = 1'b0;

  msv_ram_1r1w #(
      .WIDTH(8),
      .DEPTH(16)
  ) u_collide (
      .clk    (clk),
      .wr_en  (collide_wr_en),
      .wr_addr(collide_addr),
      .wr_data(collide_wr_data),
      .rd_en  (collide_rd_en),
      .rd_addr(collide_addr),
      .rd_data(collide_rd_data)
  );

  initial begin
    if ($test$plusargs("COLLIDE")) begin
      @(negedge clk);
      collide_addr = 4'd5;
      collide_wr_data = 8'h3c;
      collide_wr_en = 1'b1;
      @(negedge clk);
      collide_wr_data = 8'hc3;
      collide_rd_en   = 1'b1;
      @(negedge clk);
      collide_wr_en = 1'b0;
      collide_rd_en = 1'b0;
      $display("collision: run went on past the checker");
      collide_errors++;
    end
    collide_done = 1'b1;
  end

  initial begin
    int passed;
    int failed;
    wait (&done && sync_done && collide_done);
    passed = 0;
    failed = 0;
    for (int i = 0; i < CASES; i++) begin
      $display("ram case %0d: %0d checks, %0d errors", i, checks[i], errors[i]);
      passed += checks[i] - errors[i];
      failed += errors[i];
      if (checks[i] == 0) failed++;
    end
    passed += sync_checks - sync_errors;
    failed += sync_errors;
    failed += collide_errors;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "RAM test failed");
    $finish;
  end

endmodule
