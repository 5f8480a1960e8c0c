// =============================================================================
// tb_fv_ring.cpp : clock, reset and verdict of the ring harness run
// =============================================================================

#include <cstdint>
#include <cstdio>
#include <memory>
#include <string>

#include "Vtb_fv_ring.h"
#include "verilated.h"

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  uint64_t cycles = 200000;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+cycles=", 0) == 0) cycles = std::stoull(arg.substr(8));
  }

  auto dut = std::make_unique<Vtb_fv_ring>(context.get());
  dut->clk_i = 0;
  dut->rst_ni = 0;
  dut->eval();
  for (int i = 0; i < 4; ++i) {
    dut->clk_i = !dut->clk_i;
    dut->eval();
  }
  dut->rst_ni = 1;
  dut->eval();

  uint64_t cycle = 0;
  for (; cycle < cycles && !context->gotError(); ++cycle) {
    dut->clk_i = 1;
    dut->eval();
    dut->clk_i = 0;
    dut->eval();
  }
  dut->final();

  std::printf("cycles %llu, job starts %u, completions %u, index resets %u\n",
              (unsigned long long)cycle, dut->starts_o, dut->completions_o, dut->index_resets_o);
  int result = 0;
  if (context->gotError()) {
    std::printf("FAIL formal-ring-sim: an assertion failed in cycle %llu\n",
                (unsigned long long)cycle);
    result = 1;
  } else if (dut->completions_o < 100) {
    std::printf("FAIL formal-ring-sim: only %u completions\n", dut->completions_o);
    result = 1;
  } else {
    std::printf("PASS formal-ring-sim\n");
  }
#if VM_COVERAGE
  context->coveragep()->write("coverage.dat");
#endif
  return result;
}
