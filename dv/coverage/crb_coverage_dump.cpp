#include <atomic>
#include <cctype>
#include <cstdlib>
#include <fstream>
#include <string>
#include <unistd.h>
#include <vector>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

// test name and seed from the command line (+test= +seed= or --test --seed)
static std::string run_name() {
  std::ifstream file("/proc/self/cmdline", std::ios::binary);
  std::vector<std::string> args;
  std::string arg;
  while (std::getline(file, arg, '\0')) args.push_back(arg);
  std::string test, seed;
  for (size_t i = 0; i < args.size(); i++) {
    if (args[i].rfind("+test=", 0) == 0) test = args[i].substr(6);
    if (args[i].rfind("+seed=", 0) == 0) seed = args[i].substr(6);
    if (args[i] == "--test" && i + 1 < args.size()) test = args[i + 1];
    if (args[i] == "--seed" && i + 1 < args.size()) seed = args[i + 1];
  }
  std::string name;
  for (char c : test + (seed.empty() ? "" : "." + seed)) {
    name += (isalnum(static_cast<unsigned char>(c)) || c == '.' || c == '-' || c == '_') ? c : '-';
  }
  return name;
}

// one file per model, because a bench can build several models in one process
extern "C" void crb_coverage_write() {
  static std::atomic<int> count{0};
  const auto *scope = static_cast<const VerilatedScope *>(svGetScope());
  const char *folder = std::getenv("CRB_COVERAGE_DIR");
  if (!scope || !folder) return;
  const std::string name = std::string(folder) + "/cov_" + run_name() + "_" + std::to_string(getpid()) + "_" +
                           std::to_string(count++) + ".dat";
  scope->contextp()->coveragep()->write(name);
}
