// -----------------------------------------------------------------------------
// tb_main.cpp : Verilator harness for self-checking unit testbenches
// -----------------------------------------------------------------------------

// The model is built with --prefix Vtb whatever the testbench is called.

#include <cstdio>
#include <memory>

#include "Vtb.h"
#include "verilated.h"

namespace {

int g_passed = 0;
int g_failed = -1;

}  // namespace

// Called by the testbench once, just before $finish.
extern "C" void tb_report(int passed, int failed) {
  g_passed = passed;
  g_failed = failed;
}

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->quiet(true);
  // Count every assertion failure instead of stopping at the first one.
  context->errorLimit(1000000);
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vtb>(context.get());

  while (!context->gotFinish()) {
    top->eval();
    if (!top->eventsPending()) break;
    context->time(top->nextTimeSlot());
  }
  top->final();

  // A run that never reported, or stopped early, counts as failed.
  int failed = g_failed;
  if (failed < 0 || !context->gotFinish()) {
    std::printf("testbench ended without a report\n");
    failed = (failed < 0 ? 0 : failed) + 1;
  }
  failed += context->errorCount();
  std::printf("%d passed, %d failed\n", g_passed, failed);
  return failed == 0 ? 0 : 1;
}
