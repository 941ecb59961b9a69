// Clock for the detection-rate testbench

#include <memory>

#include "Vtb_acq_detect.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

int main(int argc, char** argv) {
  const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  context->commandArgs(argc, argv);
  const std::unique_ptr<Vtb_acq_detect> top{new Vtb_acq_detect{context.get()}};

  // Toggle the clock until the testbench finishes
  top->clk = 0;
  top->eval();
  while (!context->gotFinish()) {
    top->clk = 1;
    top->eval();
    context->timeInc(1);
    top->clk = 0;
    top->eval();
    context->timeInc(1);
  }
  top->final();
#if VM_COVERAGE
  context->coveragep()->write(context->coverageFilename());
#endif
  return 0;
}
