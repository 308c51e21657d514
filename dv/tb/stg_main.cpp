// Simulation main of every bench, which keeps the coverage of a failing run.
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#define STG_STRING(text) #text
#define STG_HEADER(top) STG_STRING(top.h)
#include STG_HEADER(STG_TOP)

int main(int argc, char** argv) {
  const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  context->threads(1);
  context->commandArgs(argc, argv);

  // A failed check stops the run without an abort, so that the coverage is still written,
  // and the exit status reports it instead.
  context->fatalOnError(false);

  const std::unique_ptr<STG_TOP> top{new STG_TOP{context.get(), ""}};
  while (!context->gotFinish()) {
    top->eval();
    if (!top->eventsPending()) break;
    context->time(top->nextTimeSlot());
  }
  top->final();

#if VM_COVERAGE
  context->coveragep()->write();
#endif
  context->statsPrintSummary();
  return context->gotError() ? 1 : 0;
}
