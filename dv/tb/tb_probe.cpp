#include <algorithm>
#include <cmath>
#include <cstdint>
#include <vector>

#include "crb_dfe_regs.h"
#include "crb_float_adapt.h"
#include "crb_model_stats.h"
#include "tb_env.h"

namespace tb {

namespace {

namespace sr = crb::stats_reg;

constexpr uint64_t SYMBOL = 1200;
constexpr int CAPTURE_SAMPLES = 16384;

uint16_t stats_reg(uint32_t offset) { return uint16_t(CRB_EXT_STATS_BASE + offset); }

uint32_t freq_word(double mhz) { return uint32_t(int64_t(std::llround(mhz / 737.28 * 4294967296.0))); }

int sample_i(uint32_t word) { return int16_t(uint16_t(word)); }
int sample_q(uint32_t word) { return int16_t(uint16_t(word >> 16)); }
uint64_t sample_power(uint32_t word) {
  const int64_t i = sample_i(word), q = sample_q(word);
  return uint64_t(i * i + q * q);
}

// the given carriers of every chain at unity gain, plans taken, symbol strobes running
void carriers(Env &env, const std::vector<double> &mhz) {
  env.timing.strobe_on = true;
  env.timing.first = env.since_reset() + 30;
  env.timing.period = SYMBOL;
  for (int c = 0; c < CHAINS; c++) {
    for (int k = 0; k < CARRIERS && k < int(mhz.size()); k++) {
      env.apb_write_ok(chain_reg(c, CRB_CH_CAR_FREQ(k)), freq_word(mhz[size_t(k)]));
      env.apb_write_ok(chain_reg(c, CRB_CH_CAR_CTRL(k)), (0x4000u << CRB_CAR_CTRL_GAIN_SHIFT) | CRB_CAR_CTRL_ENABLE);
    }
    env.apb_write_ok(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
  }
  env.run(3 * SYMBOL);
}

std::vector<uint32_t> read_buffer(Env &env, uint32_t base) {
  std::vector<uint32_t> words;
  for (uint32_t offset = 0; offset < 4u * CAPTURE_SAMPLES; offset += 1024) {
    auto burst = env.axi_read(base + offset, 256);
    for (int r : burst->resp) env.check(r == crb::AXI_OKAY, format("capture buffer read at %05x refused", base + offset));
    words.insert(words.end(), burst->rdata.begin(), burst->rdata.end());
  }
  env.check(words.size() == size_t(CAPTURE_SAMPLES), "capture buffer read short");
  return words;
}

}  // namespace

// capture figures of capture-only captures worked out from the buffers read back in HOLD
TestRegistrar capture_figures("capture_figures", 600000, [](Env &env) {
  env.reset();
  env.obs_on = true;
  for (int c = 0; c < CHAINS; c++) {
    for (int k = 0; k < CARRIERS && k < 2; k++) {
      env.source[c][k].pattern = CarrierSource::Pattern::RANDOM;
      env.source[c][k].amplitude = 0.25;
    }
  }
  carriers(env, {-50.01, 50.01});
  const int c = CHAINS - 1;
  env.apb_write_ok(engine_reg(CRB_ADAPT_HOLDOFF), 1600);
  env.apb_write_ok(engine_reg(CRB_ADAPT_CTRL), CRB_ADAPT_MODE_CAPTURE);

  // clip level at full scale, at half the largest component of the first capture, and zero
  uint32_t level = CRB_ADAPT_CLIP_LEVEL_MASK;
  for (int round = 0; round < 3; round++) {
    env.apb_write_ok(engine_reg(CRB_ADAPT_CLIP), level);
    env.apb_write_ok(engine_reg(CRB_ADAPT_START), CRB_ADAPT_START_START | uint32_t(c) << CRB_ADAPT_START_CHAIN_SHIFT);
    env.wait_until([&] { return env.model().engine().state() == crb::SeqState::HOLD; }, 40000, "the held capture");
    env.run(4);

    const uint32_t figures = env.apb_read(engine_reg(CRB_ADAPT_LAST_CAPTURE));
    const uint32_t tx_power = env.apb_read(engine_reg(CRB_ADAPT_LAST_TX_POWER));
    const uint32_t obs_power = env.apb_read(engine_reg(CRB_ADAPT_LAST_OBS_POWER));
    const uint32_t obs_peak = env.apb_read(engine_reg(CRB_ADAPT_LAST_OBS_PEAK));
    const auto tx = read_buffer(env, CRB_MEM_TX_CAPTURE_BASE);
    const auto obs = read_buffer(env, CRB_MEM_OBS_CAPTURE_BASE);

    uint64_t tx_sum = 0, obs_sum = 0, peak = 0;
    uint32_t clipped = 0;
    int largest = 0;
    for (int m = 0; m < CAPTURE_SAMPLES; m++) {
      tx_sum += sample_power(tx[size_t(m)]);
      obs_sum += sample_power(obs[size_t(m)]);
      peak = std::max(peak, sample_power(obs[size_t(m)]));
      const int i = std::abs(sample_i(obs[size_t(m)])), q = std::abs(sample_q(obs[size_t(m)]));
      clipped += uint32_t(i >= int(level) || q >= int(level));
      largest = std::max(largest, std::max(i, q));
    }
    const uint64_t tx_mean = tx_sum >> 14, obs_mean = obs_sum >> 14;
    env.check(tx_mean > 0 && obs_mean > 0 && largest > 0, format("round %d: an empty capture buffer", round));
    env.check(tx_power == uint32_t(tx_mean),
              format("round %d: LAST_TX_POWER %u, the TX buffer gives %llu", round, tx_power, (unsigned long long)tx_mean));
    env.check(obs_power == uint32_t(obs_mean), format("round %d: LAST_OBS_POWER %u, the observation buffer gives %llu",
                                                      round, obs_power, (unsigned long long)obs_mean));
    env.check(obs_peak == uint32_t(peak),
              format("round %d: LAST_OBS_PEAK %u, the observation buffer gives %llu", round, obs_peak, (unsigned long long)peak));
    env.check((figures & 0x7fffu) == clipped,
              format("round %d: CLIP_COUNT %u at level %u, the observation buffer gives %u", round, figures & 0x7fffu,
                     level, clipped));
    if (round == 1)
      env.check(clipped > 0 && clipped < uint32_t(CAPTURE_SAMPLES), format("round 1: %u samples clipped", clipped));

    env.apb_write_ok(engine_reg(CRB_ADAPT_START), CRB_ADAPT_START_RELEASE);
    env.wait_until([&] { return env.model().engine().state() == crb::SeqState::IDLE; }, 100, "the release");
    level = round == 0 ? uint32_t(largest / 2) : 0u;
  }
});

// windows of 1 to 48 beats of a near full-scale tone, so that the last beat of many windows
// carries out of the low half of the power sum
TestRegistrar stats_power_carry("stats_power_carry", 300000, [](Env &env) {
  env.reset();
  for (int c = 0; c < CHAINS; c++) {
    env.source[c][0].pattern = CarrierSource::Pattern::TONE;
    env.source[c][0].freq = 0.01;
    env.source[c][0].amplitude = 0.97;
  }
  carriers(env, {20.0});

  int long_windows = 0;
  for (uint32_t length = 1; length <= 48; length++) {
    env.apb_write_ok(stats_reg(sr::CTRL), 0);
    env.apb_write_ok(stats_reg(sr::LENGTH), length);
    env.apb_write_ok(stats_reg(sr::CMD), sr::CMD_START);
    const uint64_t limit = env.cycle() + 2000;
    while (env.apb_read(stats_reg(sr::STATUS)) & sr::STATUS_BUSY) {
      if (env.cycle() > limit) env.fail(format("LENGTH %u: the window did not end", length));
      env.run(4);
    }

    const uint32_t samples = env.apb_read(stats_reg(sr::SAMPLES));
    uint64_t power = env.apb_read(stats_reg(sr::POWER_LO));
    power |= uint64_t(env.apb_read(stats_reg(sr::POWER_HI))) << 32;
    const uint32_t peak = env.apb_read(stats_reg(sr::PEAK));
    env.check(samples == 2 * length, format("LENGTH %u: SAMPLES %u", length, samples));
    env.check(power <= uint64_t(samples) * peak, format("LENGTH %u: POWER %llu above SAMPLES x PEAK", length,
                                                        (unsigned long long)power));
    env.check(10 * power >= 9 * uint64_t(samples) * peak,
              format("LENGTH %u: POWER %llu under 0.9 x SAMPLES x PEAK of a constant envelope", length,
                     (unsigned long long)power));
    long_windows += power >= (uint64_t(1) << 32);
    env.check(power >= uint64_t(samples) << 29,
              format("LENGTH %u: POWER %llu, the tone is too weak to carry", length, (unsigned long long)power));
  }
  env.check(long_windows >= 40, format("only %d windows sum past 2^32", long_windows));
});

}  // namespace tb
