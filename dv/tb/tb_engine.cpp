#include <cmath>

#include "crb_dfe_regs.h"
#include "tb_env.h"

#include "crb_model_adapt.h"

namespace tb {

namespace {

constexpr uint16_t ENGINE_CTRL = CRB_EXT_ADAPT_BASE + CRB_ADAPT_CTRL;
constexpr uint16_t ENGINE_ENABLE = CRB_EXT_ADAPT_BASE + CRB_ADAPT_ENABLE;
constexpr uint16_t ENGINE_START = CRB_EXT_ADAPT_BASE + CRB_ADAPT_START;
constexpr uint16_t ENGINE_HOLDOFF = CRB_EXT_ADAPT_BASE + CRB_ADAPT_HOLDOFF;
constexpr uint16_t ENGINE_PEAK_MIN = CRB_EXT_ADAPT_BASE + CRB_ADAPT_PEAK_MIN;
constexpr uint16_t ENGINE_LAST_RESULT = CRB_EXT_ADAPT_BASE + CRB_ADAPT_LAST_RESULT;
constexpr uint32_t RESULT_SWAPPED = 1u << 4;

// long enough for a full shadow bank rewrite between two markers
constexpr uint64_t LONG_SYMBOL = 6000;

uint16_t chain_reg(int c, uint32_t offset) { return uint16_t(CRB_CHAIN_BASE(c) + offset); }
uint32_t lut_addr(int c, int b, int entry) { return CRB_MEM_LUT_BRANCH(c, b) + 4u * uint32_t(entry); }
uint32_t tap_word(int mem_delay, int lag) {
  return uint32_t(mem_delay) << CRB_DPD_TAP_MEM_SHIFT | (uint32_t(lag) & CRB_DPD_TAP_LAG_MASK) << CRB_DPD_TAP_LAG_SHIFT;
}

uint32_t chain_status(Env &env, int c) {
  uint32_t value = 0;
  env.model().regs().peek(chain_reg(c, CRB_CH_STATUS), &value);
  return value;
}

void wait_flip(Env &env, int c, const char *what) {
  const uint32_t bank = chain_status(env, c) & CRB_CH_STATUS_LUT_BANK;
  env.wait_until([&] { return (chain_status(env, c) & CRB_CH_STATUS_LUT_BANK) != bank; }, 3 * LONG_SYMBOL, what);
}

// software fills the shadow bank of chain c, branch b from tables[b], zero beyond
void write_shadow(Env &env, int c, const std::vector<std::vector<uint32_t>> &tables) {
  for (int b = 0; b < BRANCHES; b++) {
    const std::vector<uint32_t> table = b < int(tables.size()) ? tables[size_t(b)] : std::vector<uint32_t>(256, 0u);
    auto write = env.axi_write(lut_addr(c, b, 0), table, 1, uint8_t(b));
    env.check(write->bresp == crb::AXI_OKAY, format("shadow write of chain %d branch %d refused", c, b));
  }
}

// two random carriers on chain c, long symbols, identity tables in both banks, predistorter on
void software_tables(Env &env, int c) {
  env.reset();
  env.timing.strobe_on = true;
  env.timing.first = env.since_reset() + 30;
  env.timing.period = LONG_SYMBOL;
  for (int k = 0; k < CARRIERS && k < 2; k++) {
    env.source[c][k].pattern = CarrierSource::Pattern::RANDOM;
    env.source[c][k].amplitude = 0.25;
    env.apb_write_ok(chain_reg(c, CRB_CH_CAR_CTRL(k)), (0x4000u << CRB_CAR_CTRL_GAIN_SHIFT) | CRB_CAR_CTRL_ENABLE);
  }
  env.apb_write_ok(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
  for (int round = 0; round < 2; round++) {
    write_shadow(env, c, {std::vector<uint32_t>(256, 0x4000u)});
    env.apb_write_ok(chain_reg(c, CRB_CH_SWAP), CRB_CH_SWAP_REQUEST);
    wait_flip(env, c, "the identity swap");
  }
  env.apb_write_ok(chain_reg(c, CRB_CH_CTRL), 0);
}

using crb::SeqState;

SeqState engine_state(Env &env) { return env.model().engine().state(); }

uint32_t start_word(int c) { return CRB_ADAPT_START_START | uint32_t(c) << CRB_ADAPT_START_CHAIN_SHIFT; }

// noise-like carriers at -50 and +50 MHz on every chain, observation on, identity tables swapped in
void adapting_traffic(Env &env) {
  env.reset();
  env.timing.strobe_on = true;
  env.timing.first = env.since_reset() + 30;
  env.timing.period = 1200;
  env.obs_on = true;
  for (int c = 0; c < CHAINS; c++) {
    for (int k = 0; k < CARRIERS && k < 2; k++) {
      env.source[c][k].pattern = CarrierSource::Pattern::RANDOM;
      env.source[c][k].amplitude = 0.25;
      const double mhz = k == 0 ? -50.01 : 50.01;
      env.apb_write_ok(chain_reg(c, CRB_CH_CAR_FREQ(k)), uint32_t(int64_t(std::llround(mhz / 737.28 * 4294967296.0))));
      env.apb_write_ok(chain_reg(c, CRB_CH_CAR_CTRL(k)), (0x4000u << CRB_CAR_CTRL_GAIN_SHIFT) | CRB_CAR_CTRL_ENABLE);
    }
    env.apb_write_ok(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
  }
  for (int round = 0; round < 2; round++) {
    for (int c = 0; c < CHAINS; c++) {
      write_shadow(env, c, {std::vector<uint32_t>(256, 0x4000u)});
      env.apb_write_ok(chain_reg(c, CRB_CH_SWAP), CRB_CH_SWAP_REQUEST);
    }
    env.wait_until(
        [&] {
          for (int c = 0; c < CHAINS; c++)
            if (chain_status(env, c) & CRB_CH_STATUS_SWAP_PENDING) return false;
          return true;
        },
        3 * env.timing.period, "the identity swaps");
  }
  for (int c = 0; c < CHAINS; c++) env.apb_write_ok(chain_reg(c, CRB_CH_CTRL), 0);
  env.apb_write_ok(ENGINE_HOLDOFF, 1600);
  env.apb_write_ok(ENGINE_PEAK_MIN, 0x1000);
}

// one single-mode iteration on chain c that must end with a swap
void iteration_swapped(Env &env, int c, const std::string &what) {
  const uint64_t before = env.model().engine().iterations_ended();
  env.apb_write_ok(ENGINE_START, start_word(c));
  env.wait_until([&] { return env.model().engine().iterations_ended() > before; }, 300000, what);
  env.run(4);
  const uint32_t result = env.apb_read(ENGINE_LAST_RESULT);
  env.check(result & RESULT_SWAPPED, format("%s: LAST_RESULT %08x, expected a swap", what.c_str(), result));
}

}  // namespace

// a stop while the synthesizer converts coefficients leaves nothing behind for the next synthesis
TestRegistrar synth_stop_convert("synth_stop_convert", 3000000, [](Env &env) {
  adapting_traffic(env);
  const int c = CHAINS - 1;
  const uint32_t single = CRB_ADAPT_MODE_SINGLE;
  env.apb_write_ok(ENGINE_CTRL, single);
  env.apb_write_ok(ENGINE_ENABLE, CRB_ADAPT_ENABLE_CHAIN(c));
  env.run(10);

  // The stop lands from about 4 to 22 clocks after the synthesizer start, while the converter
  // pipeline holds parts of the 24 coefficients.
  enum class Stop { ENABLE_CLEAR, CHAIN_RESET, ENGINE_RESET };
  const struct {
    Stop stop;
    int delay;
  } cases[] = {{Stop::ENABLE_CLEAR, 0}, {Stop::CHAIN_RESET, 9}, {Stop::ENGINE_RESET, 18}};
  const char *names[] = {"enable clear", "chain reset", "adaptation reset"};
  for (const auto &k : cases) {
    const std::string what = format("%s %d clocks into the synthesis", names[int(k.stop)], k.delay);
    env.apb_write_ok(ENGINE_START, start_word(c));
    env.wait_until([&] { return engine_state(env) == SeqState::SYNTH; }, 300000, what + ": the synthesis");
    env.run(uint64_t(k.delay));
    switch (k.stop) {
      case Stop::ENABLE_CLEAR:
        env.apb_write_ok(ENGINE_ENABLE, 0);
        env.wait_until([&] { return chain_status(env, c) & CRB_CH_STATUS_LUT_SW_OWN; }, 100, what + ": the release");
        break;
      case Stop::CHAIN_RESET:
        env.apb_write_ok(CRB_CTRL, 1u << c);
        env.run(20);
        env.apb_write_ok(CRB_CTRL, 0);
        break;
      case Stop::ENGINE_RESET:
        env.apb_write_ok(ENGINE_CTRL, single | CRB_ADAPT_CTRL_RESET);
        env.run(20);
        env.apb_write_ok(ENGINE_CTRL, single);
        break;
    }
    env.wait_until([&] { return engine_state(env) == SeqState::IDLE; }, 10000, what + ": the drain");
    env.apb_write_ok(ENGINE_ENABLE, CRB_ADAPT_ENABLE_CHAIN(c));
    env.run(10);

    // the next iteration's table goes live and the DAC output is compared with the model
    iteration_swapped(env, c, what + ": the next iteration");
    env.run(2000);
  }
});

// a software swap still pending when the engine takes the bank completes with the software delays
TestRegistrar swap_pending_enable("swap_pending_enable", 400000, [](Env &env) {
  const int c = CHAINS - 1;
  software_tables(env, c);
  env.apb_write_ok(ENGINE_CTRL, CRB_ADAPT_MODE_SINGLE);

  // branch 1 rises with the magnitude, so its delays show in the output
  std::vector<uint32_t> ramp(256);
  for (int entry = 0; entry < 256; entry++) ramp[size_t(entry)] = uint32_t(entry * 24) | uint32_t(entry * 8) << 16;
  const uint32_t delays = tap_word(1, 1);

  // the last swap ended at a marker, so the next one is a whole symbol away
  write_shadow(env, c, {std::vector<uint32_t>(256, 0x4000u), ramp});
  env.apb_write_ok(chain_reg(c, CRB_CH_DPD_TAP(1)), delays);
  env.apb_write_ok(chain_reg(c, CRB_CH_SWAP), CRB_CH_SWAP_REQUEST);
  env.apb_write_ok(ENGINE_ENABLE, CRB_ADAPT_ENABLE_CHAIN(c));
  env.run(4);
  const uint32_t before = env.apb_read(chain_reg(c, CRB_CH_STATUS));
  env.check((before & CRB_CH_STATUS_SWAP_PENDING) && !(before & CRB_CH_STATUS_LUT_SW_OWN),
            format("CRB_CH_STATUS %08x, expected the software swap pending and the bank owned by the engine", before));

  wait_flip(env, c, "the pending software swap");
  env.run(4);
  const uint32_t active = env.apb_read(chain_reg(c, CRB_CH_DPD_TAP_ACTIVE(1)));
  env.check(active == delays, format("CRB_CH_DPD_TAP_ACTIVE(1) %08x after the swap, expected the software delays %08x",
                                     active, delays));
  env.apb_read(chain_reg(c, CRB_CH_DPD_TAP_ACTIVE(0)));
  env.apb_read(chain_reg(c, CRB_CH_STATUS));

  // the output runs on the new table and delays, compared with the model
  const uint64_t compared = env.compared_nonzero;
  env.run(LONG_SYMBOL);
  env.check(env.compared_nonzero > compared + LONG_SYMBOL / 2, "too few nonzero DAC beats compared after the swap");
});

}  // namespace tb
