// Top-level testbench of msv_top
module msv_tb_top;
  import msv_tb_pkg::*;

  logic clk;

  msv_tb_sys_if sys (.clk(clk));
  msv_tb_apb_if apb (.clk(clk));
  msv_tb_axi_if axi (.clk(clk));

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  // The checkers wait for the first clock edge under reset. A flop with an asynchronous reset
  // that starts from a random value takes the reset only at an edge in simulation, and rst_n is
  // low from time zero, so the state sampled at the first edge is not yet reset.
  initial begin
    $assertoff;
    repeat (2) @(posedge clk);
    @(negedge clk);
    $asserton;
  end

  msv_top dut (
      .clk        (clk),
      .rst_n      (sys.rst_n),
      .apb_paddr  (apb.paddr),
      .apb_psel   (apb.psel),
      .apb_penable(apb.penable),
      .apb_pwrite (apb.pwrite),
      .apb_pwdata (apb.pwdata),
      .apb_pstrb  (apb.pstrb),
      .apb_pprot  (apb.pprot),
      .apb_prdata (apb.prdata),
      .apb_pready (apb.pready),
      .apb_pslverr(apb.pslverr),
      .axi_awid   (axi.awid),
      .axi_awaddr (axi.awaddr),
      .axi_awlen  (axi.awlen),
      .axi_awsize (axi.awsize),
      .axi_awburst(axi.awburst),
      .axi_awlock (axi.awlock),
      .axi_awcache(axi.awcache),
      .axi_awprot (axi.awprot),
      .axi_awqos  (axi.awqos),
      .axi_awvalid(axi.awvalid),
      .axi_awready(axi.awready),
      .axi_wdata  (axi.wdata),
      .axi_wstrb  (axi.wstrb),
      .axi_wlast  (axi.wlast),
      .axi_wvalid (axi.wvalid),
      .axi_wready (axi.wready),
      .axi_bid    (axi.bid),
      .axi_bresp  (axi.bresp),
      .axi_bvalid (axi.bvalid),
      .axi_bready (axi.bready),
      .axi_arid   (axi.arid),
      .axi_araddr (axi.araddr),
      .axi_arlen  (axi.arlen),
      .axi_arsize (axi.arsize),
      .axi_arburst(axi.arburst),
      .axi_arlock (axi.arlock),
      .axi_arcache(axi.arcache),
      .axi_arprot (axi.arprot),
      .axi_arqos  (axi.arqos),
      .axi_arvalid(axi.arvalid),
      .axi_arready(axi.arready),
      .axi_rid    (axi.rid),
      .axi_rdata  (axi.rdata),
      .axi_rresp  (axi.rresp),
      .axi_rlast  (axi.rlast),
      .axi_rvalid (axi.rvalid),
      .axi_rready (axi.rready),
      .timebase   (sys.timebase),
      .slot_strobe(sys.slot_strobe),
      .irq        (sys.irq)
  );

  initial begin
    msv_tb_env env;
    msv_tb_test test;
    string name;
    int seed;
    longint unsigned max_cycles;
    if (!$value$plusargs("TEST=%s", name)) name = "single";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    env = new(sys, apb, axi);
    if ($value$plusargs("MAX_CYCLES=%d", max_cycles)) env.max_cycles = max_cycles;
    test = create_test(name, env);
    if (test == null) begin
      msv_tb_report::fail($sformatf("no test named %s", name));
      msv_tb_report::summary();
      $finish;
    end
    msv_tb_report::note($sformatf("test %s, seed %0d", name, seed));
    test.run();
  end
endmodule
