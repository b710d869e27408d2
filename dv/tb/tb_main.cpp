#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "tb_env.h"

int main(int argc, char **argv) {
  tb::set_plusargs(argc, argv);
  std::string name;
  uint64_t seed = 1;
  bool list = false;
  for (int n = 1; n < argc; n++) {
    if (!std::strncmp(argv[n], "+test=", 6)) name = argv[n] + 6;
    if (!std::strncmp(argv[n], "+seed=", 6)) seed = std::strtoull(argv[n] + 6, nullptr, 0);
    if (!std::strcmp(argv[n], "+list")) list = true;
    if (!std::strcmp(argv[n], "+verbose")) tb::verbose = true;
  }

  if (list) {
    for (const auto &test : tb::test_registry()) std::printf("%s\n", test.name.c_str());
    return 0;
  }

  const tb::TestCase *selected = nullptr;
  for (const auto &test : tb::test_registry())
    if (test.name == name) selected = &test;
  if (!selected) {
    std::printf("RESULT %s seed=%llu FAIL unknown test\n", name.c_str(), (unsigned long long)seed);
    return 2;
  }

  uint64_t cycles = 0;
  std::string failure;
  try {
    tb::Env env(name, seed, selected->max_cycles);
    try {
      selected->body(env);
      env.finish();
    } catch (...) {
      cycles = env.cycle();
      throw;
    }
    cycles = env.cycle();
  } catch (const tb::TestFailure &e) {
    failure = e.what();
  } catch (const std::exception &e) {
    failure = std::string("exception: ") + e.what();
  }

  if (failure.empty()) {
    std::printf("RESULT %s seed=%llu PASS cycles=%llu\n", name.c_str(), (unsigned long long)seed,
                (unsigned long long)cycles);
    return 0;
  }
  std::printf("RESULT %s seed=%llu FAIL cycles=%llu %s\n", name.c_str(), (unsigned long long)seed,
              (unsigned long long)cycles, failure.c_str());
  return 1;
}
