// APB4 master with random idle cycles

class msv_tb_apb_driver;
  virtual msv_tb_apb_if vif;
  std::semaphore bus;
  int idle_max = 3;
  int wait_limit = 200;
  bit expect_no_wait = 1;
  int accesses;

  function new(virtual msv_tb_apb_if vif);
    this.vif = vif;
    bus = new(1);
  endfunction

  task drive_idle();
    vif.cb.psel <= 1'b0;
    vif.cb.penable <= 1'b0;
    vif.cb.pwrite <= 1'b0;
    vif.cb.paddr <= '0;
    vif.cb.pwdata <= '0;
    vif.cb.pstrb <= '0;
    vif.cb.pprot <= '0;
  endtask

  // One transfer; waits returns the access-phase cycles with PREADY low
  task automatic transfer(bit write, bit [11:0] addr, bit [31:0] write_data,
                          output bit [31:0] read_data, output bit slverr, output int waits,
                          input bit skip_idle = 0);
    bus.get(1);
    if (!skip_idle) repeat ($urandom_range(0, idle_max)) @(vif.cb);
    vif.cb.psel <= 1'b1;
    vif.cb.penable <= 1'b0;
    vif.cb.pwrite <= write;
    vif.cb.paddr <= addr;
    vif.cb.pwdata <= write ? write_data : 32'($urandom);
    // PSTRB and PPROT are ignored by the block, so they are randomized
    vif.cb.pstrb <= 4'($urandom);
    vif.cb.pprot <= 3'($urandom);
    @(vif.cb);
    vif.cb.penable <= 1'b1;
    waits = 0;
    @(vif.cb);
    while (vif.cb.pready !== 1'b1 && waits < wait_limit) begin
      waits++;
      @(vif.cb);
    end
    read_data = vif.cb.prdata;
    slverr = vif.cb.pslverr;
    msv_tb_report::check(waits < wait_limit, $sformatf("APB access to 0x%03h never completed", addr
                         ));
    if (expect_no_wait) begin
      msv_tb_report::check(waits == 0, $sformatf(
                           "APB access to 0x%03h took %0d wait states", addr, waits));
    end
    vif.cb.psel <= 1'b0;
    vif.cb.penable <= 1'b0;
    accesses++;
    bus.put(1);
  endtask

  task automatic write(bit [11:0] addr, bit [31:0] value);
    bit [31:0] unused;
    bit slverr;
    int waits;
    transfer(1'b1, addr, value, unused, slverr, waits);
    msv_tb_report::check(!slverr, $sformatf("APB write to 0x%03h got PSLVERR", addr));
  endtask

  task automatic read(bit [11:0] addr, output bit [31:0] value);
    bit slverr;
    int waits;
    transfer(1'b0, addr, '0, value, slverr, waits);
    msv_tb_report::check(!slverr, $sformatf("APB read of 0x%03h got PSLVERR", addr));
  endtask

  task automatic read64(bit [11:0] addr, output longint unsigned value);
    bit [31:0] low;
    bit [31:0] high;
    read(addr, low);
    read(addr + 12'h4, high);
    value = {high, low};
  endtask
endclass
