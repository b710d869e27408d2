#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <vector>

#include "crb_dfe_regs.h"
#include "crb_model_stats.h"
#include "tb_env.h"

namespace tb {

namespace {

namespace sr = crb::stats_reg;
namespace pr = crb::prot_reg;

constexpr uint64_t SYMBOL = 1200;
constexpr uint64_t WINDOW_CLOCKS = 32;  // a 64-sample protection window

using Thresholds = std::array<uint32_t, sr::THRESHOLDS>;

uint16_t stats_addr(uint16_t offset) { return uint16_t(CRB_EXT_STATS_BASE + offset); }
uint16_t prot_addr(uint16_t offset) { return uint16_t(CRB_EXT_PROTECT_BASE + offset); }
uint16_t chain_addr(int c, uint32_t offset) { return uint16_t(CRB_CHAIN_BASE(c) + offset); }
uint32_t lut_word_addr(int c, int b, int entry) { return CRB_MEM_LUT_BRANCH(c, b) + 4u * uint32_t(entry); }

uint32_t pack(int i, int q) { return (uint32_t(uint16_t(q)) << 16) | uint16_t(i); }
uint32_t power_of(const crb::Iq &s) { return uint32_t(int64_t(s.i) * s.i + int64_t(s.q) * s.q); }
unsigned long long ull(uint64_t v) { return (unsigned long long)v; }

// register port

void settle(Env &env) { env.wait_until([&] { return env.apb_idle(); }, 2000, "the APB manager to drain"); }

// queued so that its apply clock is the given one; the manager is idle by then or the test fails
std::shared_ptr<ApbOp> place(Env &env, uint64_t clock, bool write, uint16_t addr, uint32_t data = 0,
                             uint8_t strb = 0xf) {
  while (!env.apb_idle() && env.cycle() + 2 < clock) env.tick();
  env.check(env.apb_idle() && env.cycle() + 2 <= clock,
            format("no room for an access to %04x with apply clock %llu", addr, ull(clock)));
  while (env.cycle() + 2 < clock) env.tick();
  return env.apb_queue(write, addr, data, strb);
}

void check_placed(Env &env, const std::shared_ptr<ApbOp> &op, uint64_t clock) {
  env.check(op->done && op->apply_clock == clock, format("access to %04x applied at %llu, placed for %llu", op->addr,
                                                         ull(op->apply_clock), ull(clock)));
}

// stimulus: a constant or a tone on the carriers of each chain, zero NCO words, plans taken

struct Stream {
  double amplitude = 0.0;
  double phase = 0.0;
  int carriers = 1;
  double freq = 0.0;
  uint16_t gain = 0x4000;
};

void start_chains(Env &env, const std::vector<Stream> &streams) {
  env.reset();
  env.timing.strobe_on = true;
  env.timing.first = env.since_reset() + 30;
  env.timing.period = SYMBOL;
  for (int c = 0; c < CHAINS; c++) {
    const Stream &s = streams[size_t(std::min(c, int(streams.size()) - 1))];
    for (int k = 0; k < CARRIERS; k++) {
      const bool on = k < s.carriers && s.amplitude > 0.0;
      CarrierSource &src = env.source[c][k];
      src.pattern = on ? CarrierSource::Pattern::TONE : CarrierSource::Pattern::ZERO;
      src.freq = s.freq;
      src.amplitude = s.amplitude;
      src.phase = s.phase;
      env.apb_write_ok(chain_addr(c, CRB_CH_CAR_FREQ(k)), 0);
      env.apb_write_ok(chain_addr(c, CRB_CH_CAR_PHASE(k)), 0);
      env.apb_write_ok(chain_addr(c, CRB_CH_CAR_CTRL(k)),
                       uint32_t(s.gain) << CRB_CAR_CTRL_GAIN_SHIFT | (on ? CRB_CAR_CTRL_ENABLE : 0u));
    }
    env.apb_write_ok(chain_addr(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
  }
  for (int c = 0; c < CHAINS; c++)
    env.wait_until([&] { return !chain_status_has(env, c, CRB_CH_STATUS_PLAN_LOCK); }, 4 * SYMBOL,
                   format("plan of chain %d", c));
  env.run(1500);
}

// both carriers clipped to I = Q = -32768 by the combiner
const Stream FULL_SCALE{1.0, 1.25 * M_PI, 2, 0.0, 0x4000};

// statistics windows

std::string describe(const StatsResults &r) {
  std::string s = format("SAMPLES %u POWER %llu PEAK %u CCDF", r.samples, ull(r.power), r.peak);
  for (uint32_t v : r.ccdf) s += format(" %u", v);
  return s;
}

const crb::Beat &tap_beat(Env &env, int c, int tap) {
  const crb::ChainPorts &ports = env.model().chain(c).ports();
  if (tap == sr::TAP_CFR_IN) return ports.duc_out;
  if (tap == sr::TAP_CFR_OUT) return ports.dpd_in;
  return ports.dpd_out;
}

// The window rule worked out by the testbench on the model's stream at a tap, from the clock after
// the START's apply clock. Tests compare it with the results the RTL returns.
struct Reference {
  int chain = 0;
  int tap = 0;
  bool dl_only = false;
  uint32_t length = 1;
  Thresholds thresh{};
  std::shared_ptr<ApbOp> start;

  uint32_t beats = 0;
  uint64_t first = 0;
  uint64_t last = 0;
  StatsResults result;
  std::vector<uint32_t> powers;

  void step(Env &env) {
    if (!start || !start->apply_clock || env.cycle() <= start->apply_clock || beats == length) return;
    const crb::Beat &beat = tap_beat(env, chain, tap);
    if (!beat.valid || (dl_only && !beat.dl)) return;
    for (const crb::Iq &s : beat.sample) {
      const uint32_t p = power_of(s);
      powers.push_back(p);
      result.samples++;
      result.power += p;
      result.peak = std::max(result.peak, p);
      for (int j = 0; j < sr::THRESHOLDS; j++) result.ccdf[size_t(j)] += p >= thresh[size_t(j)];
    }
    if (beats++ == 0) first = env.cycle();
    if (beats == length) last = env.cycle();
  }
};

std::shared_ptr<Reference> follow(Env &env, int c, int tap, bool dl_only, uint32_t length, const Thresholds &thresh,
                                  const std::shared_ptr<ApbOp> &start) {
  auto ref = std::make_shared<Reference>();
  ref->chain = c;
  ref->tap = tap;
  ref->dl_only = dl_only;
  ref->length = length;
  ref->thresh = thresh;
  ref->start = start;
  env.monitors.push_back([&env, ref] { ref->step(env); });
  return ref;
}

uint32_t ctrl_word(int c, int tap, bool dl_only) {
  return uint32_t(c) | uint32_t(tap) << sr::CTRL_TAP_SHIFT | (dl_only ? sr::CTRL_DL_ONLY : 0u);
}

void write_thresholds(Env &env, const Thresholds &thresh) {
  for (int j = 0; j < sr::THRESHOLDS; j++) env.apb_write_ok(stats_addr(sr::thresh(j)), thresh[size_t(j)]);
}

void wait_window(Env &env, uint64_t timeout) {
  env.wait_until([&] { return !env.model().stats().busy(); }, timeout, "the statistics window");
  env.check((env.apb_read(stats_addr(sr::STATUS)) & sr::STATUS_BUSY) == 0, "BUSY after the window");
}

void clear_done(Env &env) { env.apb_write_ok(stats_addr(sr::IRQ_STATUS), sr::IRQ_DONE); }

// sample power of a stream that must be constant over 256 beats
uint32_t constant_power(Env &env, int c, int tap) {
  env.apb_write_ok(stats_addr(sr::CTRL), ctrl_word(c, tap, false));
  env.apb_write_ok(stats_addr(sr::LENGTH), 256);
  env.apb_write_ok(stats_addr(sr::CMD), sr::CMD_START);
  wait_window(env, 2000);
  const uint32_t samples = env.apb_read(stats_addr(sr::SAMPLES));
  uint64_t power = env.apb_read(stats_addr(sr::POWER_LO));
  power |= uint64_t(env.apb_read(stats_addr(sr::POWER_HI))) << 32;
  const uint32_t peak = env.apb_read(stats_addr(sr::PEAK));
  env.check(samples == 512 && power == uint64_t(samples) * peak,
            format("chain %d tap %d: SAMPLES %u POWER %llu PEAK %u, the stream is not constant", c, tap, samples,
                   ull(power), peak));
  clear_done(env);
  return peak;
}

// protection

struct Rises {
  uint64_t power = 0;
  uint64_t ratio = 0;
};

// first clock of each alarm of chain c from now on, until the monitors are cleared; a monitor sees
// the model after the edge that ends its clock
std::shared_ptr<Rises> watch_alarms(Env &env, int c) {
  auto rises = std::make_shared<Rises>();
  auto prev = std::make_shared<std::pair<bool, bool>>(env.model().protect().trip(c), env.model().protect().bypass(c));
  env.monitors.push_back([&env, c, rises, prev] {
    const bool power = env.model().protect().trip(c), ratio = env.model().protect().bypass(c);
    if (power && !prev->first && !rises->power) rises->power = env.cycle() + 1;
    if (ratio && !prev->second && !rises->ratio) rises->ratio = env.cycle() + 1;
    *prev = {power, ratio};
  });
  return rises;
}

void prot_off(Env &env, int c) {
  env.apb_write_ok(prot_addr(pr::ch_ctrl(c)), 6u << pr::CTRL_WINDOW_SHIFT);
  env.apb_write_ok(prot_addr(pr::ALARM), 0xffffffffu);
}

void prot_limits(Env &env, int c, uint32_t power_limit, uint32_t ratio, uint32_t floor) {
  env.apb_write_ok(prot_addr(pr::ch_power_limit(c)), power_limit);
  env.apb_write_ok(prot_addr(pr::ch_ratio_limit(c)), ratio);
  env.apb_write_ok(prot_addr(pr::ch_floor(c)), floor);
}

struct Check {
  uint32_t enables;
  int log2;
  uint32_t power_limit;
  uint32_t ratio;
  uint32_t floor;
};

bool power_trips(const Check &w, uint32_t p_out) {
  return (w.enables & pr::CTRL_POWER_EN) && (uint64_t(p_out) << w.log2) > (uint64_t(w.power_limit) << w.log2);
}

bool ratio_trips(const Check &w, uint32_t p_in, uint32_t p_out) {
  using wide = unsigned __int128;
  const wide s_in = wide(p_in) << w.log2, s_out = wide(p_out) << w.log2;
  return (w.enables & pr::CTRL_RATIO_EN) && s_in > (wide(w.floor) << w.log2) && 4096 * s_out > s_in * w.ratio;
}

struct WindowStart {
  std::shared_ptr<Rises> rises;
  std::shared_ptr<ApbOp> ctrl;
  uint64_t a;    // apply clock of CTRL
  uint64_t t_e;  // end of the first window
};

// the limits of w written with the checks off, then CTRL placed in the first clock the port allows
WindowStart restart_window(Env &env, int c, const Check &w) {
  prot_off(env, c);
  prot_limits(env, c, w.power_limit, w.ratio, w.floor);
  settle(env);
  WindowStart r;
  r.rises = watch_alarms(env, c);
  r.a = env.cycle() + 2;
  r.ctrl = place(env, r.a, true, prot_addr(pr::ch_ctrl(c)), w.enables | uint32_t(w.log2) << pr::CTRL_WINDOW_SHIFT);
  r.t_e = r.a + (uint64_t(1) << (w.log2 - 1));
  return r;
}

// one window from a restart on streams of constant power; each alarm must rise at t_e + 6 or
// t_e + 10 exactly when the chapter's inequality holds. Returns whether any alarm rose.
bool decide(Env &env, int c, const Check &w, uint32_t p_in, uint32_t p_out, const char *what) {
  const auto [rises, ctrl, a, t_e] = restart_window(env, c, w);
  const bool power = power_trips(w, p_out), ratio = ratio_trips(w, p_in, p_out);
  env.run(t_e + 12 - env.cycle());
  env.monitors.clear();
  check_placed(env, ctrl, a);
  const std::string name = format("chain %d, %s, %d-sample window, POWER_LIMIT %08x, R %04x, FLOOR %08x", c, what,
                                  1 << w.log2, w.power_limit, w.ratio, w.floor);
  env.check(rises->power == (power ? t_e + 6 : 0),
            format("%s: power alarm rose at %lld from t_e, expected %d", name.c_str(),
                   rises->power ? (long long)(rises->power - t_e) : -1LL, power));
  env.check(rises->ratio == (ratio ? t_e + 10 : 0),
            format("%s: ratio alarm rose at %lld from t_e, expected %d", name.c_str(),
                   rises->ratio ? (long long)(rises->ratio - t_e) : -1LL, ratio));
  const uint32_t alarm = env.apb_read(prot_addr(pr::ALARM));
  env.check(bool(alarm & pr::alarm_power(c)) == power && bool(alarm & pr::alarm_ratio(c)) == ratio,
            format("%s: CRB_PROT_ALARM %03x", name.c_str(), alarm));
  env.check(env.apb_read(prot_addr(pr::ch_out_power(c))) == p_out && env.apb_read(prot_addr(pr::ch_in_power(c))) == p_in,
            format("%s: window means differ from the constant", name.c_str()));
  prot_off(env, c);
  return power || ratio;
}

// two tones per chain for CFR, each carrier a constant of the given amplitude. The carriers lie an
// eighth of the sample rate apart, so the envelope repeats every 8 samples. The thresholds fall
// from stage to stage, so that every stage still finds peaks after the one before it.

uint32_t freq_word(double mhz) { return uint32_t(int64_t(std::llround(mhz / 737.28 * 4294967296.0))); }

void two_tones(Env &env, double amplitude, uint16_t threshold) {
  env.reset();
  env.timing.strobe_on = true;
  env.timing.first = env.since_reset() + 30;
  env.timing.period = SYMBOL;
  for (int c = 0; c < CHAINS; c++)
    for (int k = 0; k < CARRIERS; k++) {
      CarrierSource &src = env.source[c][k];
      src.pattern = CarrierSource::Pattern::TONE;
      src.freq = 0.0;
      src.amplitude = amplitude;
      src.phase = 0.7 * k + 0.3 * c;
    }
  for (int round = 0; round < 3; round++) {
    for (int c = 0; c < CHAINS; c++) {
      env.wait_until([&] { return !chain_status_has(env, c, CRB_CH_STATUS_PLAN_LOCK | CRB_CH_STATUS_PULSE_DRAIN); },
                     4 * SYMBOL, format("pulse banks of chain %d", c));
      for (int s = 0; s < STAGES; s++) {
        if (round < 2) {
          auto burst = env.axi_write(CRB_MEM_PULSE_STAGE(c, s), sinc_pulse_taps(0.5));
          env.check(burst->bresp == crb::AXI_OKAY, format("pulse write of chain %d stage %d refused", c, s));
        } else {
          env.apb_write_ok(chain_addr(c, CRB_CH_CFR_CTRL(s)), uint32_t(4 + 4 * s));
          env.apb_write_ok(chain_addr(c, CRB_CH_CFR_THRESH(s)), uint32_t(threshold - 0x800 * s));
        }
      }
      for (int k = 0; k < CARRIERS; k++) {
        const double mhz = 92.16 * (k - 0.5 * (CARRIERS - 1));
        env.apb_write_ok(chain_addr(c, CRB_CH_CAR_FREQ(k)), freq_word(mhz));
        env.apb_write_ok(chain_addr(c, CRB_CH_CAR_PHASE(k)), 0);
        env.apb_write_ok(chain_addr(c, CRB_CH_CAR_CTRL(k)), 0x4000u << CRB_CAR_CTRL_GAIN_SHIFT | CRB_CAR_CTRL_ENABLE);
      }
      env.apb_write_ok(chain_addr(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
    }
    for (int c = 0; c < CHAINS; c++)
      env.wait_until([&] { return !chain_status_has(env, c, CRB_CH_STATUS_PLAN_LOCK); }, 4 * SYMBOL,
                     format("plan of chain %d", c));
  }
  env.run(1500);
}

// counter clears at six consecutive clock phases; the value read right after each clear must hold
// the events of the model's ports from the clock before the clearing edge on

struct EventCounter {
  uint16_t offset;
  std::function<int(Env &)> events;
};

// the three upconverter saturation counters of every chain and carrier, with the model's events
std::vector<EventCounter> saturation_counters() {
  std::vector<EventCounter> counters;
  for (int c = 0; c < CHAINS; c++)
    for (int k = 0; k < CARRIERS; k++) {
      counters.push_back({sr::sat_gain(c, k), [c, k](Env &e) { return e.model().chain(c).status().duc_sat_gain[k]; }});
      counters.push_back(
          {sr::sat_halfband(c, k), [c, k](Env &e) { return e.model().chain(c).status().duc_sat_halfband[k]; }});
      counters.push_back(
          {sr::sat_interp(c, k), [c, k](Env &e) { return e.model().chain(c).status().duc_sat_interp[k]; }});
    }
  return counters;
}

// events of each counter at the ports of the statistics unit, summed from the clock of the first
// record on
struct EventLog {
  std::vector<EventCounter> counters;
  std::vector<std::vector<uint64_t>> totals;
  uint64_t origin = 0;

  void step(Env &env) {
    for (size_t n = 0; n < counters.size(); n++)
      totals[n].push_back((totals[n].empty() ? 0 : totals[n].back()) + uint64_t(counters[n].events(env)));
  }
  uint64_t events(size_t n, uint64_t from, uint64_t to) const {
    if (to < from) return 0;
    const uint64_t high = totals[n].at(size_t(to - origin));
    return from > origin ? high - totals[n].at(size_t(from - origin - 1)) : high;
  }
};

std::shared_ptr<EventLog> log_events(Env &env, const std::vector<EventCounter> &counters) {
  auto log = std::make_shared<EventLog>();
  log->counters = counters;
  log->totals.resize(counters.size());
  log->origin = env.cycle();
  env.monitors.push_back([&env, log] { log->step(env); });
  return log;
}

void clear_race(Env &env, const std::vector<EventCounter> &counters, int rounds) {
  const auto log = log_events(env, counters);
  auto events = [&](size_t n, uint64_t from, uint64_t to) { return log->events(n, from, to); };

  std::vector<int> met(counters.size(), 0), missed(counters.size(), 0);
  auto race = [&](size_t n, uint64_t clear_at) {
    const uint8_t strb = uint8_t(env.rng().range(0, 15));
    auto clear = place(env, clear_at, true, stats_addr(counters[n].offset), uint32_t(env.rng().next()), strb);
    auto read = place(env, clear_at + 5, false, stats_addr(counters[n].offset));
    settle(env);
    check_placed(env, clear, clear_at);
    check_placed(env, read, clear_at + 5);
    const uint64_t expected = events(n, clear_at - 1, clear_at + 3);
    env.check(read->rdata == expected, format("counter 0xC%03x read %u after a clear at %llu, the ports give %llu",
                                              counters[n].offset, read->rdata, ull(clear_at), ull(expected)));
    (events(n, clear_at - 1, clear_at - 1) ? met : missed)[n]++;
  };

  for (int round = 0; round < rounds; round++) {
    for (size_t n = 0; n < counters.size(); n++) {
      for (uint64_t phase = 0; phase < 6; phase++) {
        settle(env);
        uint64_t clear_at = env.cycle() + 2;
        clear_at += (phase + 6 - clear_at % 6) % 6;
        race(n, clear_at);
      }
    }
  }

  // sparse events: the clear is aimed at the next event of a periodic stream, whose period is
  // taken as the distance from the last event to one of the four before it
  for (size_t n = 0; n < counters.size(); n++) {
    for (int attempt = 0; attempt < 200 && met[n] < 2; attempt++) {
      settle(env);
      std::vector<uint64_t> seen;
      const auto &totals = log->totals[n];
      for (size_t i = totals.size() - 1; i > 0 && seen.size() < 5; i--)
        if (totals[i] != totals[i - 1]) seen.push_back(log->origin + i);
      env.check(seen.size() == 5, format("counter 0xC%03x counts too few events", counters[n].offset));
      const uint64_t period = seen[0] - seen[size_t(1 + attempt % 4)];
      uint64_t next = seen[0];
      while (next + 1 < env.cycle() + 2 + uint64_t(attempt % 3)) next += period;
      race(n, next + 1);
    }
  }
  env.monitors.clear();
  for (size_t n = 0; n < counters.size(); n++)
    env.check(met[n] > 0 && missed[n] > 0, format("counter 0xC%03x: %d clears met an event at their edge, %d did not",
                                                  counters[n].offset, met[n], missed[n]));
}

// memories

std::vector<uint32_t> flat_table(double gain) {
  const long g = std::lround(gain * 16384.0);
  return std::vector<uint32_t>(256, pack(int(std::min(32767L, g)), 0));
}

}  // namespace

// every results register, STATUS and IRQ_STATUS read with apply clocks t_e + 4, t_e + 5 and t_e + 6
// of windows of 2 and 1 beats that alternate between two constant streams, so that every register
// holds a different value before and after each load

TestRegistrar stats_load_reads("stats_load_reads", 200000, [](Env &env) {
  start_chains(env, {FULL_SCALE, {0.3, 0.6, 1}});
  const uint32_t p0 = constant_power(env, 0, sr::TAP_CFR_IN);
  const uint32_t p1 = constant_power(env, 1 % CHAINS, sr::TAP_CFR_IN);
  env.check(CHAINS > 1 && p1 > 0 && p0 > p1 + 1, format("constant powers %u and %u do not differ", p0, p1));
  Thresholds thresh{};
  for (int j = 0; j < sr::THRESHOLDS; j++) {
    const uint32_t choice[4] = {0, p1, p1 + 1, p0};
    thresh[size_t(j)] = choice[j % 4];
  }
  write_thresholds(env, thresh);
  env.apb_write_ok(stats_addr(sr::IRQ_ENABLE), sr::IRQ_DONE);
  env.apb_write_ok(CRB_IRQ_ENABLE, CRB_IRQ_BLOCK(4));

  std::vector<uint16_t> regs = {sr::SAMPLES, sr::POWER_LO, sr::POWER_HI, sr::PEAK, sr::STATUS, sr::IRQ_STATUS};
  for (int j = 0; j < sr::THRESHOLDS; j++) regs.push_back(sr::ccdf(j));

  int window = 1;
  auto measure = [&](uint16_t reg, int offset) {
    const int c = window++ % 2;
    const uint32_t length = c == 0 ? 2 : 1;
    env.apb_write_ok(stats_addr(sr::CTRL), uint32_t(c));
    env.apb_write_ok(stats_addr(sr::LENGTH), length);
    clear_done(env);
    const uint32_t before = env.apb_read(stats_addr(reg));
    settle(env);

    const uint64_t a = env.cycle() + 2;
    auto start = place(env, a, true, stats_addr(sr::CMD), sr::CMD_START);
    auto ref = follow(env, c, sr::TAP_CFR_IN, false, length, thresh, start);
    auto read = offset > 0 ? place(env, a + length + uint64_t(offset), false, stats_addr(reg)) : nullptr;
    settle(env);
    wait_window(env, 100);
    env.monitors.clear();
    check_placed(env, start, a);
    env.check(ref->last == a + length, format("window of %u beats ended at a + %llu", length, ull(ref->last - a)));
    const StatsResults r = read_stats_results(env);
    env.check(r == ref->result, format("chain %d: results %s, the stream gives %s", c, describe(r).c_str(),
                                       describe(ref->result).c_str()));
    if (!read) return;
    check_placed(env, read, a + length + uint64_t(offset));
    const uint32_t after = env.apb_read(stats_addr(reg));
    uint32_t expected = offset <= 5 ? before : after;
    if (reg == sr::STATUS) expected = offset <= 5 ? sr::STATUS_BUSY : 0u;
    if (reg == sr::IRQ_STATUS) expected = offset <= 5 ? 0u : sr::IRQ_DONE;
    env.check(read->rdata == expected, format("0xC%03x read at t_e + %d: %08x, expected %08x (before %08x, after %08x)",
                                              reg, offset, read->rdata, expected, before, after));
    if (reg != sr::STATUS && reg != sr::IRQ_STATUS)
      env.check(before != after, format("0xC%03x holds %08x before and after the load", reg, after));
  };

  measure(sr::SAMPLES, 0);
  for (uint16_t reg : regs)
    for (int offset : {4, 5, 6}) measure(reg, offset);
  env.check(window > 60, "too few windows");
});

// CCDF thresholds at a constant sample power and its neighbours, at 0, 2^31 and full scale, equal
// and unsorted; then a periodic tone whose sample powers are used as thresholds, so that samples
// meet their threshold exactly

TestRegistrar stats_ccdf_thresholds("stats_ccdf_thresholds", 200000, [](Env &env) {
  // an input tone of 1/64 cycle per sample repeats every 384 output samples
  start_chains(env, {FULL_SCALE, {0.45, 0.3, 1, 1.0 / 64.0}});

  auto run_window = [&](int c, int tap, uint32_t length, const Thresholds &thresh) {
    write_thresholds(env, thresh);
    env.apb_write_ok(stats_addr(sr::CTRL), ctrl_word(c, tap, false));
    env.apb_write_ok(stats_addr(sr::LENGTH), length);
    auto start = env.apb_queue(true, stats_addr(sr::CMD), sr::CMD_START);
    auto ref = follow(env, c, tap, false, length, thresh, start);
    settle(env);
    wait_window(env, 4000);
    env.monitors.clear();
    const StatsResults r = read_stats_results(env);
    env.check(ref->beats == length && r == ref->result,
              format("chain %d tap %d: results %s, the stream gives %s", c, tap, describe(r).c_str(),
                     describe(ref->result).c_str()));
    clear_done(env);
    return ref;
  };

  // constant power p at each tap of chain 0
  for (int tap = 0; tap < 3; tap++) {
    const uint32_t p = constant_power(env, 0, tap);
    std::printf("stats_ccdf_thresholds: chain 0 tap %d, constant sample power %08x\n", tap, p);
    const Thresholds thresh = {p,          p + 1,      p - 1,       0,           0xffffffffu, p,
                               0x80000000u, 0x7fffffffu, 0x80000001u, 1,           p,          p - 1,
                               0xfffffffeu, p + 1,      0,           0x40000000u};
    const uint32_t length = 100 + 7 * uint32_t(tap);
    auto ref = run_window(0, tap, length, thresh);
    for (int j = 0; j < sr::THRESHOLDS; j++) {
      const uint32_t expected = p >= thresh[size_t(j)] ? 2 * length : 0u;
      env.check(ref->result.ccdf[size_t(j)] == expected,
                format("tap %d: CCDF(%d) %u at threshold %08x with every sample at %08x", tap, j,
                       ref->result.ccdf[size_t(j)], thresh[size_t(j)], p));
    }
    // every threshold equal
    for (uint32_t t : {p, p + 1}) {
      Thresholds same;
      same.fill(t);
      auto equal = run_window(0, tap, 64, same);
      for (uint32_t v : equal->result.ccdf)
        env.check(v == (p >= t ? 128u : 0u), format("tap %d: CCDF %u with every threshold at %08x", tap, v, t));
    }
  }

  // the tone: thresholds taken from its own sample powers, shuffled, with duplicates
  const int c = 1 % CHAINS;
  auto calibration = run_window(c, sr::TAP_CFR_OUT, 400, Thresholds{});
  std::vector<uint32_t> values = calibration->powers;
  std::sort(values.begin(), values.end());
  values.erase(std::unique(values.begin(), values.end()), values.end());
  env.check(values.size() > 20, format("the tone gives only %zu distinct sample powers", values.size()));
  const size_t n = values.size();
  std::vector<uint32_t> picks = {values[0],         values[n - 1],     values[n / 2],  values[n / 4],
                                 values[3 * n / 4], values[n / 2],     values[n - 1] + 1, values[n / 2] + 1,
                                 values[0] - 1,     values[n / 8],     values[7 * n / 8], values[n / 4],
                                 0,                 0xffffffffu,       values[n - 2],  values[1]};
  for (int round = 0; round < 3; round++) {
    for (size_t i = picks.size() - 1; i > 0; i--) std::swap(picks[i], picks[size_t(env.rng().range(0, int(i)))]);
    Thresholds thresh;
    std::copy(picks.begin(), picks.end(), thresh.begin());
    auto ref = run_window(c, sr::TAP_CFR_OUT, 600, thresh);
    int ties = 0;
    for (uint32_t p : ref->powers) ties += std::count(picks.begin(), picks.end(), p) > 0;
    env.check(ties > 0, "no sample met a threshold exactly");
    for (int i = 0; i < sr::THRESHOLDS; i++)
      for (int j = 0; j < sr::THRESHOLDS; j++)
        if (thresh[size_t(i)] <= thresh[size_t(j)])
          env.check(ref->result.ccdf[size_t(i)] >= ref->result.ccdf[size_t(j)],
                    format("CCDF(%d) %u at %08x under CCDF(%d) %u at %08x", i, ref->result.ccdf[size_t(i)],
                           thresh[size_t(i)], j, ref->result.ccdf[size_t(j)], thresh[size_t(j)]));
    const size_t at_peak = size_t(std::find(picks.begin(), picks.end(), values[n - 1]) - picks.begin());
    const size_t over_peak = size_t(std::find(picks.begin(), picks.end(), values[n - 1] + 1) - picks.begin());
    std::printf("stats_ccdf_thresholds: round %d, %d samples at a threshold, PEAK %08x, CCDF at the largest "
                "calibration power %u\n",
                round, ties, ref->result.peak, ref->result.ccdf[at_peak]);
    if (ref->result.peak == values[n - 1])
      env.check(ref->result.ccdf[at_peak] > 0 && ref->result.ccdf[over_peak] == 0,
                "CCDF at PEAK and one above it");
  }
});

// settings written while a window runs are used from the next START: chain, tap, DL_ONLY, LENGTH
// and thresholds, with a CMD write without lane 0 and one of zero in between

TestRegistrar stats_settings_midwindow("stats_settings_midwindow", 300000, [](Env &env) {
  start_chains(env, {FULL_SCALE, {0.45, 0.3, 1, 1.0 / 64.0}});
  const int other = 1 % CHAINS;
  env.timing.dl_always = false;
  env.timing.dl_period = SYMBOL;
  env.timing.dl_high = 0;
  env.run(200);
  const uint32_t p0 = constant_power(env, 0, sr::TAP_DPD_OUT);

  Thresholds first{}, second{};
  for (int j = 0; j < sr::THRESHOLDS; j++) {
    first[size_t(j)] = j % 2 ? p0 : p0 + 1;
    second[size_t(j)] = uint32_t(j) << 24;
  }
  write_thresholds(env, first);
  env.apb_write_ok(stats_addr(sr::CTRL), ctrl_word(0, sr::TAP_DPD_OUT, false));
  env.apb_write_ok(stats_addr(sr::LENGTH), 600);
  auto start = env.apb_queue(true, stats_addr(sr::CMD), sr::CMD_START);
  auto ref = follow(env, 0, sr::TAP_DPD_OUT, false, 600, first, start);
  settle(env);
  env.run(100);

  // new settings, and commands that must not act
  const uint32_t new_ctrl = ctrl_word(other, sr::TAP_CFR_IN, true);
  env.apb_write_ok(stats_addr(sr::CTRL), new_ctrl);
  env.apb_write_ok(stats_addr(sr::LENGTH), 50);
  write_thresholds(env, second);
  env.check(!env.apb_write(stats_addr(sr::CMD), sr::CMD_START | sr::CMD_ABORT, 0xe), "CMD without lane 0 refused");
  env.apb_write_ok(stats_addr(sr::CMD), 0);
  env.check(env.apb_read(stats_addr(sr::STATUS)) == sr::STATUS_BUSY, "window not running after the writes");
  wait_window(env, 2000);
  env.monitors.clear();
  env.check(ref->first == start->apply_clock + 1 && ref->beats == 600,
            format("the first window took %u beats from a + %llu", ref->beats, ull(ref->first - start->apply_clock)));
  StatsResults r = read_stats_results(env);
  env.check(r == ref->result && r.samples == 1200 && r.peak == p0 && r.ccdf[0] == 0 && r.ccdf[1] == 1200,
            format("window with its settings rewritten: %s, the old settings give %s", describe(r).c_str(),
                   describe(ref->result).c_str()));
  env.check(env.apb_read(stats_addr(sr::CTRL)) == new_ctrl && env.apb_read(stats_addr(sr::LENGTH)) == 50,
            "the new settings did not read back");
  clear_done(env);

  // the next START takes them: DL_ONLY waits while the downlink is off
  start = env.apb_queue(true, stats_addr(sr::CMD), sr::CMD_START);
  ref = follow(env, other, sr::TAP_CFR_IN, true, 50, second, start);
  settle(env);
  env.run(3000);
  env.check(env.apb_read(stats_addr(sr::STATUS)) == sr::STATUS_BUSY && ref->beats == 0,
            "a DL_ONLY window ran with the downlink off");
  env.check(read_stats_results(env) == r, "results changed while the DL_ONLY window waited");
  const uint64_t dl_on = env.cycle();
  env.timing.dl_always = true;
  wait_window(env, 4 * SYMBOL);
  env.monitors.clear();
  r = read_stats_results(env);
  env.check(ref->beats == 50 && ref->first > dl_on && r == ref->result && r.samples == 100,
            format("DL_ONLY window: %s, the stream gives %s", describe(r).c_str(), describe(ref->result).c_str()));
  clear_done(env);

  // tap and then chain switched in mid-window; the old selection must be the one measured
  for (int round = 0; round < 2; round++) {
    env.apb_write_ok(stats_addr(sr::CTRL), ctrl_word(other, sr::TAP_CFR_IN, false));
    env.apb_write_ok(stats_addr(sr::LENGTH), 400);
    start = env.apb_queue(true, stats_addr(sr::CMD), sr::CMD_START);
    ref = follow(env, other, sr::TAP_CFR_IN, false, 400, second, start);
    auto alternative = round == 0 ? follow(env, other, sr::TAP_DPD_OUT, false, 400, second, start)
                                  : follow(env, 0, sr::TAP_CFR_IN, false, 400, second, start);
    settle(env);
    env.run(uint64_t(env.rng().range(20, 300)));
    env.apb_write_ok(stats_addr(sr::CTRL), round == 0 ? ctrl_word(other, sr::TAP_DPD_OUT, false)
                                                      : ctrl_word(0, sr::TAP_CFR_IN, false));
    wait_window(env, 2000);
    env.monitors.clear();
    r = read_stats_results(env);
    env.check(!(alternative->result == ref->result), "the two selections give the same results");
    env.check(r == ref->result, format("%s switched in mid-window: %s, the old selection gives %s, the new %s",
                                       round == 0 ? "tap" : "chain", describe(r).c_str(),
                                       describe(ref->result).c_str(), describe(alternative->result).c_str()));
    clear_done(env);
  }
});

// every tap of every chain switched to every other one in mid-window, on tones of different
// frequencies per chain so that no two selections give the same results

TestRegistrar stats_tap_switch("stats_tap_switch", 300000, [](Env &env) {
  start_chains(env, {{0.45, 0.3, 1, 1.0 / 64.0}, {0.4, 1.1, 1, 1.0 / 40.0}});
  Thresholds thresh{};
  for (int j = 0; j < sr::THRESHOLDS; j++) thresh[size_t(j)] = uint32_t(j) << 24;
  write_thresholds(env, thresh);

  std::vector<std::pair<int, int>> selections;
  for (int c = 0; c < CHAINS; c++)
    for (int tap = 0; tap < 3; tap++) selections.push_back({c, tap});
  int switches = 0;
  for (const auto &from : selections) {
    for (const auto &to : selections) {
      if (from == to) continue;
      const uint32_t length = uint32_t(env.rng().range(150, 400));
      env.apb_write_ok(stats_addr(sr::CTRL), ctrl_word(from.first, from.second, false));
      env.apb_write_ok(stats_addr(sr::LENGTH), length);
      auto start = env.apb_queue(true, stats_addr(sr::CMD), sr::CMD_START);
      auto ref = follow(env, from.first, from.second, false, length, thresh, start);
      auto alternative = follow(env, to.first, to.second, false, length, thresh, start);
      settle(env);
      env.run(uint64_t(env.rng().range(0, 100)));
      auto write = env.apb_queue(true, stats_addr(sr::CTRL), ctrl_word(to.first, to.second, false));
      settle(env);
      wait_window(env, 2000);
      env.monitors.clear();
      env.check(write->apply_clock > start->apply_clock && write->apply_clock < ref->last,
                "the switch did not land inside the window");
      const StatsResults r = read_stats_results(env);
      env.check(!(alternative->result == ref->result),
                format("chain %d tap %d and chain %d tap %d give the same results", from.first, from.second, to.first,
                       to.second));
      env.check(r == ref->result,
                format("chain %d tap %d switched to chain %d tap %d in mid-window: %s, the old selection gives %s",
                       from.first, from.second, to.first, to.second, describe(r).c_str(),
                       describe(ref->result).c_str()));
      clear_done(env);
      switches++;
    }
  }
  env.check(switches == int(selections.size() * (selections.size() - 1)), "not every switch was made");
});

// LENGTH 1 and 2 on a chain held in reset, so that the window waits and its last beat comes at a
// known clock after the release; a START or an ABORT from t_e - 3 to t_e + 7

TestRegistrar stats_short_restart("stats_short_restart", 300000, [](Env &env) {
  start_chains(env, {FULL_SCALE});
  env.apb_write_ok(stats_addr(sr::IRQ_ENABLE), sr::IRQ_DONE);
  env.apb_write_ok(CRB_IRQ_ENABLE, CRB_IRQ_BLOCK(4));
  write_thresholds(env, Thresholds{});

  // clocks from the release's apply clock to the first valid beat at the upconverter output,
  // measured for one phase of the slot grid
  auto release_delay = [&](uint64_t r) {
    uint64_t valid = 0;
    env.monitors.push_back([&] {
      if (!valid && env.cycle() > r && tap_beat(env, 0, sr::TAP_CFR_IN).valid) valid = env.cycle();
    });
    auto release = place(env, r, true, CRB_CTRL, 0);
    env.wait_until([&] { return valid != 0; }, 400, "the stream after the release");
    env.monitors.clear();
    check_placed(env, release, r);
    return valid - r;
  };
  auto hold = [&] {
    env.apb_write_ok(CRB_CTRL, CRB_CTRL_CHAIN_RESET(0));
    env.run(20);
  };
  auto next_phase = [&](uint64_t from) { return from + (3 - from % 3) % 3; };
  hold();
  const uint64_t delay = release_delay(next_phase(env.cycle() + 10));
  std::printf("stats_short_restart: first valid beat %llu clocks after the release\n", ull(delay));
  env.run(300);

  std::set<std::pair<int, int64_t>> placed;
  int loads = 0;
  for (uint32_t length : {1u, 2u}) {
    for (bool abort : {false, true}) {
      for (int64_t k = -3; k <= 7; k++) {
        // a window of 5 beats so that SAMPLES tells the windows apart
        env.apb_write_ok(stats_addr(sr::CTRL), 0);
        env.apb_write_ok(stats_addr(sr::LENGTH), 5);
        env.apb_write_ok(stats_addr(sr::CMD), sr::CMD_START);
        wait_window(env, 200);
        clear_done(env);

        hold();
        env.apb_write_ok(stats_addr(sr::LENGTH), length);
        auto start = env.apb_queue(true, stats_addr(sr::CMD), sr::CMD_START);
        auto ref = follow(env, 0, sr::TAP_CFR_IN, false, length, Thresholds{}, start);
        settle(env);
        env.apb_write_ok(stats_addr(sr::LENGTH), 3);
        env.check(env.apb_read(stats_addr(sr::STATUS)) == sr::STATUS_BUSY, "window not waiting in the chain reset");

        uint64_t done_rise = 0;
        env.monitors.push_back([&] {
          uint32_t status = 0;
          env.model().stats().peek(sr::IRQ_STATUS, &status);
          if (!done_rise && status) done_rise = env.cycle() + 1;
        });
        const uint64_t r = next_phase(env.cycle() + 10);
        auto release = place(env, r, true, CRB_CTRL, 0);
        const uint64_t t_e = r + delay + length - 1;
        const uint64_t c = uint64_t(int64_t(t_e) + k);
        auto command = place(env, c, true, stats_addr(sr::CMD), abort ? sr::CMD_ABORT : sr::CMD_START);
        settle(env);
        env.run(c + 20 - std::min(env.cycle(), c + 20));
        env.monitors.clear();
        check_placed(env, release, r);
        check_placed(env, command, c);
        env.check(ref->last == t_e, format("LENGTH %u: last beat at %lld from the placed t_e", length,
                                           (long long)(int64_t(ref->last) - int64_t(t_e))));
        placed.insert({int(length), k});

        // a START that discards the window begins one of LENGTH 3, counted once the stream is valid
        const bool discarded = k <= 5;
        const uint64_t restarted_end = std::max(c + 1, r + delay) + 2;
        const uint64_t expected_rise = discarded ? (abort ? 0 : restarted_end + 6) : t_e + 6;
        const uint32_t samples = env.apb_read(stats_addr(sr::SAMPLES));
        const uint32_t expected_samples = abort ? (discarded ? 10u : 2 * length) : 6u;
        env.check(done_rise == expected_rise && samples == expected_samples,
                  format("LENGTH %u, %s at t_e %+lld: DONE rose at %lld from t_e (expected %lld), SAMPLES %u (expected %u)",
                         length, abort ? "ABORT" : "START", (long long)k,
                         done_rise ? (long long)(done_rise - t_e) : -1LL,
                         expected_rise ? (long long)(expected_rise - t_e) : -1LL, samples, expected_samples));
        loads += done_rise != 0;
        env.check(env.apb_read(stats_addr(sr::STATUS)) == 0, "BUSY after the window");
        clear_done(env);
      }
    }
  }
  env.check(placed.size() == 22 && loads > 0, "not every command placement was reached");
});

// upconverter saturation counters cleared at six consecutive clock phases while a square wave at
// gain 0xFFFF saturates every stage

TestRegistrar stats_sat_clear_race("stats_sat_clear_race", 300000, [](Env &env) {
  start_chains(env, {{0.5, 0.0, CARRIERS, 0.0, 0xffff}});
  auto square = std::make_shared<std::vector<uint32_t>>();
  for (int n = 0; n < 8; n++) square->push_back(n < 4 ? pack(-32768, -32768) : pack(32767, 32767));
  for (int c = 0; c < CHAINS; c++)
    for (int k = 0; k < CARRIERS; k++) {
      env.source[c][k].pattern = CarrierSource::Pattern::FILE;
      env.source[c][k].file = square;
      env.source[c][k].file_offset = uint64_t(k);
    }
  env.run(500);

  const std::vector<EventCounter> counters = saturation_counters();
  clear_race(env, counters, 2);
});

// peak counters cleared while two tones per chain give peaks above the thresholds of every stage,
// more than the generators take

TestRegistrar stats_peak_clear_race("stats_peak_clear_race", 300000, [](Env &env) {
  two_tones(env, 0.35, 0x3000);
  std::vector<EventCounter> counters;
  for (int c = 0; c < CHAINS; c++)
    for (int s = 0; s < STAGES; s++) {
      counters.push_back({sr::peak_det(c, s), [c, s](Env &e) { return e.model().chain(c).status().peak_det[s]; }});
      counters.push_back({sr::peak_alloc(c, s), [c, s](Env &e) {
                            const crb::ChainStatus &st = e.model().chain(c).status();
                            return st.peak_det[s] - st.peak_drop[s];
                          }});
      counters.push_back({sr::peak_drop(c, s), [c, s](Env &e) { return e.model().chain(c).status().peak_drop[s]; }});
    }
  clear_race(env, counters, 2);
});

// POWER_LIMIT and FLOOR at 0 and full scale, R at 0 and 0xFFFF, on a full-scale constant, on
// silence, on a predistorter of zero gain and on one whose power gain is above 16

TestRegistrar prot_limit_edges("prot_limit_edges", 400000, [](Env &env) {
  start_chains(env, {FULL_SCALE, {0.1, 0.4, 1}});
  const int c = 1 % CHAINS;
  const uint32_t p = constant_power(env, 0, sr::TAP_DPD_OUT);
  env.check(p == constant_power(env, 0, sr::TAP_CFR_OUT), "bypassed predistorter changes the power");
  env.apb_write_ok(prot_addr(pr::IRQ_ENABLE), 0xffffffffu);
  env.apb_write_ok(CRB_IRQ_ENABLE, CRB_IRQ_BLOCK(5));

  int trips = 0;
  for (int log2 : {6, 12}) {
    trips += decide(env, 0, {pr::CTRL_POWER_EN, log2, 0xffffffffu, 0xffff, 0}, p, p, "full scale");
    trips += decide(env, 0, {pr::CTRL_POWER_EN, log2, 0, 0xffff, 0}, p, p, "full scale");
    trips += decide(env, 0, {pr::CTRL_RATIO_EN, log2, 0xffffffffu, 0, 0xffffffffu}, p, p, "full scale");
    trips += decide(env, 0, {pr::CTRL_RATIO_EN, log2, 0xffffffffu, 0, 0}, p, p, "full scale");
    trips += decide(env, 0, {pr::CTRL_RATIO_EN, log2, 0xffffffffu, 0xffff, 0}, p, p, "full scale");
  }
  env.check(trips == 4, format("%d of the full-scale windows tripped, expected 4", trips));

  // silence: S_in = S_out = 0 trips neither check at limits of zero
  for (int k = 0; k < CARRIERS; k++) env.source[c][k].pattern = CarrierSource::Pattern::ZERO;
  env.run(2000);
  env.check(constant_power(env, c, sr::TAP_DPD_OUT) == 0 && constant_power(env, c, sr::TAP_CFR_OUT) == 0,
            "the chain is not silent");
  const uint32_t both = pr::CTRL_POWER_EN | pr::CTRL_RATIO_EN;
  for (int log2 : {6, 12})
    env.check(!decide(env, c, {both, log2, 0, 0, 0}, 0, 0, "silence"), "silence tripped");
  env.source[c][0].pattern = CarrierSource::Pattern::TONE;

  // zero gain: S_out = 0 with S_in above the floor, and R = 0 does not trip
  load_luts(env, c, {flat_table(0.0)}, {});
  env.apb_write_ok(chain_addr(c, CRB_CH_CTRL), 0);
  env.run(2000);
  const uint32_t p_in = constant_power(env, c, sr::TAP_CFR_OUT);
  env.check(p_in > 0 && constant_power(env, c, sr::TAP_DPD_OUT) == 0, "zero table: output not silent");
  env.check(!decide(env, c, {both, 6, 0, 0, 0}, p_in, 0, "zero table"), "zero output tripped");

  // the same table on all branches at gain 1.99 gives a power gain near 35, above R = 0xFFFF
  load_luts(env, c, {flat_table(1.99)}, {});
  env.run(2000);
  const uint32_t p_out = constant_power(env, c, sr::TAP_DPD_OUT);
  std::printf("prot_limit_edges: input power %u, output power %u, gain %.2f\n", p_in, p_out, double(p_out) / p_in);
  env.check(uint64_t(p_out) * 4096 > uint64_t(p_in) * 0xffff, "the table does not reach the largest R");
  env.check(decide(env, c, {pr::CTRL_RATIO_EN, 6, 0xffffffffu, 0xffff, 0}, p_in, p_out, "gain above 16"),
            "no trip at the largest R");
  const uint32_t exact = uint32_t((uint64_t(p_out) << 12) / p_in);
  if (exact < 0xffff) {
    decide(env, c, {pr::CTRL_RATIO_EN, 6, 0xffffffffu, exact, 0}, p_in, p_out, "gain above 16");
    decide(env, c, {pr::CTRL_RATIO_EN, 6, 0xffffffffu, exact + 1, 0}, p_in, p_out, "gain above 16");
  }

  // the ratio alarm bypasses the actuator even with DPD_BYPASS clear, and only while it is set
  prot_limits(env, c, 0xffffffffu, 0xffff, 0);
  env.apb_write_ok(prot_addr(pr::ch_ctrl(c)), pr::CTRL_RATIO_EN | 6u << pr::CTRL_WINDOW_SHIFT);
  env.wait_until([&] { return env.model().protect().bypass(c); }, 200, "the ratio trip");
  env.apb_write_ok(prot_addr(pr::ch_ctrl(c)), 6u << pr::CTRL_WINDOW_SHIFT);
  env.run(200);
  env.check(env.apb_read(prot_addr(pr::ALARM)) == pr::alarm_ratio(c), "ratio alarm not kept with the check off");
  uint32_t out = env.apb_read(prot_addr(pr::ch_out_power(c))), in = env.apb_read(prot_addr(pr::ch_in_power(c)));
  env.check(out == in && in == p_in, format("with the ratio alarm set: output %u, input %u", out, in));
  env.check(constant_power(env, c, sr::TAP_DPD_OUT) == p_in, "actuator not bypassed by the alarm");
  env.apb_write_ok(prot_addr(pr::ALARM), pr::alarm_ratio(c));
  env.run(200);
  out = env.apb_read(prot_addr(pr::ch_out_power(c)));
  env.check(out == p_out, format("after the clear: output %u, the table gives %u", out, p_out));
  env.apb_write_ok(chain_addr(c, CRB_CH_CTRL), CRB_CH_CTRL_DPD_BYPASS);
  env.run(200);
  env.check(env.apb_read(prot_addr(pr::ch_out_power(c))) == p_in, "DPD_BYPASS alone does not bypass");
});

// POWER_LIMIT, R and FLOOR written from t_e + 2 to t_e + 10 of the first window after a restart;
// a write applied at t_e + 4 or earlier counts for that window, a later one from the next window.
// Then CRB_PROT_CH_CTRL writes at t_e + 3 that are not restarts of the chain, and ones that are.

TestRegistrar prot_write_timing("prot_write_timing", 400000, [](Env &env) {
  start_chains(env, {FULL_SCALE});
  const int c = 0;
  const uint32_t p_out = constant_power(env, c, sr::TAP_DPD_OUT);
  const uint32_t p_in = constant_power(env, c, sr::TAP_CFR_OUT);
  env.check(p_in == p_out && p_in > 1, "bypassed predistorter changes the power");
  const uint32_t p = p_in;
  env.apb_write_ok(prot_addr(pr::IRQ_ENABLE), 0xffffffffu);
  env.apb_write_ok(CRB_IRQ_ENABLE, CRB_IRQ_BLOCK(5));

  struct Case {
    const char *name;
    uint16_t reg;
    uint32_t enables;
    uint32_t before, after;
  };
  const Case cases[] = {
      {"POWER_LIMIT", pr::ch_power_limit(c), pr::CTRL_POWER_EN, p - 1, p},
      {"POWER_LIMIT", pr::ch_power_limit(c), pr::CTRL_POWER_EN, p, p - 1},
      {"RATIO_LIMIT", pr::ch_ratio_limit(c), pr::CTRL_RATIO_EN, pr::RATIO_UNITY - 1, pr::RATIO_UNITY},
      {"RATIO_LIMIT", pr::ch_ratio_limit(c), pr::CTRL_RATIO_EN, pr::RATIO_UNITY, pr::RATIO_UNITY - 1},
      {"FLOOR", pr::ch_floor(c), pr::CTRL_RATIO_EN, p - 1, p},
      {"FLOOR", pr::ch_floor(c), pr::CTRL_RATIO_EN, p, p - 1},
  };
  for (const Case &change : cases) {
    for (uint64_t k = 2; k <= 10; k++) {
      Check w{change.enables, 6, 0xffffffffu, pr::RATIO_UNITY - 1, p - 1};
      if (change.reg == pr::ch_power_limit(c)) w.power_limit = change.before;
      if (change.reg == pr::ch_ratio_limit(c)) w.ratio = change.before;
      if (change.reg == pr::ch_floor(c)) w.floor = change.before;
      Check later = w;
      if (change.reg == pr::ch_power_limit(c)) later.power_limit = change.after;
      if (change.reg == pr::ch_ratio_limit(c)) later.ratio = change.after;
      if (change.reg == pr::ch_floor(c)) later.floor = change.after;
      const Check &first = k <= 4 ? later : w;
      const bool power = change.enables == pr::CTRL_POWER_EN;
      const bool trips_first = power ? power_trips(first, p) : ratio_trips(first, p, p);
      const bool trips_later = power ? power_trips(later, p) : ratio_trips(later, p, p);

      const auto [rises, ctrl, a, t_e] = restart_window(env, c, w);
      auto write = place(env, t_e + k, true, prot_addr(change.reg), change.after);
      env.run(t_e + WINDOW_CLOCKS + 12 - env.cycle());
      env.monitors.clear();
      check_placed(env, ctrl, a);
      check_placed(env, write, t_e + k);
      const uint64_t delay = power ? 6 : 10;
      const uint64_t expected = trips_first ? t_e + delay : trips_later ? t_e + WINDOW_CLOCKS + delay : 0;
      const uint64_t seen = power ? rises->power : rises->ratio;
      env.check(seen == expected && (power ? rises->ratio : rises->power) == 0,
                format("%s %08x -> %08x at t_e + %llu: alarm rose at %lld from t_e, expected %lld", change.name,
                       change.before, change.after, ull(k), seen ? (long long)(seen - t_e) : -1LL,
                       expected ? (long long)(expected - t_e) : -1LL));
    }
  }

  // CTRL writes at t_e + 3 with both checks enabled and both causes present
  struct Restart {
    const char *name;
    uint16_t reg;
    uint32_t data;
    uint8_t strb;
    bool refused;
    bool restarts;
  };
  const uint32_t both = pr::CTRL_POWER_EN | pr::CTRL_RATIO_EN | 6u << pr::CTRL_WINDOW_SHIFT;
  const Check tripping{pr::CTRL_POWER_EN | pr::CTRL_RATIO_EN, 6, p - 1, pr::RATIO_UNITY - 1, p - 1};
  const Restart restarts[] = {
      {"refused WINDOW_LOG2 13", pr::ch_ctrl(c), pr::CTRL_POWER_EN | pr::CTRL_RATIO_EN | 13u << pr::CTRL_WINDOW_SHIFT,
       0xf, true, false},
      {"refused WINDOW_LOG2 5 in lane 1", pr::ch_ctrl(c), 5u << pr::CTRL_WINDOW_SHIFT, 0x2, true, false},
      {"other chain", pr::ch_ctrl(1 % CHAINS), 6u << pr::CTRL_WINDOW_SHIFT, 0xf, false, CHAINS == 1},
      {"RO register of the chain", pr::ch_out_power(c), 0, 0xf, false, false},
      {"no byte lane", pr::ch_ctrl(c), 0, 0x0, false, true},
      {"same value", pr::ch_ctrl(c), both, 0xf, false, true},
  };
  for (const Restart &write_case : restarts) {
    const auto [rises, ctrl, a, t_e] = restart_window(env, c, tripping);
    auto write = place(env, t_e + 3, true, prot_addr(write_case.reg), write_case.data, write_case.strb);
    env.run(t_e + WINDOW_CLOCKS + 16 - env.cycle());
    env.monitors.clear();
    check_placed(env, ctrl, a);
    check_placed(env, write, t_e + 3);
    env.check(write->slverr == write_case.refused, format("%s: pslverr %d", write_case.name, write->slverr));
    const uint64_t end = write_case.restarts ? t_e + 3 + WINDOW_CLOCKS : t_e;
    env.check(rises->power == end + 6 && rises->ratio == end + 10,
              format("%s at t_e + 3: alarms rose at %lld and %lld from t_e, expected %lld and %lld", write_case.name,
                     rises->power ? (long long)(rises->power - t_e) : -1LL,
                     rises->ratio ? (long long)(rises->ratio - t_e) : -1LL, (long long)(end + 6 - t_e),
                     (long long)(end + 10 - t_e)));
    env.check(env.apb_read(prot_addr(pr::ch_ctrl(c))) == both, format("%s: CTRL changed", write_case.name));
  }
  prot_off(env, c);
});

// alarm clears against trips in every clock of the window, one bit or both in one write, and the
// interrupt enables walked over a mix of set alarms

TestRegistrar prot_alarm_races("prot_alarm_races", 300000, [](Env &env) {
  start_chains(env, {FULL_SCALE});
  const int c = 0;
  const uint32_t p = constant_power(env, c, sr::TAP_DPD_OUT);
  env.apb_write_ok(prot_addr(pr::IRQ_ENABLE), pr::alarm_ratio(c));
  env.apb_write_ok(CRB_IRQ_ENABLE, CRB_IRQ_BLOCK(5));

  // both checks trip in every 64-sample window
  prot_limits(env, c, p - 1, pr::RATIO_UNITY - 1, p - 1);
  auto ctrl = env.apb_queue(true, prot_addr(pr::ch_ctrl(c)), pr::CTRL_POWER_EN | pr::CTRL_RATIO_EN | 6u << pr::CTRL_WINDOW_SHIFT);
  settle(env);
  const uint64_t restart = ctrl->apply_clock;
  env.wait_until([&] { return env.model().protect().trip(c) && env.model().protect().bypass(c); }, 200,
                 "both alarms");
  uint64_t power_low = 0, ratio_low = 0;
  env.monitors.push_back([&] {
    power_low += !env.model().protect().trip(c);
    ratio_low += !env.model().protect().bypass(c);
  });

  struct Clear {
    uint32_t bits;
    uint64_t phase;
  };
  std::vector<Clear> clears;
  for (uint64_t phase = 0; phase < WINDOW_CLOCKS; phase++) clears.push_back({pr::alarm_power(c) | pr::alarm_ratio(c), phase});
  for (uint64_t phase : {4, 5, 8, 9, 10}) {
    clears.push_back({pr::alarm_ratio(c), phase});
    clears.push_back({pr::alarm_power(c), phase});
  }
  std::set<std::pair<uint32_t, uint64_t>> reached;
  for (const Clear &request : clears) {
    settle(env);
    env.wait_until([&] { return env.model().protect().trip(c) && env.model().protect().bypass(c); }, 200,
                   "both alarms again");
    uint64_t at = env.cycle() + 2;
    at += (restart + request.phase + WINDOW_CLOCKS - at % WINDOW_CLOCKS) % WINDOW_CLOCKS;
    const uint64_t power_before = power_low, ratio_before = ratio_low;
    auto clear = place(env, at, true, prot_addr(pr::ALARM), request.bits);
    env.run(at + WINDOW_CLOCKS + 12 - env.cycle());
    check_placed(env, clear, at);
    reached.insert({request.bits, (at - restart) % WINDOW_CLOCKS});
    const bool power_cleared = (request.bits & pr::alarm_power(c)) && request.phase != 5;
    const bool ratio_cleared = (request.bits & pr::alarm_ratio(c)) && request.phase != 9;
    env.check((power_low > power_before) == power_cleared && (ratio_low > ratio_before) == ratio_cleared,
              format("clear of %03x at t_e + %llu: power alarm low %llu clocks, ratio alarm low %llu clocks", request.bits,
                     ull(request.phase), ull(power_low - power_before), ull(ratio_low - ratio_before)));
    env.check(env.apb_read(prot_addr(pr::ALARM)) == (pr::alarm_power(c) | pr::alarm_ratio(c)),
              "alarms not set again by the next window");
  }
  env.monitors.clear();
  env.check(reached.size() == clears.size(), "not every clear was placed");

  // alarms POWER[0], RATIO[0] and POWER[1] set, with the checks off; each enable alone
  if (CHAINS > 1) {
    prot_limits(env, 1, 0, 0xffff, 0);
    env.apb_write_ok(prot_addr(pr::ch_ctrl(1)), pr::CTRL_POWER_EN | 6u << pr::CTRL_WINDOW_SHIFT);
    env.wait_until([&] { return env.model().protect().trip(1); }, 200, "the power trip of chain 1");
    env.apb_write_ok(prot_addr(pr::ch_ctrl(1)), 6u << pr::CTRL_WINDOW_SHIFT);
  }
  env.apb_write_ok(prot_addr(pr::ch_ctrl(c)), 6u << pr::CTRL_WINDOW_SHIFT);
  env.run(100);
  uint32_t built = 0;
  for (int n = 0; n < CHAINS; n++) built |= pr::alarm_power(n) | pr::alarm_ratio(n);
  const uint32_t alarm = env.apb_read(prot_addr(pr::ALARM));
  const uint32_t set = pr::alarm_power(c) | pr::alarm_ratio(c) | (CHAINS > 1 ? pr::alarm_power(1) : 0u);
  env.check(alarm == set, format("alarms %03x with the checks off, expected %03x", alarm, set));
  std::vector<uint32_t> enables = {0, 0xffffffffu, ~built};
  for (int n = 0; n < 4; n++) {
    enables.push_back(pr::alarm_power(n));
    enables.push_back(pr::alarm_ratio(n));
  }
  for (uint32_t enable : enables) {
    env.apb_write_ok(prot_addr(pr::IRQ_ENABLE), enable);
    env.check(env.apb_read(prot_addr(pr::IRQ_ENABLE)) == (enable & built), "IRQ_ENABLE bits beyond the build");
    const bool irq = (alarm & enable & built) != 0;
    env.run(4);
    env.check(bool(env.top().o_irq) == irq, format("o_irq %d with enables %08x", bool(env.top().o_irq), enable));
    env.check(bool(env.apb_read(CRB_IRQ_STATUS) & CRB_IRQ_BLOCK(5)) == irq,
              format("CRB_IRQ_STATUS with enables %08x", enable));
  }
  env.apb_write_ok(prot_addr(pr::ALARM), 0xffffffffu);
  env.run(4);
  env.check(env.apb_read(prot_addr(pr::ALARM)) == 0 && !env.top().o_irq, "alarms after a clear of all");
});

// chain reset against the decisions, a trip held off by a long chain reset with POWER_LIMIT 0, and
// a trip while the downlink is off

TestRegistrar prot_flush_dl("prot_flush_dl", 400000, [](Env &env) {
  start_chains(env, {FULL_SCALE});
  const int c = 0;
  const uint32_t p = constant_power(env, c, sr::TAP_DPD_OUT);
  env.apb_write_ok(prot_addr(pr::IRQ_ENABLE), 0xffffffffu);
  env.apb_write_ok(CRB_IRQ_ENABLE, CRB_IRQ_BLOCK(5));

  // flush of clock t as the protection unit sees it; the register model shows the next clock's
  bool flush_now = false, flush_next = false;
  uint64_t flush_first = 0, flush_last = 0;
  env.monitors.push_back([&] {
    flush_now = flush_next;
    flush_next = env.model().regs().control(c).flush;
    if (flush_now && !flush_first) flush_first = env.cycle();
    if (flush_now) flush_last = env.cycle();
  });
  const size_t base_monitors = env.monitors.size();

  // the delay from the apply clock of the chain reset write to the first flush clock
  auto reset_write = place(env, env.cycle() + 4, true, CRB_CTRL, CRB_CTRL_CHAIN_RESET(c));
  env.run(20);
  env.apb_write_ok(CRB_CTRL, 0);
  const uint64_t flush_delay = flush_first - reset_write->apply_clock;
  std::printf("prot_flush_dl: chain reset reaches the unit %llu clocks after its apply clock\n", ull(flush_delay));
  env.check(flush_first > reset_write->apply_clock && flush_delay < 8, "no chain reset seen");
  env.run(1500);

  // first flush clock at t_e + k
  const Check tripping{pr::CTRL_POWER_EN | pr::CTRL_RATIO_EN, 6, p - 1, pr::RATIO_UNITY - 1, p - 1};
  std::set<uint64_t> reached;
  for (uint64_t k = 3; k <= 12; k++) {
    const auto [rises, ctrl, a, t_e] = restart_window(env, c, tripping);
    flush_first = 0;
    auto hold = place(env, t_e + k - flush_delay, true, CRB_CTRL, CRB_CTRL_CHAIN_RESET(c));
    auto release = place(env, t_e + k - flush_delay + 5, true, CRB_CTRL, 0);
    env.run(t_e + 16 - std::min(env.cycle(), t_e + 16));
    settle(env);
    env.monitors.resize(base_monitors);
    check_placed(env, ctrl, a);
    check_placed(env, hold, t_e + k - flush_delay);
    check_placed(env, release, t_e + k - flush_delay + 5);
    env.check(flush_first == t_e + k, format("flush began at t_e + %lld, placed at t_e + %llu",
                                             (long long)(flush_first - t_e), ull(k)));
    reached.insert(flush_first - t_e);
    const uint64_t power = k >= 6 ? t_e + 6 : 0, ratio = k >= 10 ? t_e + 10 : 0;
    env.check(rises->power == power && rises->ratio == ratio,
              format("flush at t_e + %llu: alarms rose at %lld and %lld from t_e", ull(k),
                     rises->power ? (long long)(rises->power - t_e) : -1LL,
                     rises->ratio ? (long long)(rises->ratio - t_e) : -1LL));
    env.run(1500);
  }
  env.check(reached.size() == 10, "not every flush placement was reached");

  // POWER_LIMIT 0 through a long chain reset: no trip in it, none on the silent windows after it,
  // and a trip at the end of the first window that holds a non-zero output beat
  prot_off(env, c);
  env.apb_write_ok(CRB_CTRL, CRB_CTRL_CHAIN_RESET(c));
  prot_limits(env, c, 0, 0xffff, 0);
  env.apb_write_ok(prot_addr(pr::ch_ctrl(c)), pr::CTRL_POWER_EN | 6u << pr::CTRL_WINDOW_SHIFT);
  env.apb_write_ok(prot_addr(pr::ALARM), 0xffffffffu);
  auto rises = watch_alarms(env, c);
  uint64_t nonzero = 0;
  env.monitors.push_back([&] {
    if (!flush_now && flush_last && !nonzero && crb::beat_power(tap_beat(env, c, sr::TAP_DPD_OUT)) > 0)
      nonzero = env.cycle();
  });
  flush_last = 0;
  env.run(300);
  env.check(rises->power == 0 && flush_now, "tripped in the chain reset");
  env.apb_write_ok(CRB_CTRL, 0);
  env.wait_until([&] { return rises->power != 0; }, 3000, "the trip after the chain reset");
  env.monitors.resize(base_monitors);
  const uint64_t windows = (nonzero - flush_last + WINDOW_CLOCKS - 1) / WINDOW_CLOCKS;
  const uint64_t expected = flush_last + windows * WINDOW_CLOCKS + 6;
  std::printf("prot_flush_dl: output returns %llu clocks after the chain reset, trip after %llu windows\n",
              ull(nonzero - flush_last), ull(windows));
  env.check(windows >= 2 && rises->power == expected,
            format("trip at %llu clocks after the chain reset, expected %llu", ull(rises->power - flush_last),
                   ull(expected - flush_last)));
  prot_off(env, c);
  env.run(1500);

  // downlink off: the gate is closed and the output still trips; the trip keeps the gate closed
  // when the downlink returns, until the alarm is cleared
  env.timing.dl_always = false;
  env.timing.dl_period = SYMBOL;
  env.timing.dl_high = 0;
  env.run(3000);
  env.check(env.top().o_dac_tdata[c] == 0, "DAC output with the downlink off");
  prot_limits(env, c, p - 1, 0xffff, 0);
  rises = watch_alarms(env, c);
  env.apb_write_ok(prot_addr(pr::ch_ctrl(c)), pr::CTRL_POWER_EN | 6u << pr::CTRL_WINDOW_SHIFT);
  env.wait_until([&] { return rises->power != 0; }, 200, "the trip with the downlink off");
  env.check(!env.top().i_tdd_dl_en, "downlink on at the trip");
  env.apb_write_ok(prot_addr(pr::ch_ctrl(c)), 6u << pr::CTRL_WINDOW_SHIFT);
  env.timing.dl_always = true;
  uint64_t open = 0, other_open = 0;
  env.monitors.push_back([&] {
    open += env.top().o_dac_tdata[c] != 0;
    if (CHAINS > 1) other_open += env.top().o_dac_tdata[1] != 0;
  });
  env.run(3 * SYMBOL);
  env.check(open == 0 && (CHAINS == 1 || other_open > 0),
            format("downlink on with the alarm set: %llu non-zero DAC beats on the tripped chain", ull(open)));
  env.apb_write_ok(prot_addr(pr::ALARM), pr::alarm_power(c));
  env.run(1500);
  env.monitors.resize(base_monitors);
  env.check(env.top().o_dac_tdata[c] != 0, "the gate stayed closed after the clear");
  env.monitors.clear();
});

// the first protection window after the full reset starts in the first clock with i_rst_n high
// and lasts 2,048 clocks at the reset value of WINDOW_LOG2; its means are read with apply clocks
// t_e + 4 to t_e + 7

TestRegistrar prot_first_window("prot_first_window", 100000, [](Env &env) {
  for (uint64_t offset = 4; offset <= 7; offset++) {
    env.reset();
    const uint64_t first = env.cycle() - env.since_reset();
    env.timing.strobe_on = true;
    env.timing.first = env.since_reset() + 200;
    env.timing.period = SYMBOL;
    for (int k = 0; k < CARRIERS; k++) {
      CarrierSource &src = env.source[0][k];
      src.pattern = k < FULL_SCALE.carriers ? CarrierSource::Pattern::TONE : CarrierSource::Pattern::ZERO;
      src.freq = 0.0;
      src.amplitude = FULL_SCALE.amplitude;
      src.phase = FULL_SCALE.phase;
      env.apb_write_ok(chain_addr(0, CRB_CH_CAR_CTRL(k)),
                       0x4000u << CRB_CAR_CTRL_GAIN_SHIFT | (k < FULL_SCALE.carriers ? CRB_CAR_CTRL_ENABLE : 0u));
    }
    env.apb_write_ok(chain_addr(0, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);

    const uint64_t t_e = first + 2047;
    auto out = place(env, t_e + offset, false, prot_addr(pr::ch_out_power(0)));
    auto in = place(env, t_e + offset + 5, false, prot_addr(pr::ch_in_power(0)));
    settle(env);
    check_placed(env, out, t_e + offset);
    check_placed(env, in, t_e + offset + 5);
    env.check((out->rdata != 0) == (offset >= 6) && in->rdata != 0,
              format("first window after the reset: OUT_POWER %u read at t_e + %llu, IN_POWER %u at t_e + %llu",
                     out->rdata, ull(offset), in->rdata, ull(offset + 5)));
    env.check(out->rdata < 0x80000000u, "the first window is not partly silent");

    // the next window, with output in every clock
    auto next = place(env, t_e + 2048 + 6, false, prot_addr(pr::ch_out_power(0)));
    settle(env);
    check_placed(env, next, t_e + 2048 + 6);
    env.check(next->rdata > out->rdata, format("second window: OUT_POWER %u", next->rdata));
  }
});

namespace {

// o_irq in every clock from now on, until the monitors are cleared
using Levels = std::map<uint64_t, bool>;

std::shared_ptr<Levels> watch_irq(Env &env) {
  auto levels = std::make_shared<Levels>();
  env.monitors.push_back([&env, levels] { (*levels)[env.cycle()] = env.top().o_irq; });
  return levels;
}

void check_irq(Env &env, const Levels &levels, uint64_t from, uint64_t to, const std::function<bool(uint64_t)> &high,
               const std::string &what) {
  for (uint64_t t = from; t <= to; t++) {
    const auto seen = levels.find(t);
    env.check(seen != levels.end(), format("%s: o_irq not recorded in clock %llu", what.c_str(), ull(t)));
    env.check(seen->second == high(t), format("%s: o_irq %d in clock %llu, expected %d", what.c_str(), seen->second,
                                              ull(t), high(t)));
  }
}

}  // namespace

// CRB_STATS_IRQ_ENABLE set or cleared with apply clock t_e + 3 to t_e + 8 of a window, so that the
// write meets the load of DONE at t_e + 5; o_irq follows the stats interrupt one clock later, and
// the block bit of CRB_IRQ_STATUS shows it without delay. Then W1C writes of DONE and writes that
// must change nothing, each followed by reads in the next access.

TestRegistrar stats_irq_edges("stats_irq_edges", 200000, [](Env &env) {
  start_chains(env, {FULL_SCALE});
  env.apb_write_ok(CRB_IRQ_ENABLE, CRB_IRQ_BLOCK(4));
  env.apb_write_ok(stats_addr(sr::CTRL), ctrl_word(0, sr::TAP_CFR_IN, false));
  const uint32_t length = 2;
  env.apb_write_ok(stats_addr(sr::LENGTH), length);

  enum class Kind { SET, CLEAR, READ };
  struct Case {
    Kind kind;
    uint64_t k;
  };
  std::vector<Case> cases;
  for (uint64_t k = 3; k <= 8; k++) {
    cases.push_back({Kind::SET, k});
    cases.push_back({Kind::CLEAR, k});
  }
  for (uint64_t k = 4; k <= 7; k++) cases.push_back({Kind::READ, k});

  for (const Case &request : cases) {
    const bool enabled_before = request.kind != Kind::SET;
    env.apb_write_ok(stats_addr(sr::IRQ_ENABLE), enabled_before ? sr::IRQ_DONE : 0u);
    clear_done(env);
    settle(env);

    auto levels = watch_irq(env);
    const uint64_t a = env.cycle() + 2;
    auto start = place(env, a, true, stats_addr(sr::CMD), sr::CMD_START);
    auto ref = follow(env, 0, sr::TAP_CFR_IN, false, length, Thresholds{}, start);
    const uint64_t t_e = a + length, at = t_e + request.k;
    std::shared_ptr<ApbOp> access;
    if (request.kind == Kind::READ)
      access = place(env, at, false, CRB_IRQ_STATUS);
    else
      access = place(env, at, true, stats_addr(sr::IRQ_ENABLE), request.kind == Kind::SET ? sr::IRQ_DONE : 0u);
    auto block = place(env, at + 5, false, CRB_IRQ_STATUS);
    settle(env);
    env.run(t_e + 21 - std::min(env.cycle(), t_e + 21));
    env.monitors.clear();
    check_placed(env, start, a);
    check_placed(env, access, at);
    check_placed(env, block, at + 5);
    env.check(ref->last == t_e, format("window of %u beats ended at a + %llu", length, ull(ref->last - a)));

    // DONE is set from t_e + 6, the enable from the clock after the write's apply clock
    const char *names[] = {"IRQ_ENABLE set", "IRQ_ENABLE cleared", "CRB_IRQ_STATUS read"};
    const std::string what = format("%s at t_e + %llu", names[int(request.kind)], ull(request.k));
    auto enabled = [&](uint64_t t) {
      if (request.kind == Kind::SET) return t > at;
      if (request.kind == Kind::CLEAR) return t <= at;
      return true;
    };
    auto stats_irq = [&](uint64_t t) { return t >= t_e + 6 && enabled(t); };
    check_irq(env, *levels, a, t_e + 20, [&](uint64_t t) { return stats_irq(t - 1); }, what);
    if (request.kind == Kind::READ)
      env.check(bool(access->rdata & CRB_IRQ_BLOCK(4)) == stats_irq(at),
                format("%s: CRB_IRQ_STATUS %08x", what.c_str(), access->rdata));
    env.check(bool(block->rdata & CRB_IRQ_BLOCK(4)) == stats_irq(at + 5),
              format("%s: CRB_IRQ_STATUS %08x in the next access", what.c_str(), block->rdata));
  }

  // DONE set and enabled: writes that must not clear or disable, then the clear of DONE
  struct Write {
    const char *name;
    uint16_t reg;
    uint32_t data;
    uint8_t strb;
    bool lowers;
  };
  const Write writes[] = {
      {"W1C of 0", sr::IRQ_STATUS, 0, 0xf, false},
      {"W1C of DONE without lane 0", sr::IRQ_STATUS, 0xffffffffu, 0xe, false},
      {"IRQ_ENABLE of 0 without lane 0", sr::IRQ_ENABLE, 0, 0xe, false},
      {"W1C of DONE in lane 0", sr::IRQ_STATUS, sr::IRQ_DONE, 0x1, true},
  };
  env.apb_write_ok(stats_addr(sr::IRQ_ENABLE), sr::IRQ_DONE);
  env.apb_write_ok(stats_addr(sr::CMD), sr::CMD_START);
  wait_window(env, 200);
  for (const Write &write : writes) {
    settle(env);
    env.check(env.top().o_irq, format("%s: o_irq low before the write", write.name));
    auto levels = watch_irq(env);
    const uint64_t at = env.cycle() + 2;
    auto op = place(env, at, true, stats_addr(write.reg), write.data, write.strb);
    auto status = place(env, at + 5, false, stats_addr(sr::IRQ_STATUS));
    auto enable = place(env, at + 10, false, stats_addr(sr::IRQ_ENABLE));
    auto block = place(env, at + 15, false, CRB_IRQ_STATUS);
    settle(env);
    env.run(4);
    env.monitors.clear();
    check_placed(env, op, at);
    check_placed(env, status, at + 5);
    check_placed(env, enable, at + 10);
    check_placed(env, block, at + 15);
    env.check(!op->slverr, format("%s refused", write.name));
    check_irq(env, *levels, at - 1, at + 18, [&](uint64_t t) { return !write.lowers || t < at + 2; }, write.name);
    env.check(status->rdata == (write.lowers ? 0u : sr::IRQ_DONE) && enable->rdata == sr::IRQ_DONE &&
                  bool(block->rdata & CRB_IRQ_BLOCK(4)) != write.lowers,
              format("%s: IRQ_STATUS %08x, IRQ_ENABLE %08x, CRB_IRQ_STATUS %08x", write.name, status->rdata,
                     enable->rdata, block->rdata));
  }
});

// one isolated gain saturation per 40 input samples on carrier 0 of chain 0, the square wave of
// stats_sat_clear_race on every other carrier. Reads of that counter, and clears followed by a read
// in the next access, are placed from 5 clocks before to 3 clocks after the event clock e at the
// ports; x3 counter clears meet two events at their edge; then every saturation counter is read
// against the events since its own last clear.

TestRegistrar stats_counter_edges("stats_counter_edges", 200000, [](Env &env) {
  start_chains(env, {{0.5, 0.0, CARRIERS, 0.0, 0xffff}});
  auto impulse = std::make_shared<std::vector<uint32_t>>(40, 0u);
  (*impulse)[0] = pack(-32768, -32768);
  auto square = std::make_shared<std::vector<uint32_t>>();
  for (int n = 0; n < 8; n++) square->push_back(n < 4 ? pack(-32768, -32768) : pack(32767, 32767));
  for (int c = 0; c < CHAINS; c++)
    for (int k = 0; k < CARRIERS; k++) {
      env.source[c][k].pattern = CarrierSource::Pattern::FILE;
      env.source[c][k].file = c == 0 && k == 0 ? impulse : square;
      env.source[c][k].file_offset = uint64_t(k);
    }

  const std::vector<EventCounter> counters = saturation_counters();
  const size_t target = 0;
  auto log = log_events(env, counters);
  std::vector<uint64_t> cleared(counters.size());
  for (size_t n = 0; n < counters.size(); n++) {
    auto clear = env.apb_queue(true, stats_addr(counters[n].offset), 0);
    settle(env);
    cleared[n] = clear->apply_clock;
  }
  env.run(600);

  // event clocks of the target counter; the impulse repeats every 40 slots of 3 clocks
  std::vector<uint64_t> seen;
  env.monitors.push_back([&] {
    if (counters[target].events(env)) seen.push_back(env.cycle());
  });
  env.run(500);
  env.check(seen.size() >= 3 && seen.back() - seen[seen.size() - 2] == 120 && seen[1] - seen[0] == 120,
            format("the impulse gives %zu gain saturations, not one per 120 clocks", seen.size()));
  auto next_event = [&](uint64_t earliest) {
    uint64_t e = seen.back();
    while (e < earliest) e += 120;
    return e;
  };
  auto isolated = [&](uint64_t e, const char *what) {
    env.check(log->events(target, e, e) == 1 && log->events(target, e - 12, e + 12) == 1,
              format("%s: the event at %llu is not alone", what, ull(e)));
  };

  // a read with apply clock r returns the events of clocks up to r - 2; the first read gives the base
  for (int64_t d = -3; d <= 3; d++) {
    settle(env);
    const uint64_t e = next_event(env.cycle() + 12);
    const uint64_t r = uint64_t(int64_t(e) + d);
    auto base = place(env, r - 5, false, stats_addr(counters[target].offset));
    auto read = place(env, r, false, stats_addr(counters[target].offset));
    settle(env);
    env.run(20);
    check_placed(env, base, r - 5);
    check_placed(env, read, r);
    isolated(e, "read");
    const uint32_t expected = d >= 2 ? 1u : 0u;
    env.check(log->events(target, r - 6, r - 2) == expected, "the port events disagree with the placement");
    env.check(read->rdata - base->rdata == expected,
              format("reads at e %+lld - 5 and e %+lld: %u and %u, expected a difference of %u", (long long)d,
                     (long long)d, base->rdata, read->rdata, expected));
  }

  // a clear with apply clock c keeps the events of clocks c - 1 on, so the read at c + 5 holds
  // the event exactly for c from e - 1 to e + 3
  for (int64_t d = -5; d <= 3; d++) {
    settle(env);
    const uint64_t e = next_event(env.cycle() + 12);
    const uint64_t c = uint64_t(int64_t(e) + d);
    auto clear = place(env, c, true, stats_addr(counters[target].offset), uint32_t(env.rng().next()),
                       uint8_t(env.rng().range(0, 15)));
    auto read = place(env, c + 5, false, stats_addr(counters[target].offset));
    settle(env);
    env.run(20);
    check_placed(env, clear, c);
    check_placed(env, read, c + 5);
    isolated(e, "clear");
    cleared[target] = c;
    const uint32_t expected = d >= -3 && d <= 1 ? 1u : 0u;
    env.check(log->events(target, c - 1, c + 3) == expected, "the port events disagree with the placement");
    env.check(read->rdata == expected, format("clear at e %+lld, read at e %+lld: %u, expected %u", (long long)d,
                                              (long long)(d + 5), read->rdata, expected));
  }

  // x3 saturations of a square-wave carrier: clears aimed at clocks c whose clock c - 1 brings two
  // events, the most one clock can add
  const size_t interp = size_t(std::find_if(counters.begin(), counters.end(), [](const EventCounter &counter) {
                                 return counter.offset == sr::sat_interp(0, 1 % CARRIERS);
                               }) - counters.begin());
  std::vector<uint64_t> doubles;
  env.monitors.push_back([&] {
    if (counters[interp].events(env) == 2) doubles.push_back(env.cycle());
  });
  env.run(200);
  int met = 0;
  for (int attempt = 0; attempt < 40 && met < 4; attempt++) {
    settle(env);
    env.check(doubles.size() >= 2, "the square wave gives no two x3 saturations in one clock");
    uint64_t c = doubles.back() + 1;
    while (c < env.cycle() + 2 + uint64_t(attempt % 3)) c += 24;
    auto clear = place(env, c, true, stats_addr(counters[interp].offset), uint32_t(env.rng().next()),
                       uint8_t(env.rng().range(0, 15)));
    auto read = place(env, c + 5, false, stats_addr(counters[interp].offset));
    settle(env);
    check_placed(env, clear, c);
    check_placed(env, read, c + 5);
    cleared[interp] = c;
    const uint64_t expected = log->events(interp, c - 1, c + 3);
    env.check(read->rdata == expected, format("x3 counter cleared at %llu with %llu events in the clock before: read "
                                              "%u at the next access, the ports give %llu",
                                              ull(c), ull(log->events(interp, c - 1, c - 1)), read->rdata,
                                              ull(expected)));
    met += log->events(interp, c - 1, c - 1) == 2;
  }
  std::printf("stats_counter_edges: %d x3 counter clears met two events at their edge\n", met);
  env.check(met >= 4, format("only %d clears met two events at their edge", met));

  // the clears of the target left every other counter alone
  std::vector<std::shared_ptr<ApbOp>> reads;
  for (const EventCounter &counter : counters) reads.push_back(env.apb_queue(false, stats_addr(counter.offset)));
  settle(env);
  env.monitors.clear();
  int busy = 0;
  for (size_t n = 0; n < counters.size(); n++) {
    const uint64_t expected = log->events(n, cleared[n] - 1, reads[n]->apply_clock - 2);
    env.check(reads[n]->rdata == expected, format("counter 0xC%03x read %u, the ports give %llu since its clear",
                                                  counters[n].offset, reads[n]->rdata, ull(expected)));
    busy += expected > 0;
  }
  std::printf("stats_counter_edges: %d of %zu saturation counters hold events\n", busy, counters.size());
  env.check(busy > int(counters.size()) / 2, "too few counters hold events");
});

}  // namespace tb
