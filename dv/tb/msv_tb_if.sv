// Testbench interfaces of msv_top

interface msv_tb_sys_if (
    input logic clk
);
  logic        rst_n;
  logic [63:0] timebase;
  logic        slot_strobe;
  logic        irq;

  clocking cb @(posedge clk);
    default input #1step output #0;
    output rst_n;
    output timebase;
    output slot_strobe;
    input irq;
    input rst_n_seen = rst_n;
    input timebase_seen = timebase;
    input slot_strobe_seen = slot_strobe;
  endclocking
endinterface

interface msv_tb_apb_if (
    input logic clk
);
  logic [11:0] paddr;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  clocking cb @(posedge clk);
    default input #1step output #0;
    output paddr;
    output psel;
    output penable;
    output pwrite;
    output pwdata;
    output pstrb;
    output pprot;
    input prdata;
    input pready;
    input pslverr;
  endclocking
endinterface

interface msv_tb_axi_if (
    input logic clk
);
  logic [  3:0] awid;
  logic [ 63:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         awlock;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic [  3:0] awqos;
  logic         awvalid;
  logic         awready;
  logic [255:0] wdata;
  logic [ 31:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [  3:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;
  logic [  3:0] arid;
  logic [ 63:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         arlock;
  logic [  3:0] arcache;
  logic [  2:0] arprot;
  logic [  3:0] arqos;
  logic         arvalid;
  logic         arready;
  logic [  3:0] rid;
  logic [255:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic         rvalid;
  logic         rready;

  // Slave side, as seen by the memory model
  clocking cb @(posedge clk);
    default input #1step output #0;
    input awid;
    input awaddr;
    input awlen;
    input awsize;
    input awburst;
    input awlock;
    input awcache;
    input awprot;
    input awqos;
    input awvalid;
    output awready;
    input wdata;
    input wstrb;
    input wlast;
    input wvalid;
    output wready;
    output bid;
    output bresp;
    output bvalid;
    input bready;
    input arid;
    input araddr;
    input arlen;
    input arsize;
    input arburst;
    input arlock;
    input arcache;
    input arprot;
    input arqos;
    input arvalid;
    output arready;
    output rid;
    output rdata;
    output rresp;
    output rlast;
    output rvalid;
    input rready;
  endclocking
endinterface
