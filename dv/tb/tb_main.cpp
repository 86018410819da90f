// =============================================================================
// tb_main.cpp : Simulation loop of the top-level testbench
// =============================================================================

#include <memory>

#include "Vtb_crw_hn.h"
#include "verilated.h"

int main(int argc, char** argv) {
  const std::unique_ptr<VerilatedContext> contextp{new VerilatedContext};
  contextp->threads(1);
  contextp->commandArgs(argc, argv);
  const std::unique_ptr<Vtb_crw_hn> topp{new Vtb_crw_hn{contextp.get(), ""}};

  while (!contextp->gotFinish()) {
    topp->eval();
    if (!topp->eventsPending()) break;
    contextp->time(topp->nextTimeSlot());
  }

  // Coverage is written ahead of the final processes, because the final process of each
  // slice library wrapper deletes its model, and with it the counters the file is read from
#if VM_COVERAGE
  contextp->coveragep()->write();
#endif
  topp->final();
  contextp->statsPrintSummary();
  return 0;
}
