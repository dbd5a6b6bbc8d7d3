// Assertions on msv_regs: APB ready and error rules, interrupt level
module msv_regs_chk
  import msv_pkg::*;
  import msv_ctrl_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [APB_DATA_W-1:0] apb_prdata,
    input logic                  apb_pready,
    input logic                  apb_pslverr,
    input logic                  irq,
    input logic [     IRQ_W-1:0] irq_status,
    input logic [     IRQ_W-1:0] irq_enable,
    input logic [     IRQ_W-1:0] irq_set
);

  // No transfer is accepted while in reset
  assert property (@(posedge clk) !rst_n |-> !apb_pready);

  // Error and read data only in an access phase
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_psel && apb_penable);
  assert property (@(posedge clk) disable iff (!rst_n)
      !(apb_psel && apb_penable && !apb_pwrite) |-> (apb_prdata == '0));

  // Registered level interrupt
  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq == $past(
      |(irq_status & irq_enable)
  ));

  // An event always leaves its status bit set
  assert property (@(posedge clk) disable iff (!rst_n) |irq_set |=> ((irq_status & $past(
      irq_set
  )) == $past(
      irq_set
  )));

endmodule

bind msv_regs msv_regs_chk u_msv_regs_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .apb_psel   (apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite (apb_pwrite),
    .apb_prdata (apb_prdata),
    .apb_pready (apb_pready),
    .apb_pslverr(apb_pslverr),
    .irq        (irq),
    .irq_status (irq_status_q),
    .irq_enable (irq_enable_q),
    .irq_set    (cmd_regs_stat.irq_set)
);
