#include <algorithm>
#include <cmath>
#include <cstdio>
#include <fstream>
#include <map>

#include "crb_dfe_regs.h"
#include "crb_float_adapt.h"
#include "tb_env.h"

namespace tb {

namespace {

using crb::SeqState;

// engine registers, blocks 0x8000 and 0x9000
constexpr uint16_t ADAPT_CTRL = 0x8000;
constexpr uint16_t ADAPT_ENABLE = 0x8004;
constexpr uint16_t ADAPT_START = 0x8008;
constexpr uint16_t ADAPT_STATUS = 0x800c;
constexpr uint16_t ADAPT_IRQ_STATUS = 0x8010;
constexpr uint16_t ADAPT_IRQ_ENABLE = 0x8014;
constexpr uint16_t ADAPT_HOLDOFF = 0x8020;
constexpr uint16_t ADAPT_LEAD_IN = 0x8024;
constexpr uint16_t ADAPT_OBS_DELAY = 0x8028;
constexpr uint16_t ADAPT_CLIP = 0x802c;
constexpr uint16_t ADAPT_TX_POWER_MIN = 0x8030;
constexpr uint16_t ADAPT_PEAK_MIN = 0x8038;
constexpr uint16_t ADAPT_LAST_RESULT = 0x8080;
constexpr uint16_t ADAPT_LAST_CAPTURE = 0x8084;
constexpr uint16_t ADAPT_LAST_ALIGN = 0x8094;
constexpr uint16_t ADAPT_LAST_GAIN_I = 0x8098;
constexpr uint16_t ADAPT_LAST_GAIN_Q = 0x809c;
constexpr uint16_t ADAPT_LAST_V_PEAK = 0x80a0;
constexpr uint16_t ADAPT_LAST_CLOCKS = 0x80ac;
constexpr uint16_t ADAPT_LAST_ILL = 0x80a4;

constexpr uint32_t MODE_CONTINUOUS = 0;
constexpr uint32_t MODE_SINGLE = 1;
constexpr uint32_t MODE_CAPTURE = 2;
constexpr uint32_t CHECK_OFF = 1u << 4;
constexpr uint32_t OBS_OVERRIDE = 1u << 5;
constexpr uint32_t ADAPT_RESET = 1u << 8;

constexpr uint64_t SYMBOL = 1200;

uint16_t basis_reg(int j) { return uint16_t(0x9000 + 4 * j); }
uint16_t tap_reg(int b) { return uint16_t(0x9080 + 4 * b); }
uint16_t coef_reg(int j, bool imag) { return uint16_t(0x9100 + 8 * j + (imag ? 4 : 0)); }
uint16_t cnt_done_reg(int c) { return uint16_t(0x8100 + 0x40 * c); }
uint16_t cnt_reject_reg(int c, int r) { return uint16_t(0x8104 + 0x40 * c + 4 * r); }
uint32_t lut_addr(int c, int b, int entry) { return CRB_MEM_LUT_BRANCH(c, b) + 4u * uint32_t(entry); }

uint32_t freq_word(double mhz) { return uint32_t(int64_t(std::llround(mhz / 737.28 * 4294967296.0))); }

SeqState engine_state(Env &env) { return env.model().engine().state(); }

void wait_state(Env &env, SeqState state, uint64_t timeout, const char *what) {
  env.wait_until([&] { return engine_state(env) == state; }, timeout, what);
}

void wait_ended(Env &env, uint64_t before, uint64_t timeout) {
  env.wait_until([&] { return env.model().engine().iterations_ended() > before; }, timeout, "an iteration to end");
}

uint32_t peek(Env &env, uint16_t addr) {
  uint32_t value = 0;
  if (addr >= 0x8000)
    value = env.model().external_access(crb::ApbReq{true, false, addr, 0, 0}).rdata;
  else
    env.model().regs().peek(addr, &value);
  return value;
}

// the identity swaps wait at most two symbols and 1000 clocks
void traffic(Env &env, double amplitude) { adaptation_traffic(env, amplitude, 2 * SYMBOL + 1000); }

// the number the model keeps of iterations that ended, read before a step of a test
uint64_t ended(Env &env) { return env.model().engine().iterations_ended(); }

// runs one single-mode iteration on chain c and returns LAST_RESULT
uint32_t single_iteration(Env &env, int c, uint64_t timeout = 200000) {
  const uint64_t before = ended(env);
  env.apb_write_ok(ADAPT_START, 1u | uint32_t(c) << 4);
  wait_ended(env, before, timeout);
  env.run(4);
  return env.apb_read(ADAPT_LAST_RESULT);
}

// prints and counts a failed check of one case, so that the remaining cases still run
struct CaseCheck {
  int index;
  int &failures;
  void operator()(bool condition, const std::string &what) const {
    if (condition) return;
    std::printf("FAIL case %d: %s\n", index, what.c_str());
    failures++;
  }
};

void expect_reject(Env &env, int c, int reason, const char *what) {
  const uint32_t before = env.apb_read(cnt_reject_reg(c, reason));
  const uint32_t result = single_iteration(env, c);
  env.apb_read(0x8084);
  const bool rejected = (result & (1u << 5)) != 0;
  const int seen = int((result >> 8) & 0xfu);
  env.check(rejected && seen == reason && int(result & 3u) == c,
            format("%s: LAST_RESULT %08x, expected a rejection of chain %d for reason %d", what, result, c, reason));
  const uint32_t after = env.apb_read(cnt_reject_reg(c, reason));
  env.check(after == before + 1, format("%s: reject counter %u after %u", what, after, before));
}

}  // namespace

// every capture check on a case of its own, and none on a clean capture
TestRegistrar capture_checks("capture_checks", 4000000, [](Env &env) {
  traffic(env, 0.25);
  const int c = CHAINS - 1;
  env.apb_write_ok(ADAPT_CTRL, MODE_SINGLE);
  env.apb_write_ok(ADAPT_ENABLE, 1u << c);
  env.run(10);

  // a clean capture passes every check
  uint32_t result = single_iteration(env, c);
  env.check((result & (1u << 4)) != 0, format("clean capture: LAST_RESULT %08x, expected a swap", result));
  env.check(env.apb_read(cnt_done_reg(c)) == 1, "clean capture: done counter not 1");

  // uplink: dl falls for 600 clocks inside the capture window
  env.timing.dl_period = 1u << 30;
  env.timing.dl_high = 0;
  env.timing.dl_offset = 0;
  {
    const uint64_t before = ended(env);
    env.apb_write_ok(ADAPT_START, 1u | uint32_t(c) << 4);
    wait_state(env, SeqState::CAPTURE, 20000, "the capture");
    env.run(2000);
    env.timing.dl_always = false;
    env.run(600);
    env.timing.dl_always = true;
    wait_ended(env, before, 200000);
    result = env.apb_read(ADAPT_LAST_RESULT);
    env.check((result & 0xf20u) == 0x020u, format("uplink: LAST_RESULT %08x, expected reason 0", result));
  }

  // observation gap
  {
    const uint64_t before = ended(env);
    env.apb_write_ok(ADAPT_START, 1u | uint32_t(c) << 4);
    wait_state(env, SeqState::CAPTURE, 20000, "the capture");
    env.obs_gap_from = env.since_reset() + 3000;
    env.obs_gap_to = env.obs_gap_from + 1;
    wait_ended(env, before, 200000);
    result = env.apb_read(ADAPT_LAST_RESULT);
    env.check((result & 0xf20u) == 0x220u, format("gap: LAST_RESULT %08x, expected reason 2", result));
  }

  // the RF switch moved by software override during the capture
  {
    const uint64_t before = ended(env);
    env.apb_write_ok(CRB_OBS_CTRL, uint32_t((c + 1) % CHAINS));
    env.apb_write_ok(ADAPT_START, 1u | uint32_t(c) << 4);
    wait_state(env, SeqState::CAPTURE, 20000, "the capture");
    env.apb_write_ok(ADAPT_CTRL, MODE_SINGLE | OBS_OVERRIDE);
    env.run(100);
    env.apb_write_ok(ADAPT_CTRL, MODE_SINGLE);
    wait_ended(env, before, 200000);
    result = env.apb_read(ADAPT_LAST_RESULT);
    env.check((result & 0xf20u) == 0x120u, format("switch moved: LAST_RESULT %08x, expected reason 1", result));
  }

  // ADC clipping: the observation driven past full scale
  {
    crb::ObsConfig config = env.obs.config();
    const crb::ObsConfig normal = config;
    config.adc_gain = 6.0;
    env.obs.configure(config);
    expect_reject(env, c, 3, "ADC clipping");
    env.obs.configure(normal);
  }

  // low power
  env.apb_write_ok(ADAPT_TX_POWER_MIN, 0xffffffffu);
  expect_reject(env, c, 4, "low power");
  env.apb_write_ok(ADAPT_TX_POWER_MIN, 1);

  // low peak
  env.apb_write_ok(ADAPT_PEAK_MIN, 0xffff);
  expect_reject(env, c, 5, "low peak");
  env.apb_write_ok(ADAPT_PEAK_MIN, 0x1000);

  // gate closed: a long ramp after a dl rise, with no lead-in
  {
    env.apb_write_ok(chain_reg(c, CRB_CH_OC_RAMP), 10);
    env.apb_write_ok(ADAPT_LEAD_IN, 0);
    env.timing.dl_always = false;
    env.run(3000);
    const uint64_t before = ended(env);
    env.apb_write_ok(ADAPT_START, 1u | uint32_t(c) << 4);
    env.run(1700);
    env.timing.dl_always = true;
    wait_ended(env, before, 200000);
    result = env.apb_read(ADAPT_LAST_RESULT);
    env.check((result & 0xf20u) == 0x620u, format("gate closed: LAST_RESULT %08x, expected reason 6", result));
    env.apb_write_ok(ADAPT_LEAD_IN, 0x100);
    env.apb_write_ok(chain_reg(c, CRB_CH_OC_RAMP), 0);
  }

  // a clean capture again
  result = single_iteration(env, c);
  env.check((result & (1u << 4)) != 0, format("second clean capture: LAST_RESULT %08x, expected a swap", result));
  env.apb_read(0x8084);
  for (int r = 0; r < 10; r++) env.apb_read(cnt_reject_reg(c, r));
});

// capture-only mode read back through the memory port, refused while the engine owns the buffers
TestRegistrar capture_readback("capture_readback", 2000000, [](Env &env) {
  traffic(env, 0.25);
  const int c = CHAINS - 1;
  env.apb_write_ok(ADAPT_CTRL, MODE_CAPTURE);
  env.apb_write_ok(ADAPT_OBS_DELAY, 37);

  // the observation beats that the harness drives, by clock
  std::vector<std::pair<uint64_t, uint64_t>> beats;
  env.monitors.push_back([&] {
    if (env.top().i_obs_tvalid) beats.push_back({env.since_reset(), env.top().i_obs_tdata});
  });
  const uint64_t before = ended(env);
  env.apb_write_ok(ADAPT_START, 1u | uint32_t(c) << 4);

  // the capture regions answer SLVERR while the capture runs
  wait_state(env, SeqState::CAPTURE, 20000, "the capture");
  env.run(100);
  auto busy = env.axi_read(CRB_MEM_OBS_CAPTURE_BASE, 4);
  for (int r : busy->resp) env.check(r == crb::AXI_SLVERR, "capture buffer read while capturing not refused");
  wait_ended(env, before, 40000);
  wait_state(env, SeqState::HOLD, 100, "HOLD");
  env.monitors.clear();

  // both buffers read back in bursts, compared with the model by the harness
  for (uint32_t base : {CRB_MEM_TX_CAPTURE_BASE, CRB_MEM_OBS_CAPTURE_BASE})
    for (uint32_t offset = 0; offset < 0x10000u; offset += 1024) env.axi_read(base + offset, 256);

  // the observation buffer holds the beats driven from T0 + D on, independent of the model
  const auto &obs = env.model().engine().obs_buffer();
  size_t match_at = beats.size();
  for (size_t n = 0; n + 1 < beats.size() && match_at == beats.size(); n++) {
    const uint64_t word = beats[n].second;
    if (crb::pack_iq(obs[0]) == uint32_t(word) && crb::pack_iq(obs[1]) == uint32_t(word >> 32) &&
        crb::pack_iq(obs[2]) == uint32_t(beats[n + 1].second))
      match_at = n;
  }
  env.check(match_at + 8192 <= beats.size(), "observation buffer does not start on a driven beat");
  int differ = 0;
  for (int k = 0; k < 8192 && match_at + size_t(k) < beats.size(); k++) {
    const uint64_t word = beats[match_at + size_t(k)].second;
    differ += crb::pack_iq(obs[size_t(2 * k)]) != uint32_t(word) || crb::pack_iq(obs[size_t(2 * k + 1)]) != uint32_t(word >> 32);
  }
  env.check(differ == 0, format("%d observation words differ from the driven beats", differ));

  // a held capture is released, and single mode then owns the buffers during alignment
  env.check(env.apb_write(ADAPT_START, 1u | uint32_t(c) << 4), "START accepted in HOLD");
  env.apb_write_ok(ADAPT_START, 0x100);
  env.run(4);
  env.apb_read(ADAPT_STATUS);
  env.apb_write_ok(ADAPT_CTRL, MODE_SINGLE);
  env.apb_write_ok(ADAPT_ENABLE, 1u << c);
  env.run(10);
  env.apb_write_ok(ADAPT_START, 1u | uint32_t(c) << 4);
  wait_state(env, SeqState::ALIGN, 30000, "the alignment");
  env.apb_read(ADAPT_STATUS);
  auto owned = env.axi_read(CRB_MEM_TX_CAPTURE_BASE + 64, 8);
  for (int r : owned->resp) env.check(r == crb::AXI_SLVERR, "capture buffer read during alignment not refused");
  auto write = env.axi_write(CRB_MEM_TX_CAPTURE_BASE, {1, 2});
  env.check(write->bresp == crb::AXI_SLVERR, "capture buffer write not refused");
});

// a capture taken while the RF switch settles carries the old chain, one after the holdoff does not
TestRegistrar switch_settling("switch_settling", 2000000, [](Env &env) {
  traffic(env, 0.25);
  env.apb_write_ok(ADAPT_CTRL, MODE_CAPTURE);
  env.apb_write_ok(ADAPT_LEAD_IN, 0);
  const double gain = env.obs.config().adc_gain * 32768.0;
  // the switch rests on chain 0 and then on the last chain, and each capture moves it to the other one
  for (int round = 0; round < 2; round++) {
    const int c = round == 0 ? CHAINS - 1 : 0;
    const uint32_t holdoff = round == 0 ? 0 : 2048;
    env.apb_write_ok(CRB_OBS_CTRL, uint32_t(round == 0 ? 0 : CHAINS - 1));
    env.apb_write_ok(ADAPT_HOLDOFF, holdoff);
    env.run(3000);

    // driven beats and what a settled switch would have passed, by clock
    std::vector<std::pair<uint64_t, crb::Complex>> driven, clean;
    env.monitors.push_back([&] {
      const uint64_t t = env.since_reset();
      if (env.top().i_obs_tvalid)
        driven.push_back({t, crb::Complex(int16_t(env.top().i_obs_tdata & 0xffffu),
                                          int16_t((env.top().i_obs_tdata >> 16) & 0xffffu)) / gain});
      clean.push_back({t + 1, env.obs.observed(c, 0)});
    });
    const uint64_t before = ended(env);
    env.apb_write_ok(ADAPT_START, 1u | uint32_t(c) << 4);
    wait_ended(env, before, 40000);
    env.monitors.clear();

    // the first observation sample of the buffer is the sample 0 of the beat in T0 + D
    const auto &obs = env.model().engine().obs_buffer();
    const crb::Complex first = crb::Complex(obs[0].i, obs[0].q) / gain;
    size_t start = driven.size();
    for (size_t n = 0; n < driven.size() && start == driven.size(); n++)
      if (std::abs(driven[n].second - first) < 1e-9 && n + 4096 < driven.size()) start = n;
    env.check(start < driven.size(), "observation buffer start not found among the driven beats");
    std::map<uint64_t, crb::Complex> ideal(clean.begin(), clean.end());
    auto error_db = [&](size_t from, size_t count) {
      double error = 0.0, power = 0.0;
      for (size_t n = from; n < from + count; n++) {
        const crb::Complex reference = ideal[driven[start + n].first];
        error += std::norm(driven[start + n].second - reference);
        power += std::norm(reference);
      }
      return 10 * std::log10(error / power + 1e-30);
    };
    const double early = error_db(0, 256);
    const double late = error_db(3000, 1000);
    std::printf("holdoff %u: sample 0 error %.1f dB over the first 256 beats, %.1f dB over beats 3000 to 3999\n",
                holdoff, early, late);
    if (holdoff == 0)
      env.check(early > -20.0 && late < -40.0, "a capture before the holdoff does not show the switch settling");
    else
      env.check(early < -40.0 && late < -40.0, "a capture after the holdoff shows the switch settling");
    env.apb_write_ok(ADAPT_START, 0x100);
    env.run(10);
  }
});

// an all-zero capture and an uplink-only capture reach the solver with the checks off
TestRegistrar zero_capture("zero_capture", 3000000, [](Env &env) {
  traffic(env, 0.25);
  const int c = 0;
  env.apb_write_ok(ADAPT_CTRL, MODE_SINGLE | CHECK_OFF);
  env.apb_write_ok(ADAPT_ENABLE, 1u << c);
  env.run(10);
  const uint32_t bank = peek(env, chain_reg(c, CRB_CH_STATUS)) & CRB_CH_STATUS_LUT_BANK;

  for (int round = 0; round < 2; round++) {
    for (int k = 0; k < CARRIERS && k < 2; k++) env.source[c][k].amplitude = 0.0;
    if (round == 1) {
      env.timing.dl_always = false;
      env.timing.dl_period = 1u << 30;
      env.timing.dl_high = 0;
    }
    env.run(3000);
    const uint32_t result = single_iteration(env, c);
    const uint32_t ill = env.apb_read(ADAPT_LAST_ILL);
    env.check((result & 0xf30u) == 0x820u,
              format("%s capture: LAST_RESULT %08x, expected an ill-conditioned rejection with no swap",
                     round ? "uplink-only" : "all-zero", result));
    env.check(ill != 0, format("%s capture: no flag in LAST_ILL", round ? "uplink-only" : "all-zero"));
    env.apb_read(0x8094);
    env.apb_read(0x8098);
    for (int j = 0; j < 24; j++) env.apb_read(coef_reg(j, false));
    env.check((peek(env, chain_reg(c, CRB_CH_STATUS)) & CRB_CH_STATUS_LUT_BANK) == bank, "the LUT bank flipped");
  }
  env.apb_read(cnt_reject_reg(c, 8));
});

// a basis table write during an iteration reaches the next one only
TestRegistrar basis_midway("basis_midway", 3000000, [](Env &env) {
  traffic(env, 0.25);
  const int c = 0;
  env.apb_write_ok(ADAPT_CTRL, MODE_SINGLE);
  env.apb_write_ok(ADAPT_ENABLE, 1u << c);
  env.run(10);
  const uint64_t before = ended(env);
  env.apb_write_ok(ADAPT_START, 1u | uint32_t(c) << 4);
  wait_state(env, SeqState::ALIGN, 30000, "the alignment");
  for (int j = 8; j < 12; j++) env.apb_write_ok(basis_reg(j), 0x100u | uint32_t(j - 5) << 4);
  wait_ended(env, before, 200000);
  env.run(4);
  for (int j = 8; j < 12; j++)
    env.check(env.apb_read(coef_reg(j, false)) == 0 && env.apb_read(coef_reg(j, true)) == 0,
              format("basis entry %d written during the iteration has a coefficient", j));
  const uint32_t result = single_iteration(env, c);
  env.check((result & 0x30u) == 0x10u, format("second iteration: LAST_RESULT %08x", result));
  bool any = false;
  for (int j = 8; j < 12; j++) any = any || env.apb_read(coef_reg(j, false)) != 0;
  env.check(any, "the new basis entries got no coefficient in the next iteration");
});

// clearing the enable during synthesis and while the swap is pending
TestRegistrar enable_clear("enable_clear", 4000000, [](Env &env) {
  traffic(env, 0.25);
  const int c = CHAINS - 1;
  env.apb_write_ok(ADAPT_CTRL, MODE_SINGLE);
  for (SeqState when : {SeqState::SYNTH, SeqState::SWAP, SeqState::SYNTH, SeqState::SWAP}) {
    env.apb_write_ok(ADAPT_ENABLE, 1u << c);
    env.run(10);
    const uint32_t bank = peek(env, chain_reg(c, CRB_CH_STATUS)) & CRB_CH_STATUS_LUT_BANK;
    env.apb_write_ok(ADAPT_START, 1u | uint32_t(c) << 4);
    wait_state(env, when, 200000, when == SeqState::SYNTH ? "the synthesis" : "the swap request");
    env.run(uint64_t(env.rng().range(1, when == SeqState::SYNTH ? 700 : 300)));
    const bool in_synth = engine_state(env) == SeqState::SYNTH;
    env.apb_write_ok(ADAPT_ENABLE, 0);
    env.wait_until([&] { return peek(env, chain_reg(c, CRB_CH_STATUS)) & CRB_CH_STATUS_LUT_SW_OWN; }, 100,
                   "ownership to return");
    env.apb_read(chain_reg(c, CRB_CH_STATUS));
    env.apb_read(ADAPT_STATUS);
    env.wait_until([&] { return engine_state(env) == SeqState::IDLE; }, 10000, "the engine to drain");
    env.run(2 * SYMBOL);
    const uint32_t status = env.apb_read(chain_reg(c, CRB_CH_STATUS));
    env.check(!(status & CRB_CH_STATUS_SWAP_PENDING), "a withdrawn swap is still pending");
    if (in_synth) env.check((status & CRB_CH_STATUS_LUT_BANK) == bank, "the bank flipped after an abort in synthesis");

    // software owns the bank again: its writes are accepted and its swap completes
    auto w = env.axi_write(lut_addr(c, 0, 0), std::vector<uint32_t>(256, 0x4000u));
    env.check(w->bresp == crb::AXI_OKAY, "software write refused after the release");
    for (int b = 1; b < BRANCHES; b++) env.axi_write(lut_addr(c, b, 0), std::vector<uint32_t>(256, 0u));
    env.apb_write_ok(chain_reg(c, CRB_CH_SWAP), CRB_CH_SWAP_REQUEST);
    env.run(2 * SYMBOL);
  }
});

// LUT banks owned by the engine refuse the memory port and the register file
TestRegistrar lut_owned("lut_owned", 1000000, [](Env &env) {
  traffic(env, 0.25);
  for (int c = 0; c < CHAINS; c++) {
    env.apb_write_ok(ADAPT_ENABLE, 1u << c);
    env.run(3);
    auto r = env.axi_read(lut_addr(c, 0, 10), 4);
    for (int resp : r->resp) env.check(resp == crb::AXI_SLVERR, format("read of owned bank of chain %d answered", c));
    auto w = env.axi_write(lut_addr(c, 0, 10), {1, 2, 3});
    env.check(w->bresp == crb::AXI_SLVERR, format("write to owned bank of chain %d accepted", c));
    env.check(env.apb_write(chain_reg(c, CRB_CH_SWAP), CRB_CH_SWAP_REQUEST), "CRB_CH_SWAP accepted while owned");
    env.check(env.apb_write(chain_reg(c, CRB_CH_DPD_TAP(0)), 0x11), "CRB_CH_DPD_TAP accepted while owned");
    env.apb_read(chain_reg(c, CRB_CH_STATUS));
    env.apb_write_ok(ADAPT_ENABLE, 0);
    env.run(3);
    env.axi_read(lut_addr(c, 0, 10), 4);
  }
  env.apb_read(ADAPT_STATUS);
});

// the adaptation reset alone in mid-iteration, with APB and AXI accesses right after it
TestRegistrar adapt_reset("adapt_reset", 4000000, [](Env &env) {
  traffic(env, 0.25);
  env.apb_write_ok(ADAPT_ENABLE, (1u << CHAINS) - 1u);
  for (SeqState when : {SeqState::CAPTURE, SeqState::ALIGN, SeqState::ACCUM, SeqState::SOLVE, SeqState::SYNTH,
                        SeqState::SWAP}) {
    wait_state(env, when, 400000, "the step to reset in");
    env.run(uint64_t(env.rng().range(1, 50)));
    env.apb_write_ok(ADAPT_CTRL, ADAPT_RESET);
    env.run(uint64_t(env.rng().range(5, 40)));
    env.apb_read(ADAPT_STATUS);

    // The clearing write applies two clocks after its setup clock S, so the units run again from S + 4.
    // An AR valid from S + 1 is taken in S + 2 and its first beat reaches the capture unit in S + 4, and
    // a LUT write queued with it follows. The status read is the first transfer the port allows after.
    auto clear = env.apb_queue(true, ADAPT_CTRL, 0);
    auto status = env.apb_queue(false, ADAPT_STATUS);
    env.wait_until([&] { return env.apb_current() == clear; }, 100, "the reset clear to start");
    auto read = std::make_shared<AxiBurst>();
    read->addr = CRB_MEM_TX_CAPTURE_BASE;
    read->beats = 2;
    env.axi_queue(read);
    auto lut = std::make_shared<AxiBurst>();
    lut->write = true;
    lut->addr = lut_addr(0, 0, 0);
    lut->beats = 1;
    lut->data = {0x4000};
    env.axi_queue(lut);
    env.axi_wait(read);
    env.axi_wait(lut);
    env.wait_until([&] { return status->done; }, 100, "the status read");
  }
  env.apb_read(ADAPT_LAST_RESULT);
  for (int c = 0; c < CHAINS; c++) env.apb_read(cnt_done_reg(c));
});

// a chain reset during a pending engine swap; the other chains keep adapting
TestRegistrar chain_reset_swap("chain_reset_swap", 6000000, [](Env &env) {
  traffic(env, 0.25);
  env.apb_write_ok(ADAPT_ENABLE, (1u << CHAINS) - 1u);
  const int c = 0;
  env.wait_until([&] { return engine_state(env) == SeqState::SWAP && env.model().engine().chain() == c; }, 600000,
                 "a swap request of chain 0");
  env.apb_write_ok(CRB_CTRL, 1u << c);
  env.run(200);
  env.apb_read(chain_reg(c, CRB_CH_STATUS));
  env.apb_write_ok(CRB_CTRL, 0);
  uint32_t done_before[TB_CHAINS];
  for (int k = 0; k < CHAINS; k++) done_before[k] = env.apb_read(cnt_done_reg(k));
  env.run(2 * 120000 * uint64_t(CHAINS));
  for (int k = 0; k < CHAINS; k++) {
    const uint32_t done = env.apb_read(cnt_done_reg(k));
    env.check(done > done_before[k], format("chain %d stopped adapting after the chain reset of chain %d", k, c));
  }
});

namespace {

// The DPD output reaches the DAC port 13 clocks later with the conditioner's one-sample delay, and
// the observation beat follows the DAC beat by one clock, so with a PA without memory
// y[m] = g x[m - d] for d = 29 + loop delay - 2 OBS_DELAY samples, and the peak lag is d + 128.
constexpr double PATH_SAMPLES = 29.0;

// Capture and alignment engines, Accuracy: 64 lag + frac within 1 of 64 times the true peak lag,
// for peak lags 6 to 249 and noise-like signals of 2,000 to 8,000 LSB rms occupying 0.25 to 0.3 of
// the sample rate
constexpr double DELAY_LIMIT = 1.0;
constexpr int REFINED_FIRST = 6;
constexpr int REFINED_LAST = 249;
constexpr double RMS_LOW = 2000.0;
constexpr double RMS_HIGH = 8000.0;
constexpr double BAND_LOW = 0.25;
constexpr double BAND_HIGH = 0.3;

// carrier amplitude that puts the TX buffer near 5,000 LSB rms
constexpr double ALIGN_AMPLITUDE = 0.14;

// The chapter gives no accuracy of the inverse gain, so the testbench takes abs((gi + j gq) g / 2^14 - 1)
// at most 0.02, which bounds the magnitude to 2 % and the phase to 0.02 rad.
constexpr double GAIN_LIMIT = 0.02;

// the floating-point twin must find the true delay much closer than the engine, or the
// harness's path delay is wrong
constexpr double TWIN_LIMIT = 0.5;

struct AlignCase {
  int chain = 0;
  double loop_delay = 0.0;  // samples
  crb::Complex loop_gain{1.0, 0.0};
  int obs_delay = 0;        // clocks
};

struct AlignSeen {
  uint32_t result = 0;
  int lag = 0;
  int frac = 0;
  bool gain_sat = false;
  bool quality_low = false;
  bool lag_edge = false;
  int gain_i = 0;
  int gain_q = 0;
  int v_peak = 0;
  double twin_lag = 0.0;
  crb::Complex twin_gain;
  double v_largest = 0.0;
  double tx_rms = 0.0;
  double obs_rms = 0.0;
  double band = 0.0;
  // delay and gain of the PA's best linear fit, added to the loop's
  double pa_delay = 0.0;
  crb::Complex pa_gain{1.0, 0.0};

