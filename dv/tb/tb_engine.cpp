#include <cmath>

#include "crb_dfe_regs.h"
#include "tb_env.h"

#include "crb_model_adapt.h"

namespace tb {

namespace {

constexpr uint32_t RESULT_SWAPPED = CRB_ADAPT_RESULT_SWAPPED;

// long enough for a full shadow bank rewrite between two markers
constexpr uint64_t LONG_SYMBOL = 6000;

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

uint16_t reject_counter(int c, uint32_t reason) { return uint16_t(CRB_EXT_ADAPT_BASE + CRB_ADAPT_CNT_REJECT(c, reason)); }

uint32_t rejection(int c, uint32_t reason) {
  return uint32_t(c) | CRB_ADAPT_RESULT_REJECTED | reason << CRB_ADAPT_RESULT_REASON_SHIFT;
}

// noise-like carriers at -50 and +50 MHz on every chain, observation on, identity tables swapped in
void adapting_traffic(Env &env) { adaptation_traffic(env, 0.25, 3 * 1200); }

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

// software takes the switch over during SETTLE and during LEAD_IN: the iteration ends at once as
// switch moved, before any capture
TestRegistrar switch_holdoff("switch_holdoff", 600000, [](Env &env) {
  adapting_traffic(env);
  const int c = CHAINS - 1;
  env.apb_write_ok(ENGINE_CTRL, CRB_ADAPT_MODE_SINGLE);
  env.apb_write_ok(ENGINE_ENABLE, CRB_ADAPT_ENABLE_CHAIN(c));
  env.apb_write_ok(CRB_OBS_CTRL, uint32_t((c + 1) % CHAINS));
  env.run(10);
  const uint32_t capture = env.apb_read(ENGINE_LAST_CAPTURE);

  for (SeqState step : {SeqState::SETTLE, SeqState::LEAD_IN}) {
    const char *what = step == SeqState::SETTLE ? "override in SETTLE" : "override in LEAD_IN";
    if (step == SeqState::LEAD_IN) hold_downlink_low(env);
    const uint32_t before = env.apb_read(reject_counter(c, CRB_ADAPT_REASON_SWITCH));
    const uint64_t ended = env.model().engine().iterations_ended();
    env.apb_write_ok(ENGINE_START, start_word(c));
    env.wait_until([&] { return engine_state(env) == step; }, 5000, format("%s: the step", what));
    env.run(300);
    env.check(engine_state(env) == step, format("%s: the step ended before the override", what));
    env.apb_write_ok(ENGINE_CTRL, CRB_ADAPT_MODE_SINGLE | CRB_ADAPT_CTRL_OBS_OVERRIDE);
    env.wait_until([&] { return env.model().engine().iterations_ended() > ended; }, 50, format("%s: the end", what));
    env.apb_write_ok(ENGINE_CTRL, CRB_ADAPT_MODE_SINGLE);
    env.timing.dl_always = true;

    const uint32_t result = env.apb_read(ENGINE_LAST_RESULT);
    env.check(result == rejection(c, CRB_ADAPT_REASON_SWITCH),
              format("%s: LAST_RESULT %08x, expected %08x", what, result, rejection(c, CRB_ADAPT_REASON_SWITCH)));
    const uint32_t after = env.apb_read(reject_counter(c, CRB_ADAPT_REASON_SWITCH));
    env.check(after == before + 1, format("%s: switch moved counter %u after %u", what, after, before));
    env.check(env.apb_read(ENGINE_LAST_CAPTURE) == capture, format("%s: LAST_CAPTURE changed with no capture", what));
    env.check((env.apb_read(ENGINE_STATUS) & CRB_ADAPT_STATUS_STATE_MASK) == CRB_ADAPT_STATE_IDLE,
              format("%s: the sequencer is not idle", what));
  }
});

// a software swap left pending keeps the engine in SYNTH_WAIT, writing nothing, until a marker performs
// it; the engine's own table follows
TestRegistrar synth_waits_swap("synth_waits_swap", 1500000, [](Env &env) {
  adapting_traffic(env);
  const int c = CHAINS - 1;
  env.apb_write_ok(ENGINE_CTRL, CRB_ADAPT_MODE_SINGLE);

  // no strobe, so no marker performs the software swap during the iteration
  env.timing.strobe_on = false;
  env.run(3000);
  write_shadow(env, c, {std::vector<uint32_t>(256, 0x4000u)});
  env.apb_write_ok(chain_reg(c, CRB_CH_SWAP), CRB_CH_SWAP_REQUEST);
  env.apb_write_ok(ENGINE_ENABLE, CRB_ADAPT_ENABLE_CHAIN(c));
  env.run(4);
  const uint32_t bank = env.apb_read(chain_reg(c, CRB_CH_STATUS)) & CRB_CH_STATUS_LUT_BANK;

  const uint64_t ended = env.model().engine().iterations_ended();
  env.apb_write_ok(ENGINE_START, start_word(c));
  env.wait_until([&] { return engine_state(env) == SeqState::SYNTH_WAIT; }, 300000, "SYNTH_WAIT");
  env.run(5000);
  const uint32_t status = env.apb_read(ENGINE_STATUS);
  const uint32_t chain = env.apb_read(chain_reg(c, CRB_CH_STATUS));
  env.check((status & CRB_ADAPT_STATUS_STATE_MASK) == CRB_ADAPT_STATE_SYNTH_WAIT,
            format("CRB_ADAPT_STATUS %08x 5,000 clocks into the wait, expected SYNTH_WAIT", status));
  env.check((chain & CRB_CH_STATUS_SWAP_PENDING) && (chain & CRB_CH_STATUS_LUT_BANK) == bank,
            format("CRB_CH_STATUS %08x, expected the software swap still pending", chain));

  // strobes again: the software swap, then the synthesis and the engine's swap
  env.timing.strobe_on = true;
  env.timing.first = env.since_reset() + 30;
  env.wait_until([&] { return (chain_status(env, c) & CRB_CH_STATUS_LUT_BANK) != bank; }, 3 * env.timing.period,
                 "the software swap");
  env.check(engine_state(env) == SeqState::SYNTH_WAIT || engine_state(env) == SeqState::SYNTH,
            "the engine left SYNTH_WAIT before the software swap");
  env.wait_until([&] { return env.model().engine().iterations_ended() > ended; }, 20000, "the engine's swap");
  env.run(4);
  const uint32_t result = env.apb_read(ENGINE_LAST_RESULT);
  env.check(result == (uint32_t(c) | RESULT_SWAPPED), format("LAST_RESULT %08x, expected a swap of chain %d", result, c));
  const uint32_t after = env.apb_read(chain_reg(c, CRB_CH_STATUS));
  env.check((after & CRB_CH_STATUS_LUT_BANK) == bank, format("CRB_CH_STATUS %08x, expected two flips", after));
  env.run(2000);
});

// A loop gain of 0.04 needs an inverse gain of 25, which the alignment limits to 8, so v is a third
// of x and the fitted table asks for about three times unity, beyond Q2.14. With no saturated entry
// allowed the iteration is rejected and the bank stays; with the limit at its top the next one swaps.
TestRegistrar lut_overflow("lut_overflow", 1500000, [](Env &env) {
  adapting_traffic(env);
  const int c = CHAINS - 1;
  crb::ObsConfig config = env.obs.config();
  config.loop_gain[c] = std::polar(0.04, 0.5);
  env.obs.configure(config);
  env.apb_write_ok(ENGINE_CTRL, CRB_ADAPT_MODE_SINGLE | CRB_ADAPT_CTRL_CHECK_OFF);
  env.apb_write_ok(ENGINE_ENABLE, CRB_ADAPT_ENABLE_CHAIN(c));
  env.run(10);

  const uint32_t bank = env.apb_read(chain_reg(c, CRB_CH_STATUS)) & CRB_CH_STATUS_LUT_BANK;
  const uint64_t ended = env.model().engine().iterations_ended();
  env.apb_write_ok(ENGINE_START, start_word(c));
  env.wait_until([&] { return env.model().engine().iterations_ended() > ended; }, 300000, "the first iteration");
  env.run(4);
  const uint32_t result = env.apb_read(ENGINE_LAST_RESULT);
  const uint32_t saturated = env.apb_read(ENGINE_LAST_SAT);
  env.apb_read(ENGINE_LAST_ILL);
  const uint32_t align = env.apb_read(CRB_EXT_ADAPT_BASE + CRB_ADAPT_LAST_ALIGN);
  env.check(align & CRB_ADAPT_ALIGN_GAIN_SAT, format("LAST_ALIGN %08x, expected the inverse gain limited", align));
  env.check(result == rejection(c, CRB_ADAPT_REASON_OVERFLOW),
            format("LAST_RESULT %08x with %u saturated entries, expected %08x", result, saturated,
                   rejection(c, CRB_ADAPT_REASON_OVERFLOW)));
  env.check(saturated > 0, "LAST_SAT zero after a LUT overflow");
  env.check(env.apb_read(reject_counter(c, CRB_ADAPT_REASON_OVERFLOW)) == 1, "LUT overflow counter not 1");
  env.check((env.apb_read(ENGINE_IRQ_STATUS) & (CRB_ADAPT_IRQ_REJECT | CRB_ADAPT_IRQ_ILL)) == CRB_ADAPT_IRQ_REJECT,
            "IRQ_STATUS after a LUT overflow: expected REJECT without ILL");
  env.run(2 * env.timing.period);
  env.check((env.apb_read(chain_reg(c, CRB_CH_STATUS)) & CRB_CH_STATUS_LUT_BANK) == bank,
            "the bank swapped after a LUT overflow");

  env.apb_write_ok(ENGINE_SAT_LIMIT, CRB_ADAPT_SAT_LIMIT_MASK);
  env.apb_write_ok(ENGINE_START, start_word(c));
  env.wait_until([&] { return env.model().engine().iterations_ended() > ended + 1; }, 300000, "the second iteration");
  env.run(4);
  const uint32_t second = env.apb_read(ENGINE_LAST_RESULT);
  const uint32_t second_saturated = env.apb_read(ENGINE_LAST_SAT);
  env.check(second == (uint32_t(c) | RESULT_SWAPPED),
            format("LAST_RESULT %08x with %u saturated entries under a limit of %u, expected a swap", second,
                   second_saturated, CRB_ADAPT_SAT_LIMIT_MASK));
  std::printf("saturated entries: %u rejected under SAT_LIMIT 0, %u swapped under SAT_LIMIT %u\n", saturated,
              second_saturated, CRB_ADAPT_SAT_LIMIT_MASK);
  env.check(second_saturated > 0, "the second table has no saturated entry, so the limit decided nothing");
  env.run(2000);
});

// capture memory reads while the adaptation reset is held are refused, from the clock after the
// setting write's apply clock to the clearing write's apply clock, both edges met by long bursts
TestRegistrar capture_read_reset("capture_read_reset", 600000, [](Env &env) {
  adapting_traffic(env);
  const int c = CHAINS - 1;
  env.apb_write_ok(ENGINE_CTRL, CRB_ADAPT_MODE_CAPTURE);
  env.apb_write_ok(ENGINE_START, start_word(c));
  env.wait_until([&] { return engine_state(env) == SeqState::HOLD; }, 30000, "the held capture");
  env.apb_write_ok(ENGINE_START, CRB_ADAPT_START_RELEASE);
  env.run(10);

  auto across = [&](uint32_t base, uint32_t ctrl, int first, int last, const char *what) {
    auto burst = std::make_shared<AxiBurst>();
    burst->addr = base;
    burst->beats = 256;
    env.axi_queue(burst);
    env.run(40);
    env.apb_write_ok(ENGINE_CTRL, ctrl);
    env.axi_wait(burst);
    int refused = 0;
    for (int r : burst->resp) refused += r == crb::AXI_SLVERR;
    std::printf("burst across the %s: %d of 256 beats refused\n", what, refused);
    env.check(burst->resp.front() == first && burst->resp.back() == last && refused > 0 && refused < 256,
              format("the burst across the %s does not change its answer", what));
  };
  across(CRB_MEM_TX_CAPTURE_BASE, CRB_ADAPT_MODE_CAPTURE | CRB_ADAPT_CTRL_RESET, crb::AXI_OKAY, crb::AXI_SLVERR,
         "reset set");

  env.run(20);
  for (uint32_t base : {uint32_t(CRB_MEM_TX_CAPTURE_BASE), uint32_t(CRB_MEM_OBS_CAPTURE_BASE)}) {
    auto refused = env.axi_read(base + 0x400, 16);
    for (int r : refused->resp)
      env.check(r == crb::AXI_SLVERR, format("capture read at %05x served during the adaptation reset", base));
  }
  auto write = env.axi_write(CRB_MEM_TX_CAPTURE_BASE, {0x12345678u});
  env.check(write->bresp == crb::AXI_SLVERR, "capture write not refused during the adaptation reset");

  across(CRB_MEM_OBS_CAPTURE_BASE, CRB_ADAPT_MODE_CAPTURE, crb::AXI_SLVERR, crb::AXI_OKAY, "reset clear");
  env.apb_read(ENGINE_STATUS);
});

// A short lead-in time-out. With dl high throughout, the first qualifying clock is t1 + LEAD_IN, so
// T = LEAD_IN times out and T = LEAD_IN + 1 captures in the wait's last clock. Without downlink, the
// round robin visits every chain for HOLDOFF + T + 3 clocks, and a write during a wait reaches the
// next visit.
TestRegistrar lead_in_timeout("lead_in_timeout", 1000000, [](Env &env) {
  adapting_traffic(env);
  const int c = CHAINS - 1;
  const uint32_t holdoff = 100, lead_in = 64;
  env.apb_write_ok(ENGINE_HOLDOFF, holdoff);
  env.apb_write_ok(ENGINE_LEAD_IN, lead_in);
  env.apb_write_ok(ENGINE_IRQ_STATUS, 0xf);
  env.apb_write_ok(ENGINE_CTRL, CRB_ADAPT_MODE_CAPTURE);
  const uint32_t capture = env.apb_read(ENGINE_LAST_CAPTURE);

  env.apb_write_ok(ENGINE_TIMEOUT, lead_in);
  uint64_t ended = env.model().engine().iterations_ended();
  env.apb_write_ok(ENGINE_START, start_word(c));
  env.wait_until([&] { return env.model().engine().iterations_ended() > ended; }, 1000, "the timed out capture");
  env.run(4);
  uint32_t result = env.apb_read(ENGINE_LAST_RESULT);
  env.check(result == rejection(c, CRB_ADAPT_REASON_UPLINK),
            format("T = LEAD_IN: LAST_RESULT %08x, expected %08x", result, rejection(c, CRB_ADAPT_REASON_UPLINK)));
  env.check(env.apb_read(reject_counter(c, CRB_ADAPT_REASON_UPLINK)) == 1, "T = LEAD_IN: uplink counter not 1");
  env.check(env.apb_read(ENGINE_IRQ_STATUS) == CRB_ADAPT_IRQ_REJECT, "T = LEAD_IN: IRQ_STATUS is not REJECT alone");
  env.check(env.apb_read(ENGINE_LAST_CAPTURE) == capture, "T = LEAD_IN: LAST_CAPTURE changed with no capture");
  env.check((env.apb_read(ENGINE_STATUS) & CRB_ADAPT_STATUS_STATE_MASK) == CRB_ADAPT_STATE_IDLE,
            "T = LEAD_IN: the buffers are held after a time-out");

  env.apb_write_ok(ENGINE_TIMEOUT, lead_in + 1);
  env.apb_write_ok(ENGINE_START, start_word(c));
  env.wait_until([&] { return engine_state(env) == SeqState::HOLD; }, 30000, "T = LEAD_IN + 1: the held capture");
  result = env.apb_read(ENGINE_LAST_RESULT);
  env.check(result == uint32_t(c), format("T = LEAD_IN + 1: LAST_RESULT %08x, expected a held capture", result));
  env.apb_write_ok(ENGINE_START, CRB_ADAPT_START_RELEASE);
  env.apb_write_ok(ENGINE_IRQ_STATUS, 0xf);

  // every chain without downlink in continuous mode, the select watched at the port
  const uint32_t first = 3000, second = 1800;
  std::vector<std::pair<uint64_t, int>> moves;
  int last = env.top().o_obs_chain_sel;
  env.monitors.push_back([&] {
    if (env.top().o_obs_chain_sel != last) {
      last = env.top().o_obs_chain_sel;
      moves.push_back({env.cycle(), last});
    }
  });
  hold_downlink_low(env);
  env.apb_write_ok(ENGINE_TIMEOUT, first);
  env.apb_write_ok(ENGINE_CTRL, CRB_ADAPT_MODE_CONTINUOUS);
  env.apb_write_ok(ENGINE_ENABLE, (1u << CHAINS) - 1u);
  const uint64_t visits = 2 * CHAINS + 2;
  ended = env.model().engine().iterations_ended();

  // the select may move once as the engine takes the switch, so the record starts with the second visit
  env.wait_until([&] { return engine_state(env) == SeqState::SETTLE; }, 100, "the first visit");
  env.run(10);
  moves.clear();
  env.wait_until([&] { return env.model().engine().iterations_ended() >= ended + CHAINS; }, 4 * CHAINS * first,
                 "the first round of time-outs");

  // a write during a wait reaches the visit after it
  env.wait_until([&] { return engine_state(env) == SeqState::LEAD_IN; }, 2 * first, "a lead-in wait");
  env.run(200);
  env.apb_write_ok(ENGINE_TIMEOUT, second);
  const size_t changed = moves.size();
  env.wait_until([&] { return env.model().engine().iterations_ended() >= ended + visits; }, 4 * visits * first,
                 "the time-outs");
  env.monitors.pop_back();

  const uint32_t visit_first = holdoff + first + 3, visit_second = holdoff + second + 3;
  int wrong = 0;
  for (size_t k = 1; k < moves.size(); k++) {
    const uint64_t spacing = moves[k].first - moves[k - 1].first;
    const uint64_t expected = k <= changed ? visit_first : visit_second;
    const bool next = moves[k].second == (moves[k - 1].second + 1) % CHAINS;
    std::printf("select %d after %llu clocks%s\n", moves[k].second, (unsigned long long)spacing,
                spacing == expected && next ? "" : " (wrong)");
    wrong += spacing != expected || !next;
  }
  env.check(moves.size() >= size_t(visits - 1) && wrong == 0,
            format("%d of %zu select moves off the round robin of HOLDOFF + T + 3 clocks", wrong, moves.size()));
  for (int chain = 0; chain < CHAINS; chain++)
    env.check(env.apb_read(reject_counter(chain, CRB_ADAPT_REASON_UPLINK)) >= 2,
              format("chain %d: fewer than two uplink rejections", chain));
  env.check(env.apb_read(ENGINE_IRQ_STATUS) == CRB_ADAPT_IRQ_REJECT, "continuous: IRQ_STATUS is not REJECT alone");

  // downlink back: the next visit captures
  env.timing.dl_always = true;
  env.wait_until([&] { return engine_state(env) == SeqState::CAPTURE; }, 4 * first, "a capture with downlink");
  env.apb_read(ENGINE_STATUS);
  env.apb_write_ok(ENGINE_ENABLE, 0);
  env.wait_until([&] { return engine_state(env) == SeqState::IDLE; }, 100000, "the drain");
  env.apb_read(ENGINE_LAST_RESULT);
});

// The lead-in time-out at its reset value of 2^22 clocks, with HOLDOFF and LEAD_IN at theirs, in
// capture-only mode on a chain without downlink. The select moves in t0 + 1, END is t1 + T and its
// REJECT reaches o_irq through the block bit and the output register in t1 + T + 2, so the two port
// events lie HOLDOFF + T + 3 clocks apart. A visit with T = 64 follows as a reference.
TestRegistrar lead_in_timeout_reset("lead_in_timeout_reset", 4400000, [](Env &env) {
    env.reset();
  hold_downlink_low(env);
  const uint32_t timeout = env.apb_read(ENGINE_TIMEOUT);
  const uint32_t holdoff = env.apb_read(ENGINE_HOLDOFF);
  const uint32_t lead_in = env.apb_read(ENGINE_LEAD_IN);
  env.check(timeout == 1u << 22, format("LEAD_IN_TIMEOUT reads %08x after reset", timeout));
  env.check(holdoff == 0x200 && lead_in == 0x100, format("HOLDOFF %u and LEAD_IN %u after reset", holdoff, lead_in));
  env.apb_write_ok(ENGINE_IRQ_ENABLE, CRB_ADAPT_IRQ_REJECT);
  env.apb_write_ok(CRB_IRQ_ENABLE, CRB_IRQ_BLOCK(0));
  env.apb_write_ok(ENGINE_CTRL, CRB_ADAPT_MODE_CAPTURE);
  const uint32_t capture = env.apb_read(ENGINE_LAST_CAPTURE);

  uint64_t moved = 0, raised = 0;
  int select = env.top().o_obs_chain_sel;
  bool irq = env.top().o_irq;
  env.monitors.push_back([&] {
    if (env.top().o_obs_chain_sel != select) {
      select = env.top().o_obs_chain_sel;
      if (!moved) moved = env.cycle();
    }
    if (env.top().o_irq && !irq && !raised) raised = env.cycle();
    irq = env.top().o_irq;
  });

  // the switch returns to CRB_OBS_CTRL between iterations, so the visit goes to the next chain
  auto visit = [&](uint32_t t, const char *what) {
    const int c = (select + 1) % CHAINS;
    env.check(!env.top().o_irq, format("%s: o_irq high before START", what));
    const uint32_t rejected = env.apb_read(reject_counter(c, CRB_ADAPT_REASON_UPLINK));
    moved = raised = 0;
    const uint64_t ended = env.model().engine().iterations_ended();
    env.apb_write_ok(ENGINE_START, start_word(c));
    env.wait_until([&] { return moved != 0; }, 100, format("%s: the select move", what));
    env.check(select == c, format("%s: the select moved to chain %d, not %d", what, select, c));

    // the last clock of the wait, t1 + T - 1, must still be LEAD_IN
    const uint64_t last = moved + holdoff + t;
    while (env.cycle() + 2 < last) env.tick();
    auto status = env.apb_queue(false, ENGINE_STATUS);
    env.wait_until([&] { return env.apb_idle(); }, 100, format("%s: the status read", what));
    env.check(status->apply_clock == last, format("%s: status read not placed in t1 + T - 1", what));
    env.check((status->rdata & CRB_ADAPT_STATUS_STATE_MASK) == CRB_ADAPT_STATE_LEAD_IN,
              format("%s: STATE %u in the last clock of the wait", what, status->rdata & CRB_ADAPT_STATUS_STATE_MASK));

    env.wait_until([&] { return raised != 0; }, 100, format("%s: the REJECT interrupt", what));
    env.check(env.model().engine().iterations_ended() == ended + 1, format("%s: not one iteration ended", what));
    env.check(raised - moved == holdoff + t + 3,
              format("%s: o_irq rose %llu clocks after the select move, expected HOLDOFF + T + 3 = %u", what,
                     (unsigned long long)(raised - moved), holdoff + t + 3));
    std::printf("lead_in_timeout_reset: %s, chain %d, o_irq %llu clocks after the select move\n", what, c,
                (unsigned long long)(raised - moved));
    env.run(4);
    const uint32_t result = env.apb_read(ENGINE_LAST_RESULT);
    env.check(result == rejection(c, CRB_ADAPT_REASON_UPLINK),
              format("%s: LAST_RESULT %08x, expected %08x", what, result, rejection(c, CRB_ADAPT_REASON_UPLINK)));
    env.check(env.apb_read(reject_counter(c, CRB_ADAPT_REASON_UPLINK)) == rejected + 1,
              format("%s: the uplink rejection was not counted", what));
    env.check(env.apb_read(ENGINE_IRQ_STATUS) == CRB_ADAPT_IRQ_REJECT, format("%s: IRQ_STATUS is not REJECT alone", what));
    env.check(env.apb_read(ENGINE_LAST_CAPTURE) == capture, format("%s: LAST_CAPTURE changed with no capture", what));
    env.check((env.apb_read(ENGINE_STATUS) & CRB_ADAPT_STATUS_STATE_MASK) == CRB_ADAPT_STATE_IDLE,
              format("%s: the buffers are held after a time-out", what));
    env.apb_write_ok(ENGINE_IRQ_STATUS, 0xf);
    env.run(4);
  };

  visit(timeout, "T at its reset value");
  env.apb_write_ok(ENGINE_TIMEOUT, 64);
  visit(64, "T = 64");
  env.monitors.clear();
});

}  // namespace tb
