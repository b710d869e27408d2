#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>

#include "crb_dfe_regs.h"
#include "crb_model_stats.h"
#include "tb_env.h"

namespace tb {

namespace {

namespace sr = crb::stats_reg;
namespace pr = crb::prot_reg;

constexpr uint64_t SYMBOL = 1200;
constexpr uint32_t FULL_SCALE_POWER = 0xffffffffu;

uint16_t stats_addr(uint16_t offset) { return uint16_t(CRB_EXT_STATS_BASE + offset); }
uint16_t prot_addr(uint16_t offset) { return uint16_t(CRB_EXT_PROTECT_BASE + offset); }
uint16_t chain_addr(int c, uint32_t offset) { return uint16_t(CRB_CHAIN_BASE(c) + offset); }
uint32_t lut_word_addr(int c, int b, int entry) { return CRB_MEM_LUT_BRANCH(c, b) + 4u * uint32_t(entry); }
uint32_t pulse_word_addr(int c, int s, int tap) { return CRB_MEM_PULSE_STAGE(c, s) + 4u * uint32_t(tap); }

uint32_t freq_word(double mhz) { return uint32_t(int64_t(std::llround(mhz / 737.28 * 4294967296.0))); }

uint32_t pack(int i, int q) { return (uint32_t(uint16_t(q)) << 16) | uint16_t(i); }

// OFDM stimulus

void fft(std::vector<std::complex<double>> &a, bool inverse) {
  const size_t n = a.size();
  for (size_t i = 1, j = 0; i < n; i++) {
    size_t bit = n >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) std::swap(a[i], a[j]);
  }
  for (size_t len = 2; len <= n; len <<= 1) {
    const double angle = 2.0 * M_PI / double(len) * (inverse ? 1.0 : -1.0);
    const std::complex<double> step(std::cos(angle), std::sin(angle));
    for (size_t i = 0; i < n; i += len) {
      std::complex<double> w(1.0, 0.0);
      for (size_t k = 0; k < len / 2; k++) {
        const std::complex<double> u = a[i + k];
        const std::complex<double> v = a[i + k + len / 2] * w;
        a[i + k] = u + v;
        a[i + k + len / 2] = u - v;
        w *= step;
      }
    }
  }
}

// NR 256QAM carrier at 122.88 Msps with the symbol layout of gen_carriers.py (3,276 subcarriers,
// 4,096-point symbols, cyclic prefix 352 then 288), without its channel filter
std::vector<std::complex<double>> ofdm_samples(uint64_t seed, int symbols) {
  Rng rng(seed);
  std::vector<std::complex<double>> out;
  for (int n = 0; n < symbols; n++) {
    std::vector<std::complex<double>> bins(4096);
    for (int k = -1638; k < 1638; k++) {
      const double i = 2 * rng.range(0, 15) - 15;
      const double q = 2 * rng.range(0, 15) - 15;
      bins[size_t((k + 4096) % 4096)] = std::complex<double>(i, q) / std::sqrt(170.0);
    }
    fft(bins, true);
    const size_t cp = n % 14 == 0 ? 352 : 288;
    out.insert(out.end(), bins.end() - long(cp), bins.end());
    out.insert(out.end(), bins.begin(), bins.end());
  }
  return out;
}

std::shared_ptr<std::vector<uint32_t>> quantize(const std::vector<std::complex<double>> &x, double rms_dbfs) {
  double power = 0.0;
  for (const auto &v : x) power += std::norm(v);
  const double gain = std::pow(10.0, rms_dbfs / 20.0) * 32768.0 / std::sqrt(power / double(x.size()));
  auto words = std::make_shared<std::vector<uint32_t>>();
  for (const auto &v : x) {
    const long i = std::max(-32768L, std::min(32767L, std::lround(v.real() * gain)));
    const long q = std::max(-32768L, std::min(32767L, std::lround(v.imag() * gain)));
    words->push_back(pack(int(i), int(q)));
  }
  return words;
}

std::shared_ptr<const std::vector<uint32_t>> ofdm_stream(uint64_t seed, int symbols, double rms_dbfs) {
  return quantize(ofdm_samples(seed, symbols), rms_dbfs);
}

// carriers and plans

double carrier_mhz(int k) { return CARRIERS == 1 ? 0.0 : -50.0 * (CARRIERS - 1) + 100.0 * k; }

void start_strobes(Env &env) {
  env.timing.strobe_on = true;
  env.timing.first = env.since_reset() + 30;
  env.timing.period = SYMBOL;
}

void arm(Env &env, int c, const std::vector<uint16_t> &gains) {
  for (int k = 0; k < CARRIERS; k++) {
    const bool enable = k < int(gains.size()) && gains[size_t(k)] != 0;
    const uint16_t gain = enable ? gains[size_t(k)] : 0x4000;
    env.apb_write_ok(chain_addr(c, CRB_CH_CAR_FREQ(k)), freq_word(carrier_mhz(k)));
    env.apb_write_ok(chain_addr(c, CRB_CH_CAR_PHASE(k)), uint32_t(env.rng().next()));
    env.apb_write_ok(chain_addr(c, CRB_CH_CAR_CTRL(k)),
                     (uint32_t(gain) << CRB_CAR_CTRL_GAIN_SHIFT) | (enable ? CRB_CAR_CTRL_ENABLE : 0u));
  }
  env.apb_write_ok(chain_addr(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
}

void wait_plan(Env &env, int c) {
  env.wait_until([&] { return !chain_status_has(env, c, CRB_CH_STATUS_PLAN_LOCK); }, 4 * SYMBOL,
                 format("plan of chain %d", c));
}

// OFDM on every carrier of every chain at rms_dbfs per carrier, unity gain, plans taken
void ofdm_traffic(Env &env, double rms_dbfs, int symbols = 4) {
  env.reset();
  start_strobes(env);
  for (int c = 0; c < CHAINS; c++)
    for (int k = 0; k < CARRIERS; k++) {
      CarrierSource &src = env.source[c][k];
      src.pattern = CarrierSource::Pattern::FILE;
      src.file = ofdm_stream(uint64_t(1000 + 16 * c + k), symbols, rms_dbfs);
      src.file_offset = uint64_t(c) * 3001u;
    }
  for (int c = 0; c < CHAINS; c++) arm(env, c, std::vector<uint16_t>(size_t(CARRIERS), 0x4000));
  for (int c = 0; c < CHAINS; c++) wait_plan(env, c);
}

// memories

// a table of gain(r) over r = (i + 0.5) / 256, Q2.14
std::vector<uint32_t> lut(const std::function<std::complex<double>(double)> &gain) {
  std::vector<uint32_t> words(256);
  for (int i = 0; i < 256; i++) {
    const std::complex<double> g = gain((i + 0.5) / 256.0) * 16384.0;
    const long gi = std::max(-32768L, std::min(32767L, std::lround(g.real())));
    const long gq = std::max(-32768L, std::min(32767L, std::lround(g.imag())));
    words[size_t(i)] = pack(int(gi), int(gq));
  }
  return words;
}

// both pulse banks of every chain, each taken by a plan
void load_pulses(Env &env, double scale) {
  for (int round = 0; round < 2; round++) {
    for (int c = 0; c < CHAINS; c++) {
      env.wait_until([&] { return !chain_status_has(env, c, CRB_CH_STATUS_PLAN_LOCK | CRB_CH_STATUS_PULSE_DRAIN); },
                     4 * SYMBOL, format("pulse banks of chain %d", c));
      for (int s = 0; s < STAGES; s++) axi_write_ok(env, pulse_word_addr(c, s, 0), sinc_pulse_taps(scale));
      arm(env, c, std::vector<uint16_t>(size_t(CARRIERS), 0x4000));
    }
    for (int c = 0; c < CHAINS; c++) wait_plan(env, c);
  }
}

void cfr_thresholds(Env &env, int c, uint16_t base) {
  for (int s = 0; s < STAGES; s++) {
    env.apb_write_ok(chain_addr(c, CRB_CH_CFR_CTRL(s)), uint32_t(4 + 4 * s));
    env.apb_write_ok(chain_addr(c, CRB_CH_CFR_THRESH(s)), uint32_t(base + 0x200 * s));
  }
  arm(env, c, std::vector<uint16_t>(size_t(CARRIERS), 0x4000));
  wait_plan(env, c);
}

// statistics window

void wait_window(Env &env, uint64_t timeout, uint64_t poll = 400) {
  const uint64_t limit = env.cycle() + timeout;
  while (env.apb_read(stats_addr(sr::STATUS)) & sr::STATUS_BUSY) {
    if (env.cycle() > limit) env.fail("statistics window did not end");
    env.run(poll);
  }
}

void start_window(Env &env, int c, int tap, uint32_t length, bool dl_only = false) {
  env.apb_write_ok(stats_addr(sr::CTRL), uint32_t(c) | uint32_t(tap) << sr::CTRL_TAP_SHIFT |
                                             (dl_only ? sr::CTRL_DL_ONLY : 0u));
  env.apb_write_ok(stats_addr(sr::LENGTH), length);
  env.apb_write_ok(stats_addr(sr::CMD), sr::CMD_START);
}

// rules that hold for any stream, checked on the values the RTL returned
void check_window(Env &env, const StatsResults &r, uint32_t length, const uint32_t *thresh, const std::string &what) {
  env.check(r.samples == 2 * length, format("%s: SAMPLES %u for LENGTH %u", what.c_str(), r.samples, length));
  env.check(r.power <= uint64_t(r.samples) * r.peak,
            format("%s: POWER %llu above SAMPLES x PEAK", what.c_str(), (unsigned long long)r.power));
  for (int j = 0; j < sr::THRESHOLDS; j++) {
    env.check(r.ccdf[j] <= r.samples, format("%s: CCDF(%d) %u above SAMPLES", what.c_str(), j, r.ccdf[j]));
    env.check((r.ccdf[j] > 0) == (r.peak >= thresh[j]),
              format("%s: CCDF(%d) %u with PEAK %u and threshold %u", what.c_str(), j, r.ccdf[j], r.peak, thresh[j]));
    if (thresh[j] == 0) env.check(r.ccdf[j] == r.samples, format("%s: CCDF at threshold 0", what.c_str()));
    if (j > 0 && thresh[j] >= thresh[j - 1])
      env.check(r.ccdf[j] <= r.ccdf[j - 1], format("%s: CCDF(%d) above CCDF(%d)", what.c_str(), j, j - 1));
  }
}

void clear_done(Env &env) { env.apb_write_ok(stats_addr(sr::IRQ_STATUS), sr::IRQ_DONE); }

void settle(Env &env) {
  env.wait_until([&] { return env.apb_idle(); }, 2000, "the APB manager to drain");
}

}  // namespace

// register map: reset values, unmapped offsets, refused values, strobes and access types

TestRegistrar stats_regs("stats_regs", 200000, [](Env &env) {
  env.reset();
  env.run(4);
  const auto stats_list = env.model().stats().register_list();
  const auto prot_list = env.model().protect().register_list();
  for (const auto &reg : stats_list) {
    const uint32_t value = env.apb_read(stats_addr(reg.first));
    env.check(value == reg.second, format("0xC%03x reset value %08x seen %08x", reg.first, reg.second, value));
  }
  for (const auto &reg : prot_list) {
    const uint32_t value = env.apb_read(prot_addr(reg.first));
    env.check(value == reg.second, format("0xD%03x reset value %08x seen %08x", reg.first, reg.second, value));
  }

  // holes, and chains, stages and carriers beyond the build
  std::vector<uint16_t> stats_holes = {0x018, 0x01c, 0x030, 0x03c, 0x0c0, 0x0fc, 0x10c, 0x1fc, 0x20c, 0x300, 0xffc};
  for (int c = 0; c < 4; c++)
    for (int s = 0; s < 4; s++)
      if (c >= CHAINS || s >= STAGES) stats_holes.push_back(sr::peak_alloc(c, s));
  for (int c = 0; c < 4; c++)
    for (int k = 0; k < 4; k++)
      if (c >= CHAINS || k >= CARRIERS) stats_holes.push_back(sr::sat_interp(c, k));
  std::vector<uint16_t> prot_holes = {0x008, 0x00c, 0x03c, 0x058, 0x05c, 0x0c0, 0x100, 0xffc};
  for (int c = CHAINS; c < 4; c++) {
    prot_holes.push_back(pr::ch_ctrl(c));
    prot_holes.push_back(pr::ch_in_power(c));
  }
  int refused = 0;
  for (uint16_t offset : stats_holes) {
    bool err = false;
    env.apb_read(stats_addr(offset), &err);
    refused += err;
    env.check(err, format("read of unmapped 0xC%03x answered without pslverr", offset));
    env.check(env.apb_write(stats_addr(offset), 0xffffffffu), format("write to unmapped 0xC%03x accepted", offset));
  }
  for (uint16_t offset : prot_holes) {
    bool err = false;
    env.apb_read(prot_addr(offset), &err);
    refused += err;
    env.check(err, format("read of unmapped 0xD%03x answered without pslverr", offset));
    env.check(env.apb_write(prot_addr(offset), 0xffffffffu), format("write to unmapped 0xD%03x accepted", offset));
  }
  for (uint16_t addr : {0xc001, 0xc006, 0xd002, 0xd043}) {
    bool err = false;
    env.apb_read(addr, &err);
    env.check(err, format("misaligned read %04x answered without pslverr", addr));
  }

  // refused field values, whole words and through byte lanes
  for (uint32_t chain = CHAINS; chain < 4; chain++)
    env.check(env.apb_write(stats_addr(sr::CTRL), chain), format("CHAIN %u accepted", chain));
  env.check(env.apb_write(stats_addr(sr::CTRL), 3u << sr::CTRL_TAP_SHIFT), "TAP 3 accepted");
  env.check(env.apb_write(stats_addr(sr::LENGTH), 0), "LENGTH 0 accepted");
  env.check(env.apb_write(stats_addr(sr::LENGTH), 0x80000000u), "LENGTH 2^31 accepted");
  env.check(env.apb_write(stats_addr(sr::LENGTH), 0x80000000u, 0x8), "LENGTH 2^31 through lane 3 accepted");
  env.check(env.apb_write(stats_addr(sr::LENGTH), 0, 0x2), "LENGTH 0 through lane 1 accepted");
  env.apb_write_ok(stats_addr(sr::LENGTH), sr::LENGTH_MAX);
  env.apb_write_ok(stats_addr(sr::LENGTH), 1);
  for (int c = 0; c < CHAINS; c++) {
    for (uint32_t log2 : {0u, 5u, 13u, 15u})
      env.check(env.apb_write(prot_addr(pr::ch_ctrl(c)), log2 << pr::CTRL_WINDOW_SHIFT),
                format("WINDOW_LOG2 %u accepted", log2));
    env.check(env.apb_write(prot_addr(pr::ch_ctrl(c)), 0x0d00u, 0x2), "WINDOW_LOG2 13 through lane 1 accepted");
    env.check(!env.apb_write(prot_addr(pr::ch_ctrl(c)), 0xffffffffu, 0x1), "CTRL lane 0 write refused");
    env.apb_read(prot_addr(pr::ch_ctrl(c)));
  }
  env.check(!env.apb_write(stats_addr(sr::CMD), 0x3, 0x2), "CMD without lane 0 answered pslverr");

  // random values and strobes on every writable register, read back; no START and no enable
  for (int pass = 0; pass < 3; pass++) {
    for (const auto &reg : stats_list) {
      if (reg.first == sr::CMD) continue;
      uint32_t value = uint32_t(env.rng().next());
      if (reg.first == sr::CTRL) value &= ~0x33u;
      if (reg.first == sr::LENGTH) value &= sr::LENGTH_MAX;
      env.apb_write(stats_addr(reg.first), value, uint8_t(env.rng().range(0, 15)));
      env.apb_read(stats_addr(reg.first));
    }
    for (const auto &reg : prot_list) {
      uint32_t value = uint32_t(env.rng().next());
      if ((reg.first & 0x1f) == 0 && reg.first >= pr::ch_ctrl(0))
        value = (value & ~0xf03u) | uint32_t(env.rng().range(6, 12)) << pr::CTRL_WINDOW_SHIFT;
      env.apb_write(prot_addr(reg.first), value, uint8_t(env.rng().range(0, 15)));
      env.apb_read(prot_addr(reg.first));
    }
  }

  // the block interrupt bits of the register file
  env.apb_read(CRB_IRQ_STATUS);
  env.apb_write_ok(CRB_IRQ_ENABLE, CRB_IRQ_BLOCK(4) | CRB_IRQ_BLOCK(5));
  env.apb_read(CRB_IRQ_ENABLE);
  for (const auto &reg : stats_list) env.apb_read(stats_addr(reg.first));
  for (const auto &reg : prot_list) env.apb_read(prot_addr(reg.first));
  env.check(refused >= 20, "too few unmapped offsets were tried");
});

// CCDF, power and peak of OFDM traffic at every tap of every chain, CFR and DPD active

TestRegistrar stats_ccdf("stats_ccdf", 1500000, [](Env &env) {
  ofdm_traffic(env, -13.0);
  load_pulses(env, 0.5);
  const auto gain = [](double r) { return std::polar(1.0 - 0.3 * r * r, 0.2 * r); };
  const auto memory = [](double r) { return std::complex<double>(0.03 * r, -0.02); };
  for (int c = 0; c < CHAINS; c++) {
    load_luts(env, c, {lut(gain), lut(memory)}, {0x00, 0x11, 0x72});
    env.apb_write_ok(chain_addr(c, CRB_CH_CTRL), 0);
    cfr_thresholds(env, c, 0x3000);
  }

  // thresholds from 0 to full scale, spread around the mean power of about 2^26.7
  uint32_t thresh[sr::THRESHOLDS];
  for (int j = 0; j < sr::THRESHOLDS; j++) thresh[j] = uint32_t(std::lround(std::exp2(21.0 + 0.6 * j)));
  thresh[0] = 0;
  thresh[sr::THRESHOLDS - 1] = FULL_SCALE_POWER;
  for (int j = 0; j < sr::THRESHOLDS; j++) env.apb_write_ok(stats_addr(sr::thresh(j)), thresh[j]);

  for (int c = 0; c < CHAINS; c++) {
    for (int tap = 0; tap < 3; tap++) {
      const uint32_t length = tap == 1 ? 6000 : 4096;
      start_window(env, c, tap, length);
      wait_window(env, 20000);
      const StatsResults r = read_stats_results(env);
      check_window(env, r, length, thresh, format("chain %d tap %d", c, tap));
      env.check(r.ccdf[sr::THRESHOLDS - 1] == 0, "samples at full-scale power");
      env.check(r.ccdf[0] == r.samples && r.ccdf[7] > 0 && r.ccdf[7] < r.samples,
                format("chain %d tap %d: CCDF does not span the thresholds", c, tap));
      env.apb_read(stats_addr(sr::IRQ_STATUS));
      clear_done(env);
    }
  }
  // DL_ONLY under a TDD pattern
  env.timing.dl_always = false;
  env.timing.dl_period = 3000;
  env.timing.dl_high = 1900;
  for (int c = 0; c < CHAINS; c++) {
    start_window(env, c, 2, 5000, true);
    wait_window(env, 40000);
    check_window(env, read_stats_results(env), 5000, thresh, format("chain %d DL_ONLY", c));
  }
  clear_done(env);
});

// window boundaries: smallest and largest length, restart and abort, commands and reads at every
// clock around the results load

TestRegistrar stats_window("stats_window", 1000000, [](Env &env) {
  ofdm_traffic(env, -15.0);
  uint32_t thresh[sr::THRESHOLDS];
  for (int j = 0; j < sr::THRESHOLDS; j++) {
    thresh[j] = j == 0 ? 0u : uint32_t(1u << (16 + j));
    env.apb_write_ok(stats_addr(sr::thresh(j)), thresh[j]);
  }
  env.apb_write_ok(stats_addr(sr::IRQ_ENABLE), sr::IRQ_DONE);
  env.apb_write_ok(CRB_IRQ_ENABLE, CRB_IRQ_BLOCK(4));

  // the smallest window
  start_window(env, 0, 0, 1);
  wait_window(env, 200, 1);
  check_window(env, read_stats_results(env), 1, thresh, "LENGTH 1");
  env.check(env.top().o_irq, "o_irq low after a window with DONE enabled");
  clear_done(env);

  // the largest never ends here, reads during it return the last window
  start_window(env, CHAINS - 1, 2, sr::LENGTH_MAX);
  for (int n = 0; n < 5; n++) {
    env.run(600);
    env.check(env.apb_read(stats_addr(sr::STATUS)) == sr::STATUS_BUSY, "not busy in the longest window");
    env.check(read_stats_results(env).samples == 2, "results changed during a window");
  }

  // settings written during a window wait for the next START, which restarts
  env.apb_write_ok(stats_addr(sr::LENGTH), 16);
  env.apb_write_ok(stats_addr(sr::CTRL), 1 % CHAINS);
  env.apb_write_ok(stats_addr(sr::thresh(3)), 0);
  thresh[3] = 0;
  env.apb_write_ok(stats_addr(sr::CMD), sr::CMD_START | sr::CMD_ABORT);
  wait_window(env, 400, 1);
  check_window(env, read_stats_results(env), 16, thresh, "restarted window");
  clear_done(env);

  // abort while busy: no load, no DONE
  start_window(env, 0, 1, 2000);
  env.run(700);
  env.apb_write_ok(stats_addr(sr::CMD), sr::CMD_ABORT);
  env.check(env.apb_read(stats_addr(sr::STATUS)) == 0, "busy after ABORT");
  env.check(env.apb_read(stats_addr(sr::IRQ_STATUS)) == 0, "DONE after ABORT");
  env.check(read_stats_results(env).samples == 32, "results loaded by an aborted window");
  env.apb_write_ok(stats_addr(sr::CMD), sr::CMD_ABORT);
  env.apb_write_ok(stats_addr(sr::CMD), 0);

  // a second command or a read of POWER_LO at every clock from t_e - 3 to t_e + 11; the stream is
  // valid in every clock, so t_e = a + LENGTH
  const uint32_t length = 8;
  env.apb_write_ok(stats_addr(sr::LENGTH), length);
  env.apb_write_ok(stats_addr(sr::CTRL), 0);
  std::set<int64_t> command_offsets, read_offsets;
  for (int kind = 0; kind < 3; kind++) {
    for (int delay = 0; delay < 18; delay++) {
      auto start = env.apb_queue(true, stats_addr(sr::CMD), sr::CMD_START);
      env.run(uint64_t(delay));
      std::shared_ptr<ApbOp> second;
      if (kind == 0) second = env.apb_queue(true, stats_addr(sr::CMD), sr::CMD_START);
      if (kind == 1) second = env.apb_queue(true, stats_addr(sr::CMD), sr::CMD_ABORT);
      if (kind == 2) second = env.apb_queue(false, stats_addr(sr::POWER_LO));
      settle(env);
      const int64_t offset = int64_t(second->apply_clock) - int64_t(start->apply_clock) - int64_t(length);
      (kind == 2 ? read_offsets : command_offsets).insert(offset);
      wait_window(env, 400, 1);
      env.apb_read(stats_addr(sr::IRQ_STATUS));
      env.apb_read(stats_addr(sr::SAMPLES));
      clear_done(env);
      env.apb_read(stats_addr(sr::IRQ_STATUS));
    }
  }
  for (int64_t offset = 3; offset <= 8; offset++) {
    env.check(command_offsets.count(offset) == 1, format("no command at t_e + %lld", (long long)offset));
    env.check(read_offsets.count(offset) == 1, format("no read at t_e + %lld", (long long)offset));
  }

  // DONE cleared at every clock around the load; a clear at the load edge t_e + 5 is lost
  std::set<int64_t> clear_offsets;
  for (int delay = 0; delay < 16; delay++) {
    auto start = env.apb_queue(true, stats_addr(sr::CMD), sr::CMD_START);
    env.run(uint64_t(delay));
    auto clear = env.apb_queue(true, stats_addr(sr::IRQ_STATUS), sr::IRQ_DONE);
    settle(env);
    const int64_t offset = int64_t(clear->apply_clock) - int64_t(start->apply_clock) - int64_t(length);
    clear_offsets.insert(offset);
    wait_window(env, 400, 1);
    const bool done = env.apb_read(stats_addr(sr::IRQ_STATUS)) & sr::IRQ_DONE;
    env.check(done == (offset <= 5), format("DONE %d after its clear at t_e + %lld", done, (long long)offset));
    clear_done(env);
  }
  for (int64_t offset = 4; offset <= 6; offset++)
    env.check(clear_offsets.count(offset) == 1, format("no clear of DONE at t_e + %lld", (long long)offset));
});

// peak counters with CFR active and clusters that exceed the generators

TestRegistrar stats_peaks("stats_peaks", 1500000, [](Env &env) {
  ofdm_traffic(env, -13.0);
  load_pulses(env, 0.5);
  for (int c = 0; c < CHAINS; c++) cfr_thresholds(env, c, uint16_t(0x4000 + 0x200 * c));

  // reads and clears at random points of the stream
  for (int round = 0; round < 12; round++) {
    env.run(uint64_t(env.rng().range(200, 2500)));
    const int c = env.rng().range(0, CHAINS - 1);
    const int s = env.rng().range(0, STAGES - 1);
    const uint16_t which[3] = {sr::peak_det(c, s), sr::peak_alloc(c, s), sr::peak_drop(c, s)};
    env.apb_write_ok(stats_addr(which[env.rng().range(0, 2)]), uint32_t(env.rng().next()));
    for (int n = 0; n < 3; n++) env.apb_read(stats_addr(which[n]));
  }

  // quiet chains, every counter cleared, one burst of traffic, quiet again
  auto quiet = [&](bool on) {
    for (int c = 0; c < CHAINS; c++) arm(env, c, std::vector<uint16_t>(size_t(CARRIERS), on ? 0x4000 : 0));
    for (int c = 0; c < CHAINS; c++) wait_plan(env, c);
    env.run(1500);
  };
  quiet(false);
  for (int c = 0; c < CHAINS; c++)
    for (int s = 0; s < STAGES; s++) {
      env.apb_write_ok(stats_addr(sr::peak_det(c, s)), 0);
      env.apb_write_ok(stats_addr(sr::peak_alloc(c, s)), 0);
      env.apb_write_ok(stats_addr(sr::peak_drop(c, s)), 0);
      env.apb_write_ok(chain_addr(c, CRB_CH_CNT_PEAK_DET(s)), 0);
      env.apb_write_ok(chain_addr(c, CRB_CH_CNT_PEAK_DROP(s)), 0);
    }
  quiet(true);
  env.run(20000);
  quiet(false);

  uint32_t dropped = 0;
  for (int c = 0; c < CHAINS; c++) {
    for (int s = 0; s < STAGES; s++) {
      const uint32_t det = env.apb_read(stats_addr(sr::peak_det(c, s)));
      const uint32_t alloc = env.apb_read(stats_addr(sr::peak_alloc(c, s)));
      const uint32_t drop = env.apb_read(stats_addr(sr::peak_drop(c, s)));
      const uint32_t chain_det = env.apb_read(chain_addr(c, CRB_CH_CNT_PEAK_DET(s)));
      const uint32_t chain_drop = env.apb_read(chain_addr(c, CRB_CH_CNT_PEAK_DROP(s)));
      env.check(alloc + drop == det, format("chain %d stage %d: %u allocated + %u dropped != %u detected", c, s, alloc,
                                            drop, det));
      env.check(det == chain_det && drop == chain_drop,
                format("chain %d stage %d: %u/%u detected/dropped, chain registers %u/%u", c, s, det, drop, chain_det,
                       chain_drop));
      if (s == 0) env.check(det > 100, format("chain %d stage 0 detected only %u peaks", c, det));
      dropped += drop;
    }
  }
  env.check(dropped > 0, "no cluster exceeded the generators");
});

// upconverter saturation: a carrier at full scale with gain 1.5 against clean OFDM carriers

TestRegistrar stats_duc_sat("stats_duc_sat", 1000000, [](Env &env) {
  ofdm_traffic(env, -15.0);
  env.source[0][0].pattern = CarrierSource::Pattern::RANDOM;
  env.source[0][0].amplitude = 1.0;
  std::vector<uint16_t> gains(size_t(CARRIERS), 0x4000);
  gains[0] = 0x6000;
  arm(env, 0, gains);
  wait_plan(env, 0);

  for (int round = 0; round < 8; round++) {
    env.run(uint64_t(env.rng().range(300, 3000)));
    const int k = env.rng().range(0, CARRIERS - 1);
    const uint16_t which[3] = {sr::sat_gain(0, k), sr::sat_halfband(0, k), sr::sat_interp(0, k)};
    env.apb_write_ok(stats_addr(which[env.rng().range(0, 2)]), 0);
    for (int n = 0; n < 3; n++) env.apb_read(stats_addr(which[n]));
  }

  // a chain reset drops the events of the slots it meets
  env.apb_write_ok(CRB_CTRL, CRB_CTRL_CHAIN_RESET(0));
  env.run(uint64_t(env.rng().range(5, 40)));
  env.apb_write_ok(CRB_CTRL, 0);
  env.run(3000);

  for (int c = 0; c < CHAINS; c++) {
    for (int k = 0; k < CARRIERS; k++) {
      const uint32_t gain = env.apb_read(stats_addr(sr::sat_gain(c, k)));
      const uint32_t halfband = env.apb_read(stats_addr(sr::sat_halfband(c, k)));
      const uint32_t interp = env.apb_read(stats_addr(sr::sat_interp(c, k)));
      if (c == 0 && k == 0)
        env.check(gain > 100 && halfband > 10 && interp > 10,
                  format("driven carrier counted %u/%u/%u gain/half-band/x3 saturations", gain, halfband, interp));
      else
        env.check(gain == 0 && halfband == 0 && interp == 0,
                  format("clean carrier %d of chain %d counted %u/%u/%u saturations", k, c, gain, halfband, interp));
    }
  }
});

// power trip in mid-traffic: ramp down, alarm and interrupt, clears at every window phase, ramp up

TestRegistrar prot_power("prot_power", 1000000, [](Env &env) {
  ofdm_traffic(env, -15.0);
  for (int c = 0; c < CHAINS; c++) env.apb_write_ok(chain_addr(c, CRB_CH_OC_RAMP), 6);
  for (int c = 0; c < CHAINS; c++) env.apb_write_ok(prot_addr(pr::ch_ctrl(c)), 12u << pr::CTRL_WINDOW_SHIFT);
  env.run(6000);
  const uint32_t mean_out = env.apb_read(prot_addr(pr::ch_out_power(0)));
  const uint32_t mean_in = env.apb_read(prot_addr(pr::ch_in_power(0)));
  env.check(mean_out > (1u << 24) && mean_in > (1u << 24), format("mean powers %u and %u too low", mean_out, mean_in));
  env.check(std::abs(double(mean_out) - double(mean_in)) < 0.1 * mean_out,
            format("bypassed DPD: output power %u, delayed input power %u", mean_out, mean_in));

  // trip chain 0 only
  env.apb_write_ok(prot_addr(pr::IRQ_ENABLE), pr::alarm_power(0));
  env.apb_write_ok(CRB_IRQ_ENABLE, CRB_IRQ_BLOCK(5));
  env.apb_write_ok(prot_addr(pr::ch_power_limit(0)), mean_out / 2);
  env.run(uint64_t(env.rng().range(0, 300)));
  env.apb_write_ok(prot_addr(pr::ch_ctrl(0)), pr::CTRL_POWER_EN | 8u << pr::CTRL_WINDOW_SHIFT);
  env.wait_until([&] { return env.model().protect().trip(0); }, 400, "the power trip");
  env.run(400);
  env.check(env.top().o_irq, "o_irq low with the power alarm enabled");
  env.check(env.top().o_dac_tdata[0] == 0, "chain 0 not silent after the trip");
  if (CHAINS > 1) env.check(env.top().o_dac_tdata[1] != 0, "chain 1 silent");
  env.apb_read(prot_addr(pr::ALARM));
  env.apb_read(CRB_IRQ_STATUS);

  // a 64-sample window; with the limit far under the mean every window trips, so a clear at t_e + 5
  // is lost and every other clear lowers the alarm until the next window
  env.apb_write_ok(prot_addr(pr::ch_power_limit(0)), mean_out / 16);
  const auto ctrl = env.apb_queue(true, prot_addr(pr::ch_ctrl(0)), pr::CTRL_POWER_EN | 6u << pr::CTRL_WINDOW_SHIFT);
  settle(env);
  const uint64_t restart = ctrl->apply_clock;
  env.run(40);
  uint64_t low_clocks = 0;
  env.monitors.push_back([&] { low_clocks += !env.model().protect().trip(0); });
  std::set<uint64_t> phases;
  for (uint64_t target = 0; target < 36; target++) {
    while ((env.cycle() + 2 - restart) % 32 != target % 32) env.tick();
    const uint64_t low_before = low_clocks;
    auto clear = env.apb_queue(true, prot_addr(pr::ALARM), pr::alarm_power(0));
    settle(env);
    env.wait_until([&] { return env.model().protect().trip(0); }, 100, "the next power trip");
    const uint64_t phase = (clear->apply_clock - restart) % 32;
    phases.insert(phase);
    env.check((low_clocks == low_before) == (phase == 5),
              format("alarm low for %llu clocks after a clear at window phase %llu",
                     (unsigned long long)(low_clocks - low_before), (unsigned long long)phase));
  }
  env.monitors.clear();
  for (uint64_t phase = 0; phase < 32; phase++)
    env.check(phases.count(phase) == 1, format("no alarm clear at window phase %llu", (unsigned long long)phase));

  // software takes the chain back: check off, alarm cleared, gate ramps up
  env.apb_write_ok(prot_addr(pr::ch_ctrl(0)), 12u << pr::CTRL_WINDOW_SHIFT);
  env.apb_write_ok(prot_addr(pr::ALARM), 0xffffffffu);
  env.check(!env.model().protect().trip(0), "alarm still set after the clear");
  env.run(600);
  env.check(!env.top().o_irq, "o_irq high after the clear");
  env.check(env.top().o_dac_tdata[0] != 0, "chain 0 silent after the clear");
  env.run(3000);
  env.apb_read(prot_addr(pr::ALARM));
  env.apb_read(prot_addr(pr::ch_out_power(0)));
});

// ratio trip: a high-gain table loaded through the memory port puts the actuator in bypass

TestRegistrar prot_ratio("prot_ratio", 1000000, [](Env &env) {
  ofdm_traffic(env, -19.0);
  const auto high = [](double) { return std::complex<double>(1.99, 0.0); };
  const auto none = [](double) { return std::complex<double>(0.0, 0.0); };
  load_luts(env, 0, {lut(high), lut(none)}, {0});
  env.apb_write_ok(chain_addr(0, CRB_CH_CTRL), 0);
  env.run(2000);

  env.apb_write_ok(prot_addr(pr::IRQ_ENABLE), pr::alarm_ratio(0));
  env.apb_write_ok(CRB_IRQ_ENABLE, CRB_IRQ_BLOCK(5));
  env.apb_write_ok(prot_addr(pr::ch_ratio_limit(0)), 2 * pr::RATIO_UNITY);
  env.apb_write_ok(prot_addr(pr::ch_floor(0)), 1u << 20);
  for (int c = 0; c < CHAINS; c++)
    env.apb_write_ok(prot_addr(pr::ch_ctrl(c)), pr::CTRL_RATIO_EN | 7u << pr::CTRL_WINDOW_SHIFT);
  env.wait_until([&] { return env.model().protect().bypass(0); }, 400, "the ratio trip");
  const uint32_t out = env.apb_read(prot_addr(pr::ch_out_power(0)));
  const uint32_t in = env.apb_read(prot_addr(pr::ch_in_power(0)));
  env.check(out > 3 * uint64_t(in) && in > (1u << 20), format("tripped window: output %u, input %u", out, in));
  env.check(env.top().o_irq, "o_irq low with the ratio alarm enabled");

  // in bypass the gain is one and nothing trips, the alarm holds the bypass
  env.run(2000);
  const uint32_t out_bypassed = env.apb_read(prot_addr(pr::ch_out_power(0)));
  const uint32_t in_bypassed = env.apb_read(prot_addr(pr::ch_in_power(0)));
  env.check(out_bypassed < 2 * uint64_t(in_bypassed), format("bypassed: output %u, input %u", out_bypassed, in_bypassed));
  env.check(env.apb_read(prot_addr(pr::ALARM)) == pr::alarm_ratio(0), "alarms other than RATIO[0]");

  // cleared while the cause remains, it trips again
  env.apb_write_ok(prot_addr(pr::ALARM), pr::alarm_ratio(0));
  env.check(!env.model().protect().bypass(0), "bypass held after the clear");
  env.wait_until([&] { return env.model().protect().bypass(0); }, 600, "the second ratio trip");

  // check off, alarm cleared: predistortion returns and stays
  env.apb_write_ok(prot_addr(pr::ch_ctrl(0)), 12u << pr::CTRL_WINDOW_SHIFT);
  env.apb_write_ok(prot_addr(pr::ALARM), pr::alarm_ratio(0));
  env.run(4500);
  env.check(env.apb_read(prot_addr(pr::ALARM)) == 0, "alarm after the check was turned off");
  env.check(env.apb_read(prot_addr(pr::ch_out_power(0))) > 3 * uint64_t(env.apb_read(prot_addr(pr::ch_in_power(0)))),
            "predistortion did not return");

  // the floor decides: 4,096-sample windows whose mean input lies 20 % under the floor never trip,
  // 20 % over it they do (the window means of this stimulus vary by about 4 %)
  const uint32_t mean_in = env.apb_read(prot_addr(pr::ch_in_power(0)));
  for (const double scale : {1.25, 0.8}) {
    env.apb_write_ok(prot_addr(pr::ch_floor(0)), uint32_t(mean_in * scale));
    env.apb_write_ok(prot_addr(pr::ch_ctrl(0)), pr::CTRL_RATIO_EN | 12u << pr::CTRL_WINDOW_SHIFT);
    env.run(3 * 2048 + 100);
    const bool tripped = env.apb_read(prot_addr(pr::ALARM)) & pr::alarm_ratio(0);
    env.check(tripped == (scale < 1.0), format("floor %.2f x the mean input: alarm %d", scale, tripped));
    env.apb_write_ok(prot_addr(pr::ch_ctrl(0)), 12u << pr::CTRL_WINDOW_SHIFT);
    env.apb_write_ok(prot_addr(pr::ALARM), pr::alarm_ratio(0));
  }

  // a restart at t_e + k cancels the power decision for k <= 5 and the ratio decision for k <= 9
  env.apb_write_ok(prot_addr(pr::ch_floor(0)), 1u << 20);
  env.apb_write_ok(prot_addr(pr::ch_power_limit(0)), mean_in / 4);
  const uint32_t both = pr::CTRL_POWER_EN | pr::CTRL_RATIO_EN | 6u << pr::CTRL_WINDOW_SHIFT;
  for (uint64_t k = 3; k <= 12; k++) {
    env.run(60);
    auto first = env.apb_queue(true, prot_addr(pr::ch_ctrl(0)), both);
    settle(env);
    while (env.cycle() + 2 < first->apply_clock + 32 + k) env.tick();
    auto second = env.apb_queue(true, prot_addr(pr::ch_ctrl(0)), both);
    settle(env);
    env.check(second->apply_clock == first->apply_clock + 32 + k, "restart not placed");
    env.run(12);
    const uint32_t alarm = env.apb_read(prot_addr(pr::ALARM));
    env.check(bool(alarm & pr::alarm_power(0)) == (k >= 6) && bool(alarm & pr::alarm_ratio(0)) == (k >= 10),
              format("restart at t_e + %llu: alarms %03x", (unsigned long long)k, alarm));
    env.apb_write_ok(prot_addr(pr::ch_ctrl(0)), 6u << pr::CTRL_WINDOW_SHIFT);
    env.apb_write_ok(prot_addr(pr::ALARM), 0xffffffffu);
  }
});

// window sums at the 2^43 limit: both carriers of every chain hold a constant at 225 degrees, so the
// combiner clips both parts of every sample and each window sum is W x p exactly

namespace {

struct WindowCase {
  int log2;
  uint32_t enables;
  uint32_t ratio;
  uint32_t floor;
  uint32_t power_limit;
};

// one window from a restart. The alarms of chain c must rise at t_e + 6 and t_e + 10 exactly when
// the chapter's inequalities on S_in = W x p_in and S_out = W x p_out hold, and the expected alarms
// are returned as CRB_PROT_ALARM bits.
uint32_t full_scale_window(Env &env, int c, const WindowCase &w, uint32_t p_in, uint32_t p_out, const char *what) {
  env.apb_write_ok(prot_addr(pr::ch_ratio_limit(c)), w.ratio);
  env.apb_write_ok(prot_addr(pr::ch_floor(c)), w.floor);
  env.apb_write_ok(prot_addr(pr::ch_power_limit(c)), w.power_limit);
  env.apb_write_ok(prot_addr(pr::ALARM), 0xffffffffu);
  env.run(100);

  using wide = unsigned __int128;
  const wide width = wide(1) << w.log2;
  const wide s_in = width * p_in, s_out = width * p_out;
  const bool power = (w.enables & pr::CTRL_POWER_EN) && s_out > width * w.power_limit;
  const bool ratio = (w.enables & pr::CTRL_RATIO_EN) && s_in > width * w.floor && 4096 * s_out > s_in * w.ratio;

  auto ctrl = env.apb_queue(true, prot_addr(pr::ch_ctrl(c)), w.enables | uint32_t(w.log2) << pr::CTRL_WINDOW_SHIFT);
  settle(env);
  const uint64_t t_e = ctrl->apply_clock + (uint64_t(1) << (w.log2 - 1));
  uint64_t power_rise = 0, ratio_rise = 0;
  while (env.cycle() < t_e + 12) {
    env.tick();
    if (!power_rise && env.model().protect().trip(c)) power_rise = env.cycle();
    if (!ratio_rise && env.model().protect().bypass(c)) ratio_rise = env.cycle();
  }
  const uint32_t alarm = env.apb_read(prot_addr(pr::ALARM));
  const std::string name = format("chain %d, %s, %d-sample window, R %u, FLOOR %u, POWER_LIMIT %u", c, what,
                                  1 << w.log2, w.ratio, w.floor, w.power_limit);
  env.check(bool(alarm & pr::alarm_power(c)) == power && bool(alarm & pr::alarm_ratio(c)) == ratio,
            format("%s: alarms %03x, expected power %d ratio %d", name.c_str(), alarm, power, ratio));
  env.check(power_rise == (power ? t_e + 6 : 0),
            format("%s: power alarm rose at t_e + %lld", name.c_str(), (long long)(power_rise - t_e)));
  env.check(ratio_rise == (ratio ? t_e + 10 : 0),
            format("%s: ratio alarm rose at t_e + %lld", name.c_str(), (long long)(ratio_rise - t_e)));
  env.check(env.apb_read(prot_addr(pr::ch_in_power(c))) == p_in && env.apb_read(prot_addr(pr::ch_out_power(c))) == p_out,
            format("%s: window means moved off the constant", name.c_str()));

  env.apb_write_ok(prot_addr(pr::ch_ctrl(c)), 12u << pr::CTRL_WINDOW_SHIFT);
  env.apb_write_ok(prot_addr(pr::ALARM), 0xffffffffu);
  return (power ? pr::alarm_power(c) : 0u) | (ratio ? pr::alarm_ratio(c) : 0u);
}

// power of the samples at a tap, which must be one constant over a 4,096-beat window
uint32_t constant_power(Env &env, int c, int tap) {
  uint32_t thresh[sr::THRESHOLDS] = {};
  start_window(env, c, tap, 4096);
  wait_window(env, 20000);
  const StatsResults r = read_stats_results(env);
  check_window(env, r, 4096, thresh, format("chain %d tap %d", c, tap));
  env.check(r.power == uint64_t(r.samples) * r.peak,
            format("chain %d tap %d: POWER %llu is not SAMPLES x PEAK, the stream is not constant", c, tap,
                   (unsigned long long)r.power));
  clear_done(env);
  return r.peak;
}

}  // namespace

TestRegistrar prot_ratio_full_scale("prot_ratio_full_scale", 1000000, [](Env &env) {
  env.reset();
  start_strobes(env);
  for (int c = 0; c < CHAINS; c++) {
    for (int k = 0; k < CARRIERS; k++) {
      CarrierSource &src = env.source[c][k];
      src.pattern = CarrierSource::Pattern::TONE;
      src.freq = 0.0;
      src.amplitude = 1.0;
      src.phase = 1.25 * M_PI;
      env.apb_write_ok(chain_addr(c, CRB_CH_CAR_FREQ(k)), 0);
      env.apb_write_ok(chain_addr(c, CRB_CH_CAR_PHASE(k)), 0);
      env.apb_write_ok(chain_addr(c, CRB_CH_CAR_CTRL(k)), (0x4000u << CRB_CAR_CTRL_GAIN_SHIFT) | CRB_CAR_CTRL_ENABLE);
    }
    env.apb_write_ok(chain_addr(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
  }
  for (int c = 0; c < CHAINS; c++) wait_plan(env, c);
  env.apb_write_ok(prot_addr(pr::IRQ_ENABLE), 0xffffffffu);
  env.apb_write_ok(CRB_IRQ_ENABLE, CRB_IRQ_BLOCK(5));
  env.run(2000);

  // the clipped constant must come within 2^18 of 2^31, so S_in of a 4,096-sample window lies
  // within 2^30 of 2^43
  constexpr uint32_t NEAR_FULL = (1u << 31) - (1u << 18);
  int ties = 0, windows = 0, power_trips = 0, ratio_trips = 0;
  auto tally = [&](int c, uint32_t alarms) {
    windows++;
    power_trips += (alarms & pr::alarm_power(c)) != 0;
    ratio_trips += (alarms & pr::alarm_ratio(c)) != 0;
  };
  for (int c = 0; c < CHAINS; c++) {
    // predistorter bypassed, as after reset: S_out = S_in
    const uint32_t p = constant_power(env, c, 1);
    env.check(constant_power(env, c, 2) == p, format("chain %d: bypassed output power differs", c));
    env.check(p >= NEAR_FULL, format("chain %d: clipped sample power %u, not near full scale", c, p));
    std::printf("prot_ratio_full_scale: chain %d, sample power %u, S_in %llu at 4,096 samples\n", c, p,
                (unsigned long long)(uint64_t(p) << 12));
    for (int log2 = pr::WINDOW_LOG2_MIN; log2 <= pr::WINDOW_LOG2_MAX; log2++)
      for (uint32_t ratio : {pr::RATIO_UNITY - 1, pr::RATIO_UNITY})
        tally(c, full_scale_window(env, c, {log2, pr::CTRL_RATIO_EN, ratio, p - 1, 0xffffffffu}, p, p, "bypassed"));
    const WindowCase limits[] = {
        {12, pr::CTRL_RATIO_EN, 0xffffu, 0, 0xffffffffu},
        {12, pr::CTRL_RATIO_EN, 0, p - 1, 0xffffffffu},
        {12, pr::CTRL_RATIO_EN, 0, p, 0xffffffffu},
        {12, pr::CTRL_POWER_EN, 0xffffu, 0, p - 1},
        {12, pr::CTRL_POWER_EN, 0xffffu, 0, p},
        {12, pr::CTRL_POWER_EN | pr::CTRL_RATIO_EN, pr::RATIO_UNITY - 1, p - 1, p - 1},
    };
    for (const WindowCase &w : limits) tally(c, full_scale_window(env, c, w, p, p, "bypassed"));

    // predistorter on with a flat table: a fixed power gain below one, R on either side of it
    for (const double gain : {0.75, 0.7}) {
      const auto flat = [gain](double) { return std::complex<double>(gain, 0.0); };
      const auto none = [](double) { return std::complex<double>(0.0, 0.0); };
      load_luts(env, c, {lut(flat), lut(none)}, {0});
      env.apb_write_ok(chain_addr(c, CRB_CH_CTRL), 0);
      env.run(200);
      const uint32_t p_out = constant_power(env, c, 2);
      const uint32_t limit = uint32_t((uint64_t(p_out) << 12) / p);
      ties += (uint64_t(p_out) << 12) == uint64_t(limit) * p;
      std::printf("prot_ratio_full_scale: chain %d, table gain %.2f, output power %u, 4096 x S_out / S_in %u%s\n", c,
                  gain, p_out, limit, (uint64_t(p_out) << 12) % p ? "" : " exactly");
      for (uint32_t ratio : {limit - 1, limit, limit + 1})
        tally(c, full_scale_window(env, c, {12, pr::CTRL_RATIO_EN, ratio, p - 1, 0xffffffffu}, p, p_out, "flat table"));
      env.apb_write_ok(chain_addr(c, CRB_CH_CTRL), CRB_CH_CTRL_DPD_BYPASS);
      env.run(200);
    }
  }
  std::printf("prot_ratio_full_scale: %d windows, %d power trips, %d ratio trips\n", windows, power_trips, ratio_trips);
  env.check(ties >= CHAINS, "no table gave 4096 x S_out = R x S_in exactly, so the tie was not reached");
  env.check(power_trips > 0 && power_trips < windows && ratio_trips > 0 && ratio_trips < windows,
            "the windows did not reach both outcomes of both checks");
});

// burst periods of carrier data with silence between them, and three LUT branches

namespace {

void burst_traffic(Env &env, int period, int burst, int periods) {
  ofdm_traffic(env, -15.0);
  for (int c = 0; c < CHAINS; c++)
    for (int k = 0; k < CARRIERS; k++) {
      const auto samples = ofdm_samples(uint64_t(500 + 16 * c + k), 1);
      std::vector<std::complex<double>> bursts;
      for (int p = 0; p < periods; p++)
        for (int n = 0; n < period; n++)
          bursts.push_back(n < burst ? samples[size_t(p * burst + n)] : std::complex<double>());
      env.source[c][k].file = quantize(bursts, -15.0 + 10.0 * std::log10(double(period) / burst));
      env.source[c][k].file_offset = 0;
    }
  const auto branch0 = [](double r) { return std::polar(1.0 - 0.1 * r * r, 0.1 * r); };
  const auto branch1 = [](double) { return std::complex<double>(0.3, 0.1); };
  const auto branch2 = [](double r) { return std::complex<double>(0.0, 0.2 * r); };
  for (int c = 0; c < CHAINS; c++) {
    load_luts(env, c, {lut(branch0), lut(branch1), lut(branch2)}, {0x00, 0x23, 0x61});
    env.apb_write_ok(chain_addr(c, CRB_CH_CTRL), 0);
  }
}

}  // namespace

// design review S2: the end of a burst at every alignment against the window must not trip the
// ratio check; with the floor at zero the same sweep must trip, which shows the case is reached

TestRegistrar prot_burst_end("prot_burst_end", 2000000, [](Env &env) {
  // 257 slots per burst period (771 clocks, 3 more than a multiple of 256), 170 of them carrying data,
  // so successive burst ends step through every clock of a window of up to 256 clocks
  constexpr int PERIOD = 257;
  constexpr int BURST = 170;
  constexpr int PERIODS = 8;
  burst_traffic(env, PERIOD, BURST, PERIODS);
  env.apb_write_ok(prot_addr(pr::IRQ_ENABLE), 0xffffffffu);
  env.apb_write_ok(CRB_IRQ_ENABLE, CRB_IRQ_BLOCK(5));
  env.run(3000);

  // the last data sample of every burst is taken at the carrier port a fixed number of clocks before
  // it reaches the actuator, so its clock within the window of chain 0 gives the alignment
  auto sweep = [&](int log2, uint32_t floor) {
    const uint64_t clocks = uint64_t(1) << (log2 - 1);
    uint64_t restart = 0;
    for (int c = 0; c < CHAINS; c++) {
      env.apb_write_ok(prot_addr(pr::ch_floor(c)), floor);
      env.apb_write_ok(prot_addr(pr::ch_ratio_limit(c)), 2 * pr::RATIO_UNITY);
      auto ctrl = env.apb_queue(true, prot_addr(pr::ch_ctrl(c)), pr::CTRL_RATIO_EN | uint32_t(log2) << pr::CTRL_WINDOW_SHIFT);
      settle(env);
      if (c == 0) restart = ctrl->apply_clock;
    }
    std::set<uint64_t> ends;
    uint64_t sent = env.source[0][0].sent;
    env.monitors.push_back([&] {
      if (env.source[0][0].sent == sent) return;
      sent = env.source[0][0].sent;
      if (sent % PERIOD == BURST && env.cycle() > restart) ends.insert((env.cycle() - restart) % clocks);
    });
    int trips = 0;
    const uint64_t end = env.cycle() + (clocks + 1) * 3 * PERIOD;
    while (env.cycle() < end) {
      env.tick();
      if (env.model().protect().alarm() && env.apb_idle()) {
        trips++;
        env.apb_queue(true, prot_addr(pr::ALARM), 0xffffffffu);
      }
    }
    env.monitors.clear();
    settle(env);
    env.apb_read(prot_addr(pr::ALARM));
    env.check(ends.size() == clocks, format("burst ends met %zu of the %llu clocks of the window", ends.size(),
                                            (unsigned long long)clocks));
    std::printf("prot_burst_end: %d-sample window, floor %u: %zu alignments, %d trips\n", 1 << log2, floor,
                ends.size(), trips);
    return trips;
  };
  for (int log2 : {6, 8}) {
    const int trips = sweep(log2, 1u << 24);
    env.check(trips == 0, format("burst ends tripped the ratio check %d times with a %d-sample window", trips,
                                 1 << log2));
  }
  const int unprotected = sweep(6, 0);
  env.check(unprotected > 0, "with the floor at zero no burst end tripped, so the sweep does not reach the case");
  for (int c = 0; c < CHAINS; c++) env.apb_write_ok(prot_addr(pr::ch_ctrl(c)), 12u << pr::CTRL_WINDOW_SHIFT);
  env.apb_write_ok(prot_addr(pr::ALARM), 0xffffffffu);
});


// the burst stimulus of prot_burst_end with every window length from 512 to 4,096 samples, one
// length per chain at a time. The period of 771 clocks is odd, so its burst ends step through every
// clock of a power-of-two window within as many periods as the window has clocks.

TestRegistrar prot_burst_end_long("prot_burst_end_long", 3000000, [](Env &env) {
  constexpr int PERIOD = 257;
  constexpr int BURST = 170;
  constexpr uint32_t FLOOR = 1u << 24;
  burst_traffic(env, PERIOD, BURST, 8);
  env.apb_write_ok(prot_addr(pr::IRQ_ENABLE), 0xffffffffu);
  env.apb_write_ok(CRB_IRQ_ENABLE, CRB_IRQ_BLOCK(5));
  env.run(3000);

  std::vector<int> lengths = {12, 11, 10, 9};
  while (!lengths.empty()) {
    std::vector<int> log2(CHAINS, 0);
    for (int c = 0; c < CHAINS && !lengths.empty(); c++) {
      log2[size_t(c)] = lengths.front();
      lengths.erase(lengths.begin());
    }

    std::vector<uint64_t> clocks(CHAINS, 0), restart(CHAINS, 0), sent(CHAINS, 0);
    uint64_t longest = 0;
    for (int c = 0; c < CHAINS; c++) {
      if (!log2[size_t(c)]) continue;
      clocks[size_t(c)] = uint64_t(1) << (log2[size_t(c)] - 1);
      longest = std::max(longest, clocks[size_t(c)]);
      env.apb_write_ok(prot_addr(pr::ch_floor(c)), FLOOR);
      env.apb_write_ok(prot_addr(pr::ch_ratio_limit(c)), 2 * pr::RATIO_UNITY);
      auto ctrl = env.apb_queue(true, prot_addr(pr::ch_ctrl(c)),
                        pr::CTRL_RATIO_EN | uint32_t(log2[size_t(c)]) << pr::CTRL_WINDOW_SHIFT);
      settle(env);
      restart[size_t(c)] = ctrl->apply_clock;
      sent[size_t(c)] = env.source[c][0].sent;
    }

    // burst ends by their clock within the window, and the windows whose ratio check was armed
    std::vector<std::set<uint64_t>> ends(CHAINS);
    std::vector<int> decided(CHAINS, 0), armed(CHAINS, 0), trips(CHAINS, 0);
    std::vector<double> gain(CHAINS, 0.0);
    const uint64_t end = env.cycle() + (longest + 1) * 3 * PERIOD;
    env.monitors.push_back([&] {
      for (int c = 0; c < CHAINS; c++) {
        const size_t i = size_t(c);
        if (!clocks[i]) continue;
        if (env.source[c][0].sent != sent[i]) {
          sent[i] = env.source[c][0].sent;
          if (sent[i] % PERIOD == BURST && env.cycle() > restart[i])
            ends[i].insert((env.cycle() - restart[i]) % clocks[i]);
        }
        // the powers of window k are loaded at the end of t_e + 5 = restart + k B + 5
        if (env.cycle() > restart[i] + 5 && (env.cycle() - restart[i] - 5) % clocks[i] == 0 && env.cycle() < end) {
          uint32_t in = 0, out = 0;
          env.model().protect().peek(pr::ch_in_power(c), &in);
          env.model().protect().peek(pr::ch_out_power(c), &out);
          decided[i]++;
          if (in > FLOOR) {
            armed[i]++;
            gain[i] = std::max(gain[i], double(out) / in);
          }
        }
      }
    });
    while (env.cycle() < end) {
      env.tick();
      const uint32_t alarm = env.model().protect().alarm();
      if (alarm && env.apb_idle()) {
        for (int c = 0; c < CHAINS; c++) trips[size_t(c)] += (alarm & pr::alarm_ratio(c)) != 0;
        env.apb_queue(true, prot_addr(pr::ALARM), 0xffffffffu);
      }
    }
    env.monitors.clear();
    settle(env);

    for (int c = 0; c < CHAINS; c++) {
      const size_t i = size_t(c);
      if (!clocks[i]) continue;
      std::printf("prot_burst_end_long: chain %d, %d-sample window: %zu alignments, %d windows, %d armed, "
                  "largest armed output/input %.3f, %d trips\n",
                  c, 1 << log2[i], ends[i].size(), decided[i], armed[i], gain[i], trips[i]);
      env.check(ends[i].size() == clocks[i], format("chain %d: burst ends met %zu of the %llu clocks of the window", c,
                                                    ends[i].size(), (unsigned long long)clocks[i]));
      env.check(armed[i] > 0, format("chain %d: no window had its input above the floor", c));
      env.check(trips[i] == 0, format("chain %d: burst ends tripped the ratio check %d times with a %d-sample window",
                                      c, trips[i], 1 << log2[i]));
      env.apb_read(prot_addr(pr::ch_in_power(c)));
      env.apb_read(prot_addr(pr::ch_out_power(c)));
      env.apb_write_ok(prot_addr(pr::ch_ctrl(c)), 12u << pr::CTRL_WINDOW_SHIFT);
    }
    env.apb_write_ok(prot_addr(pr::ALARM), 0xffffffffu);
  }
});

// chain reset and full reset in mid-window, with an APB access at the first chance after each

TestRegistrar stats_resets("stats_resets", 1000000, [](Env &env) {
  ofdm_traffic(env, -12.0);
  load_pulses(env, 0.5);
  for (int c = 0; c < CHAINS; c++) cfr_thresholds(env, c, 0x2800);
  const int last = CHAINS - 1;
  for (int c = 0; c < CHAINS; c++) env.apb_write_ok(prot_addr(pr::ch_ctrl(c)), 9u << pr::CTRL_WINDOW_SHIFT);
  env.apb_write_ok(prot_addr(pr::ch_power_limit(last)), 1u << 20);
  env.apb_write_ok(prot_addr(pr::ch_ctrl(last)), pr::CTRL_POWER_EN | 9u << pr::CTRL_WINDOW_SHIFT);
  env.wait_until([&] { return env.model().protect().trip(last); }, 2000, "the power trip");
  env.apb_write_ok(prot_addr(pr::ch_ctrl(last)), 9u << pr::CTRL_WINDOW_SHIFT);

  // chain reset of every chain in turn in the middle of a window on it
  for (int c = 0; c < CHAINS; c++) {
    start_window(env, c, 2 - c % 3, 3000);
    env.run(uint64_t(env.rng().range(500, 1500)));
    env.apb_write_ok(CRB_CTRL, CRB_CTRL_CHAIN_RESET(c));
    env.run(uint64_t(env.rng().range(10, 400)));
    env.apb_read(stats_addr(sr::STATUS));
    auto release = env.apb_queue(true, CRB_CTRL, 0);
    auto status = env.apb_queue(false, stats_addr(sr::STATUS));
    env.apb_queue(false, prot_addr(pr::ch_out_power(c)));
    auto alarm = env.apb_queue(false, prot_addr(pr::ALARM));
    settle(env);
    // the flush ends two clocks after the release's apply clock; the next transfer starts a clock later
    env.check(status->apply_clock == release->apply_clock + 5,
              format("first access after the chain reset applied %llu clocks after the release",
                     (unsigned long long)(status->apply_clock - release->apply_clock)));
    env.check(alarm->rdata & pr::alarm_power(last), "a chain reset cleared the alarm");
    wait_window(env, 20000);
    check_window(env, read_stats_results(env), 3000, std::vector<uint32_t>(16, 0).data(), format("chain %d", c));
    for (int s = 0; s < STAGES; s++) env.apb_read(stats_addr(sr::peak_det(c, s)));
  }

  // chain resets shorter than the 19-clock input delay: the first window after each starts with
  // zero delayed input, and its powers are read before the next window is decided
  for (int n = 0; n < 8; n++) {
    const int c = n % CHAINS;
    env.apb_queue(true, CRB_CTRL, CRB_CTRL_CHAIN_RESET(c));
    env.run(uint64_t(2 * n));
    auto release = env.apb_queue(true, CRB_CTRL, 0);
    settle(env);
    env.run(release->apply_clock + 290 - env.cycle());
    env.apb_read(prot_addr(pr::ch_in_power(c)));
    env.apb_read(prot_addr(pr::ch_out_power(c)));
  }

  // full reset in mid-window with the protection windows running, then a read in the first clock
  start_window(env, 0, 0, 5000);
  env.run(uint64_t(env.rng().range(500, 2000)));
  env.set_reset(true);
  env.run(uint64_t(env.rng().range(1, 8)));
  env.set_reset(false);
  auto first = env.apb_queue(false, stats_addr(sr::STATUS));
  env.tick();
  env.check(env.top().i_psel, "the read did not start in the first clock after the reset");
  settle(env);
  env.check(first->rdata == 0 && !first->slverr, "STATUS after the full reset");
  auto alarm = env.apb_queue(false, prot_addr(pr::ALARM));
  env.tick();
  settle(env);
  env.check(alarm->rdata == 0, "alarm kept by the full reset");
  for (const auto &reg : env.model().stats().register_list()) env.apb_read(stats_addr(reg.first));
  for (const auto &reg : env.model().protect().register_list()) env.apb_read(prot_addr(reg.first));

  // everything works again
  ofdm_traffic(env, -12.0);
  start_window(env, 0, 2, 2000);
  wait_window(env, 10000);
  uint32_t zero[16] = {};
  check_window(env, read_stats_results(env), 2000, zero, "after the full reset");
  env.apb_read(prot_addr(pr::ch_out_power(0)));
});

// shipped build: one window per chain, counters and a power trip on the last chain

TestRegistrar stats_smoke("stats_smoke", 300000, [](Env &env) {
  ofdm_traffic(env, -15.0 - 10.0 * std::log10(double(CARRIERS) / 2.0), 2);
  uint32_t thresh[sr::THRESHOLDS];
  for (int j = 0; j < sr::THRESHOLDS; j++) {
    thresh[j] = j == sr::THRESHOLDS - 1 ? FULL_SCALE_POWER : uint32_t(j) << 23;
    env.apb_write_ok(stats_addr(sr::thresh(j)), thresh[j]);
  }
  for (int c = 0; c < CHAINS; c++) {
    start_window(env, c, c % 3, 2048);
    wait_window(env, 10000, 200);
    check_window(env, read_stats_results(env), 2048, thresh, format("chain %d", c));
  }
  const int last = CHAINS - 1;
  env.apb_write_ok(prot_addr(pr::IRQ_ENABLE), pr::alarm_power(last));
  env.apb_write_ok(CRB_IRQ_ENABLE, CRB_IRQ_BLOCK(5));
  env.apb_write_ok(prot_addr(pr::ch_power_limit(last)), 1u << 22);
  env.apb_write_ok(prot_addr(pr::ch_ctrl(last)), pr::CTRL_POWER_EN | 10u << pr::CTRL_WINDOW_SHIFT);
  env.wait_until([&] { return env.model().protect().trip(last); }, 2000, "the power trip");
  env.run(200);
  env.check(env.top().o_irq && env.top().o_dac_tdata[last] == 0, "the trip did not silence the last chain");
  for (int c = 0; c < CHAINS; c++) {
    env.apb_read(prot_addr(pr::ch_out_power(c)));
    for (int k = 0; k < CARRIERS; k++) env.apb_read(stats_addr(sr::sat_interp(c, k)));
    for (int s = 0; s < STAGES; s++) env.apb_read(stats_addr(sr::peak_det(c, s)));
  }
  env.apb_write_ok(prot_addr(pr::ch_ctrl(last)), 10u << pr::CTRL_WINDOW_SHIFT);
  env.apb_write_ok(prot_addr(pr::ALARM), pr::alarm_power(last));
  env.run(1000);
  env.check(env.top().o_dac_tdata[last] != 0, "the last chain stayed silent after the clear");
});

}  // namespace tb
