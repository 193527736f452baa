#include <memory>
#include <string>

// Another testbench includes this file with its own top.
#ifndef TB_CLASS
#define TB_CLASS Vtb_skr_sift
#define TB_NAME "tb_skr_sift"
#include "Vtb_skr_sift.h"
#endif
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

int main(int argc, char **argv) {
  const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  context->commandArgs(argc, argv);
  const std::unique_ptr<TB_CLASS> top{new TB_CLASS{context.get(), TB_NAME}};

  while (!context->gotFinish()) {
    top->eval();
    if (!top->eventsPending()) break;
    context->time(top->nextTimeSlot());
  }
  top->final();

#if VM_COVERAGE
  // One file a test, merged afterwards.
  std::string path = "coverage.dat";
  const std::string match = context->commandArgsPlusMatch("COVERAGE_FILE=");
  if (!match.empty()) path = match.substr(std::string("+COVERAGE_FILE=").size());
  context->coveragep()->write(path);
#endif

  if (!context->gotFinish()) {
    VL_PRINTF("%%Error: the simulation stopped with nothing left to run\n");
    return 1;
  }
  return context->gotError() ? 1 : 0;
}
