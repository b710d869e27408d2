#include <algorithm>
#include <cstdio>
#include <memory>
#include <vector>

#include "crb_dfe_regs.h"
#include "tb_env.h"

namespace tb {

namespace {

// CRB_CH_OC_GAIN reset, unity gain
constexpr uint32_t OC_GAIN_RESET = 0x4000u;

struct Register {
  uint16_t addr;
  uint32_t reset_value;
  uint32_t written;
};

// global, chain and engine blocks
const std::vector<Register> &registers() {
  static const std::vector<Register> list = {
      {uint16_t(CRB_OBS_CTRL), 0u, 1u},
      {uint16_t(CRB_CHAIN_BASE(0) + CRB_CH_OC_GAIN), OC_GAIN_RESET, 0x8123u},
      {uint16_t(CRB_EXT_ADAPT_BASE + CRB_ADAPT_LEAD_IN_TIMEOUT), CRB_ADAPT_LEAD_IN_TIMEOUT_RESET, 0x00a51357u},
  };
  return list;
}

struct Release {
  int reset_clocks;
  int setup_before_end;  // 1 puts the setup clock in the last reset clock
};

// setup in reset, or before it so that access clock 1, 2 or 3 is the first reset clock
const std::vector<Release> &releases() {
  static const std::vector<Release> list = {{8, 1}, {8, 2}, {8, 3}, {8, 4}, {8, 5},  {8, 7},
                                            {2, 1}, {2, 3}, {2, 4}, {2, 5}, {8, 10}};
  return list;
}

// one transfer across the reset release
void across_release(Env &env, const std::shared_ptr<ApbOp> &op, const Release &release) {
  const std::string name = format("APB %s %04x with the setup clock %d clocks before the end of a %d-clock reset",
                                  op->write ? "write" : "read", op->addr, release.setup_before_end,
                                  release.reset_clocks);
  env.apb_hold_in_reset = true;
  for (int clock = -std::max(release.reset_clocks, release.setup_before_end); clock < 0; clock++) {
    env.set_reset(clock >= -release.reset_clocks);
    if (clock == -release.setup_before_end) env.apb_queue(op);
    env.tick();
    if (clock == -release.setup_before_end) {
      env.check(env.top().i_psel && !env.top().i_penable, name + ": no setup clock");
    } else if (clock > -release.setup_before_end) {
      env.check(env.top().i_psel && env.top().i_penable, name + ": select or enable dropped before the release");
      env.check(!op->done, name + ": answered before the release");
    }
  }
  env.set_reset(false);

  const uint64_t first = env.cycle();
  for (int access = 1; access <= 4; access++) {
    env.tick();
    env.check(env.top().i_psel && env.top().i_penable, name + ": select or enable dropped after reset");
    env.check(op->done == (access == 4), format("%s: ready in access clock %d after reset, expected only in 4",
                                                name.c_str(), access));
  }
  env.check(!op->aborted, name + ": dropped");
  env.check(op->apply_clock == first + 1, name + ": apply clock is not the second clock after reset");
  env.check(!op->slverr, name + ": pslverr");
  env.apb_hold_in_reset = false;
}

}  // namespace

TestRegistrar apb_reset_release_read("apb_reset_release_read", 20000, [](Env &env) {
  env.reset();
  int cases = 0;
  for (const Release &release : releases()) {
    for (const Register &reg : registers()) {
      env.apb_write_ok(reg.addr, reg.written);
      env.check(env.apb_read(reg.addr) == reg.written,
                format("%04x does not hold %08x before reset", reg.addr, reg.written));

      auto op = std::make_shared<ApbOp>();
      op->addr = reg.addr;
      across_release(env, op, release);
      env.check(op->rdata == reg.reset_value,
                format("read of %04x across the end of reset returned %08x, reset value %08x (setup %d clocks "
                       "before the end)",
                       reg.addr, op->rdata, reg.reset_value, release.setup_before_end));
      cases++;
    }
  }
  std::printf("reads across the end of reset: %d\n", cases);
});

TestRegistrar apb_reset_release_write("apb_reset_release_write", 20000, [](Env &env) {
  env.reset();
  int cases = 0;
  for (const Release &release : releases()) {
    for (const Register &reg : registers()) {
      auto op = std::make_shared<ApbOp>();
      op->write = true;
      op->addr = reg.addr;
      op->wdata = reg.written;
      across_release(env, op, release);
      const uint32_t seen = env.apb_read(reg.addr);
      env.check(seen == reg.written, format("write of %08x to %04x across the end of reset reads back %08x (setup %d "
                                            "clocks before the end)",
                                            reg.written, reg.addr, seen, release.setup_before_end));
      cases++;
    }
  }
  std::printf("writes across the end of reset: %d\n", cases);
});

}  // namespace tb