  int reason() const { return (result & (1u << 5)) ? int((result >> 8) & 0xfu) : -1; }
  double delay() const { return 64.0 * lag + frac; }
};

// 99 % occupied bandwidth of a buffer as a fraction of the sample rate, from the mean periodogram
// of 1,024-sample segments
double occupied_band(const std::vector<crb::Iq> &buffer) {
  constexpr int SIZE = 1024;
  std::vector<double> power(SIZE, 0.0);
  for (size_t start = 0; start + SIZE <= buffer.size(); start += SIZE) {
    std::vector<crb::Complex> bins(SIZE);
    for (int n = 0; n < SIZE; n++) {
      int reversed = 0;
      for (int bit = 1, mirror = SIZE / 2; bit < SIZE; bit <<= 1, mirror >>= 1)
        if (n & bit) reversed |= mirror;
      const double window = 0.5 - 0.5 * std::cos(2.0 * M_PI * n / SIZE);
      bins[size_t(reversed)] = crb::Complex(buffer[start + size_t(n)].i, buffer[start + size_t(n)].q) * window;
    }
    for (int span = 2; span <= SIZE; span <<= 1) {
      const crb::Complex turn = std::polar(1.0, -2.0 * M_PI / span);
      for (int first = 0; first < SIZE; first += span) {
        crb::Complex factor(1.0, 0.0);
        for (int k = 0; k < span / 2; k++) {
          const crb::Complex even = bins[size_t(first + k)];
          const crb::Complex odd = bins[size_t(first + k + span / 2)] * factor;
          bins[size_t(first + k)] = even + odd;
          bins[size_t(first + k + span / 2)] = even - odd;
          factor *= turn;
        }
      }
    }
    for (int k = 0; k < SIZE; k++) power[size_t(k)] += std::norm(bins[size_t(k)]);
  }

  // bins from the most negative frequency up, cut at 0.5 % and 99.5 % of the power
  double total = 0.0;
  for (double value : power) total += value;
  double sum = 0.0;
  int low = -1, high = -1;
  for (int n = 0; n < SIZE; n++) {
    sum += power[size_t((n + SIZE / 2) % SIZE)];
    if (low < 0 && sum >= 0.005 * total) low = n;
    if (high < 0 && sum >= 0.995 * total) high = n;
  }
  return double(high - low + 1) / SIZE;
}

double true_peak(const AlignCase &k) { return PATH_SAMPLES + k.loop_delay - 2.0 * k.obs_delay + 128.0; }

crb::Complex true_gain(Env &env, const AlignCase &k) { return k.loop_gain * env.obs.config().adc_gain; }

enum class AlignPa { LINEAR, MEMORY, WIENER };

// The PA of a capture's TX buffer, replayed from rest, fitted as g x(n - tau) by the least error over
// delays within one sample, first in steps of 1/16 and then of 1/1024 sample.
void fit_pa(const crb::ObsConfig &config, const std::vector<crb::Iq> &tx, double *delay, crb::Complex *gain) {
  const int BULK = crb::ObsLoop::FIR_TAPS / 2;
  const size_t first = 64;
  std::vector<crb::Complex> x(tx.size()), y(tx.size());
  crb::PaModel polynomial(config.pa);
  crb::WienerPaModel wiener;
  wiener.reset();
  for (size_t n = 0; n < tx.size(); n++) {
    x[n] = crb::Complex(tx[n].i, tx[n].q) / 32768.0;
    y[n] = config.pa_kind == crb::PaKind::WIENER ? wiener.step(x[n]) : polynomial.step(x[n]);
  }
  auto error = [&](double tau, crb::Complex *best_gain) {
    crb::ObsLoop shift;
    shift.configure(crb::Complex(1.0, 0.0), BULK + 2.0 + tau);
    std::vector<crb::Complex> moved(x.size());
    for (size_t n = 0; n < x.size(); n++) moved[n] = shift.step(x[n]);
    crb::Complex cross(0.0, 0.0);
    double power = 0.0;
    for (size_t n = first; n + BULK + 2 < x.size(); n++) {
      cross += y[n] * std::conj(moved[n + BULK + 2]);
      power += std::norm(moved[n + BULK + 2]);
    }
    const crb::Complex g = cross / power;
    double sum = 0.0;
    for (size_t n = first; n + BULK + 2 < x.size(); n++) sum += std::norm(y[n] - g * moved[n + BULK + 2]);
    *best_gain = g;
    return sum;
  };
  double best = -1.0, best_error = 0.0;
  crb::Complex g;
  for (double step : {1.0 / 16.0, 1.0 / 1024.0}) {
    const double centre = best < -0.5 ? 0.0 : best;
    const double span = step == 1.0 / 16.0 ? 1.0 : 1.0 / 16.0;
    for (double tau = centre - span; tau <= centre + span + 1e-9; tau += step) {
      crb::Complex trial;
      const double e = error(tau, &trial);
      if (best < -0.5 || e < best_error) {
        best_error = e;
        best = tau;
        g = trial;
      }
    }
  }
  *delay = best;
  *gain = g;
}

// noise-like two-carrier traffic, single mode on every chain, interrupts on; a PA without memory
// unless a memory PA is asked for
void align_setup(Env &env, AlignPa pa = AlignPa::LINEAR) {
  traffic(env, ALIGN_AMPLITUDE);
  crb::ObsConfig config = env.obs.config();
  if (pa == AlignPa::LINEAR) config.pa = crb::PaModel::linear();
  if (pa == AlignPa::WIENER) config.pa_kind = crb::PaKind::WIENER;
  env.obs.configure(config);
  env.apb_write_ok(ADAPT_CTRL, MODE_SINGLE);
  env.apb_write_ok(ADAPT_ENABLE, (1u << CHAINS) - 1u);
  env.apb_write_ok(ADAPT_IRQ_ENABLE, 0xf);
  env.run(10);
}

// One iteration on the loop of the case. PEAK_MIN 0xFFFF rejects it after the alignment check,
// so only the capture and the estimation run.
AlignSeen align_run(Env &env, const AlignCase &k, uint32_t peak_min) {
  crb::ObsConfig config = env.obs.config();
  config.loop_delay[k.chain] = k.loop_delay;
  config.loop_gain[k.chain] = k.loop_gain;
  config.seed = env.rng().next();
  env.obs.configure(config);
  env.apb_write_ok(ADAPT_OBS_DELAY, uint32_t(k.obs_delay));
  env.apb_write_ok(ADAPT_PEAK_MIN, peak_min);

  AlignSeen seen;
  seen.result = single_iteration(env, k.chain);
  env.apb_read(ADAPT_LAST_CAPTURE);
  const uint32_t align = env.apb_read(ADAPT_LAST_ALIGN);
  seen.lag = int(align & CRB_ADAPT_ALIGN_LAG_MASK);
  seen.frac = int((align >> CRB_ADAPT_ALIGN_FRAC_SHIFT) & CRB_ADAPT_ALIGN_FRAC_MASK);
  seen.gain_sat = align & CRB_ADAPT_ALIGN_GAIN_SAT;
  seen.quality_low = align & (1u << 17);
  seen.lag_edge = align & (1u << 18);
  seen.gain_i = int32_t(env.apb_read(ADAPT_LAST_GAIN_I));
  seen.gain_q = int32_t(env.apb_read(ADAPT_LAST_GAIN_Q));
  seen.v_peak = int(env.apb_read(ADAPT_LAST_V_PEAK));
  env.apb_write_ok(ADAPT_IRQ_STATUS, 0xf);

  // the buffers of the capture, equal to the RTL's by the lockstep comparison
  const auto &engine = env.model().engine();
  const crb::AdaptFloatModel::Alignment twin = crb::AdaptFloatModel::align(engine.tx_buffer(), engine.obs_buffer());
  seen.twin_lag = twin.lag;
  seen.twin_gain = twin.gain;
  for (const crb::FitPair &pair : crb::align_pairs(engine.tx_buffer(), engine.obs_buffer(), engine.last_align()))
    seen.v_largest = std::max(seen.v_largest, std::hypot(double(pair.v.i), double(pair.v.q)));
  auto rms = [](const std::vector<crb::Iq> &buffer) {
    double sum = 0.0;
    for (const crb::Iq &value : buffer) sum += double(value.i) * value.i + double(value.q) * value.q;
    return std::sqrt(sum / double(buffer.size()));
  };
  seen.tx_rms = rms(engine.tx_buffer());
  seen.obs_rms = rms(engine.obs_buffer());
  seen.band = occupied_band(engine.tx_buffer());
  if (config.pa_kind == crb::PaKind::WIENER || config.pa != crb::PaModel::linear())
    fit_pa(config, engine.tx_buffer(), &seen.pa_delay, &seen.pa_gain);
  return seen;
}

// Checks of one in-window case, every failure counted and printed. A case expected to pass the
// alignment check ends on the low peak check (reason 5) with no alignment flag. The delay is held to
// the chapter's accuracy only inside its conditions, and printed otherwise.
int align_judge(Env &env, int index, const AlignCase &k, const AlignSeen &seen, bool check_gain) {
  const double peak = true_peak(k) + seen.pa_delay;
  const double error = seen.delay() - 64.0 * peak;
  const double twin_error = 64.0 * (seen.twin_lag - peak);
  const crb::Complex inverse(seen.gain_i / 16384.0, seen.gain_q / 16384.0);
  const crb::Complex gain = true_gain(env, k) * seen.pa_gain;
  const double gain_error = std::abs(inverse * gain - 1.0);
  const double twin_gain_error = std::abs(seen.twin_gain / gain - 1.0);
  const int coarse = int(std::lround(peak));
  const bool stated = coarse >= REFINED_FIRST && coarse <= REFINED_LAST && seen.tx_rms >= RMS_LOW &&
                      seen.tx_rms <= RMS_HIGH && seen.obs_rms >= RMS_LOW && seen.obs_rms <= RMS_HIGH &&
                      seen.band >= BAND_LOW && seen.band <= BAND_HIGH;
  std::printf("case %2d chain %d: true peak %9.4f, lag %3d frac %2d, error %+6.2f/64%s, twin %+6.3f/64, "
              "gain %7d %7d error %.4f, twin %.4f, v_peak %d over %.1f, rms %.0f %.0f, band %.3f, flags %d%d%d, "
              "result %08x, PA delay %+.4f gain %.4f %+.4f\n",
              index, k.chain, peak, seen.lag, seen.frac, error, stated ? "" : " (not stated)", twin_error,
              seen.gain_i, seen.gain_q, gain_error, twin_gain_error, seen.v_peak, seen.v_largest, seen.tx_rms,
              seen.obs_rms, seen.band, seen.gain_sat, seen.quality_low, seen.lag_edge, seen.result, seen.pa_delay,
              seen.pa_gain.real(), seen.pa_gain.imag());
  int failures = 0;
  const CaseCheck expect{index, failures};
  expect(seen.reason() == 5 && int(seen.result & 3u) == k.chain,
         format("LAST_RESULT %08x, expected the low peak rejection of chain %d after the alignment", seen.result,
                k.chain));
  expect(!seen.quality_low && !seen.lag_edge, "alignment flagged as poor inside the window");
  if (stated) expect(std::abs(error) <= DELAY_LIMIT, format("delay off by %.2f/64 sample", error));
  expect(std::abs(twin_error) <= TWIN_LIMIT, format("floating-point twin off by %.3f/64 sample", twin_error));
  expect(seen.v_largest <= seen.v_peak, "an aligned pair exceeds v_peak");
  if (check_gain) {
    expect(!seen.gain_sat, "inverse gain saturated");
    expect(gain_error <= GAIN_LIMIT, format("inverse gain off by %.4f", gain_error));
  }
  return failures;
}

// fractional loop delays over the whole step, both ends included, with known gains on every chain
void frac_sweep(Env &env, AlignPa pa) {
  align_setup(env, pa);
  const int CASES = 20;
  int failures = 0;
  for (int index = 0; index < CASES; index++) {
    AlignCase k;
    k.chain = index % CHAINS;
    k.loop_delay = 16 + (7 * index) % 61 + (63.0 / 64.0) * index / (CASES - 1);
    k.obs_delay = (11 * index) % 70;
    k.loop_gain = std::polar(0.45 + 0.05 * ((5 * index) % 9), 0.9 * index);
    failures += align_judge(env, index, k, align_run(env, k, 0xffff), true);
  }
  env.check(failures == 0, format("%d checks failed over %d delays", failures, CASES));
}

// peak lags on the window edges and beyond report poor alignment, lags just inside do not
void lag_edges(Env &env, AlignPa pa) {
  align_setup(env, pa);
  int failures = 0;
  auto judge_poor = [&](int index, const AlignCase &k, bool edge) {
    const AlignSeen seen = align_run(env, k, 0x1000);
    std::printf("case %2d chain %d: true peak %9.4f, lag %3d frac %2d, flags %d%d%d, result %08x\n", index,
                k.chain, true_peak(k), seen.lag, seen.frac, seen.gain_sat, seen.quality_low, seen.lag_edge,
                seen.result);
    bool good = seen.reason() == 7 && int(seen.result & 3u) == k.chain && (seen.quality_low || seen.lag_edge);
    if (edge) {
      const int expected_lag = int(std::lround(true_peak(k) + seen.pa_delay));
      good = good && seen.lag_edge && seen.lag == expected_lag && seen.frac == 0;
    }
    if (!good) {
      std::printf("FAIL case %d: expected a poor alignment rejection%s\n", index,
                  edge ? " with LAG_EDGE, the edge lag and frac 0" : "");
      failures++;
    }
  };

  // peak lag 0 and 255
  const double at_zero = -PATH_SAMPLES - 128.0 + 200.0;
  judge_poor(0, AlignCase{0, at_zero, {0.7, 0.3}, 100}, true);
  judge_poor(1, AlignCase{CHAINS - 1, 255.0 - 128.0 - PATH_SAMPLES, {0.6, -0.2}, 0}, true);

  // beyond either edge
  judge_poor(2, AlignCase{0, at_zero - 1.0, {0.7, 0.3}, 100}, false);
  judge_poor(3, AlignCase{CHAINS - 1, at_zero - 0.6 + 20.0, {-0.5, 0.4}, 120}, false);
  judge_poor(4, AlignCase{0, 256.0 - 128.0 - PATH_SAMPLES, {0.6, -0.2}, 0}, false);
  judge_poor(5, AlignCase{CHAINS - 1, 290.4 - 128.0 - PATH_SAMPLES, {0.3, 0.6}, 0}, false);

  // just inside: peak lag 1 and 254, a delay that rounds to lag 0, a quarter inside, and both ends of
  // the refinement range
  const AlignCase inside[] = {
      {0, at_zero + 1.0, {0.7, 0.3}, 100},
      {CHAINS - 1, at_zero + 0.75, {-0.6, -0.3}, 100},
      {0, 254.0 - 128.0 - PATH_SAMPLES, {0.5, 0.5}, 0},
      {CHAINS - 1, 254.25 - 128.0 - PATH_SAMPLES, {0.2, -0.7}, 0},
      {0, at_zero + 5.0, {0.6, 0.1}, 100},
      {CHAINS - 1, at_zero + 6.0, {-0.3, 0.6}, 100},
      {0, 249.0 - 128.0 - PATH_SAMPLES, {0.4, 0.5}, 0},
      {CHAINS - 1, 249.9 - 128.0 - PATH_SAMPLES, {0.7, 0.0}, 0},
  };
  int index = 6;
  for (const AlignCase &k : inside) failures += align_judge(env, index++, k, align_run(env, k, 0xffff), true);
  env.check(failures == 0, format("%d checks failed", failures));
}

// the inverse gain over magnitude and phase, and limited parts beyond 8
void gains(Env &env, AlignPa pa) {
  align_setup(env, pa);
  int failures = 0;
  const crb::Complex gains[] = {{1.0, 0.0}, {0.0, 0.9}, {-0.8, 0.0}, {0.35, -0.35}, {0.2, 0.0}};
  int index = 0;
  for (const crb::Complex &gain : gains) {
    const AlignCase k{index % CHAINS, 40.0 + 3.3 * index, gain, 0};
    failures += align_judge(env, index, k, align_run(env, k, 0xffff), true);
    index++;
  }

  // 1/g = 10 at 200 degrees, then 10 at 110 degrees: one part beyond the limit, the other not
  for (double degrees : {-200.0, -110.0}) {
    const AlignCase k{index % CHAINS, 52.5, std::polar(0.1, degrees * M_PI / 180.0), 0};
    const AlignSeen seen = align_run(env, k, 0xffff);
    failures += align_judge(env, index, k, seen, false);
    const crb::Complex inverse = 16384.0 / (true_gain(env, k) * seen.pa_gain);
    const bool real_over = std::abs(inverse.real()) > 131071.0;
    const int limited = real_over ? seen.gain_i : seen.gain_q;
    const double free_part = real_over ? inverse.imag() : inverse.real();
    const int other = real_over ? seen.gain_q : seen.gain_i;
    const double expect_limited = real_over ? inverse.real() : inverse.imag();
    if (!seen.gain_sat || std::abs(limited) != 131071 || (limited > 0) != (expect_limited > 0) ||
        std::abs(other - free_part) > GAIN_LIMIT * std::abs(inverse)) {
      std::printf("FAIL case %d: expected GAIN_SAT with the %s part at %s131071 and the other near %.0f\n", index,
                  real_over ? "real" : "imaginary", expect_limited > 0 ? "+" : "-", free_part);
      failures++;
    }
    index++;
  }
  env.check(failures == 0, format("%d checks failed", failures));
}

}  // namespace

TestRegistrar align_frac_sweep("align_frac_sweep", 1500000, [](Env &env) { frac_sweep(env, AlignPa::LINEAR); });
TestRegistrar align_lag_edges("align_lag_edges", 1000000, [](Env &env) { lag_edges(env, AlignPa::LINEAR); });
TestRegistrar align_gains("align_gains", 800000, [](Env &env) { gains(env, AlignPa::LINEAR); });

// the same cases through the memory PA models of the closed-loop targets, outside the conditions of the
// chapter's accuracy; the delay and gain are judged against the loop's plus those of the PA's best
// linear fit
TestRegistrar align_frac_sweep_memory("align_frac_sweep_memory", 1500000,
                                      [](Env &env) { frac_sweep(env, AlignPa::MEMORY); });
TestRegistrar align_lag_edges_memory("align_lag_edges_memory", 1000000,
                                     [](Env &env) { lag_edges(env, AlignPa::MEMORY); });
TestRegistrar align_gains_memory("align_gains_memory", 800000, [](Env &env) { gains(env, AlignPa::MEMORY); });
TestRegistrar align_frac_sweep_wiener("align_frac_sweep_wiener", 1500000,
                                      [](Env &env) { frac_sweep(env, AlignPa::WIENER); });

namespace {

// The fine delay of a capture worked out on the chapter's integer steps, with the values of the
// refinement that the engine's registers do not show.
struct Refinement {
  int peak = 0;
  int first = 0;  // J0
  bool refined = false;
  int64_t n = 0;
  int64_t w = 0;
  int64_t quotient = 0;  // before the limit of 16
  int delay = 0;         // J
};

struct LagMagnitude {
  int64_t m = 0;
  int e = 0;
  unsigned __int128 value() const { return (unsigned __int128)m << (2 * e); }
};

int bit_length(uint64_t value) {
  int bits = 0;
  for (; value; value >>= 1) bits++;
  return bits;
}

uint64_t square_root(uint64_t value) {
  uint64_t root = uint64_t(std::sqrt(double(value)));
  while (root * root > value) root--;
  while ((root + 1) * (root + 1) <= value) root++;
  return root;
}

LagMagnitude magnitude(int64_t re, int64_t im) {
  const uint64_t a = uint64_t(std::llabs(re));
  const uint64_t b = uint64_t(std::llabs(im));
  LagMagnitude q;
  q.e = std::max(0, bit_length(a | b) - 15);
  const int64_t r = int64_t(a >> q.e);
  const int64_t i = int64_t(b >> q.e);
  q.m = r * r + i * i;
  return q;
}

// N and W of the parabola through three magnitudes
void parabola(const LagMagnitude *q, int64_t *n, int64_t *w) {
  const int top = std::max(q[0].e, std::max(q[1].e, q[2].e));
  int64_t root[3];
  for (int k = 0; k < 3; k++) root[k] = int64_t(square_root(uint64_t(q[k].m >> (2 * (top - q[k].e))) << 16));
  *n = root[2] - root[0];
  *w = 2 * root[1] - root[0] - root[2];
}

int interpolator_weight(int mu, int t) {
  static int table[64][12];
  static bool filled = false;
  if (!filled) {
    auto bessel = [](double x) {
      double sum = 1.0, term = 1.0;
      for (int k = 1; k <= 39; k++) {
        term *= (x / (2.0 * k)) * (x / (2.0 * k));
        sum += term;
      }
      return sum;
    };
    for (int m = 0; m < 64; m++) {
      double h[12], total = 0.0;
      for (int k = 0; k < 12; k++) {
        const double x = k - 5 - m / 64.0;
        const double sinc = x == 0.0 ? 1.0 : std::sin(M_PI * x) / (M_PI * x);
        h[k] = std::abs(x) < 6.0 ? sinc * bessel(6.0 * std::sqrt(1.0 - (x / 6.0) * (x / 6.0))) / bessel(6.0) : 0.0;
        total += h[k];
      }
      for (int k = 0; k < 12; k++) table[m][k] = int(std::floor(16384.0 * h[k] / total + 0.5));
    }
    filled = true;
  }
  return table[mu][t];
}

Refinement refinement(const std::vector<crb::Iq> &tx, const std::vector<crb::Iq> &obs) {
  Refinement r;
  std::vector<int64_t> re(256), im(256);
  std::vector<LagMagnitude> q(256);
  for (int lag = 0; lag < 256; lag++) {
    for (int n = 7168; n <= 9215; n++) {
      const crb::Iq &y = obs[size_t(n)];
      const crb::Iq &x = tx[size_t(n + 128 - lag)];
      re[size_t(lag)] += int64_t(y.i) * x.i + int64_t(y.q) * x.q;
      im[size_t(lag)] += int64_t(y.q) * x.i - int64_t(y.i) * x.q;
    }
    q[size_t(lag)] = magnitude(re[size_t(lag)], im[size_t(lag)]);
    if (q[size_t(lag)].value() > q[size_t(r.peak)].value()) r.peak = lag;
  }

  r.first = 64 * r.peak;
  if (r.peak > 0 && r.peak < 255) {
    int64_t n = 0, w = 0;
    parabola(&q[size_t(r.peak - 1)], &n, &w);
    if (w > 0) {
      const int64_t step = (64 * std::llabs(n) + w) / (2 * w);
      r.first += int(n < 0 ? -step : step);
    }
  }
  r.delay = r.first;
  if (r.peak < REFINED_FIRST || r.peak > REFINED_LAST) return r;

  r.refined = true;
  uint64_t all = 0;
  for (int lag = r.peak - 6; lag <= r.peak + 6; lag++)
    all |= uint64_t(std::llabs(re[size_t(lag)])) | uint64_t(std::llabs(im[size_t(lag)]));
  const int shift = std::max(0, bit_length(all) - 15);
  LagMagnitude z[3];
  for (int s = -1; s <= 1; s++) {
    const int point = r.first + 16 * s;
    const int mu = point & 63;
    int64_t zr = 0, zi = 0;
    for (int t = 0; t < 12; t++) {
      const size_t lag = size_t((point >> 6) - 5 + t);
      zr += interpolator_weight(mu, t) * (re[lag] >> shift);
      zi += interpolator_weight(mu, t) * (im[lag] >> shift);
    }
    z[s + 1] = magnitude(zr, zi);
  }
  parabola(z, &r.n, &r.w);
  if (r.w > 0) {
    r.quotient = (16 * std::llabs(r.n) + r.w) / (2 * r.w);
    const int64_t step = std::min<int64_t>(16, r.quotient);
    r.delay += int(r.n < 0 ? -step : step);
  }
  return r;
}

// Two noise-like carriers at plus and minus offset of the sample rate on every chain. The correlation
// then beats at twice the offset, so its magnitude has structure between the integer lags that the
// parabola through them misses, and the refinement sees it.
void far_carriers(Env &env, double offset) {
  for (int c = 0; c < CHAINS; c++) {
    for (int k = 0; k < CARRIERS && k < 2; k++)
      env.apb_write_ok(chain_reg(c, CRB_CH_CAR_FREQ(k)), freq_word((k == 0 ? -offset : offset) * 737.28));
    env.apb_write_ok(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
  }
  for (int c = 0; c < CHAINS; c++)
    env.wait_until([&] { return !(peek(env, chain_reg(c, CRB_CH_STATUS)) & CRB_CH_STATUS_PLAN_LOCK); },
                   4 * SYMBOL, "the far carrier plan");
  env.run(2000);
}

enum class RefineCase { LIMIT, HOLLOW };

// Loop delays with fractions spread over a sample. Every case must end with the delay that the
// chapter's refinement gives, and at least two must land on the wanted case.
void refine_sweep(Env &env, double offset, RefineCase wanted, int cases) {
  align_setup(env);
  far_carriers(env, offset);
  int failures = 0, reached = 0;
  for (int index = 0; index < cases; index++) {
    AlignCase k;
    k.chain = index % CHAINS;
    k.loop_delay = 30.0 + 3 * index + double(index) / cases;
    k.loop_gain = std::polar(0.6, 0.7 * index);
    const AlignSeen seen = align_run(env, k, 0xffff);
    const auto &engine = env.model().engine();
    const Refinement r = refinement(engine.tx_buffer(), engine.obs_buffer());
    const bool hollow = r.refined && r.w <= 0;
    const bool limited = r.refined && r.w > 0 && r.quotient > 16;
    reached += wanted == RefineCase::HOLLOW ? hollow : limited;
    std::printf("case %2d chain %d: true peak %9.4f, P %3d, J0 %5d, N %9lld, W %9lld, quotient %4lld, J %5d, "
                "lag %3d frac %2d, flags %d%d%d, result %08x%s%s\n",
                index, k.chain, true_peak(k), r.peak, r.first, (long long)r.n, (long long)r.w,
                (long long)r.quotient, r.delay, seen.lag, seen.frac, seen.gain_sat, seen.quality_low, seen.lag_edge,
                seen.result, hollow ? ", W not positive" : "", limited ? ", quotient limited" : "");
    const CaseCheck expect{index, failures};
    expect(seen.reason() == 5 && int(seen.result & 3u) == k.chain,
           format("LAST_RESULT %08x, expected the low peak rejection of chain %d", seen.result, k.chain));
    expect(r.refined, format("peak lag %d outside the refinement range", r.peak));
    expect(int(seen.delay()) == r.delay, format("delay %d/64, the refinement gives %d/64", int(seen.delay()), r.delay));
    if (hollow) expect(r.delay == r.first, "W not positive, yet the delay moved from J0");
    if (limited) expect(std::abs(r.delay - r.first) == 16, "quotient over 16, yet the delay did not move by 16/64");
  }
  env.check(failures == 0, format("%d checks failed over %d captures", failures, cases));
  env.check(reached >= 2, format("only %d of %d captures reached the %s case", reached, cases,
                                 wanted == RefineCase::HOLLOW ? "W not positive" : "limited quotient"));
}

}  // namespace

// the refinement quotient over 16, so the delay moves by exactly a quarter sample from J0
TestRegistrar align_refine_limit("align_refine_limit", 800000, [](Env &env) {
  refine_sweep(env, 0.30, RefineCase::LIMIT, 8);
});

// W zero or negative in the refinement, so the delay stays at J0
TestRegistrar align_refine_hollow("align_refine_hollow", 800000, [](Env &env) {
  refine_sweep(env, 0.42, RefineCase::HOLLOW, 12);
});

// a capture-only capture whose chain is reset during the capture: the engine drains without owning the
// buffers, so the memory port is served from the end of the capture on
TestRegistrar drain_readback("drain_readback", 600000, [](Env &env) {
  traffic(env, 0.25);
  const int c = CHAINS - 1;
  env.apb_write_ok(ADAPT_CTRL, MODE_CAPTURE);
  for (int round = 0; round < 2; round++) {
    env.apb_write_ok(ADAPT_START, 1u | uint32_t(c) << 4);
    wait_state(env, SeqState::CAPTURE, 20000, "the capture");
    const uint64_t capture = env.cycle();
    env.run(1000);
    env.apb_write_ok(CRB_CTRL, 1u << c);
    env.run(100);
    env.apb_write_ok(CRB_CTRL, 0);
    wait_state(env, SeqState::DRAIN, 100, "the drain after the chain reset");

    // one burst from 120 clocks before the end of the capture (busy until T0 + 8,196) to after it
    env.run(capture + 8196 - 120 - 40 * uint64_t(round) - env.cycle());
    auto burst = env.axi_read(round ? CRB_MEM_OBS_CAPTURE_BASE : CRB_MEM_TX_CAPTURE_BASE, 256);
    int refused = 0, served = 0;
    for (int r : burst->resp) (r == crb::AXI_SLVERR ? refused : served)++;
    std::printf("round %d: %d beats refused, %d served\n", round, refused, served);
    env.check(burst->resp.front() == crb::AXI_SLVERR && burst->resp.back() == crb::AXI_OKAY,
              "the burst does not run from the busy capture into the drained engine");
    wait_state(env, SeqState::IDLE, 1000, "IDLE after the drain");
    env.apb_read(ADAPT_STATUS);
  }
});

// CTRL.RESET applied from three clocks before the check clock of a capture-only capture to two after
// it. An END in a clock of the reset counts nothing, raises no interrupt and holds no capture.
TestRegistrar reset_capture_end("reset_capture_end", 1500000, [](Env &env) {
  traffic(env, 0.25);
  env.apb_write_ok(ADAPT_CTRL, MODE_CAPTURE);
  env.apb_write_ok(ADAPT_IRQ_ENABLE, 0xf);
  auto timed_write = [&](uint16_t addr, uint32_t data) {
    auto op = env.apb_queue(true, addr, data);
    env.wait_until([&] { return op->done; }, 100, "a register write");
    return op;
  };

  // clocks from queueing a write to its apply clock, and from START to END of a held capture
  const uint64_t queued = env.cycle();
  const uint64_t lag = timed_write(ADAPT_HOLDOFF, 1600)->apply_clock - queued;
  const uint64_t start = timed_write(ADAPT_START, 1u)->apply_clock;
  wait_state(env, SeqState::END, 40000, "the end of the capture");
  const uint64_t span = env.cycle() - start;
  wait_state(env, SeqState::HOLD, 10, "HOLD");
  env.apb_write_ok(ADAPT_START, 0x100);
  env.apb_write_ok(ADAPT_IRQ_STATUS, 0xf);

  for (int offset = -3; offset <= 2; offset++) {
    const uint32_t result_before = env.apb_read(ADAPT_LAST_RESULT);
    const int c = (int(result_before & 3u) + 1) % CHAINS;
    const uint64_t go = timed_write(ADAPT_START, 1u | uint32_t(c) << 4)->apply_clock;
    const uint64_t apply = go + span - 1 + uint64_t(int64_t(offset));
    env.run(apply - lag - env.cycle());
    const uint64_t applied = timed_write(ADAPT_CTRL, MODE_CAPTURE | ADAPT_RESET)->apply_clock;
    env.run(20);
    env.apb_write_ok(ADAPT_CTRL, MODE_CAPTURE);
    env.run(4);
    const uint32_t status = env.apb_read(ADAPT_STATUS);
    const uint32_t irq = env.apb_read(ADAPT_IRQ_STATUS);
    const uint32_t result = env.apb_read(ADAPT_LAST_RESULT);
    env.apb_read(ADAPT_LAST_CAPTURE);
    const bool counted = applied >= go + span;
    std::printf("offset %+d: RESET applied %lld clocks after the END clock, IRQ_STATUS %x, LAST_RESULT %08x\n", offset,
                (long long)(int64_t(applied) - int64_t(go + span)), irq, result);
    env.check((status & 0xfu) == 0, format("offset %d: STATE %u after the reset, expected IDLE", offset, status & 0xfu));
    if (counted)
      env.check((irq & 8u) && result == uint32_t(c),
                format("offset %d: a capture that ended before the reset was not counted", offset));
    else
      env.check(!(irq & 8u) && result == result_before,
                format("offset %d: a capture that ended in the reset was counted", offset));
    env.apb_write_ok(ADAPT_IRQ_STATUS, 0xf);
  }
});

namespace {

std::vector<uint32_t> read_words(Env &env, const std::string &path, bool hex) {
  std::vector<uint32_t> words;
  if (hex) {
    std::ifstream file(path);
    std::string line;
    while (std::getline(file, line))
      if (!line.empty() && line[0] != '#') words.push_back(uint32_t(std::stoul(line, nullptr, 16)));
  } else {
    std::ifstream file(path, std::ios::binary);
    int16_t pair[2];
    while (file.read(reinterpret_cast<char *>(pair), sizeof pair))
      words.push_back(uint32_t(uint16_t(pair[1])) << 16 | uint16_t(pair[0]));
  }
  env.check(!words.empty(), "cannot read " + path);
  return words;
}

// the two-carrier stimulus at the CFR operating point on every chain, identity tables, predistorter on
void closed_loop_setup(Env &env, const std::string &stimulus, const std::string &pulse_file) {
  env.reset();
  env.timing.strobe_on = true;
  env.timing.first = env.since_reset() + 30;
  env.timing.period = 13152;
  auto car0 = std::make_shared<const std::vector<uint32_t>>(read_words(env, stimulus + "/carrier0.bin", false));
  auto car1 = std::make_shared<const std::vector<uint32_t>>(read_words(env, stimulus + "/carrier1.bin", false));
  const std::vector<uint32_t> pulse = read_words(env, pulse_file, true);
  env.check(pulse.size() == 128, "the pulse file needs 128 words");
  const uint16_t thresholds[3] = {14553, 13818, 13739};

  for (int c = 0; c < CHAINS; c++) {
    for (int k = 0; k < 2 && k < CARRIERS; k++) {
      CarrierSource &src = env.source[c][k];
      src.pattern = CarrierSource::Pattern::FILE;
      src.file = k == 0 ? car0 : car1;
      src.file_offset = uint64_t(c) * 14983u;
      env.apb_write_ok(chain_reg(c, CRB_CH_CAR_FREQ(k)), freq_word(k == 0 ? -50.01 : 50.01));
      env.apb_write_ok(chain_reg(c, CRB_CH_CAR_CTRL(k)), (0x4000u << CRB_CAR_CTRL_GAIN_SHIFT) | CRB_CAR_CTRL_ENABLE);
    }
    for (int s = 0; s < STAGES; s++) {
      env.apb_write_ok(chain_reg(c, CRB_CH_CFR_THRESH(s)), thresholds[s]);
      env.apb_write_ok(chain_reg(c, CRB_CH_CFR_CTRL(s)), 16);
    }
  }

  // both pulse banks of every stage hold the operating-point pulse
  for (int round = 0; round < 2; round++) {
    for (int c = 0; c < CHAINS; c++) {
      env.wait_until([&] { return !(peek(env, chain_reg(c, CRB_CH_STATUS)) & (CRB_CH_STATUS_PLAN_LOCK | CRB_CH_STATUS_PULSE_DRAIN)); },
                     40000, "the pulse banks to be free");
      for (int s = 0; s < STAGES; s++) env.axi_write(CRB_MEM_PULSE_STAGE(c, s), pulse, 1, uint8_t(s));
      env.apb_write_ok(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
    }
  }
  identity_luts(env, 2 * env.timing.period + 1000);
  env.obs_on = true;
}

void write_recording(Env &env, const std::string &path, const std::vector<float> &data) {
  std::ofstream file(path, std::ios::binary);
  file.write(reinterpret_cast<const char *>(data.data()), std::streamsize(data.size() * sizeof(float)));
  env.check(bool(file), "cannot write " + path);
}

}  // namespace

// ACLR, NMSE and iteration clocks of the closed loop, judged by dv/scripts/adapt_target.py
TestRegistrar adapt_target("adapt_target", 6000000, [](Env &env) {
  const std::string stimulus = plusarg("stimulus");
  const std::string record = plusarg("record");
  std::string pulse = plusarg("pulse");
  if (pulse.empty()) pulse = "dv/tests/cases/cfr_pulse_2x100.hex";
  env.check(!stimulus.empty() && !record.empty(), "adapt_target needs +stimulus=DIR and +record=DIR");
  closed_loop_setup(env, stimulus, pulse);
  const std::string pa = plusarg("pa");
  env.check(pa.empty() || pa == "polynomial" || pa == "wiener", "+pa takes polynomial or wiener");
  if (pa == "wiener") {
    crb::ObsConfig config = env.obs.config();
    config.pa_kind = crb::PaKind::WIENER;
    env.obs.configure(config);
  }
  env.run(20000);

  // a memory polynomial over three branches with data delays 0 to 2 and powers 0 to 4
  for (int b = 0; b < 3; b++) {
    env.apb_write_ok(tap_reg(b), uint32_t(b));
    for (int k = 0; k < 5; k++) env.apb_write_ok(basis_reg(5 * b + k), 0x100u | uint32_t(k) << 4 | uint32_t(b));
  }
  for (int j = 15; j < 24; j++) env.apb_write_ok(basis_reg(j), 0);
  env.apb_write_ok(ADAPT_HOLDOFF, 2048);
  env.apb_write_ok(ADAPT_PEAK_MIN, 0x1000);

  // the DPD input from the model, the PA input and output from the testbench models
  const int SAMPLES = 65536;
  std::vector<float> data[TB_CHAINS];
  int iteration[TB_CHAINS] = {};
  int recording[TB_CHAINS];
  for (int c = 0; c < CHAINS; c++) recording[c] = 0;
  env.monitors.push_back([&] {
    for (int c = 0; c < CHAINS; c++) {
      if (recording[c] < 0) continue;
      const crb::Beat &u = env.model().chain(c).ports().dpd_in;
      for (int lane = 0; lane < 2; lane++) {
        const crb::Complex x = env.obs.pa_in(c, lane), y = env.obs.pa_out(c, lane);
        const float values[6] = {float(u.sample[lane].i / 32768.0), float(u.sample[lane].q / 32768.0),
                                 float(x.real()), float(x.imag()), float(y.real()), float(y.imag())};
        data[c].insert(data[c].end(), values, values + 6);
      }
      if (int(data[c].size()) >= 6 * SAMPLES) {
        write_recording(env, format("%s/chain%d_iter%d.bin", record.c_str(), c, iteration[c]), data[c]);
        data[c].clear();
        recording[c] = -1;
      }
    }
  });
  env.wait_until([&] { return recording[0] < 0; }, 100000, "the unadapted recordings");

  // every chain adapts in turn; each swap starts a recording of that chain
  env.apb_write_ok(ADAPT_ENABLE, (1u << CHAINS) - 1u);
  uint64_t seen = ended(env);
  int rejected = 0;
  auto all_done = [&] {
    for (int c = 0; c < CHAINS; c++)
      if (iteration[c] < 5 || recording[c] >= 0) return false;
    return true;
  };
  while (!all_done()) {
    env.wait_until([&] { return ended(env) > seen; }, 400000, "the next iteration");
    seen = ended(env);
    env.run(2);
    const uint32_t result = env.apb_read(ADAPT_LAST_RESULT);
    const uint32_t clocks = env.apb_read(ADAPT_LAST_CLOCKS);
    const int c = int(result & 3u);
    if (!(result & (1u << 4))) {
      rejected++;
      std::printf("REJECTED chain=%d reason=%u\n", c, (result >> 8) & 0xfu);
      env.check(rejected <= 4, "more than four rejected iterations");
      continue;
    }
    if (iteration[c] >= 5) continue;
    iteration[c]++;
    const uint32_t align = env.apb_read(ADAPT_LAST_ALIGN);
    const auto &engine = env.model().engine();
    const double twin = crb::AdaptFloatModel::align(engine.tx_buffer(), engine.obs_buffer()).lag;
    std::printf("ALIGN chain=%d iteration=%d lag=%u frac=%u twin=%.4f\n", c, iteration[c], align & 0xffu,
                (align >> 8) & 0x3fu, twin);
    std::printf("ITERATION chain=%d iteration=%d clocks=%u\n", c, iteration[c], clocks);
    std::fflush(stdout);
    recording[c] = 0;
  }
  for (int c = 0; c < CHAINS; c++) env.apb_read(cnt_done_reg(c));
});

// two samples per clock on every chain while the engine adapts them in turn, with plan changes and TDD
// transitions every few thousand clocks
TestRegistrar throughput_adapt("throughput_adapt", 1200000, [](Env &env) {
  traffic(env, 0.25);
  for (int c = 0; c < CHAINS; c++) env.apb_write_ok(chain_reg(c, CRB_CH_OC_RAMP), 5);
  env.timing.dl_always = false;
  env.timing.dl_period = 15000;
  env.timing.dl_high = 12000;
  env.timing.dl_offset = env.since_reset() % 15000;
  env.apb_write_ok(ADAPT_LEAD_IN, 64);
  env.apb_write_ok(ADAPT_ENABLE, (1u << CHAINS) - 1u);

  const uint64_t target = plusarg("clocks").empty() ? 1000000 : std::stoull(plusarg("clocks"));
  const uint64_t start = env.beat_clocks;
  uint64_t beats_before[TB_CHAINS];
  for (int c = 0; c < CHAINS; c++) beats_before[c] = env.dac_beats[c];
  int round = 0;
  while (env.beat_clocks - start < target) {
    const double mhz = -60.0 + 11.0 * (round % 11);
    for (int c = 0; c < CHAINS; c++) {
      if (peek(env, chain_reg(c, CRB_CH_STATUS)) & CRB_CH_STATUS_PLAN_LOCK) continue;
      for (int k = 0; k < 2 && k < CARRIERS; k++)
        env.apb_write_ok(chain_reg(c, CRB_CH_CAR_FREQ(k)), freq_word((k ? mhz + 70.0 : mhz) + 3.0 * c));
      env.apb_write_ok(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
    }
    env.run(uint64_t(env.rng().range(1000, 3000)));
    round++;
  }
  const uint64_t clocks = env.beat_clocks - start;
  for (int c = 0; c < CHAINS; c++)
    env.check(env.dac_beats[c] - beats_before[c] == clocks,
              format("chain %d moved %llu beats in %llu clocks", c,
                     (unsigned long long)(env.dac_beats[c] - beats_before[c]), (unsigned long long)clocks));
  uint32_t swaps = 0;
  for (int c = 0; c < CHAINS; c++) {
    const uint32_t done = env.apb_read(cnt_done_reg(c));
    env.check(done > 0, format("the engine swapped no table of chain %d", c));
    swaps += done;
  }
  std::printf("%llu clocks, %d plan rounds, %u engine swaps, %llu DAC beats compared\n", (unsigned long long)clocks,
              round, swaps, (unsigned long long)env.compared_beats);
});

}  // namespace tb
