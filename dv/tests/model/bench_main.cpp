// Bench main with coverage

#include "verilated.h"
#include "verilated_cov.h"
#include "Vsfl_tb_top.h"

#include <memory>

int main(int argc, char** argv) {
  const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  context->threads(1);
  context->commandArgs(argc, argv);
  const std::unique_ptr<Vsfl_tb_top> top{new Vsfl_tb_top{context.get(), ""}};

  // Simulate until $finish
  while (!context->gotFinish()) {
    top->eval();
    if (!top->eventsPending()) break;
    context->time(top->nextTimeSlot());
  }

  // Write the coverage before the final processes, and only where a file is
  // named. The final process of the library wrapper deletes the LSU model,
  // whose counters the data refers to.
  if (context->commandArgsPlusMatch("verilator+coverage+file+")[0] != '\0') {
    context->coveragep()->write();
  }
  top->final();
  context->statsPrintSummary();
  return 0;
}
