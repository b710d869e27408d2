#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <map>
#include <memory>
#include <vector>

#include "crb_dfe_regs.h"
#include "tb_env.h"

namespace tb {

namespace {

constexpr int FIFO_DEPTH = 8;
constexpr int SLOT_CLOCKS = 3;

using Sample = std::complex<double>;

uint16_t stats_reg(uint32_t offset) { return uint16_t(CRB_EXT_STATS_BASE + offset); }
uint32_t pack(int i, int q) { return (uint32_t(uint16_t(q)) << 16) | uint16_t(i); }

uint32_t car_ctrl(bool enable, uint16_t gain) {
  return (uint32_t(gain) << CRB_CAR_CTRL_GAIN_SHIFT) | (enable ? CRB_CAR_CTRL_ENABLE : 0u);
}

bool plan_locked(Env &env, int c) { return register_value(env, chain_reg(c, CRB_CH_STATUS)) & CRB_CH_STATUS_PLAN_LOCK; }

void wait_plan_idle(Env &env, int c, uint64_t timeout) {
  env.wait_until([&] { return !plan_locked(env, c); }, timeout, format("plan of chain %d to complete", c));
}

struct CarrierPlan {
  bool enable = false;
  uint16_t gain = CRB_CAR_GAIN_UNITY;
  uint32_t freq = 0;
  uint32_t phase = 0;
};

void write_carrier(Env &env, int c, int k, const CarrierPlan &plan) {
  env.apb_write_ok(chain_reg(c, CRB_CH_CAR_FREQ(k)), plan.freq);
  env.apb_write_ok(chain_reg(c, CRB_CH_CAR_PHASE(k)), plan.phase);
  env.apb_write_ok(chain_reg(c, CRB_CH_CAR_CTRL(k)), car_ctrl(plan.enable, plan.gain));
}

void arm(Env &env, int c) { env.apb_write_ok(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM); }

// every carrier of chain c from the list, the rest disabled
void arm_plan(Env &env, int c, const std::vector<CarrierPlan> &carriers) {
  for (int k = 0; k < CARRIERS; k++)
    write_carrier(env, c, k, k < int(carriers.size()) ? carriers[size_t(k)] : CarrierPlan{});
  arm(env, c);
}

void constant_source(Env &env, int c, int k, int i, int q) {
  CarrierSource &src = env.source[c][k];
  src.pattern = CarrierSource::Pattern::FILE;
  src.file = std::make_shared<const std::vector<uint32_t>>(1, pack(i, q));
  src.valid_prob = 1.0;
}

void tone(Env &env, int c, int k, double freq, double amplitude) {
  CarrierSource &src = env.source[c][k];
  src.pattern = CarrierSource::Pattern::TONE;
  src.freq = freq;
  src.amplitude = amplitude;
  src.phase = 0.4 * (c + 1) + 0.9 * k;
  src.valid_prob = 1.0;
}

// the first clock at least ahead clocks away that is on the slot grid of a schedule started at first
uint64_t on_grid(Env &env, uint64_t first, uint64_t ahead) {
  uint64_t t = env.since_reset() + ahead;
  while ((t - first) % SLOT_CLOCKS) t++;
  return t;
}

void start_strobes(Env &env, uint64_t first, uint64_t period) {
  env.timing.strobe_on = true;
  env.timing.first = first;
  env.timing.period = period;
}

Sample dac_sample(Env &env, int c, int n) {
  const uint64_t beat = env.top().o_dac_tdata[c];
  const uint32_t word = uint32_t(beat >> (32 * n));
  return {double(int16_t(word & 0xffffu)), double(int16_t(word >> 16))};
}

int sat16(int64_t value) { return int(std::max<int64_t>(-32768, std::min<int64_t>(32767, value))); }

// carrier gain of the upconverter chapter, round half up and limit
int apply_gain(int d, uint16_t g) { return sat16((int64_t(d) * g + (1 << 13)) >> 14); }

// the NCO drops theta[14:0] and evaluates the centre of that step
double nco_angle(uint32_t theta) { return (double(theta >> 15) + 0.5) * 2.0 * M_PI / 131072.0; }

// a plan armed as soon as the last one is idle, on every chain in turn
void rearm_loop(Env &env, int rounds, const uint64_t *takes) {
  for (int round = 0; round < rounds; round++) {
    for (int c = 0; c < CHAINS; c++) {
      wait_plan_idle(env, c, 2000);
      env.apb_write_ok(chain_reg(c, CRB_CH_CAR_FREQ(0)), uint32_t(env.rng().next()) >> 3);
      env.apb_write_ok(chain_reg(c, CRB_CH_IRQ_STATUS), CRB_CH_IRQ_PLAN_DONE);
      const uint64_t before = takes[c];
      arm(env, c);
      env.wait_until([&] { return takes[c] > before; }, 100, format("chain %d to take its plan", c));
    }
  }
  for (int c = 0; c < CHAINS; c++) {
    wait_plan_idle(env, c, 2000);
    env.check(env.apb_read(chain_reg(c, CRB_CH_IRQ_STATUS)) & CRB_CH_IRQ_PLAN_DONE,
              format("PLAN_DONE of chain %d not set after the last plan", c));
  }
}

}  // namespace

// NCO words at the edges of the quarter-wave table and of the frequency range
TestRegistrar duc_nco_edges("duc_nco_edges", 400000, [](Env &env) {
  constexpr int level = 16384;
  env.reset();
  start_strobes(env, 30, 300);
  for (int c = 0; c < CHAINS; c++) {
    constant_source(env, c, 0, level, 0);
    for (int k = 1; k < CARRIERS; k++) constant_source(env, c, k, -level, level);
  }

  // frequency zero keeps the accumulator at zero, so theta is the phase word itself
  std::vector<uint32_t> phases;
  for (uint32_t q = 0; q < 4; q++)
    for (uint32_t offset : {0x00000000u, 0x00007fffu, 0x00008000u, 0x003f8000u, 0x00400000u, 0x3fc00000u,
                            0x3fff8000u, 0x3fffffffu})
      phases.push_back((q << 30) + offset);

  int checked = 0;
  // the band splitter and the last stage's clip come on top of the settling time
  auto settle = [&] {
    for (int c = 0; c < CHAINS; c++) wait_plan_idle(env, c, 2000);
    env.run(150 + 18 + CLIP_LATENCY);
  };
  for (size_t first = 0; first < phases.size(); first += size_t(CHAINS)) {
    for (int c = 0; c < CHAINS; c++) {
      CarrierPlan plan;
      plan.enable = true;
      plan.phase = phases[(first + size_t(c)) % phases.size()];
      arm_plan(env, c, {plan});
    }
    settle();
    for (int n = 0; n < 32; n++) {
      env.tick();
      for (int c = 0; c < CHAINS; c++) {
        const uint32_t phase = phases[(first + size_t(c)) % phases.size()];
        const Sample want = std::polar(double(level), nco_angle(phase));
        for (int s = 0; s < 2; s++) {
          const Sample seen = dac_sample(env, c, s);
          env.check(std::abs(seen - want) < 4.0,
                    format("chain %d phase %08x: sample (%.0f, %.0f), expected about (%.1f, %.1f)", c, phase,
                           seen.real(), seen.imag(), want.real(), want.imag()));
          checked++;
        }
      }
    }
  }

  // the step from sample 0 to sample 1 and on to the next pair is the frequency word
  const std::vector<uint32_t> freqs = {0x00000001u, 0x7fffffffu, 0x80000000u, 0x80000001u,
                                       0xffffffffu, 0x40000000u, 0xc0000000u, 0x3fffffffu};
  for (size_t first = 0; first < freqs.size(); first += size_t(CHAINS)) {
    for (int c = 0; c < CHAINS; c++) {
      CarrierPlan plan;
      plan.enable = true;
      plan.freq = freqs[(first + size_t(c)) % freqs.size()];
      plan.phase = uint32_t(env.rng().next());
      arm_plan(env, c, {plan});
    }
    settle();
    Sample last[TB_CHAINS];
    for (int n = 0; n < 64; n++) {
      env.tick();
      for (int c = 0; c < CHAINS; c++) {
        const uint32_t freq = freqs[(first + size_t(c)) % freqs.size()];
        const Sample step = std::polar(1.0, 2.0 * M_PI * double(freq) / 4294967296.0);
        const Sample s0 = dac_sample(env, c, 0);
        const Sample s1 = dac_sample(env, c, 1);
        env.check(std::abs(std::abs(s0) - level) < 6.0,
                  format("chain %d frequency %08x: magnitude %.1f", c, freq, std::abs(s0)));
        env.check(std::abs(s1 - s0 * step) < 6.0,
                  format("chain %d frequency %08x: sample 1 (%.0f, %.0f) is not sample 0 (%.0f, %.0f) advanced by F",
                         c, freq, s1.real(), s1.imag(), s0.real(), s0.imag()));
        if (n > 0)
          env.check(std::abs(s0 - last[c] * step) < 6.0,
                    format("chain %d frequency %08x: pair does not continue the last one", c, freq));
        last[c] = s1;
        checked++;
      }
    }
  }
  env.check(checked == int(phases.size() * 64 + freqs.size() * 64), format("%d samples checked", checked));
  require_signal(env, 5000);
});

// carrier gains 0, 1, unity, one above unity and full scale on full-scale inputs, and a carrier
// disabled between enabled plans
TestRegistrar duc_gain_enable("duc_gain_enable", 400000, [](Env &env) {
  constexpr int in_i = 32767, in_q = -32768;
  env.reset();
  start_strobes(env, 30, 300);
  for (int c = 0; c < CHAINS; c++)
    for (int k = 0; k < CARRIERS; k++) constant_source(env, c, k, in_i, in_q);

  const std::vector<uint16_t> gains = {0x0000, 0x0001, 0x4000, 0x4001, 0xffff};
  for (size_t round = 0; round < gains.size(); round++) {
    for (int c = 0; c < CHAINS; c++) {
      CarrierPlan plan;
      plan.enable = true;
      plan.gain = gains[(round + size_t(c)) % gains.size()];
      arm_plan(env, c, {plan});
    }
    for (int c = 0; c < CHAINS; c++) wait_plan_idle(env, c, 2000);
    env.run(150 + CLIP_LATENCY);
    uint64_t sent[TB_CHAINS];
    for (int c = 0; c < CHAINS; c++) {
      env.apb_write_ok(stats_reg(CRB_STATS_SAT_GAIN(c, 0)), 0);
      env.apb_write_ok(chain_reg(c, CRB_CH_CNT_UNDERFLOW(0)), 0);
      sent[c] = env.source[c][0].sent;
    }
    for (int n = 0; n < 600; n++) {
      env.tick();
      for (int c = 0; c < CHAINS; c++) {
        const uint16_t gain = gains[(round + size_t(c)) % gains.size()];
        const Sample want(apply_gain(in_i, gain), apply_gain(in_q, gain));
        for (int s = 0; s < 2; s++) {
          const Sample seen = dac_sample(env, c, s);
          const bool near = gain == 0 ? seen == Sample(0, 0) : std::abs(seen - want) < 3.0;
          env.check(near, format("chain %d gain %04x: sample (%.0f, %.0f), expected about (%.0f, %.0f)", c, gain,
                                 seen.real(), seen.imag(), want.real(), want.imag()));
        }
      }
    }
    for (int c = 0; c < CHAINS; c++) {
      const uint16_t gain = gains[(round + size_t(c)) % gains.size()];
      const uint32_t saturated = env.apb_read(stats_reg(CRB_STATS_SAT_GAIN(c, 0)));
      const uint32_t underflows = env.apb_read(chain_reg(c, CRB_CH_CNT_UNDERFLOW(0)));
      const uint64_t accepted = env.source[c][0].sent - sent[c];
      if (gain > CRB_CAR_GAIN_UNITY)
        env.check(saturated >= 190, format("chain %d gain %04x: %u gain saturations in 200 slots", c, gain, saturated));
      else
        env.check(saturated == 0, format("chain %d gain %04x: %u gain saturations", c, gain, saturated));
      env.check(underflows == 0, format("chain %d gain %04x: %u underflows", c, gain, underflows));
      env.check(accepted >= 195, format("chain %d gain %04x: only %llu beats accepted in 200 slots", c, gain,
                                        (unsigned long long)accepted));
    }
  }

  // one carrier disabled while its neighbours stay enabled, then enabled again
  const int idle = CARRIERS >= 3 ? 1 : 0;
  bool ready_while_disabled = false;
  std::vector<CarrierPlan> plan(static_cast<size_t>(CARRIERS));
  for (int k = 0; k < CARRIERS; k++) {
    plan[size_t(k)].enable = true;
    plan[size_t(k)].gain = 0x1800;
    plan[size_t(k)].freq = uint32_t(0x08000000u * uint32_t(2 * k + 1));
  }
  for (int round = 0; round < 3; round++) {
    plan[size_t(idle)].enable = round != 1;
    for (int c = 0; c < CHAINS; c++) {
      for (int k = 0; k < CARRIERS; k++) env.apb_write_ok(chain_reg(c, CRB_CH_CNT_UNDERFLOW(k)), 0);
      arm_plan(env, c, plan);
    }
    for (int c = 0; c < CHAINS; c++) wait_plan_idle(env, c, 2000);
    uint64_t sent[TB_CHAINS];
    for (int c = 0; c < CHAINS; c++) sent[c] = env.source[c][idle].sent;
    for (int n = 0; n < 900; n++) {
      env.tick();
      for (int c = 0; c < CHAINS; c++) ready_while_disabled |= round == 1 && env.top().o_car_tready[c][idle];
    }
    for (int c = 0; c < CHAINS; c++) {
      const uint64_t accepted = env.source[c][idle].sent - sent[c];
      if (round == 1)
        env.check(accepted == 0, format("disabled carrier %d of chain %d accepted %llu beats", idle, c,
                                        (unsigned long long)accepted));
      else
        env.check(accepted >= 290, format("enabled carrier %d of chain %d accepted only %llu beats", idle, c,
                                          (unsigned long long)accepted));
      for (int k = 0; k < CARRIERS; k++) {
        const uint32_t underflows = env.apb_read(chain_reg(c, CRB_CH_CNT_UNDERFLOW(k)));
        env.check(underflows == 0, format("round %d: carrier %d of chain %d counted %u underflows", round, k, c,
                                          underflows));
      }
    }
  }
  env.check(!ready_while_disabled, "tready high on a disabled carrier");
  require_signal(env, 5000);
});

// full-scale inputs on every carrier at once: constant -32768, constant +32767 and a square wave
// between them, each with gain 0xFFFF and every carrier in phase
TestRegistrar duc_sat_points("duc_sat_points", 400000, [](Env &env) {
  env.reset();
  start_strobes(env, 30, 600);
  const auto low = std::make_shared<const std::vector<uint32_t>>(1, pack(-32768, -32768));
  const auto high = std::make_shared<const std::vector<uint32_t>>(1, pack(32767, 32767));
  auto square_words = std::make_shared<std::vector<uint32_t>>();
  for (int n = 0; n < 32; n++) square_words->push_back(n < 16 ? pack(-32768, -32768) : pack(32767, 32767));
  const std::shared_ptr<const std::vector<uint32_t>> square = square_words;

  for (int c = 0; c < CHAINS; c++) {
    for (int k = 0; k < CARRIERS; k++) {
      env.source[c][k].pattern = CarrierSource::Pattern::FILE;
      env.source[c][k].file = low;
    }
    std::vector<CarrierPlan> plan(static_cast<size_t>(CARRIERS));
    for (auto &carrier : plan) {
      carrier.enable = true;
      carrier.gain = 0xffff;
    }
    arm_plan(env, c, plan);
  }
  for (int c = 0; c < CHAINS; c++) wait_plan_idle(env, c, 2000);
  env.run(300);

  const char *names[] = {"-32768", "+32767", "square wave"};
  const std::shared_ptr<const std::vector<uint32_t>> inputs[] = {low, high, square};
  for (int phase = 0; phase < 3; phase++) {
    for (int c = 0; c < CHAINS; c++)
      for (int k = 0; k < CARRIERS; k++) env.source[c][k].file = inputs[phase];
    env.run(600);

    // clear every counter once the step into this input has left the filters
    for (int c = 0; c < CHAINS; c++) {
      env.apb_write_ok(chain_reg(c, CRB_CH_CNT_COMB_SAT), 0);
      env.apb_write_ok(chain_reg(c, CRB_CH_IRQ_STATUS), CRB_CH_IRQ_COMB_SAT);
      for (int k = 0; k < CARRIERS; k++) {
        env.apb_write_ok(stats_reg(CRB_STATS_SAT_GAIN(c, k)), 0);
        env.apb_write_ok(stats_reg(CRB_STATS_SAT_HALFBAND(c, k)), 0);
        env.apb_write_ok(stats_reg(CRB_STATS_SAT_INTERP(c, k)), 0);
      }
    }
    env.run(1500);

    for (int c = 0; c < CHAINS; c++) {
      const uint32_t comb = env.apb_read(chain_reg(c, CRB_CH_CNT_COMB_SAT));
      const uint32_t flags = env.apb_read(chain_reg(c, CRB_CH_IRQ_STATUS));
      env.check(comb > 500, format("%s, chain %d: %u combiner saturations", names[phase], c, comb));
      env.check(flags & CRB_CH_IRQ_COMB_SAT, format("%s, chain %d: COMB_SAT not set", names[phase], c));
      for (int k = 0; k < CARRIERS; k++) {
        const uint32_t gain = env.apb_read(stats_reg(CRB_STATS_SAT_GAIN(c, k)));
        const uint32_t halfband = env.apb_read(stats_reg(CRB_STATS_SAT_HALFBAND(c, k)));
        const uint32_t interp = env.apb_read(stats_reg(CRB_STATS_SAT_INTERP(c, k)));
        std::printf("%s, chain %d carrier %d: gain %u, half-band %u, x3 %u, combiner %u\n", names[phase], c, k,
                    gain, halfband, interp, comb);
        env.check(gain > 400, format("%s, carrier %d of chain %d: %u gain saturations", names[phase], k, c, gain));

        // the half-band and x3 filters pass a constant exactly, so only the edges of the square wave overshoot
        if (phase < 2)
          env.check(halfband == 0 && interp == 0,
                    format("%s, carrier %d of chain %d: %u half-band and %u x3 saturations on a constant input",
                           names[phase], k, c, halfband, interp));
        else
          env.check(halfband > 0 && interp > 0,
                    format("%s, carrier %d of chain %d: %u half-band and %u x3 saturations", names[phase], k, c,
                           halfband, interp));
        env.check(env.apb_read(chain_reg(c, CRB_CH_CNT_UNDERFLOW(k))) == 0,
                  format("carrier %d of chain %d underflowed", k, c));
      }
    }
  }
  require_signal(env, 3000);
});

// plans armed as soon as the last one is idle, with a strobe in every slot and then in every clock;
// a second arm before the strobe is refused and the plan taken once
TestRegistrar plan_back_to_back("plan_back_to_back", 600000, [](Env &env) {
  env.reset();
  start_strobes(env, 30, SLOT_CLOCKS);
  for (int c = 0; c < CHAINS; c++)
    for (int k = 0; k < CARRIERS; k++) tone(env, c, k, 0.02 * (k + 1) - 0.01 * c, 0.4);
  uint64_t takes[TB_CHAINS] = {};
  uint64_t armed_run[TB_CHAINS] = {};
  uint64_t armed_max = 0;
  env.monitors.push_back([&] {
    for (int c = 0; c < CHAINS; c++) {
      takes[c] += env.model().chain(c).status().plan_taken;
      armed_run[c] = env.model().regs().control(c).plan_armed ? armed_run[c] + 1 : 0;
      armed_max = std::max(armed_max, armed_run[c]);
    }
  });
  for (int c = 0; c < CHAINS; c++) {
    CarrierPlan plan;
    plan.enable = true;
    plan.gain = 0x3000;
    arm_plan(env, c, {plan});
  }
  for (int c = 0; c < CHAINS; c++) wait_plan_idle(env, c, 2000);
  armed_max = 0;

  // a strobe in every slot
  rearm_loop(env, 20, takes);
  env.check(!(env.apb_read(CRB_IRQ_STATUS) & CRB_IRQ_STROBE_ERR), "a strobe in every slot raised STROBE_ERR");
  std::printf("strobe in every slot: %llu and %llu plans taken, at most %llu clocks armed\n",
              (unsigned long long)takes[0], (unsigned long long)takes[CHAINS - 1], (unsigned long long)armed_max);
  env.check(takes[0] == 21 && takes[CHAINS - 1] == 21, "not every arm was taken exactly once");
  env.check(armed_max <= 6, format("a plan stayed armed %llu clocks with a strobe in every slot",
                                   (unsigned long long)armed_max));

  // the strobe high in every clock, two of every three off the grid
  start_strobes(env, env.since_reset() + 10, 1);
  env.run(50);
  env.check(env.apb_read(CRB_IRQ_STATUS) & CRB_IRQ_STROBE_ERR, "no STROBE_ERR with the strobe high in every clock");
  armed_max = 0;
  rearm_loop(env, 10, takes);
  std::printf("strobe in every clock: %llu and %llu plans taken, at most %llu clocks armed\n",
              (unsigned long long)takes[0], (unsigned long long)takes[CHAINS - 1], (unsigned long long)armed_max);
  env.check(takes[0] == 31 && takes[CHAINS - 1] == 31, "not every arm was taken exactly once");
  env.check(armed_max <= 6, format("a plan stayed armed %llu clocks with the strobe high in every clock",
                                   (unsigned long long)armed_max));

  // one arm, a second before the strobe: refused, and one take
  start_strobes(env, on_grid(env, 30, 600), 900);
  env.run(1);
  for (int c = 0; c < CHAINS; c++) wait_plan_idle(env, c, 2000);
  for (int c = 0; c < CHAINS; c++) env.apb_write_ok(chain_reg(c, CRB_CH_IRQ_STATUS), CRB_CH_IRQ_PLAN_DONE);
  uint64_t start[TB_CHAINS];
  for (int c = 0; c < CHAINS; c++) start[c] = takes[c];
  for (int c = 0; c < CHAINS; c++) {
    arm(env, c);
    env.run(uint64_t(env.rng().range(0, 20)));
    env.check(env.apb_write(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM), "second arm accepted");
    env.check(env.apb_write(chain_reg(c, CRB_CH_PLAN_ARM), 0), "write of 0 to an armed plan accepted");
    env.check(env.apb_read(chain_reg(c, CRB_CH_STATUS)) & CRB_CH_STATUS_PLAN_ARMED, "plan not armed");
  }
  for (int c = 0; c < CHAINS; c++) wait_plan_idle(env, c, 3000);
  for (int c = 0; c < CHAINS; c++) {
    env.check(takes[c] == start[c] + 1, format("chain %d took its plan %llu times", c,
                                               (unsigned long long)(takes[c] - start[c])));
    env.check(env.apb_read(chain_reg(c, CRB_CH_IRQ_STATUS)) & CRB_CH_IRQ_PLAN_DONE, "PLAN_DONE not set");
  }
  require_signal(env, 10000);
});

// a strobe in the first clock after a full reset, and the release of a chain reset swept across the
// slot clock of a strobe that finds the plan armed
TestRegistrar strobe_first_clock("strobe_first_clock", 600000, [](Env &env) {
  for (int pass = 0; pass < 2; pass++) {
    env.reset(pass ? 5 : 8);
    env.timing.strobe_on = false;
    env.timing.extra = {0, 301};
    for (int c = 0; c < CHAINS; c++)
      for (int k = 0; k < CARRIERS; k++) tone(env, c, k, 0.015 * (k + 1) + 0.004 * c, 0.4);

    // the strobe of clock 0 sets the grid, so the one in clock 301 is off it
    env.run(10);
    env.check(env.apb_read(CRB_STATUS) & CRB_STATUS_STARTED, "schedule not started by the strobe in clock 0");
    env.check(!(env.apb_read(CRB_IRQ_STATUS) & CRB_IRQ_STROBE_ERR), "STROBE_ERR before the second strobe");
    env.wait_until([&] { return env.since_reset() > 310; }, 400, "the strobe in clock 301");
    env.check(env.apb_read(CRB_IRQ_STATUS) & CRB_IRQ_STROBE_ERR, "a strobe in clock 301 was taken as on the grid");
    env.apb_write_ok(CRB_IRQ_STATUS, CRB_IRQ_STROBE_ERR);

    start_strobes(env, 600, 600);
    for (int c = 0; c < CHAINS; c++) {
      CarrierPlan plan;
      plan.enable = true;
      plan.gain = 0x3000;
      plan.freq = 0x0a000000u + 0x01000000u * uint32_t(c);
      arm_plan(env, c, {plan});
    }
    for (int c = 0; c < CHAINS; c++) wait_plan_idle(env, c, 2000);
    env.run(uint64_t(env.rng().range(200, 900)));
    env.check(!(env.apb_read(CRB_IRQ_STATUS) & CRB_IRQ_STROBE_ERR), "STROBE_ERR from strobes on the grid of clock 0");
  }

  // chain 0 only: plan takes, flush clocks and beats offered through the flush
  const int c = 0;
  uint64_t take_clock = 0;
  uint64_t flush_clocks = 0, held_clocks = 0, ready_in_flush = 0;
  bool last_flush = false, next_flush = false;
  uint64_t release_clock = 0;

  // the control state that a step leaves behind is the one of the next clock
  env.monitors.push_back([&] {
    if (env.model().chain(c).status().plan_taken) take_clock = env.since_reset();
    const bool flush = next_flush;
    next_flush = env.model().regs().control(c).flush;
    if (last_flush && !flush) release_clock = env.since_reset();
    last_flush = flush;
    if (!flush) return;
    flush_clocks++;
    for (int k = 0; k < CARRIERS; k++) {
      held_clocks += env.top().i_car_tvalid[c][k] && !env.top().o_car_tready[c][k];
      ready_in_flush += env.top().o_car_tready[c][k];
    }
  });
  env.timing.strobe_on = false;
  env.timing.extra.clear();

  // clocks from the clearing write entering the port to the first clock the monitor sees without flush
  auto release = [&] {
    auto op = std::make_shared<ApbOp>();
    op->write = true;
    op->addr = CRB_CTRL;
    op->wdata = 0;
    env.apb_queue(op);
  };
  env.apb_write_ok(CRB_CTRL, CRB_CTRL_CHAIN_RESET(c));
  env.run(20);
  const uint64_t queued = env.since_reset();
  release();
  env.wait_until([&] { return release_clock > queued; }, 50, "the chain reset to end");
  const uint64_t delay = release_clock - queued;
  std::printf("chain reset released %llu clocks after the clearing write entered the port\n",
              (unsigned long long)delay);
  env.wait_until([&] { return env.apb_idle(); }, 50, "the APB port");

  std::map<int, bool> first_taken;
  for (int offset = -6; offset <= 6; offset++) {
    wait_plan_idle(env, c, 2000);
    env.run(200);
    for (int k = 0; k < CARRIERS; k++) env.apb_write_ok(chain_reg(c, CRB_CH_CNT_UNDERFLOW(k)), 0);
    env.apb_write_ok(CRB_CTRL, CRB_CTRL_CHAIN_RESET(c));
    env.run(10);
    CarrierPlan plan;
    plan.enable = true;
    plan.gain = uint16_t(0x2000 + 0x100 * (offset + 6));
    plan.freq = uint32_t(env.rng().next()) >> 3;
    plan.phase = uint32_t(env.rng().next());
    arm_plan(env, c, {plan, plan});

    // slot clock S of the strobe in S - 2, and the release in S + offset
    const uint64_t strobe = on_grid(env, 600, 40);
    const uint64_t slot = strobe + 2;
    env.timing.extra = {strobe, strobe + 300};
    const uint64_t queue_at = uint64_t(int64_t(slot) + offset) - delay;
    env.wait_until([&] { return env.since_reset() == queue_at; }, 100, "the clock of the clearing write");
    env.check(env.apb_idle(), "APB port busy when the clearing write is due");
    release();
    const uint64_t taken_before = take_clock;
    env.wait_until([&] { return take_clock > taken_before; }, 600, "the plan to be taken after the chain reset");
    env.check(release_clock == uint64_t(int64_t(slot) + offset),
              format("chain reset released in clock %llu, aimed at %llu", (unsigned long long)release_clock,
                     (unsigned long long)(int64_t(slot) + offset)));
    first_taken[offset] = take_clock < strobe + 100;
    const uint32_t underflows = env.apb_read(chain_reg(c, CRB_CH_CNT_UNDERFLOW(0)));
    std::printf("release at slot clock %+d: plan taken in clock %+lld of the slot, %u underflows of carrier 0\n",
                offset, (long long)(int64_t(take_clock) - int64_t(slot)), underflows);

    // tready is still low in the release clock, so only a slot in that clock finds the FIFO empty
    const uint32_t expected = offset % SLOT_CLOCKS == 0 ? 1 : 0;
    env.check(underflows == expected, format("release at slot clock %+d: %u underflows, expected %u", offset,
                                             underflows, expected));
  }

  // taken at the first strobe exactly for the releases up to some clock, and both sides reached
  int changes = 0;
  for (int offset = -5; offset <= 6; offset++) changes += first_taken[offset] != first_taken[offset - 1];
  env.check(first_taken[-6] && !first_taken[6] && changes == 1,
            "the first strobe after the chain reset does not take the plan for exactly the earlier releases");
  env.check(first_taken[0], "a strobe whose slot clock is the first clock after the chain reset did not take the plan");
  env.check(ready_in_flush == 0, "tready high during a chain reset");
  env.check(held_clocks > flush_clocks / 2, "carrier beats not held through the chain reset");
  require_signal(env, 5000);
});

// pauses of tvalid right after a beat fills the FIFO: a pause of 8 slots is covered, one clock more
// starves one slot
TestRegistrar fifo_limits("fifo_limits", 400000, [](Env &env) {
  env.reset();
  start_strobes(env, 30, 600);
  for (int c = 0; c < CHAINS; c++)
    for (int k = 0; k < CARRIERS; k++) tone(env, c, k, 0.017 * (k + 1) - 0.006 * c, 0.4);
  std::vector<CarrierPlan> plan(static_cast<size_t>(CARRIERS));
  for (int k = 0; k < CARRIERS; k++) {
    plan[size_t(k)].enable = true;
    plan[size_t(k)].gain = 0x2000;
    plan[size_t(k)].freq = 0x06000000u * uint32_t(k + 1);
  }
  for (int c = 0; c < CHAINS; c++) arm_plan(env, c, plan);
  for (int c = 0; c < CHAINS; c++) wait_plan_idle(env, c, 2000);
  env.run(200);

  const int limit = FIFO_DEPTH * SLOT_CLOCKS;
  const std::vector<std::pair<int, uint32_t>> pauses = {
      {limit, 0}, {limit + 1, 1}, {limit + SLOT_CLOCKS, 1}, {limit + SLOT_CLOCKS + 1, 2}, {limit - 1, 0}};
  for (int c = 0; c < CHAINS; c++) {
    for (int k = 0; k < CARRIERS; k++) {
      for (const auto &pause : pauses) {
        env.apb_write_ok(chain_reg(c, CRB_CH_CNT_UNDERFLOW(k)), 0);
        env.apb_write_ok(chain_reg(c, CRB_CH_IRQ_STATUS), CRB_CH_IRQ_UNDERFLOW(k));
        env.run(30);
        CarrierSource &src = env.source[c][k];
        src.pause_length = pause.first;
        src.pause_due = true;
        env.run(uint64_t(pause.first) + 60);
        const uint32_t underflows = env.apb_read(chain_reg(c, CRB_CH_CNT_UNDERFLOW(k)));
        const bool flag = env.apb_read(chain_reg(c, CRB_CH_IRQ_STATUS)) & CRB_CH_IRQ_UNDERFLOW(k);
        env.check(underflows == pause.second && flag == (pause.second > 0),
                  format("carrier %d of chain %d: a pause of %d clocks counted %u underflows (flag %d), expected %u",
                         k, c, pause.first, underflows, flag, pause.second));
      }
    }
  }
  require_signal(env, 5000);
});

// the downlink enable changing from 3 clocks before to 3 clocks after a strobe, and low for whole symbols
TestRegistrar tdd_strobe_edges("tdd_strobe_edges", 600000, [](Env &env) {
  constexpr uint64_t period = 600;
  env.reset();
  start_strobes(env, 30, period);
  for (int c = 0; c < CHAINS; c++)
    for (int k = 0; k < CARRIERS; k++) tone(env, c, k, 0.012 * (k + 1) + 0.005 * c, 0.5);
  for (int c = 0; c < CHAINS; c++) {
    CarrierPlan plan;
    plan.enable = true;
    plan.gain = 0x3000;
    plan.freq = 0x05000000u;
    arm_plan(env, c, {plan});
  }
  for (int c = 0; c < CHAINS; c++) wait_plan_idle(env, c, 2000);

  // the dl of every sym pair at the upconverter output against i_tdd_dl_en of its strobe clock
  const uint64_t latency = MARKER_LATENCY;
  uint64_t sym_high = 0, sym_low = 0, sym_wrong = 0;
  env.monitors.push_back([&] {
    const crb::Beat &beat = env.model().chain(0).ports().duc_out;
    if (!beat.valid || !beat.sym) return;
    const bool want = env.timing.dl(env.since_reset() - 24);
    sym_wrong += beat.dl != want;
    (beat.dl ? sym_high : sym_low)++;
  });

  // offsets change half way between strobes, where the check above does not look
  auto mid_symbol = [&] {
    env.wait_until([&] { return (env.since_reset() - env.timing.first) % period == period / 2; }, 2 * period,
                   "the middle of a symbol");
  };
  env.timing.dl_always = false;
  env.timing.dl_period = 2 * period;
  env.timing.dl_high = period;
  for (int edge = -3; edge <= 3; edge++) {
    mid_symbol();
    const uint64_t rise = env.timing.first + uint64_t(int64_t(2 * period) + edge);
    env.timing.dl_offset = (2 * period - rise % (2 * period)) % (2 * period);
    env.run(4 * period);
  }
  std::printf("sym pairs with dl high %llu, low %llu\n", (unsigned long long)sym_high, (unsigned long long)sym_low);
  env.check(sym_wrong == 0, "a sym pair does not carry i_tdd_dl_en of its strobe clock");
  env.check(sym_high >= 10 && sym_low >= 10, "the sweep did not reach both levels at the strobe");

  // dl low for exactly the symbol from one strobe to the next: every DAC beat of that symbol after the
  // one-sample ramp is zero, and a plan armed just before it is taken at its strobe
  mid_symbol();
  env.timing.dl_offset = (2 * period - (env.timing.first + period) % (2 * period)) % (2 * period);
  uint64_t zero = 0, nonzero = 0, low_beats = 0;
  uint64_t take_clock = 0;
  env.monitors.push_back([&] {
    if (env.model().chain(0).status().plan_taken) take_clock = env.since_reset();
  });
  for (int round = 0; round < 3; round++) {
    uint64_t low_start = env.timing.first;
    while (low_start < env.since_reset() + 200 || env.timing.dl(low_start)) low_start += period;
    env.check(!env.timing.dl(low_start + period - 1) && env.timing.dl(low_start + period) &&
                  env.timing.dl(low_start - 1),
              "downlink pattern not aligned with the strobes");
    env.wait_until([&] { return env.since_reset() == low_start - 150; }, 3 * period, "the symbol before");
    for (int c = 0; c < CHAINS; c++) {
      env.apb_write_ok(chain_reg(c, CRB_CH_IRQ_STATUS), CRB_CH_IRQ_PLAN_DONE);
      env.apb_write_ok(chain_reg(c, CRB_CH_CAR_FREQ(0)), 0x05000000u + 0x00400000u * uint32_t(round + 1));
      arm(env, c);
    }
    env.wait_until([&] { return env.since_reset() == low_start + latency + 1; }, 2 * period,
                   "the symbol without downlink at the DAC");
    env.check(take_clock > low_start && take_clock < low_start + 10,
              format("plan taken in clock %llu, strobe without downlink in clock %llu", (unsigned long long)take_clock,
                     (unsigned long long)low_start));
    for (uint64_t n = 1; n < period - 1; n++) {
      env.tick();
      for (int c = 0; c < CHAINS; c++) {
        low_beats++;
        (env.top().o_dac_tdata[c] == 0 ? zero : nonzero)++;
      }
    }
    env.run(period / 2);
    for (int c = 0; c < CHAINS; c++)
      env.check(env.apb_read(chain_reg(c, CRB_CH_IRQ_STATUS)) & CRB_CH_IRQ_PLAN_DONE,
                format("plan of chain %d taken in a symbol without downlink not done", c));
  }
  env.check(nonzero == 0, format("%llu of %llu DAC beats of a symbol without downlink are not zero",
                                 (unsigned long long)nonzero, (unsigned long long)low_beats));
  env.check(zero > 3000, "no symbol without downlink reached the DAC");
  require_signal(env, 5000);
});

}  // namespace tb
