// Simulation loop of an instrumented testbench

#include <memory>

#include "Vmsv_tb_top.h"
#include "verilated.h"

int main(int argc, char** argv) {
  const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  context->threads(1);
  context->commandArgs(argc, argv);
  const std::unique_ptr<Vmsv_tb_top> top{new Vmsv_tb_top{context.get(), ""}};

  while (!context->gotFinish()) {
    top->eval();
    if (!top->eventsPending()) break;
    context->time(top->nextTimeSlot());
  }

  // The coverage data is written before the final processes, because the final process of
  // the design library deletes its hierarchical blocks, whose counters the data still reads
  context->coveragep()->write();
  top->final();
  context->statsPrintSummary();
  return 0;
}
