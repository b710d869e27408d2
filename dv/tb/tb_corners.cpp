#include <algorithm>
#include <cmath>
#include <cstdio>
#include <deque>
#include <set>

#include "crb_dfe_regs.h"
#include "tb_env.h"

namespace tb {

namespace {

constexpr uint64_t SYMBOL_CLOCKS = 1200;
constexpr int OC_LATENCY = 12;

uint16_t prot_reg(uint32_t offset) { return uint16_t(CRB_EXT_PROTECT_BASE + offset); }
uint32_t lut_addr(int c, int b, int entry) { return CRB_MEM_LUT_BRANCH(c, b) + 4u * uint32_t(entry); }
uint32_t pulse_addr(int c, int s, int tap) { return CRB_MEM_PULSE_STAGE(c, s) + 4u * uint32_t(tap); }
uint32_t pack(int i, int q) { return (uint32_t(uint16_t(q)) << 16) | uint16_t(i); }
uint32_t freq_word(double mhz) { return uint32_t(int64_t(std::llround(mhz / 737.28 * 4294967296.0))); }
uint32_t tap_word(int mem_delay, int lag) {
  return uint32_t(mem_delay) << CRB_DPD_TAP_MEM_SHIFT | (uint32_t(lag) & CRB_DPD_TAP_LAG_MASK) << CRB_DPD_TAP_LAG_SHIFT;
}
uint32_t cfr_ctrl(int window, bool bypass) { return uint32_t(window) | (bypass ? CRB_CFR_CTRL_BYPASS : 0u); }

struct Carrier {
  double mhz;
  uint16_t gain;
};

// reset, strobes on the slot grid, one tone per carrier port and a plan with fixed phases
void start_traffic(Env &env, const std::vector<Carrier> &plan, double amplitude) {
  env.reset();
  env.timing.strobe_on = true;
  env.timing.first = env.since_reset() + 30;
  env.timing.period = SYMBOL_CLOCKS;
  for (int c = 0; c < CHAINS; c++) {
    for (int k = 0; k < CARRIERS; k++) {
      CarrierSource &src = env.source[c][k];
      src.pattern = CarrierSource::Pattern::TONE;
      src.freq = 0.013 * (k + 1) - 0.02 * c;
      src.amplitude = amplitude;
      src.phase = 0.3 * (c + 1) + 0.7 * k;
      const bool enable = k < int(plan.size());
      env.apb_write_ok(chain_reg(c, CRB_CH_CAR_FREQ(k)), enable ? freq_word(plan[size_t(k)].mhz) : 0u);
      env.apb_write_ok(chain_reg(c, CRB_CH_CAR_PHASE(k)), uint32_t(0x10000000u * uint32_t(k + 1)));
      env.apb_write_ok(chain_reg(c, CRB_CH_CAR_CTRL(k)),
                       uint32_t(enable ? plan[size_t(k)].gain : 0x4000u) << CRB_CAR_CTRL_GAIN_SHIFT |
                           (enable ? CRB_CAR_CTRL_ENABLE : 0u));
    }
    env.apb_write_ok(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
  }
  env.run(100);
}

void wait_plan_free(Env &env, int c) {
  env.wait_until(
      [&] {
        return (register_value(env, chain_reg(c, CRB_CH_STATUS)) &
                (CRB_CH_STATUS_PLAN_LOCK | CRB_CH_STATUS_PULSE_DRAIN)) == 0;
      },
      4 * SYMBOL_CLOCKS, format("the plan of chain %d to be free", c));
}

void arm_and_wait(Env &env, int c) {
  env.apb_write_ok(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
  wait_plan_free(env, c);
}

void set_thresholds(Env &env, int c, const std::vector<uint16_t> &thresholds) {
  wait_plan_free(env, c);
  for (int s = 0; s < STAGES; s++)
    env.apb_write_ok(chain_reg(c, CRB_CH_CFR_THRESH(s)), thresholds[size_t(std::min(s, int(thresholds.size()) - 1))]);
  arm_and_wait(env, c);
}

std::vector<uint32_t> pulse_shape(double scale, double width) {
  std::vector<uint32_t> taps(128);
  for (int k = 0; k < 128; k++) {
    const double x = (k - 64) / width;
    const double sinc = x == 0.0 ? 1.0 : std::sin(M_PI * x) / (M_PI * x);
    const double window = 0.5 - 0.5 * std::cos(2.0 * M_PI * k / 128.0);
    taps[size_t(k)] = uint32_t(uint16_t(int(std::lround(std::min(32767.0, 32767.0 * scale * sinc * window)))));
  }
  return taps;
}

// both pulse banks of every stage defined before a generator plays
void prime_pulses(Env &env) {
  for (int round = 0; round < 2; round++) {
    for (int c = 0; c < CHAINS; c++) {
      wait_plan_free(env, c);
      for (int s = 0; s < STAGES; s++) axi_write_ok(env, pulse_addr(c, s, 0), pulse_shape(0.9, 6.0), uint8_t(s));
      env.apb_write_ok(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
    }
    for (int c = 0; c < CHAINS; c++) wait_plan_free(env, c);
  }
}

void write_table(Env &env, int c, int b, const std::vector<uint32_t> &words) {
  axi_write_ok(env, lut_addr(c, b, 0), words, uint8_t(b));
}

uint32_t clear_and_count(Env &env, uint16_t counter, uint64_t clocks) {
  env.apb_write_ok(counter, 0);
  env.run(clocks);
  return env.apb_read(counter);
}

// strobe number at every toggle of a status bit of chain 0
struct ToggleLog {
  uint64_t strobes = 0;
  bool last = false;
  std::vector<uint64_t> at;
};

void watch_toggles(Env &env, ToggleLog &log, uint32_t bit) {
  log.last = (register_value(env, chain_reg(0, CRB_CH_STATUS)) & bit) != 0;
  env.monitors.push_back([&env, &log, bit] {
    if (env.top().i_symbol_strobe) log.strobes++;
    const bool now = (register_value(env, chain_reg(0, CRB_CH_STATUS)) & bit) != 0;
    if (now != log.last) log.at.push_back(log.strobes);
    log.last = now;
  });
}

void check_consecutive(Env &env, const ToggleLog &log, size_t count, const char *what) {
  env.check(log.at.size() >= count, format("%s flipped %zu times, expected %zu", what, log.at.size(), count));
  for (size_t n = 1; n < log.at.size(); n++)
    env.check(log.at[n] == log.at[n - 1] + 1,
              format("%s flips %zu and %zu were %llu strobes apart", what, n - 1, n,
                     (unsigned long long)(log.at[n] - log.at[n - 1])));
}

// cfr

TestRegistrar cfr_window_limits("cfr_window_limits", 400000, [](Env &env) {
  start_traffic(env, {{-30.0, 0x3000}, {25.0, 0x3000}}, 0.6);
  prime_pulses(env);
  for (int c = 0; c < CHAINS; c++) set_thresholds(env, c, {0x1800});

  // the register takes only 2 to 16
  for (uint32_t window : {0u, 1u, 17u, 31u}) {
    env.check(env.apb_write(chain_reg(0, CRB_CH_CFR_CTRL(0)), window),
              format("CFR window %u accepted", window));
    env.check(env.apb_read(chain_reg(0, CRB_CH_CFR_CTRL(0))) == 0x110u, "refused window changed CRB_CH_CFR_CTRL");
  }

  // the same tones grouped in the shortest and the longest window
  uint32_t detected[2] = {};
  for (int round = 0; round < 4; round++) {
    const int window = round % 2 ? 2 : 16;
    for (int c = 0; c < CHAINS; c++) env.apb_write_ok(chain_reg(c, CRB_CH_CFR_CTRL(0)), cfr_ctrl(window, false));
    env.run(200);
    const uint32_t count = clear_and_count(env, chain_reg(0, CRB_CH_CNT_PEAK_DET(0)), 4000);
    detected[round % 2] += count;
    for (int c = 0; c < CHAINS; c++) {
      env.apb_read(chain_reg(c, CRB_CH_CNT_PEAK_DROP(0)));
      env.apb_read(chain_reg(c, CRB_CH_CNT_CFR_SAT(0)));
    }
  }
  std::printf("peaks detected: %u with a window of 16, %u with a window of 2\n", detected[0], detected[1]);
  env.check(detected[0] > 0, "no peak detected with a window of 16");
  env.check(detected[1] > detected[0], "a window of 2 found no more peaks than a window of 16");
  require_signal(env, 10000);
});

TestRegistrar cfr_thresh_limits("cfr_thresh_limits", 600000, [](Env &env) {
  // combiner driven into saturation, so the stage inputs reach full scale
  start_traffic(env, {{10.0, 0x7fff}, {-10.0, 0x7fff}}, 0.99);
  prime_pulses(env);

  // largest threshold with every stage active: no power can exceed 0xFFFF squared
  for (int c = 0; c < CHAINS; c++) {
    for (int s = 0; s < STAGES; s++) env.apb_write_ok(chain_reg(c, CRB_CH_CFR_CTRL(s)), cfr_ctrl(2, false));
    set_thresholds(env, c, {0xffff});
    for (int s = 0; s < STAGES; s++) env.apb_write_ok(chain_reg(c, CRB_CH_CNT_PEAK_DET(s)), 0);
    env.apb_write_ok(chain_reg(c, CRB_CH_CNT_COMB_SAT), 0);
  }
  env.run(5000);
  for (int c = 0; c < CHAINS; c++) {
    env.check(env.apb_read(chain_reg(c, CRB_CH_CNT_COMB_SAT)) > 0, format("chain %d never reached full scale", c));
    for (int s = 0; s < STAGES; s++)
      env.check(env.apb_read(chain_reg(c, CRB_CH_CNT_PEAK_DET(s))) == 0,
                format("chain %d stage %d found a peak over threshold 0xFFFF", c, s));
  }

  // smallest threshold on stage 0 alone: every local maximum of a noise-like signal is a candidate, more
  // than eight generators can take, and the drop log overflows
  start_traffic(env, {{-30.0, 0x3000}, {25.0, 0x3000}}, 0.5);
  for (int c = 0; c < CHAINS; c++)
    for (int k = 0; k < CARRIERS; k++) env.source[c][k].pattern = CarrierSource::Pattern::RANDOM;
  prime_pulses(env);
  for (int c = 0; c < CHAINS; c++) {
    env.apb_write_ok(chain_reg(c, CRB_CH_CFR_CTRL(0)), cfr_ctrl(2, false));
    set_thresholds(env, c, {0x0000, 0x7fff});
    env.apb_write_ok(chain_reg(c, CRB_CH_DROPLOG_STATUS), 0);
  }
  env.run(3000);
  for (int c = 0; c < CHAINS; c++) {
    const uint32_t log = env.apb_read(chain_reg(c, CRB_CH_DROPLOG_STATUS));
    env.check((log & CRB_DROPLOG_COUNT_MASK) == CRB_DROPLOG_DEPTH && (log & CRB_DROPLOG_OVERFLOW),
              format("chain %d drop log status %08x, expected 16 entries and OVERFLOW", c, log));
    env.check(env.apb_read(chain_reg(c, CRB_CH_CNT_PEAK_DROP(0))) > CRB_DROPLOG_DEPTH,
              format("chain %d dropped no more peaks than the log holds", c));
    for (unsigned e = 0; e < CRB_DROPLOG_DEPTH; e++) {
      env.apb_read(chain_reg(c, CRB_CH_DROPLOG_INDEX(e)));
      const uint32_t info = env.apb_read(chain_reg(c, CRB_CH_DROPLOG_INFO(e)));
      env.check((info >> CRB_DROPLOG_INFO_STAGE_SHIFT & CRB_DROPLOG_INFO_STAGE_MASK) == 0,
                format("chain %d drop log entry %u names stage %u", c, e, info >> CRB_DROPLOG_INFO_STAGE_SHIFT));
    }
  }

  // every stage bypassed: nothing is detected, and a cleared log stays empty
  for (int c = 0; c < CHAINS; c++)
    for (int s = 0; s < STAGES; s++) env.apb_write_ok(chain_reg(c, CRB_CH_CFR_CTRL(s)), cfr_ctrl(16, true));
  env.run(200);
  for (int c = 0; c < CHAINS; c++) {
    env.apb_write_ok(chain_reg(c, CRB_CH_DROPLOG_STATUS), 0);
    for (int s = 0; s < STAGES; s++) env.apb_write_ok(chain_reg(c, CRB_CH_CNT_PEAK_DET(s)), 0);
  }
  env.run(3000);
  for (int c = 0; c < CHAINS; c++) {
    env.check(env.apb_read(chain_reg(c, CRB_CH_DROPLOG_STATUS)) == 0, format("chain %d drop log not empty", c));
    env.check(env.apb_read(chain_reg(c, CRB_CH_DROPLOG_INDEX(0))) == 0, format("chain %d entry 0 not zero", c));
    env.check(env.apb_read(chain_reg(c, CRB_CH_DROPLOG_INFO(0))) == 0, format("chain %d entry 0 not zero", c));
    for (int s = 0; s < STAGES; s++)
      env.check(env.apb_read(chain_reg(c, CRB_CH_CNT_PEAK_DET(s))) == 0,
                format("chain %d stage %d detected a peak while bypassed", c, s));
    env.apb_read(chain_reg(c, CRB_CH_CNT_CFR_SAT(0)));
  }

  // stage 1 bypassed between two active stages; its low threshold would catch every peak, and the
  // log fills again from the other two
  for (int c = 0; c < CHAINS; c++) {
    set_thresholds(env, c, {0x2400, 0x0400, 0x1c00});
    env.apb_write_ok(chain_reg(c, CRB_CH_CFR_CTRL(0)), cfr_ctrl(2, false));
    env.apb_write_ok(chain_reg(c, CRB_CH_CFR_CTRL(2)), cfr_ctrl(2, false));
    for (int s = 0; s < STAGES; s++) env.apb_write_ok(chain_reg(c, CRB_CH_CNT_PEAK_DET(s)), 0);
  }
  env.run(4000);
  for (int c = 0; c < CHAINS; c++) {
    uint32_t count[3] = {};
    for (int s = 0; s < STAGES; s++) count[s] = env.apb_read(chain_reg(c, CRB_CH_CNT_PEAK_DET(s)));
    env.check(count[0] > 0 && count[1] == 0 && count[2] > 0,
              format("chain %d peaks per stage %u %u %u, expected stage 1 alone without", c, count[0], count[1],
                     count[2]));
    const uint32_t log = env.apb_read(chain_reg(c, CRB_CH_DROPLOG_STATUS));
    env.check((log & CRB_DROPLOG_COUNT_MASK) == CRB_DROPLOG_DEPTH && (log & CRB_DROPLOG_OVERFLOW),
              format("chain %d drop log status %08x after the clear, expected it full again", c, log));
    for (unsigned e = 0; e < CRB_DROPLOG_DEPTH; e++) {
      env.apb_read(chain_reg(c, CRB_CH_DROPLOG_INDEX(e)));
      const uint32_t stage = env.apb_read(chain_reg(c, CRB_CH_DROPLOG_INFO(e))) >> CRB_DROPLOG_INFO_STAGE_SHIFT;
      env.check(stage != 1, format("chain %d drop log entry %u from the bypassed stage", c, e));
    }
  }
  require_signal(env, 10000);
});

TestRegistrar cfr_ctrl_toggle("cfr_ctrl_toggle", 400000, [](Env &env) {
  start_traffic(env, {{-30.0, 0x3000}, {25.0, 0x3000}}, 0.6);
  prime_pulses(env);
  for (int c = 0; c < CHAINS; c++) {
    for (int s = 0; s < STAGES; s++) env.apb_write_ok(chain_reg(c, CRB_CH_CFR_CTRL(s)), cfr_ctrl(8, false));
    set_thresholds(env, c, {0x2000, 0x2400, 0x2800});
  }

  // window and bypass rewritten every few clocks, so that both change inside open windows and while
  // pulses of earlier peaks still cover the beats
  int bypassed = 0, active = 0;
  for (int n = 0; n < 400; n++) {
    const int c = env.rng().range(0, CHAINS - 1);
    const int s = env.rng().range(0, STAGES - 1);
    const bool bypass = env.rng().chance(0.4);
    env.apb_write_ok(chain_reg(c, CRB_CH_CFR_CTRL(s)), cfr_ctrl(env.rng().range(2, 16), bypass));
    (bypass ? bypassed : active)++;
    env.run(uint64_t(env.rng().range(0, 40)));
  }
  env.check(bypassed > 100 && active > 100, format("%d bypass and %d active settings written", bypassed, active));
  for (int c = 0; c < CHAINS; c++) {
    for (int s = 0; s < STAGES; s++) {
      env.check(env.apb_read(chain_reg(c, CRB_CH_CNT_PEAK_DET(s))) > 0,
                format("chain %d stage %d detected no peak", c, s));
      env.apb_read(chain_reg(c, CRB_CH_CNT_PEAK_DROP(s)));
      env.apb_read(chain_reg(c, CRB_CH_CNT_CFR_SAT(s)));
    }
    env.apb_read(chain_reg(c, CRB_CH_DROPLOG_STATUS));
  }
  require_signal(env, 10000);
});

// power of every point of the detector's interpolated sequence, for the sample stream x
std::vector<uint32_t> point_powers(const std::vector<crb::Iq> &x) {
  auto part = [&](size_t n, bool q) -> int64_t { return q ? x[n].q : x[n].i; };
  std::vector<uint32_t> power;
  for (size_t n = 2; n + 3 < x.size(); n++) {
    int64_t mid[2];
    for (int q = 0; q < 2; q++) {
      const int64_t s0 = part(n, q) + part(n + 1, q);
      const int64_t s1 = part(n - 1, q) + part(n + 2, q);
      const int64_t s2 = part(n - 2, q) + part(n + 3, q);
      mid[q] = std::max<int64_t>(-32768, std::min<int64_t>(32767, (150 * s0 - 25 * s1 + 3 * s2 + 128) >> 8));
    }
    power.push_back(uint32_t(int64_t(x[n].i) * x[n].i + int64_t(x[n].q) * x[n].q));
    power.push_back(uint32_t(mid[0] * mid[0] + mid[1] * mid[1]));
  }
  return power;
}

// local maxima under the candidate rule (P >= its predecessor and P > its successor) whose power is
// exactly T^2, and how many of them have no point above T^2 within 8 points, so that no window of
// 2 samples opened by another candidate can hold them
struct ExactPoints {
  int hits = 0;
  int isolated = 0;
  int above = 0;
};

ExactPoints exact_points(const std::vector<uint32_t> &power, uint32_t threshold) {
  const uint32_t exact = threshold * threshold;
  ExactPoints found;
  for (size_t j = 1; j + 1 < power.size(); j++) {
    if (!(power[j] >= power[j - 1] && power[j] > power[j + 1])) continue;
    if (power[j] > exact) found.above++;
    if (power[j] != exact) continue;
    found.hits++;
    bool alone = j >= 8 && j + 8 < power.size();
    for (size_t k = j - std::min<size_t>(j, 8); alone && k <= j + 8; k++) alone = power[k] <= exact;
    found.isolated += alone;
  }
  return found;
}

TestRegistrar cfr_thresh_exact("cfr_thresh_exact", 600000, [](Env &env) {
  // a periodic, low-level carrier at 0 Hz, so the same point powers come back in every period and many of
  // them are perfect squares
  start_traffic(env, {{0.0, 0x4000}}, 0.0);
  const size_t period = 2048;
  auto words = std::make_shared<std::vector<uint32_t>>(period);
  for (auto &w : *words) w = pack(env.rng().range(-90, 90), env.rng().range(-90, 90));
  for (int c = 0; c < CHAINS; c++) {
    for (int k = 0; k < CARRIERS; k++) env.source[c][k].pattern = CarrierSource::Pattern::ZERO;
    env.source[c][0].pattern = CarrierSource::Pattern::FILE;
    env.source[c][0].file = words;
  }
  prime_pulses(env);
  for (int c = 0; c < CHAINS; c++) env.apb_write_ok(chain_reg(c, CRB_CH_CFR_CTRL(0)), cfr_ctrl(2, false));
  env.run(2000);

  std::vector<crb::Iq> samples;
  bool recording = true;
  env.monitors.push_back([&] {
    const crb::Beat &beat = env.model().chain(0).ports().duc_out;
    if (!recording) return;
    for (int s = 0; s < 2; s++) samples.push_back(beat.valid ? beat.sample[s] : crb::Iq{});
  });
  env.run(3 * period + 50);

  // the threshold is the root of a perfect-square local maximum, preferring one met in isolation
  const auto first = point_powers(samples);
  uint16_t threshold = 0;
  ExactPoints best;
  std::set<uint32_t> tried;
  for (size_t j = 1; j + 1 < first.size(); j++) {
    const uint32_t root = uint32_t(std::lround(std::sqrt(double(first[j]))));
    if (root == 0 || root > 0xffff || root * root != first[j] || !tried.insert(root).second) continue;
    const ExactPoints found = exact_points(first, root);
    if (found.isolated > best.isolated || (found.isolated == best.isolated && found.hits > best.hits)) {
      best = found;
      threshold = uint16_t(root);
    }
  }
  env.check(best.hits > 0, "no local maximum with a perfect-square power in one period");
  std::printf("threshold %u, met exactly by %d local maxima per period, %d of them isolated\n", threshold, best.hits,
              best.isolated);

  for (int c = 0; c < CHAINS; c++) set_thresholds(env, c, {threshold, 0xffff});
  env.run(200);
  samples.clear();
  for (int c = 0; c < CHAINS; c++) env.apb_write_ok(chain_reg(c, CRB_CH_CNT_PEAK_DET(0)), 0);
  env.run(2 * 3 * period);
  recording = false;

  // an isolated point at the threshold would open a window of its own if it were taken as a candidate,
  // so the detection count read back below depends on the comparison being strict
  const ExactPoints seen = exact_points(point_powers(samples), threshold);
  std::printf("%d local maxima at the threshold (%d isolated), %d above it\n", seen.hits, seen.isolated, seen.above);
  env.check(seen.isolated > 0, "no isolated local maximum met the threshold exactly");
  env.check(seen.above > 0, "no local maximum exceeded the threshold");
  for (int c = 0; c < CHAINS; c++) {
    const uint32_t detected = env.apb_read(chain_reg(c, CRB_CH_CNT_PEAK_DET(0)));
    env.check(detected > 0, format("chain %d detected no peak", c));
    env.apb_read(chain_reg(c, CRB_CH_CNT_PEAK_DROP(0)));
    env.apb_read(chain_reg(c, CRB_CH_DROPLOG_STATUS));
  }
  env.monitors.clear();
  require_signal(env, 5000);
});

TestRegistrar pulse_swap_consecutive("pulse_swap_consecutive", 600000, [](Env &env) {
  start_traffic(env, {{-30.0, 0x3000}, {25.0, 0x3000}}, 0.6);
  prime_pulses(env);
  for (int c = 0; c < CHAINS; c++) {
    for (int s = 0; s < STAGES; s++) env.apb_write_ok(chain_reg(c, CRB_CH_CFR_CTRL(s)), cfr_ctrl(4 + 4 * s, false));
    set_thresholds(env, c, {0x2800, 0x2c00, 0x3000});
  }

  // a new pulse, new thresholds and an arm as soon as the shadow is free, so that every stage flips its
  // bank and threshold at consecutive markers
  ToggleLog log;
  watch_toggles(env, log, CRB_CH_STATUS_PULSE_BANK);
  int refused = 0;
  for (int round = 0; round < 8; round++) {
    for (int c = 0; c < CHAINS; c++) {
      wait_plan_free(env, c);
      const int stage = round % STAGES;
      axi_write_ok(env, pulse_addr(c, stage, 0), pulse_shape(0.5 + 0.05 * round, 4.0 + round), uint8_t(stage));
      for (int s = 0; s < STAGES; s++)
        env.apb_write_ok(chain_reg(c, CRB_CH_CFR_THRESH(s)), uint32_t(0x2400 + 0x300 * ((round + s) % 4)));
      env.apb_write_ok(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
      auto late = env.axi_write(pulse_addr(c, stage, 5), {pack(round, -round)});
      refused += late->bresp == crb::AXI_SLVERR;
    }
  }
  for (int c = 0; c < CHAINS; c++) {
    wait_plan_free(env, c);
    env.apb_read(chain_reg(c, CRB_CH_STATUS));
    for (int s = 0; s < STAGES; s++) {
      env.axi_read(pulse_addr(c, s, 0), 128);
      env.apb_read(chain_reg(c, CRB_CH_CNT_PEAK_DET(s)));
    }
  }
  env.monitors.clear();
  check_consecutive(env, log, 8, "pulse bank");
  env.check(refused == 8 * CHAINS, format("%d of %d writes after an arm refused", refused, 8 * CHAINS));
  env.check(env.apb_read(chain_reg(0, CRB_CH_CNT_PEAK_DET(0))) > 0, "no peak detected");
  require_signal(env, 10000);
});

// dpd

std::vector<uint32_t> constant_table(uint32_t word) { return std::vector<uint32_t>(256, word); }

// gain that rises with the index, so that the index sample of every branch shows in the output
std::vector<uint32_t> rising_table(double base, double slope, double phase) {
  std::vector<uint32_t> words(256);
  for (int i = 0; i < 256; i++) {
    const double g = base + slope * i / 256.0;
    words[size_t(i)] = pack(int(std::lround(16384.0 * g * std::cos(phase))),
                            int(std::lround(16384.0 * g * std::sin(phase))));
  }
  return words;
}

// clock, in env.cycle() numbers, of the first strobe at least ahead clocks from now
uint64_t next_strobe(Env &env, uint64_t ahead) {
  const uint64_t now = env.since_reset();
  const uint64_t first = env.timing.first, period = env.timing.period;
  uint64_t t = now + ahead;
  t = t < first ? first : first + (t - first + period - 1) / period * period;
  return env.cycle() + (t - now);
}

// one register write applied in clock u + last + offset for the strobe of clock u; returns whether the
// status bit of chain 0 flipped for that strobe rather than the next
bool request_at(Env &env, uint16_t addr, uint32_t status_bit, uint64_t last, int offset) {
  const uint64_t strobe = next_strobe(env, 400);
  const uint64_t apply = uint64_t(int64_t(strobe + last) + offset);
  while (env.cycle() + 2 < apply) env.tick();
  auto op = std::make_shared<ApbOp>();
  op->write = true;
  op->addr = addr;
  op->wdata = 1;
  env.apb_queue(op);
  const uint32_t before = register_value(env, chain_reg(0, CRB_CH_STATUS)) & status_bit;
  env.wait_until([&] { return op->done; }, 100, "the request");
  env.check(!op->slverr && op->apply_clock == apply,
            format("request for clock %llu applied in %llu", (unsigned long long)apply,
                   (unsigned long long)op->apply_clock));
  env.wait_until([&] { return (register_value(env, chain_reg(0, CRB_CH_STATUS)) & status_bit) != before; },
                 3 * SYMBOL_CLOCKS, "the flip");
  return env.cycle() < strobe + SYMBOL_CLOCKS;
}

// a plan arm and a swap request applied from 6 clocks before to 6 clocks after the last clock that
// still reaches a given strobe
TestRegistrar marker_edges("marker_edges", 400000, [](Env &env) {
  start_traffic(env, {{-30.0, 0x3000}, {25.0, 0x3000}}, 0.6);
  prime_pulses(env);
  for (int c = 0; c < CHAINS; c++) {
    env.apb_write_ok(chain_reg(c, CRB_CH_CFR_CTRL(0)), cfr_ctrl(8, false));
    set_thresholds(env, c, {0x2800, 0xffff});
    for (int round = 0; round < 2; round++) {
      for (int b = 0; b < BRANCHES; b++)
        write_table(env, c, b, rising_table(b ? 0.0 : 0.8 - 0.2 * round, 0.3, 0.7 * b + round));
      swap_luts(env, c);
    }
    env.apb_write_ok(chain_reg(c, CRB_CH_CTRL), 0);
  }

  // a strobe in clock u takes a plan armed in clock u + 1 or earlier
  for (int offset = -6; offset <= 6; offset++) {
    wait_plan_free(env, 0);
    const bool taken = request_at(env, chain_reg(0, CRB_CH_PLAN_ARM), CRB_CH_STATUS_PULSE_BANK, 1, offset);
    env.check(taken == (offset <= 0), format("plan armed %d clocks after u + 1 %s the strobe of clock u", offset,
                                             taken ? "took" : "missed"));
  }

  // the marker of the strobe in clock u reaches the decision stage in u + STROBE_TO_DPD + 7, so a swap
  // request applied 2 clocks before that or earlier is performed there
  const uint64_t last = STROBE_TO_DPD + 7 - 2;
  for (int offset = -6; offset <= 6; offset++) {
    const bool taken = request_at(env, chain_reg(0, CRB_CH_SWAP), CRB_CH_STATUS_LUT_BANK, last, offset);
    env.check(taken == (offset <= 0), format("swap requested %d clocks after the last clock %s the marker", offset,
                                             taken ? "took" : "missed"));
    env.apb_read(chain_reg(0, CRB_CH_STATUS));
  }
  require_signal(env, 10000);
});

TestRegistrar dpd_tap_sweep("dpd_tap_sweep", 800000, [](Env &env) {
  start_traffic(env, {{-30.0, 0x3000}, {25.0, 0x3000}}, 0.7);
  for (int round = 0; round < 2; round++)
    for (int c = 0; c < CHAINS; c++) {
      for (int b = 0; b < BRANCHES; b++)
        write_table(env, c, b, b == 0 ? rising_table(0.6, 0.8, 0.0) : rising_table(0.0, 0.4, 1.1 * b));
      swap_luts(env, c);
    }
  for (int c = 0; c < CHAINS; c++) env.apb_write_ok(chain_reg(c, CRB_CH_CTRL), 0);

  // 20 rounds give every branch every data delay 0 to 3 with every lag -2 to +2, every chain swapping
  // at consecutive markers
  std::set<int> seen[TB_BRANCHES];
  ToggleLog log;
  watch_toggles(env, log, CRB_CH_STATUS_LUT_BANK);
  for (int round = 0; round < 20; round++) {
    uint32_t words[TB_CHAINS][TB_BRANCHES];
    for (int c = 0; c < CHAINS; c++) {
      for (int b = 0; b < BRANCHES; b++) {
        const int pick = (round + 7 * b + 3 * c) % 20;
        words[c][b] = tap_word(pick / 5, pick % 5 - 2);
        env.apb_write_ok(chain_reg(c, CRB_CH_DPD_TAP(b)), words[c][b]);
        if (c == 0) seen[b].insert(pick);
      }
      env.apb_write_ok(chain_reg(c, CRB_CH_IRQ_STATUS), CRB_CH_IRQ_SWAP_DONE);
      env.apb_write_ok(chain_reg(c, CRB_CH_SWAP), CRB_CH_SWAP_REQUEST);
    }
    for (int c = 0; c < CHAINS; c++) {
      env.wait_until([&] { return (register_value(env, chain_reg(c, CRB_CH_IRQ_STATUS)) & CRB_CH_IRQ_SWAP_DONE) != 0; },
                     2 * SYMBOL_CLOCKS, format("LUT swap of chain %d", c));
      for (int b = 0; b < BRANCHES; b++) {
        const uint32_t active = env.apb_read(chain_reg(c, CRB_CH_DPD_TAP_ACTIVE(b)));
        env.check(active == words[c][b], format("chain %d branch %d active delays %08x, written %08x", c, b, active,
                                                words[c][b]));
      }
    }
    env.run(uint64_t(env.rng().range(0, 300)));
  }
  env.monitors.clear();
  check_consecutive(env, log, 20, "LUT bank");
  for (int b = 0; b < BRANCHES; b++)
    env.check(seen[b].size() == 20, format("branch %d saw %zu delay settings", b, seen[b].size()));
  for (int c = 0; c < CHAINS; c++) env.apb_read(chain_reg(c, CRB_CH_CNT_DPD_SAT));
  require_signal(env, 20000);
});

TestRegistrar dpd_swap_extremes("dpd_swap_extremes", 800000, [](Env &env) {
  start_traffic(env, {{10.0, 0x7fff}, {-10.0, 0x7fff}}, 0.99);
  const int c = 0;

  // bank A holds the Q2.14 extremes, bank B unity on every branch, whose sum saturates above a third of
  // full scale although every branch term stays in range
  std::vector<std::vector<uint32_t>> extremes(static_cast<size_t>(BRANCHES));
  for (int b = 0; b < BRANCHES; b++) {
    std::vector<uint32_t> words(256);
    for (int i = 0; i < 256; i++) {
      switch ((b + i) % 3) {
        case 0: words[size_t(i)] = 0x7fff7fffu; break;
        case 1: words[size_t(i)] = 0x80008000u; break;
        default: words[size_t(i)] = i % 2 ? 0x80007fffu : 0x7fff8000u; break;
      }
    }
    extremes[size_t(b)] = words;
  }
  for (int b = 0; b < BRANCHES; b++) write_table(env, c, b, extremes[size_t(b)]);
  swap_luts(env, c);
  for (int b = 0; b < BRANCHES; b++) write_table(env, c, b, constant_table(0x00004000u));
  swap_luts(env, c);
  env.apb_write_ok(chain_reg(c, CRB_CH_CTRL), 0);
  env.run(100);
  const uint32_t sum_sat = clear_and_count(env, chain_reg(c, CRB_CH_CNT_DPD_SAT), 2000);
  env.check(sum_sat > 0, "unity on every branch gave no saturation at the sum");

  // a swap at every marker, with the bypass switched while each one waits
  ToggleLog log;
  watch_toggles(env, log, CRB_CH_STATUS_LUT_BANK);
  bool bypass = false;
  int toggles = 0;
  for (int round = 0; round < 8; round++) {
    env.apb_write_ok(chain_reg(c, CRB_CH_IRQ_STATUS), CRB_CH_IRQ_SWAP_DONE);
    env.check(!env.apb_write(chain_reg(c, CRB_CH_SWAP), CRB_CH_SWAP_REQUEST), "swap request refused");
    env.check(env.apb_write(chain_reg(c, CRB_CH_SWAP), CRB_CH_SWAP_REQUEST), "second swap request accepted");
    const uint64_t deadline = env.cycle() + 2 * SYMBOL_CLOCKS;
    while (!(register_value(env, chain_reg(c, CRB_CH_IRQ_STATUS)) & CRB_CH_IRQ_SWAP_DONE)) {
      env.check(env.cycle() < deadline, "timeout waiting for the swap");
      bypass = !bypass;
      env.apb_write_ok(chain_reg(c, CRB_CH_CTRL), bypass ? CRB_CH_CTRL_DPD_BYPASS : 0u);
      toggles++;
      env.run(uint64_t(env.rng().range(0, 120)));
    }
  }
  env.monitors.clear();
  check_consecutive(env, log, 8, "LUT bank");
  env.check(toggles >= 40, format("bypass switched only %d times", toggles));

  // bypassed beats count no saturation; the extremes bank saturates
  env.apb_write_ok(chain_reg(c, CRB_CH_CTRL), CRB_CH_CTRL_DPD_BYPASS);
  env.run(50);
  env.check(clear_and_count(env, chain_reg(c, CRB_CH_CNT_DPD_SAT), 2000) == 0, "saturation counted while bypassed");
  env.apb_write_ok(chain_reg(c, CRB_CH_CTRL), 0);
  for (int round = 0; round < 2; round++) {
    if (round) swap_luts(env, c);
    env.run(50);
    const uint32_t bank = env.apb_read(chain_reg(c, CRB_CH_STATUS)) & CRB_CH_STATUS_LUT_BANK;
    const uint32_t count = clear_and_count(env, chain_reg(c, CRB_CH_CNT_DPD_SAT), 2000);
    env.check(count > 0, format("no saturation with bank %u active", bank ? 1 : 0));
  }
  env.check(env.apb_read(chain_reg(c, CRB_CH_IRQ_STATUS)) & CRB_CH_IRQ_DPD_SAT, "DPD_SAT flag not set");
  for (int b = 0; b < BRANCHES; b++) env.axi_read(lut_addr(c, b, 0), 256);
  require_signal(env, 10000);
});

// output conditioner

// run clocks and count DAC beats of chain 0 that are zero, beats that the model shows fully open and the rest
struct GateCount {
  uint64_t zero = 0, open = 0, partial = 0;
};

GateCount count_gate(Env &env, uint64_t clocks) {
  GateCount count;
  for (uint64_t n = 0; n < clocks; n++) {
    env.tick();
    if (env.model().chain(0).ports().gate_open)
      count.open++;
    else if (env.top().o_dac_tdata[0] == 0)
      count.zero++;
    else
      count.partial++;
  }
  return count;
}

// tick until the DAC of chain 0 turns non-zero after at least quiet zero beats
void wait_ramp_up(Env &env, uint64_t quiet, uint64_t timeout) {
  uint64_t zeros = 0;
  env.wait_until(
      [&] {
        const bool zero = env.top().o_dac_tdata[0] == 0;
        if (!zero && zeros >= quiet) return true;
        zeros = zero ? zeros + 1 : 0;
        return false;
      },
      timeout, "the start of a ramp up");
}

TestRegistrar tdd_ramp_corners("tdd_ramp_corners", 600000, [](Env &env) {
  start_traffic(env, {{-20.0, 0x4000}, {35.0, 0x3000}}, 0.7);
  env.timing.dl_always = false;

  // one-sample ramp with the downlink changing at every slot
  env.timing.dl_period = 6;
  env.timing.dl_high = 3;
  for (int c = 0; c < CHAINS; c++) env.apb_write_ok(chain_reg(c, CRB_CH_OC_RAMP), 0);
  env.run(200);
  GateCount count = count_gate(env, 3000);
  std::printf("ramp 1, 6-clock period: %llu open, %llu partial, %llu zero\n", (unsigned long long)count.open,
              (unsigned long long)count.partial, (unsigned long long)count.zero);
  env.check(count.open > 500 && count.zero > 500, "a one-sample ramp did not open and close at every slot");

  // 1024-sample ramp with a period of 300 clocks: the level turns around long before the gate is open
  env.timing.dl_period = 300;
  env.timing.dl_high = 150;
  for (int c = 0; c < CHAINS; c++) env.apb_write_ok(chain_reg(c, CRB_CH_OC_RAMP), CRB_OC_RAMP_LOG2_MAX);
  env.run(1500);
  count = count_gate(env, 6000);
  std::printf("ramp 1024, 300-clock period: %llu open, %llu partial, %llu zero\n", (unsigned long long)count.open,
              (unsigned long long)count.partial, (unsigned long long)count.zero);
  env.check(count.open == 0, "the gate opened fully with a ramp longer than the downlink");
  env.check(count.partial > 2000, "the gate stayed shut with a ramp longer than the downlink");

  // ramp code lowered in the middle of a ramp up: the step changes at once
  env.timing.dl_period = 4200;
  env.timing.dl_high = 3000;
  wait_ramp_up(env, 400, 3 * 4200);
  env.run(150);
  env.check(!env.model().chain(0).ports().gate_open, "the gate opened within 150 clocks of a 512-clock ramp");
  for (int c = 0; c < CHAINS; c++) env.apb_write_ok(chain_reg(c, CRB_CH_OC_RAMP), 0);
  uint64_t waited = 0;
  env.wait_until([&] { return env.model().chain(0).ports().gate_open || ++waited > 60; }, 100, "the gate");
  env.check(env.model().chain(0).ports().gate_open, "the gate did not open after the ramp code fell to 0");

  // and raised again in the middle of a ramp down
  for (int c = 0; c < CHAINS; c++) env.apb_write_ok(chain_reg(c, CRB_CH_OC_RAMP), 9);
  env.wait_until([&] { return !env.model().chain(0).ports().gate_open; }, 2 * 4200, "the start of a ramp down");
  env.run(100);
  for (int c = 0; c < CHAINS; c++) env.apb_write_ok(chain_reg(c, CRB_CH_OC_RAMP), CRB_OC_RAMP_LOG2_MAX);
  count = count_gate(env, 1200);
  env.check(count.partial > 220 && count.zero > 0, "the ramp down did not slow down and finish");
  for (int c = 0; c < CHAINS; c++) env.apb_read(chain_reg(c, CRB_CH_CNT_OUT_SAT));
  require_signal(env, 10000);
});

TestRegistrar oc_trip_ramp("oc_trip_ramp", 400000, [](Env &env) {
  start_traffic(env, {{-20.0, 0x4000}, {35.0, 0x3000}}, 0.7);
  env.timing.dl_always = false;
  env.timing.dl_period = 6000;
  env.timing.dl_high = 4000;
  for (int c = 0; c < CHAINS; c++) env.apb_write_ok(chain_reg(c, CRB_CH_OC_RAMP), CRB_OC_RAMP_LOG2_MAX);
  const uint32_t window = 6u << CRB_PROT_CTRL_WINDOW_SHIFT;
  env.apb_write_ok(prot_reg(CRB_PROT_CH_CTRL(0)), window);
  env.run(2000);
  const uint32_t mean = env.apb_read(prot_reg(CRB_PROT_CH_OUT_POWER(0)));
  env.check(mean > (1u << 20), format("mean output power %u too low", mean));
  env.apb_write_ok(prot_reg(CRB_PROT_CH_POWER_LIMIT(0)), mean / 4);

  // enable the power check half way up a 1024-sample ramp
  wait_ramp_up(env, 400, 2 * 6000);
  env.run(250);
  env.apb_write_ok(prot_reg(CRB_PROT_CH_CTRL(0)), window | CRB_PROT_CTRL_POWER_EN);
  env.wait_until([&] { return env.model().protect().trip(0); }, 200, "the power trip");
  env.check(!env.model().chain(0).ports().gate_open && env.top().o_dac_tdata[0] != 0,
            "the trip did not meet the gate in the middle of its ramp");

  // clear it half way down, while the downlink is still on: the gate turns and opens sooner than a
  // full ramp
  env.run(60);
  env.check(env.apb_read(prot_reg(CRB_PROT_ALARM)) & CRB_PROT_ALARM_POWER(0), "POWER alarm of chain 0 not set");
  env.apb_write_ok(prot_reg(CRB_PROT_CH_CTRL(0)), window);
  env.apb_write_ok(prot_reg(CRB_PROT_ALARM), CRB_PROT_ALARM_POWER(0));
  env.check(!env.model().protect().trip(0), "alarm still set after the clear");
  uint64_t zero_beats = 0;
  uint64_t waited = 0;
  env.wait_until(
      [&] {
        zero_beats += env.top().o_dac_tdata[0] == 0;
        waited++;
        return env.model().chain(0).ports().gate_open;
      },
      1000, "the gate to open after the clear");
  std::printf("gate open %llu clocks after the clear, %llu zero beats on the way\n", (unsigned long long)waited,
              (unsigned long long)zero_beats);
  env.check(waited < 480, format("the gate took %llu clocks to open, as long as a full ramp", (unsigned long long)waited));
  env.check(env.apb_read(prot_reg(CRB_PROT_ALARM)) == 0, "alarm still set");
  if (CHAINS > 1) env.check(!env.model().protect().trip(1), "chain 1 tripped");
  env.run(500);
  require_signal(env, 3000);
});

TestRegistrar flush_mid_ramp("flush_mid_ramp", 600000, [](Env &env) {
  start_traffic(env, {{-30.0, 0x3000}, {25.0, 0x3000}}, 0.6);
  prime_pulses(env);
  for (int c = 0; c < CHAINS; c++) {
    for (int round = 0; round < 2; round++) {
      for (int b = 0; b < BRANCHES; b++)
        write_table(env, c, b, b == 0 ? rising_table(0.7, 0.5, 0.2) : rising_table(0.0, 0.3, 0.9 * b));
      for (int b = 0; b < BRANCHES; b++) env.apb_write_ok(chain_reg(c, CRB_CH_DPD_TAP(b)), tap_word(3 - b % 4, b ? 2 : -2));
      swap_luts(env, c);
    }
    env.apb_write_ok(chain_reg(c, CRB_CH_CTRL), 0);
    env.apb_write_ok(chain_reg(c, CRB_CH_CFR_CTRL(0)), cfr_ctrl(2, false));
    set_thresholds(env, c, {0x2000, 0xffff});
    env.apb_write_ok(chain_reg(c, CRB_CH_OC_RAMP), CRB_OC_RAMP_LOG2_MAX);
  }
  env.timing.dl_always = false;
  env.timing.dl_period = 4200;
  env.timing.dl_high = 3000;

  // chain 0 reset half way up or down a ramp while stage 0 drops peaks; the gate restarts from closed
  int full_ramps = 0;
  for (int round = 0; round < 6; round++) {
    wait_ramp_up(env, 400, 3 * 4200);
    if (round % 2) {
      env.wait_until([&] { return env.model().chain(0).ports().gate_open; }, 1200, "the gate to open");
      env.wait_until([&] { return !env.model().chain(0).ports().gate_open; }, 4200, "the start of a ramp down");
    }
    env.run(uint64_t(env.rng().range(20, 400)));
    const bool mid_ramp = !env.model().chain(0).ports().gate_open && env.top().o_dac_tdata[0] != 0;
    env.check(mid_ramp, format("round %d: the gate was not in a ramp when the chain reset came", round));
    env.apb_write_ok(CRB_CTRL, CRB_CTRL_CHAIN_RESET(0));
    env.apb_read(chain_reg(0, CRB_CH_STATUS));
    env.run(uint64_t(env.rng().range(1, 100)));
    env.apb_write_ok(CRB_CTRL, 0);

    // the first downlink beat after the reset starts a full 1024-sample ramp; the beat is taken from the
    // model because the upconverter's filters keep the first samples near zero
    const auto downlink = [&] {
      const crb::Beat &beat = env.model().chain(0).ports().oc_out;
      return beat.valid && beat.dl;
    };
    env.wait_until(downlink, 3 * 4200, "the chain to send again");
    uint64_t ramp = 0;
    while (!env.model().chain(0).ports().gate_open && downlink() && ramp < 1000) {
      env.tick();
      ramp++;
    }
    if (env.model().chain(0).ports().gate_open) {
      env.check(ramp >= 511, format("round %d: the gate opened %llu clocks into the first ramp after the chain reset",
                                    round, (unsigned long long)ramp));
      full_ramps++;
    }
    env.apb_read(chain_reg(0, CRB_CH_CNT_PEAK_DROP(0)));
  }
  std::printf("%d of 6 chain resets followed by a complete ramp up\n", full_ramps);
  env.check(full_ramps >= 3, format("only %d chain resets were followed by a complete ramp up", full_ramps));
  env.check(env.apb_read(chain_reg(0, CRB_CH_CNT_PEAK_DROP(0))) > 0, "stage 0 dropped no peak");
  env.apb_read(chain_reg(0, CRB_CH_DROPLOG_STATUS));
  env.apb_read(chain_reg(0, CRB_CH_CNT_DPD_SAT));
  require_signal(env, 10000);
});

// samples of the conditioner's output against its input, for unity gain and IQ, no DC and an open gate
struct DelayCheck {
  std::deque<crb::Beat> input;
  int delay = 0;
  bool active = false;
  uint64_t checked = 0;
  uint64_t wrong = 0;
};

TestRegistrar oc_limits("oc_limits", 600000, [](Env &env) {
  start_traffic(env, {{-20.0, 0x4000}, {35.0, 0x3000}}, 0.7);
  const uint16_t sat = chain_reg(0, CRB_CH_CNT_OUT_SAT);

  DelayCheck delay;
  env.monitors.push_back([&] {
    const crb::ChainPorts &ports = env.model().chain(0).ports();
    delay.input.push_front(ports.dpd_out);
    if (delay.input.size() > 64) delay.input.pop_back();
    if (!delay.active || !ports.gate_open || !ports.oc_out.valid) return;
    for (int s = 0; s < 2; s++) {
      // output sample n carries input sample n - D - 1, the input beat of n being OC_LATENCY clocks back
      const int back = 2 * OC_LATENCY - s + delay.delay + 1;
      const crb::Beat &from = delay.input[size_t((back + 1) / 2)];
      const crb::Iq expected = from.valid ? from.sample[back % 2] : crb::Iq{};
      delay.checked++;
      if (ports.oc_out.sample[s] != expected) delay.wrong++;
    }
  });

  // integer delay at both ends with mu = 0: the output is the input, D + 1 samples later
  for (int d : {0, 31, 0}) {
    env.apb_write_ok(chain_reg(0, CRB_CH_OC_DELAY), uint32_t(d));
    env.run(100);
    delay.delay = d;
    delay.active = true;
    delay.checked = delay.wrong = 0;
    env.run(1500);
    delay.active = false;
    env.check(delay.checked > 2000 && delay.wrong == 0,
              format("integer delay %d: %llu of %llu samples not the input D + 1 samples back", d,
                     (unsigned long long)delay.wrong, (unsigned long long)delay.checked));
  }
  env.check(env.apb_read(sat) == 0, "saturation counted with unity settings");

  // fractional delay at its ends and one step from them
  for (uint32_t setting : {31u | 63u << CRB_OC_DELAY_FRAC_SHIFT, 0u | 63u << CRB_OC_DELAY_FRAC_SHIFT,
                           31u | 1u << CRB_OC_DELAY_FRAC_SHIFT, 1u << CRB_OC_DELAY_FRAC_SHIFT}) {
    env.apb_write_ok(chain_reg(0, CRB_CH_OC_DELAY), setting);
    env.run(1500);
    env.apb_read(chain_reg(0, CRB_CH_OC_DELAY));
  }
  env.apb_write_ok(chain_reg(0, CRB_CH_OC_DELAY), 0);

  // gain at both ends of Q2.14
  for (uint32_t gain : {0x7fffu, 0x8000u}) {
    env.apb_write_ok(chain_reg(0, CRB_CH_OC_GAIN), gain);
    env.run(50);
    const uint32_t count = clear_and_count(env, sat, 2000);
    env.check(count > 0, format("gain %04x counted no saturation", gain));
  }

  // gain 0 leaves the DC offset alone on the port, at full scale of either sign
  env.apb_write_ok(chain_reg(0, CRB_CH_OC_GAIN), 0);
  for (uint32_t dc : {0x80007fffu, 0x7fff8000u}) {
    env.apb_write_ok(chain_reg(0, CRB_CH_OC_DC), dc);
    env.run(50);
    const uint64_t expected = uint64_t(dc) << 32 | dc;
    uint64_t wrong = 0;
    for (int n = 0; n < 500; n++) {
      env.tick();
      wrong += env.top().o_dac_tdata[0] != expected;
    }
    env.check(wrong == 0, format("DC %08x with gain 0: %llu of 500 DAC beats differ", dc, (unsigned long long)wrong));
    env.check(clear_and_count(env, sat, 500) == 0, format("DC %08x alone counted saturation", dc));
  }

  // full-scale DC on top of the signal
  env.apb_write_ok(chain_reg(0, CRB_CH_OC_GAIN), CRB_OC_UNITY);
  env.apb_write_ok(chain_reg(0, CRB_CH_OC_DC), 0x00007fffu);
  env.run(50);
  env.check(clear_and_count(env, sat, 2000) > 0, "full-scale DC on the signal counted no saturation");
  env.apb_write_ok(chain_reg(0, CRB_CH_OC_DC), 0);

  // IQ matrix with every weight at one end, then the cross terms alone
  const uint32_t matrices[][2] = {{0x7fff7fffu, 0x7fff7fffu},
                                  {0x80008000u, 0x80008000u},
                                  {0x7fff8000u, 0x80007fffu},
                                  {0x40000000u, 0x00004000u}};
  for (const auto &m : matrices) {
    env.apb_write_ok(chain_reg(0, CRB_CH_OC_IQ_I), m[0]);
    env.apb_write_ok(chain_reg(0, CRB_CH_OC_IQ_Q), m[1]);
    env.run(50);
    const uint32_t count = clear_and_count(env, sat, 2000);
    if (m[0] != 0x40000000u)
      env.check(count > 0, format("IQ matrix %08x %08x counted no saturation", m[0], m[1]));
    else
      env.check(count == 0, "a swap of I and Q counted saturation");
  }
  env.apb_write_ok(chain_reg(0, CRB_CH_OC_IQ_I), 0);
  env.apb_write_ok(chain_reg(0, CRB_CH_OC_IQ_Q), 0);
  env.run(50);
  uint64_t nonzero = 0;
  for (int n = 0; n < 500; n++) {
    env.tick();
    nonzero += env.top().o_dac_tdata[0] != 0;
  }
  env.check(nonzero == 0, "a zero IQ matrix left a signal on the port");
  env.check(env.apb_read(chain_reg(0, CRB_CH_IRQ_STATUS)) & CRB_CH_IRQ_OUT_SAT, "OUT_SAT flag not set");
  env.monitors.clear();
  require_signal(env, 10000);
});

}  // namespace

}  // namespace tb
