#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>

#include "Vcrb_ram_unit_top.h"
#include "verilated.h"

namespace {

// one test per shape, in the order of the bench top's instances
const char *const kShapes[] = {"capture_8192x64", "problem_324x96",  "direct_1rw_256x32", "padded_1rw_300x70",
                               "row_1rw_2024x39", "grid_1rw_100x64", "direct_1r1w_128x64", "rows_1r1w_256x64",
                               "padded_1r1w_200x100", "row_1r1w_64x100"};
const int kShapeCount = sizeof(kShapes) / sizeof(kShapes[0]);

// the 8192-word fill plus about 30,000 random operations on each memory
const int kCycles = 40000;
const uint32_t kMinChecks = 10000;

}  // namespace

int main(int argc, char **argv) {
  std::string test;
  int seed = 1;
  for (int k = 1; k < argc; k++) {
    if (!strcmp(argv[k], "--test") && k + 1 < argc) {
      test = argv[++k];
    } else if (!strcmp(argv[k], "--seed") && k + 1 < argc) {
      seed = atoi(argv[++k]);
    } else if (!strcmp(argv[k], "--list")) {
      for (const char *shape : kShapes) printf("ram.%s\n", shape);
      return 0;
    }
  }
  int index = -1;
  for (int s = 0; s < kShapeCount; s++) {
    if (test == kShapes[s]) index = s;
  }
  if (index < 0) {
    printf("FAIL ram.%s: no such test\n", test.c_str());
    return 1;
  }

  auto context = std::make_unique<VerilatedContext>();
  context->randReset(2);
  context->randSeed(seed);
  auto top = std::make_unique<Vcrb_ram_unit_top>(context.get());

  top->i_clk = 0;
  top->i_rst_n = 0;
  for (int cycle = 0; cycle < kCycles; cycle++) {
    if (cycle == 4) top->i_rst_n = 1;
    top->i_clk = 1;
    top->eval();
    top->i_clk = 0;
    top->eval();
  }

  const uint32_t checks = top->o_checks[index];
  const uint32_t errors = top->o_errors[index];
  top->final();

  const std::string name = std::string("ram.") + kShapes[index];
  if (errors != 0) {
    printf("FAIL %s: %u of %u reads wrong\n", name.c_str(), errors, checks);
    return 1;
  }
  if (checks < kMinChecks) {
    printf("FAIL %s: only %u reads checked\n", name.c_str(), checks);
    return 1;
  }
  printf("PASS %s: %u reads checked\n", name.c_str(), checks);
  return 0;
}
