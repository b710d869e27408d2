#include <algorithm>
#include <cmath>
#include <cstdio>
#include <deque>

#include "crb_dfe_regs.h"
#include "tb_env.h"

namespace tb {

namespace {

using crb::SeqState;

constexpr uint64_t SYMBOL_CLOCKS = 1200;

constexpr uint16_t ADAPT_CTRL = CRB_EXT_ADAPT_BASE + CRB_ADAPT_CTRL;
constexpr uint16_t ADAPT_ENABLE = CRB_EXT_ADAPT_BASE + CRB_ADAPT_ENABLE;
constexpr uint16_t ADAPT_STATUS = CRB_EXT_ADAPT_BASE + CRB_ADAPT_STATUS;
constexpr uint16_t ADAPT_LAST_RESULT = CRB_EXT_ADAPT_BASE + CRB_ADAPT_LAST_RESULT;

uint16_t done_counter(int c) { return uint16_t(CRB_EXT_ADAPT_BASE + CRB_ADAPT_CNT_DONE(c)); }
uint32_t lut_addr(int c, int b, int entry) { return CRB_MEM_LUT_BRANCH(c, b) + 4u * uint32_t(entry); }
uint32_t pulse_addr(int c, int s, int tap) { return CRB_MEM_PULSE_STAGE(c, s) + 4u * uint32_t(tap); }

uint32_t freq_word(double mhz) { return uint32_t(int64_t(std::llround(mhz / 737.28 * 4294967296.0))); }

uint32_t car_ctrl(bool enable, uint16_t gain) {
  return (uint32_t(gain) << CRB_CAR_CTRL_GAIN_SHIFT) | (enable ? CRB_CAR_CTRL_ENABLE : 0u);
}

uint32_t tap_word(int mem_delay, int lag) {
  return uint32_t(mem_delay) << CRB_DPD_TAP_MEM_SHIFT | (uint32_t(lag) & CRB_DPD_TAP_LAG_MASK) << CRB_DPD_TAP_LAG_SHIFT;
}

void require_shipped(Env &env) {
  env.check(CHAINS == 4 && CARRIERS == 4 && STAGES == 3 && GENERATORS == 8 && BRANCHES == 12,
            "this test needs the shipped build");
}

void start_timing(Env &env) {
  env.timing.strobe_on = true;
  env.timing.first = env.since_reset() + 30;
  env.timing.period = SYMBOL_CLOCKS;
}

void tone(Env &env, int c, int k, double freq, double amplitude) {
  CarrierSource &src = env.source[c][k];
  src.pattern = CarrierSource::Pattern::TONE;
  src.freq = freq;
  src.amplitude = amplitude;
  src.phase = 0.3 * (c + 1) + 0.7 * k;
}

using Plan = std::vector<std::pair<double, uint16_t>>;

void arm_plan(Env &env, int c, const Plan &carriers) {
  for (int k = 0; k < CARRIERS; k++) {
    const bool enable = k < int(carriers.size());
    env.apb_write_ok(chain_reg(c, CRB_CH_CAR_FREQ(k)), freq_word(enable ? carriers[size_t(k)].first : 0.0));
    env.apb_write_ok(chain_reg(c, CRB_CH_CAR_PHASE(k)), uint32_t(env.rng().next()));
    env.apb_write_ok(chain_reg(c, CRB_CH_CAR_CTRL(k)), car_ctrl(enable, enable ? carriers[size_t(k)].second : 0));
  }
  env.apb_write_ok(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
}

void wait_plan_idle(Env &env, int c) {
  env.wait_until([&] { return (register_value(env, chain_reg(c, CRB_CH_STATUS)) & CRB_CH_STATUS_PLAN_LOCK) == 0; },
                 4 * SYMBOL_CLOCKS, format("plan of chain %d to complete", c));
}

// non-zero DAC beats of every chain, for as long as the test keeps the monitor
struct SignalCount {
  uint64_t nonzero[TB_CHAINS] = {};

  void attach(Env &env) {
    env.monitors.push_back([this, &env] {
      for (int c = 0; c < CHAINS; c++) nonzero[c] += env.top().o_dac_tdata[c] != 0;
    });
  }
  void require(Env &env, int c, uint64_t since, uint64_t minimum, const char *what) const {
    env.check(nonzero[c] - since >= minimum, format("chain %d: %llu non-zero DAC beats %s, expected %llu", c,
                                                    (unsigned long long)(nonzero[c] - since), what,
                                                    (unsigned long long)minimum));
  }
};

// carriers

// four carriers at frequencies and gains of their own on every chain
Plan carrier_plan(int c, int round) {
  const double base[4][4] = {{-80.0, -30.0, 15.0, 65.0},
                             {-70.0, -20.0, 30.0, 80.0},
                             {-85.0, -40.0, 5.0, 55.0},
                             {-60.0, -10.0, 40.0, 88.0}};
  Plan plan;
  for (int k = 0; k < 4; k++)
    plan.push_back({base[c][k] + 3.0 * round, uint16_t(0x1400 + 0x300 * k + 0x180 * c + 0x200 * round)});
  return plan;
}

TestRegistrar shipped_carriers("shipped_carriers", 150000, [](Env &env) {
  require_shipped(env);
  env.reset();
  start_timing(env);
  SignalCount signal;
  signal.attach(env);
  for (int c = 0; c < CHAINS; c++) {
    for (int k = 0; k < CARRIERS; k++) tone(env, c, k, 0.012 * (k + 1) - 0.017 * c, 0.45);
    env.source[c][CARRIERS - 1].pattern = CarrierSource::Pattern::RANDOM;
    env.source[c][CARRIERS - 1].amplitude = 0.4;
    arm_plan(env, c, carrier_plan(c, 0));
  }
  for (int c = 0; c < CHAINS; c++) wait_plan_idle(env, c);
  env.run(4000);
  for (int c = 0; c < CHAINS; c++) signal.require(env, c, 0, 3000, "with four carriers");

  // one starved carrier port at a time, its underflow the only interrupt enabled
  for (int c = 2; c < CHAINS; c++) {
    for (int k = 2; k < CARRIERS; k++) {
      for (int j = 0; j < CARRIERS; j++) env.apb_write_ok(chain_reg(c, CRB_CH_CNT_UNDERFLOW(j)), 0);
      env.apb_write_ok(chain_reg(c, CRB_CH_IRQ_STATUS), 0xfffu);
      env.apb_write_ok(chain_reg(c, CRB_CH_IRQ_ENABLE), CRB_CH_IRQ_UNDERFLOW(k));
      env.apb_write_ok(CRB_IRQ_ENABLE, CRB_IRQ_CHAIN(c));
      env.check(!env.top().o_irq, format("o_irq high before carrier %d.%d is starved", c, k));
      env.source[c][k].valid_prob = 0.0;
      env.run(3 * SYMBOL_CLOCKS);
      env.source[c][k].valid_prob = 1.0;
      env.run(200);
      for (int j = 0; j < CARRIERS; j++) {
        const uint32_t count = env.apb_read(chain_reg(c, CRB_CH_CNT_UNDERFLOW(j)));
        env.check((count > 0) == (j == k),
                  format("carrier %d.%d starved: underflow count of carrier %d is %u", c, k, j, count));
      }
      const uint32_t chains = env.apb_read(CRB_IRQ_STATUS) & 0xfu;
      env.check(chains == CRB_IRQ_CHAIN(c) && env.top().o_irq,
                format("carrier %d.%d starved: CRB_IRQ_STATUS chains %x, o_irq %d", c, k, chains, env.top().o_irq));
      env.apb_write_ok(chain_reg(c, CRB_CH_IRQ_STATUS), CRB_CH_IRQ_UNDERFLOW(k));
      env.run(4);
      env.check(!env.top().o_irq, format("o_irq stays high after the underflow of carrier %d.%d is cleared", c, k));
      env.apb_write_ok(CRB_IRQ_ENABLE, 0);
      env.apb_write_ok(chain_reg(c, CRB_CH_IRQ_ENABLE), 0);
      for (int j = 0; j < CARRIERS; j++) env.apb_write_ok(chain_reg(c, CRB_CH_CNT_UNDERFLOW(j)), 0);
    }
  }

  // a plan change on chain 3 alone
  for (int c = 0; c < CHAINS; c++) env.apb_write_ok(chain_reg(c, CRB_CH_IRQ_STATUS), 0xfffu);
  bool others_locked = false;
  env.monitors.push_back([&] {
    for (int c = 0; c < CHAINS - 1; c++)
      others_locked |= (register_value(env, chain_reg(c, CRB_CH_STATUS)) & CRB_CH_STATUS_PLAN_LOCK) != 0;
  });
  arm_plan(env, 3, carrier_plan(3, 1));
  wait_plan_idle(env, 3);
  env.run(3000);
  env.monitors.pop_back();
  env.check(!others_locked, "a chain other than 3 locked its plan");
  for (int c = 0; c < CHAINS; c++) {
    const uint32_t flags = env.apb_read(chain_reg(c, CRB_CH_IRQ_STATUS));
    env.check(((flags & CRB_CH_IRQ_PLAN_DONE) != 0) == (c == 3),
              format("chain %d: IRQ_STATUS %03x after a plan change of chain 3 alone", c, flags));
    env.check((flags & (CRB_CH_IRQ_UNDERFLOW(0) | CRB_CH_IRQ_UNDERFLOW(1) | CRB_CH_IRQ_UNDERFLOW(2) |
                        CRB_CH_IRQ_UNDERFLOW(3))) == 0,
              format("chain %d underflowed during the plan change", c));
  }

  // chain reset of chain 3 while the others run, every DAC port at one beat per clock
  const uint64_t clocks_before = env.beat_clocks;
  uint64_t beats_before[TB_CHAINS];
  for (int c = 0; c < CHAINS; c++) beats_before[c] = env.dac_beats[c];
  env.run(uint64_t(env.rng().range(100, 900)));
  env.apb_write_ok(CRB_CTRL, CRB_CTRL_CHAIN_RESET(3));
  env.check(env.apb_read(chain_reg(3, CRB_CH_STATUS)) & CRB_CH_STATUS_IN_RESET, "chain 3 not in reset");
  for (int c = 0; c < CHAINS - 1; c++)
    env.check(!(env.apb_read(chain_reg(c, CRB_CH_STATUS)) & CRB_CH_STATUS_IN_RESET),
              format("chain %d in reset with chain 3", c));
  uint64_t during[TB_CHAINS];
  for (int c = 0; c < CHAINS; c++) during[c] = signal.nonzero[c];
  env.run(1500);
  for (int c = 0; c < CHAINS - 1; c++) signal.require(env, c, during[c], 1200, "while chain 3 is in reset");
  env.apb_write_ok(CRB_CTRL, 0);

  // A slot in the first clocks after the reset can find the FIFO still empty, because tready is
  // low in the clock after a flush, so chain 3's counts start once the FIFOs have refilled.
  env.run(8);
  for (int k = 0; k < CARRIERS; k++) env.apb_write_ok(chain_reg(3, CRB_CH_CNT_UNDERFLOW(k)), 0);
  uint64_t after[TB_CHAINS];
  for (int c = 0; c < CHAINS; c++) after[c] = signal.nonzero[c];
  env.run(4000);
  signal.require(env, 3, after[3], 3000, "after its chain reset");

  // the armed plan of chain 2 taken while chain 3 restarts from its reset
  arm_plan(env, 2, carrier_plan(2, 1));
  wait_plan_idle(env, 2);
  env.run(2000);
  for (int c = 0; c < CHAINS; c++)
    env.check(env.dac_beats[c] - beats_before[c] == env.beat_clocks - clocks_before,
              format("chain %d moved %llu beats in %llu clocks", c,
                     (unsigned long long)(env.dac_beats[c] - beats_before[c]),
                     (unsigned long long)(env.beat_clocks - clocks_before)));
  for (int c = 0; c < CHAINS; c++) {
    env.apb_read(chain_reg(c, CRB_CH_STATUS));
    env.apb_read(chain_reg(c, CRB_CH_CNT_COMB_SAT));
    for (int k = 0; k < CARRIERS; k++) {
      const uint32_t count = env.apb_read(chain_reg(c, CRB_CH_CNT_UNDERFLOW(k)));
      env.check(count == 0, format("carrier %d.%d underflowed %u times", c, k, count));
    }
  }

  // random plans on chains 2 and 3 with pausing sources, carrier 3.3 first at the largest gain
  for (int c = 2; c < CHAINS; c++)
    for (int k = 0; k < CARRIERS; k++) env.apb_write_ok(CRB_STATS_BASE + CRB_STATS_SAT_GAIN(c, k), 0);
  for (int round = 0; round < 10; round++) {
    const int c = round == 0 ? 3 : env.rng().range(2, 3);
    wait_plan_idle(env, c);
    for (int k = 0; k < CARRIERS; k++) {
      const bool loud = round == 0 && k == 3;
      env.apb_write_ok(chain_reg(c, CRB_CH_CAR_FREQ(k)), uint32_t(env.rng().next()) >> 2);
      env.apb_write_ok(chain_reg(c, CRB_CH_CAR_PHASE(k)), uint32_t(env.rng().next()));
      env.apb_write_ok(chain_reg(c, CRB_CH_CAR_CTRL(k)),
                       car_ctrl(loud || env.rng().chance(0.8), loud ? 0xffff : uint16_t(env.rng().range(0, 0xffff))));
      env.source[c][k].valid_prob = env.rng().chance(0.7) ? 1.0 : 0.3 + 0.1 * env.rng().range(0, 5);
    }
    env.apb_write_ok(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
    env.run(uint64_t(env.rng().range(1200, 2400)));
  }
  for (int c = 2; c < CHAINS; c++) {
    env.apb_read(chain_reg(c, CRB_CH_CNT_COMB_SAT));
    for (int k = 0; k < CARRIERS; k++) {
      env.apb_read(chain_reg(c, CRB_CH_CNT_UNDERFLOW(k)));
      env.apb_read(CRB_STATS_BASE + CRB_STATS_SAT_HALFBAND(c, k));
      env.apb_read(CRB_STATS_BASE + CRB_STATS_SAT_INTERP(c, k));
    }
  }
  const uint32_t saturated = env.apb_read(CRB_STATS_BASE + CRB_STATS_SAT_GAIN(3, 3));
  env.check(saturated > 0, "carrier 3.3 at gain 0xFFFF counted no gain saturation");
  env.monitors.clear();
});

// CFR generators

// Allocations of one stage, seen at the stage's event clock. A generator allocated in clock a
// is busy for every allocation up to a + 63 (a + 64 for an odd centre), so allocations within
// 64 consecutive clocks hold that many generators at once, and a drop needs GENERATORS
// allocations in the 64 clocks before it. Drops in the first 64 clocks seen are not judged.
struct GeneratorUse {
  std::deque<uint64_t> recent;
  uint64_t first = 0;
  bool started = false;
  int most = 0;
  uint64_t allocated = 0;
  uint64_t dropped = 0;
  uint64_t early_drops = 0;

  void clock(uint64_t t, int detected, int drop) {
    if (!started) first = t;
    started = true;
    while (!recent.empty() && recent.front() + 64 < t) recent.pop_front();
    if (detected && drop) {
      dropped++;
      early_drops += t >= first + 64 && int(recent.size()) < GENERATORS;
    } else if (detected) {
      allocated++;
      while (!recent.empty() && recent.front() + 63 < t) recent.pop_front();
      recent.push_back(t);
      most = std::max(most, int(recent.size()));
    }
  }
};

struct GeneratorMonitor {
  GeneratorUse use[TB_CHAINS][TB_STAGES];

  void attach(Env &env) {
    env.monitors.push_back([this, &env] {
      for (int c = 0; c < CHAINS; c++) {
        const crb::ChainStatus &status = env.model().chain(c).status();
        for (int s = 0; s < STAGES; s++) use[c][s].clock(env.cycle(), status.peak_det[s], status.peak_drop[s]);
      }
    });
  }
  void clear() {
    for (auto &chain : use)
      for (auto &stage : chain) stage = GeneratorUse();
  }
  void print(const char *phase) const {
    for (int c = 0; c < CHAINS; c++)
      for (int s = 0; s < STAGES; s++)
        std::printf("%s: chain %d stage %d: %llu allocated, %llu dropped, at most %d generators busy\n", phase, c, s,
                    (unsigned long long)use[c][s].allocated, (unsigned long long)use[c][s].dropped,
                    use[c][s].most);
  }
};

void set_windows(Env &env, uint32_t window) {
  for (int c = 0; c < CHAINS; c++)
    for (int s = 0; s < STAGES; s++) env.apb_write_ok(chain_reg(c, CRB_CH_CFR_CTRL(s)), window);
}

TestRegistrar shipped_cfr_generators("shipped_cfr_generators", 100000, [](Env &env) {
  require_shipped(env);
  env.reset();
  start_timing(env);

  // Two tones per chain beat every 4 to 5 beats, and every envelope peak crosses the thresholds.
  const Plan plans[4] = {{{-45.0, 0x3000}, {35.0, 0x3000}},
                         {{-40.0, 0x3000}, {40.0, 0x3000}},
                         {{-50.0, 0x3000}, {40.0, 0x3000}},
                         {{-35.0, 0x3000}, {50.0, 0x3000}}};
  for (int c = 0; c < CHAINS; c++) {
    tone(env, c, 0, 0.011 + 0.002 * c, 0.6);
    tone(env, c, 1, -0.009 - 0.001 * c, 0.6);
    arm_plan(env, c, plans[c]);
  }

  // both pulse banks of every chain written, each taken by a plan
  for (int round = 0; round < 2; round++) {
    for (int c = 0; c < CHAINS; c++) {
      write_pulses(env, c, 0.4 + 0.05 * c);
      arm_plan(env, c, plans[c]);
    }
    for (int c = 0; c < CHAINS; c++) wait_plan_idle(env, c);
  }

  // thresholds below the envelope peaks come with the next plan
  for (int c = 0; c < CHAINS; c++)
    for (int s = 0; s < STAGES; s++)
      env.apb_write_ok(chain_reg(c, CRB_CH_CFR_THRESH(s)), uint32_t(0x2400 + 0x100 * s + 0x80 * c));
  set_windows(env, 16);
  for (int c = 0; c < CHAINS; c++) arm_plan(env, c, plans[c]);
  for (int c = 0; c < CHAINS; c++) wait_plan_idle(env, c);
  env.run(200);

  GeneratorMonitor monitor;
  monitor.attach(env);

  // long windows: many generators at once, few or no drops
  env.run(5000);
  monitor.print("window 16");
  for (int c = 0; c < CHAINS; c++) {
    env.check(monitor.use[c][0].most >= 3,
              format("window 16: chain %d stage 0 held at most %d generators at once, expected 3 or more", c,
                     monitor.use[c][0].most));
    for (int s = 0; s < STAGES; s++)
      env.check(monitor.use[c][s].most <= GENERATORS && monitor.use[c][s].early_drops == 0,
                format("window 16: chain %d stage %d held %d generators, %llu drops with one free", c, s,
                       monitor.use[c][s].most, (unsigned long long)monitor.use[c][s].early_drops));
  }

  // short windows: more peaks than eight generators can serve, so peaks are dropped and logged
  for (int c = 0; c < CHAINS; c++) {
    env.apb_write_ok(chain_reg(c, CRB_CH_DROPLOG_STATUS), 0);
    for (int s = 0; s < STAGES; s++) {
      env.apb_write_ok(chain_reg(c, CRB_CH_CNT_PEAK_DET(s)), 0);
      env.apb_write_ok(chain_reg(c, CRB_CH_CNT_PEAK_DROP(s)), 0);
      env.apb_write_ok(CRB_STATS_BASE + CRB_STATS_PEAK_ALLOC(c, s), 0);
    }
  }
  env.apb_write_ok(chain_reg(3, CRB_CH_IRQ_STATUS), 0xfffu);
  set_windows(env, 2);
  env.wait_until([&] { return env.apb_idle(); }, 2000, "the window writes");
  env.run(200);
  monitor.clear();
  env.run(5000);
  env.monitors.clear();
  monitor.print("window 2");

  for (int c = 0; c < CHAINS; c++) {
    uint32_t dropped = 0, detected = 0;
    for (int s = 0; s < STAGES; s++) {
      const GeneratorUse &use = monitor.use[c][s];
      env.check(use.most <= GENERATORS && use.early_drops == 0,
                format("window 2: chain %d stage %d held %d generators, %llu drops with one free", c, s, use.most,
                       (unsigned long long)use.early_drops));
      detected += env.apb_read(chain_reg(c, CRB_CH_CNT_PEAK_DET(s)));
      dropped += env.apb_read(chain_reg(c, CRB_CH_CNT_PEAK_DROP(s)));
      env.apb_read(chain_reg(c, CRB_CH_CNT_CFR_SAT(s)));
      env.apb_read(CRB_STATS_BASE + CRB_STATS_PEAK_DET(c, s));
      env.apb_read(CRB_STATS_BASE + CRB_STATS_PEAK_ALLOC(c, s));
      env.apb_read(CRB_STATS_BASE + CRB_STATS_PEAK_DROP(c, s));
    }
    env.check(monitor.use[c][0].most == GENERATORS,
              format("window 2: chain %d stage 0 held at most %d generators at once", c, monitor.use[c][0].most));
    env.check(dropped > 0 && detected > dropped,
              format("window 2: chain %d counted %u peaks and %u drops", c, detected, dropped));

    // drop log entries
    const uint32_t log = env.apb_read(chain_reg(c, CRB_CH_DROPLOG_STATUS));
    const uint32_t entries = log & CRB_DROPLOG_COUNT_MASK;
    env.check(entries > 0 && entries <= CRB_DROPLOG_DEPTH,
              format("chain %d: drop log status %08x after %u drops", c, log, dropped));
    env.check(dropped <= CRB_DROPLOG_DEPTH || (log & CRB_DROPLOG_OVERFLOW),
              format("chain %d: %u drops and no drop log overflow (status %08x)", c, dropped, log));
    for (uint32_t e = 0; e < CRB_DROPLOG_DEPTH; e++) {
      env.apb_read(chain_reg(c, CRB_CH_DROPLOG_INDEX(e)));
      const uint32_t info = env.apb_read(chain_reg(c, CRB_CH_DROPLOG_INFO(e)));
      if (e < entries) {
        const uint32_t stage = (info >> CRB_DROPLOG_INFO_STAGE_SHIFT) & CRB_DROPLOG_INFO_STAGE_MASK;
        env.check(stage < uint32_t(STAGES) && (info & CRB_DROPLOG_INFO_MAG_MASK) != 0,
                  format("chain %d drop log entry %u: info %08x", c, e, info));
      }
    }
  }
  env.check(env.apb_read(chain_reg(3, CRB_CH_IRQ_STATUS)) & CRB_CH_IRQ_PEAK_DROP, "chain 3: PEAK_DROP not set");

  // Pulse bank flip of chain 3 with every generator busy. The last stage flips last, so once the
  // lock is released the writes go there, where the old bank still drains.
  bool drain_seen = false;
  env.monitors.push_back(
      [&] { drain_seen |= (register_value(env, chain_reg(3, CRB_CH_STATUS)) & CRB_CH_STATUS_PULSE_DRAIN) != 0; });
  env.apb_write_ok(chain_reg(3, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
  const uint32_t busy = CRB_CH_STATUS_PLAN_LOCK | CRB_CH_STATUS_PULSE_DRAIN;
  auto draining_only = [](uint32_t status) {
    return (status & CRB_CH_STATUS_PULSE_DRAIN) && !(status & CRB_CH_STATUS_PLAN_LOCK);
  };
  int refused = 0, refused_draining = 0, accepted_after = 0;
  for (int n = 0; n < 1000 && accepted_after < 8; n++) {
    const uint32_t before = register_value(env, chain_reg(3, CRB_CH_STATUS));
    const int stage = (before & CRB_CH_STATUS_PLAN_LOCK) ? n % STAGES : STAGES - 1;
    auto write = env.axi_write(pulse_addr(3, stage, 64), {sinc_pulse_taps(0.45)[64]}, 1, uint8_t(n % 16));
    const uint32_t after = register_value(env, chain_reg(3, CRB_CH_STATUS));
    if (write->bresp != crb::AXI_OKAY) {
      refused++;
      refused_draining += draining_only(before) && draining_only(after);
    } else if (drain_seen && !(before & busy)) {
      accepted_after++;
    }
  }
  env.monitors.pop_back();
  std::printf("chain 3 bank flip: %d writes refused, %d of them outside the lock while draining\n", refused,
              refused_draining);
  env.check(drain_seen && refused_draining > 0 && accepted_after == 8,
            format("chain 3 bank flip: drain %s, %d writes refused outside the lock, %d accepted after the drain",
                   drain_seen ? "seen" : "never seen", refused_draining, accepted_after));
  for (int s = 0; s < STAGES; s++) env.axi_read(pulse_addr(3, s, 0), 128, 1, uint8_t(s));

  // drop log clear on chain 3 alone
  env.apb_write_ok(chain_reg(3, CRB_CH_DROPLOG_STATUS), 0);
  set_windows(env, 16);
  env.run(100);
  for (int c = 0; c < CHAINS; c++) {
    const uint32_t log = env.apb_read(chain_reg(c, CRB_CH_DROPLOG_STATUS));
    env.check(c == 3 || (log & CRB_DROPLOG_COUNT_MASK) != 0, format("chain %d drop log emptied by chain 3's clear", c));
  }
});

// LUT branches

// Branch 0 carries the linear path with some compression, and the others carry smaller terms
// of different order, size and phase, so no two tables are alike.
std::vector<uint32_t> branch_table(int c, int b, int round) {
  std::vector<uint32_t> words(256);
  for (int i = 0; i < 256; i++) {
    const double r = (i + 0.5) / 256.0;
    double gi = 0.0, gq = 0.0;
    if (b == 0) {
      const double turn = 0.05 * (round + 1) * r * r;
      const double gain = 1.0 - (0.08 + 0.02 * round + 0.01 * c) * r * r;
      gi = gain * std::cos(turn);
      gq = gain * std::sin(turn);
    } else {
      const double size = 0.012 + 0.004 * b + 0.003 * round;
      const double phase = 0.9 * b + 1.3 * round + 0.4 * c + 0.6 * r;
      const double shape = std::pow(r, 1 + (b + round) % 3);
      gi = size * shape * std::cos(phase);
      gq = size * shape * std::sin(phase);
    }
    const int qi = int(std::lround(std::max(-32768.0, std::min(32767.0, gi * 16384.0))));
    const int qq = int(std::lround(std::max(-32768.0, std::min(32767.0, gq * 16384.0))));
    words[size_t(i)] = (uint32_t(uint16_t(qq)) << 16) | uint16_t(qi);
  }
  return words;
}

// every data delay and lag over the branches, branch 11 at the extremes
uint32_t branch_delays(int b, int round) {
  if (b == BRANCHES - 1) {
    const int extreme[4][2] = {{3, 2}, {0, -2}, {3, -2}, {0, 2}};
    return tap_word(extreme[round % 4][0], extreme[round % 4][1]);
  }
  return tap_word((b + round) % 4, (b + 2 * round) % 5 - 2);
}

TestRegistrar shipped_lut_branches("shipped_lut_branches", 300000, [](Env &env) {
  require_shipped(env);
  env.reset();
  start_timing(env);
  SignalCount signal;
  signal.attach(env);

  // two carriers whose envelope peaks near full scale
  const Plan plan = {{-30.0, 0x2c00}, {25.0, 0x2c00}};
  for (int c = 0; c < CHAINS; c++) {
    tone(env, c, 0, 0.013 - 0.003 * c, 0.7);
    tone(env, c, 1, -0.021 + 0.002 * c, 0.7);
    arm_plan(env, c, plan);
  }

  // both banks of chains 2 and 3 defined before the predistorter runs
  const int chains[2] = {2, 3};
  for (int round = 0; round < 2; round++)
    for (int c : chains) {
      for (int b = 0; b < BRANCHES; b++) axi_write_ok(env, lut_addr(c, b, 0), branch_table(c, b, 0), uint8_t(b));
      swap_luts(env, c);
    }
  for (int c : chains) env.apb_write_ok(chain_reg(c, CRB_CH_CTRL), 0);
  env.run(1000);

  for (int round = 1; round <= 4; round++) {
    for (int c : chains) {
      std::vector<std::vector<uint32_t>> tables;
      for (int b = 0; b < BRANCHES; b++) {
        tables.push_back(branch_table(c, b, round));
        axi_write_ok(env, lut_addr(c, b, 0), tables.back(), uint8_t(b));
        env.apb_write_ok(chain_reg(c, CRB_CH_DPD_TAP(b)), branch_delays(b, round));
      }

      // the shadow bank and the shadow delays read back before the swap
      for (int b = 0; b < BRANCHES; b++) {
        auto read = env.axi_read(lut_addr(c, b, 0), 256, 1, uint8_t(b));
        env.check(read->rdata == tables[size_t(b)], format("chain %d branch %d: shadow read-back differs", c, b));
        const uint32_t delays = env.apb_read(chain_reg(c, CRB_CH_DPD_TAP(b)));
        env.check(delays == branch_delays(b, round),
                  format("chain %d branch %d: DPD_TAP reads %02x, wrote %02x", c, b, delays, branch_delays(b, round)));
      }

      const uint32_t bank = env.apb_read(chain_reg(c, CRB_CH_STATUS)) & CRB_CH_STATUS_LUT_BANK;
      env.run(uint64_t(env.rng().range(0, 700)));
      swap_luts(env, c);
      env.check((env.apb_read(chain_reg(c, CRB_CH_STATUS)) & CRB_CH_STATUS_LUT_BANK) != bank,
                format("chain %d: LUT bank did not flip in round %d", c, round));
      for (int b = 0; b < BRANCHES; b++) {
        const uint32_t active = env.apb_read(chain_reg(c, CRB_CH_DPD_TAP_ACTIVE(b)));
        env.check(active == branch_delays(b, round),
                  format("chain %d branch %d: DPD_TAP_ACTIVE reads %02x after the swap, expected %02x", c, b, active,
                         branch_delays(b, round)));
        for (int entry : {0, 97, 255})
          env.check(env.model().chain(c).lut_word(b, entry) == tables[size_t(b)][size_t(entry)],
                    format("chain %d branch %d entry %d: active table differs from the one written", c, b, entry));
      }
    }
    const uint64_t before = signal.nonzero[3];
    env.run(2500);
    signal.require(env, 3, before, 2000, "with the new tables");
  }
  for (int c = 0; c < CHAINS; c++) env.apb_read(chain_reg(c, CRB_CH_CNT_DPD_SAT));
  env.monitors.clear();
});

// adaptation engine on a subset of the chains

TestRegistrar shipped_adapt_subset("shipped_adapt_subset", 1000000, [](Env &env) {
  require_shipped(env);
  adaptation_traffic(env, 0.25, 2 * SYMBOL_CLOCKS + 1000);

  // every selection the sequencer makes, and the switch position the RTL shows during it
  std::vector<int> selected;
  bool switch_elsewhere = false;
  SeqState last = env.model().engine().state();
  env.monitors.push_back([&] {
    const SeqState state = env.model().engine().state();
    if (state == SeqState::SETTLE && last != SeqState::SETTLE) selected.push_back(env.model().engine().chain());
    if (state != SeqState::IDLE && state != SeqState::SETTLE && !selected.empty())
      switch_elsewhere |= env.top().o_obs_chain_sel != selected.back();
    last = state;
  });
  uint32_t bank[TB_CHAINS];
  for (int c = 0; c < CHAINS; c++) bank[c] = env.apb_read(chain_reg(c, CRB_CH_STATUS)) & CRB_CH_STATUS_LUT_BANK;

  // After the reset the round robin starts at chain 0 and skips it, so chains 1 and 3 are taken
  // in the order 1, 3, 1.
  const uint64_t ended = env.model().engine().iterations_ended();
  env.apb_write_ok(ADAPT_CTRL, CRB_ADAPT_MODE_CONTINUOUS);
  env.apb_write_ok(ADAPT_ENABLE, CRB_ADAPT_ENABLE_CHAIN(1) | CRB_ADAPT_ENABLE_CHAIN(3));
  env.wait_until([&] { return env.model().engine().iterations_ended() >= ended + 2; }, 600000, "two iterations");
  env.wait_until([&] { return selected.size() >= 3; }, 20000, "the third selection");

  // Chains 0 and 2 next. The iteration just started on chain 1 is aborted, and the round robin
  // goes on after chain 1, so chain 2 comes first. The visit to chain 0 is stopped in turn.
  env.apb_write_ok(ADAPT_ENABLE, CRB_ADAPT_ENABLE_CHAIN(0) | CRB_ADAPT_ENABLE_CHAIN(2));
  const size_t first_phase = selected.size();
  env.wait_until([&] { return selected.size() >= first_phase + 2; }, 400000, "selections of chains 2 and 0");
  env.apb_write_ok(ADAPT_ENABLE, 0);
  env.wait_until([&] { return env.model().engine().state() == SeqState::IDLE; }, 100000, "the engine to stop");
  env.run(20);
  env.monitors.clear();

  std::string order;
  for (int c : selected) order += format(" %d", c);
  std::printf("selections:%s\n", order.c_str());
  const std::vector<int> expected = {1, 3, 1, 2, 0};
  env.check(selected == expected, format("selections%s, expected 1 3 1 2 0", order.c_str()));
  env.check(!switch_elsewhere, "o_obs_chain_sel left the selected chain during an iteration");

  // completed iterations on chains 1, 2 and 3 only, each with its swap
  const uint32_t done_expected[4] = {0, 1, 1, 1};
  for (int c = 0; c < CHAINS; c++) {
    const uint32_t done = env.apb_read(done_counter(c));
    env.check(done == done_expected[c],
              format("chain %d counted %u iterations, expected %u", c, done, done_expected[c]));
    const bool flipped = (env.apb_read(chain_reg(c, CRB_CH_STATUS)) & CRB_CH_STATUS_LUT_BANK) != bank[c];
    env.check(flipped == (done_expected[c] != 0), format("chain %d: LUT bank %s", c, flipped ? "flipped" : "kept"));
    for (uint32_t r = 0; r < CRB_ADAPT_NUM_REASONS; r++)
      env.apb_read(uint16_t(CRB_EXT_ADAPT_BASE + CRB_ADAPT_CNT_REJECT(c, r)));
  }
  const uint32_t result = env.apb_read(ADAPT_LAST_RESULT);
  env.check((result & CRB_ADAPT_RESULT_CHAIN_MASK) == 2 && (result & CRB_ADAPT_RESULT_SWAPPED),
            format("LAST_RESULT %08x, expected the swap of chain 2", result));
  env.apb_read(ADAPT_STATUS);
});

// register blocks and memory regions of every chain

struct ChainField {
  uint32_t offset;
  uint32_t mask;
};

// the RW registers of a chain block with their writable bits
std::vector<ChainField> chain_rw_registers() {
  std::vector<ChainField> list = {{CRB_CH_CTRL, CRB_CH_CTRL_DPD_BYPASS}, {CRB_CH_IRQ_ENABLE, 0xfffu}};
  for (int k = 0; k < CARRIERS; k++) {
    list.push_back({CRB_CH_CAR_CTRL(k), CRB_CAR_CTRL_GAIN_MASK << CRB_CAR_CTRL_GAIN_SHIFT | CRB_CAR_CTRL_ENABLE});
    list.push_back({CRB_CH_CAR_FREQ(k), 0xffffffffu});
    list.push_back({CRB_CH_CAR_PHASE(k), 0xffffffffu});
  }
  for (int s = 0; s < STAGES; s++) {
    list.push_back({CRB_CH_CFR_THRESH(s), CRB_CFR_THRESH_MASK});
    list.push_back({CRB_CH_CFR_CTRL(s), CRB_CFR_CTRL_WINDOW_MASK | CRB_CFR_CTRL_BYPASS});
  }
  for (int b = 0; b < BRANCHES; b++)
    list.push_back({CRB_CH_DPD_TAP(b), CRB_DPD_TAP_MEM_MASK << CRB_DPD_TAP_MEM_SHIFT |
                                           CRB_DPD_TAP_LAG_MASK << CRB_DPD_TAP_LAG_SHIFT |
                                           CRB_DPD_TAP_SOURCE_MASK << CRB_DPD_TAP_SOURCE_SHIFT |
                                           CRB_DPD_TAP_INDEX_MASK << CRB_DPD_TAP_INDEX_SHIFT});
  list.push_back({CRB_CH_OC_DELAY, CRB_OC_DELAY_INT_MASK << CRB_OC_DELAY_INT_SHIFT |
                                       CRB_OC_DELAY_FRAC_MASK << CRB_OC_DELAY_FRAC_SHIFT});
  list.push_back({CRB_CH_OC_GAIN, CRB_OC_COEF_MASK});
  list.push_back({CRB_CH_OC_IQ_I, 0xffffffffu});
  list.push_back({CRB_CH_OC_IQ_Q, 0xffffffffu});
  list.push_back({CRB_CH_OC_DC, 0xffffffffu});
  list.push_back({CRB_CH_OC_RAMP, CRB_OC_RAMP_LOG2_MASK});
  return list;
}

// a random value whose range-checked fields hold legal values
uint32_t legal_value(Env &env, uint32_t offset) {
  uint32_t value = uint32_t(env.rng().next());
  for (int s = 0; s < STAGES; s++)
    if (offset == CRB_CH_CFR_CTRL(s))
      value = (value & ~CRB_CFR_CTRL_WINDOW_MASK) | uint32_t(env.rng().range(CRB_CFR_WINDOW_MIN, CRB_CFR_WINDOW_MAX));
  for (int b = 0; b < BRANCHES; b++)
    if (offset == CRB_CH_DPD_TAP(b)) {
      value = (value & ~(CRB_DPD_TAP_LAG_MASK << CRB_DPD_TAP_LAG_SHIFT)) |
              (uint32_t(env.rng().range(-2, 2)) & CRB_DPD_TAP_LAG_MASK) << CRB_DPD_TAP_LAG_SHIFT;
      value = (value & ~(CRB_DPD_TAP_SOURCE_MASK << CRB_DPD_TAP_SOURCE_SHIFT)) |
              uint32_t(env.rng().range(0, 2)) << CRB_DPD_TAP_SOURCE_SHIFT;
    }
  if (offset == CRB_CH_OC_RAMP)
    value = (value & ~CRB_OC_RAMP_LOG2_MASK) | uint32_t(env.rng().range(0, CRB_OC_RAMP_LOG2_MAX));
  return value;
}

// the remaining registers of a chain block, which read back no written value
std::vector<uint32_t> chain_other_registers() {
  std::vector<uint32_t> list = {CRB_CH_STATUS, CRB_CH_IRQ_STATUS, CRB_CH_CNT_COMB_SAT, CRB_CH_CNT_DPD_SAT,
                                CRB_CH_CNT_OUT_SAT, CRB_CH_CNT_DAC_DROP, CRB_CH_DROPLOG_STATUS};
  for (int b = 0; b < BRANCHES; b++) list.push_back(CRB_CH_DPD_TAP_ACTIVE(b));
  for (int k = 0; k < CARRIERS; k++) list.push_back(CRB_CH_CNT_UNDERFLOW(k));
  for (int s = 0; s < STAGES; s++) {
    list.push_back(CRB_CH_CNT_CFR_SAT(s));
    list.push_back(CRB_CH_CNT_PEAK_DET(s));
    list.push_back(CRB_CH_CNT_PEAK_DROP(s));
    list.push_back(CRB_CH_CNT_CFR_CLIP(s));
  }
  for (uint32_t e = 0; e < CRB_DROPLOG_DEPTH; e++) {
    list.push_back(CRB_CH_DROPLOG_INDEX(e));
    list.push_back(CRB_CH_DROPLOG_INFO(e));
  }
  return list;
}

TestRegistrar shipped_chain_map("shipped_chain_map", 200000, [](Env &env) {
  require_shipped(env);
  env.reset();
  env.apb_gap_max = 2;

  // No symbol strobe is driven. An armed plan and a requested swap then stay held, and every plan
  // and bank write ahead of them is accepted.
  const auto rw = chain_rw_registers();
  std::vector<std::vector<uint32_t>> written(size_t(CHAINS), std::vector<uint32_t>(rw.size()));
  for (int c = 0; c < CHAINS; c++)
    for (size_t n = 0; n < rw.size(); n++) {
      written[size_t(c)][n] = legal_value(env, rw[n].offset);
      env.apb_write_ok(chain_reg(c, rw[n].offset), written[size_t(c)][n]);
    }
  for (int c = 0; c < CHAINS; c++)
    for (size_t n = 0; n < rw.size(); n++) {
      bool slverr = false;
      const uint32_t seen = env.apb_read(chain_reg(c, rw[n].offset), &slverr);
      const uint32_t want = written[size_t(c)][n] & rw[n].mask;
      env.check(!slverr && seen == want, format("chain %d offset %03x reads %08x (error %d), wrote %08x, expected %08x",
                                                c, rw[n].offset, seen, slverr, written[size_t(c)][n], want));
    }

  // RO, W1C and WC registers read, written with ones and read again
  for (int c = 0; c < CHAINS; c++)
    for (uint32_t offset : chain_other_registers()) {
      bool slverr = false;
      const uint32_t before = env.apb_read(chain_reg(c, offset), &slverr);
      env.check(!slverr, format("chain %d offset %03x: read answered pslverr", c, offset));
      env.apb_write_ok(chain_reg(c, offset), 0xffffffffu);
      const uint32_t after = env.apb_read(chain_reg(c, offset), &slverr);
      env.check(!slverr, format("chain %d offset %03x: read after the write answered pslverr", c, offset));
      if (offset >= CRB_CH_DPD_TAP_ACTIVE(0) && offset < CRB_CH_OC_DELAY)
        env.check(after == before, format("chain %d DPD_TAP_ACTIVE at %03x changed from %08x to %08x by a write", c,
                                          offset, before, after));
    }

  // first and last two words of every branch and stage region
  std::vector<std::pair<uint32_t, std::vector<uint32_t>>> regions;
  for (int c = 0; c < CHAINS; c++) {
    for (int b = 0; b < BRANCHES; b++) {
      regions.push_back({lut_addr(c, b, 0), {uint32_t(env.rng().next()), uint32_t(env.rng().next())}});
      regions.push_back({lut_addr(c, b, 254), {uint32_t(env.rng().next()), uint32_t(env.rng().next())}});
    }
    for (int s = 0; s < STAGES; s++) {
      regions.push_back({pulse_addr(c, s, 0), {uint32_t(env.rng().next()), uint32_t(env.rng().next())}});
      regions.push_back({pulse_addr(c, s, 126), {uint32_t(env.rng().next()), uint32_t(env.rng().next())}});
    }
  }
  for (size_t n = 0; n < regions.size(); n++)
    axi_write_ok(env, regions[n].first, regions[n].second, uint8_t(n % 16));
  for (size_t n = 0; n < regions.size(); n++) {
    auto read = env.axi_read(regions[n].first, 2, 1, uint8_t(n % 16));
    const bool okay = read->resp.size() == 2 && read->resp[0] == crb::AXI_OKAY && read->resp[1] == crb::AXI_OKAY;
    env.check(okay && read->rdata == regions[n].second,
              format("shadow words at %05x read back differently from the words written", regions[n].first));
  }

  // a plan arm and a swap request on one chain at a time show in that chain's STATUS only
  size_t freq = 0;
  while (rw[freq].offset != CRB_CH_CAR_FREQ(0)) freq++;
  for (int c = 0; c < CHAINS; c++) {
    env.apb_write_ok(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
    env.apb_write_ok(chain_reg(c, CRB_CH_SWAP), CRB_CH_SWAP_REQUEST);
    env.run(8);
    env.check(env.apb_read(chain_reg(c, CRB_CH_PLAN_ARM)) == 0, format("chain %d: PLAN_ARM reads non-zero", c));
    env.check(env.apb_read(chain_reg(c, CRB_CH_SWAP)) == 0, format("chain %d: SWAP reads non-zero", c));
    const uint32_t held = CRB_CH_STATUS_PLAN_ARMED | CRB_CH_STATUS_PLAN_LOCK | CRB_CH_STATUS_SWAP_PENDING;
    for (int other = 0; other < CHAINS; other++) {
      const uint32_t status = env.apb_read(chain_reg(other, CRB_CH_STATUS)) & held;
      const uint32_t want = other <= c ? held : 0u;
      env.check(status == want, format("after the arm and swap of chain %d: chain %d STATUS bits %03x, expected %03x",
                                       c, other, status, want));
    }
    env.check(env.apb_write(chain_reg(c, CRB_CH_CAR_FREQ(0)), 1), format("chain %d: plan write accepted while armed", c));
    env.check(env.apb_read(chain_reg(c, CRB_CH_CAR_FREQ(0))) == written[size_t(c)][freq],
              format("chain %d: refused plan write changed CAR_FREQ(0)", c));
  }
  env.check(env.axi_write(lut_addr(3, BRANCHES - 1, 0), {0u})->bresp == crb::AXI_SLVERR,
            "LUT write of chain 3 accepted with its swap pending");
  env.check(env.axi_write(pulse_addr(3, STAGES - 1, 0), {0u})->bresp == crb::AXI_SLVERR,
            "pulse write of chain 3 accepted with its plan locked");
});

}  // namespace

}  // namespace tb
