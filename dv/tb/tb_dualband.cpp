#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <fstream>
#include <functional>
#include <map>
#include <memory>
#include <sstream>
#include <vector>

#include "crb_dfe_regs.h"
#include "crb_model_band.h"
#include "tb_env.h"

namespace tb {

namespace {

using Complex = std::complex<double>;

constexpr uint64_t SYMBOL_CLOCKS = 1200;
constexpr uint64_t LATENCY = MARKER_LATENCY;
// a swap takes the marker of strobe s when it is pending in clock s + LATENCY - 24, its decision clock
constexpr uint64_t STROBE_TO_DECISION = LATENCY - 24;
constexpr double SAMPLE_MHZ = 737.28;
constexpr double GUARD_MHZ = 34.32;
constexpr double BAND_CENTRE_MHZ = 184.32;
constexpr double BAND_HALF_WIDTH_MHZ = 50.0;
constexpr uint32_t NCO_MINUS_QUARTER = 0xc0000000u;
constexpr uint32_t NCO_PLUS_QUARTER = 0x40000000u;
constexpr int SOURCE_U = CRB_DPD_SOURCE_U;
constexpr int SOURCE_A = CRB_DPD_SOURCE_A;
constexpr int SOURCE_B = CRB_DPD_SOURCE_B;
constexpr int INDEX_U = CRB_DPD_INDEX_U;
constexpr int INDEX_A = CRB_DPD_INDEX_A;
constexpr int INDEX_B = CRB_DPD_INDEX_B;
constexpr int INDEX_JOINT = CRB_DPD_INDEX_JOINT;
constexpr uint32_t TAP_FIELDS =
    CRB_DPD_TAP_MEM_MASK << CRB_DPD_TAP_MEM_SHIFT | CRB_DPD_TAP_LAG_MASK << CRB_DPD_TAP_LAG_SHIFT |
    CRB_DPD_TAP_SOURCE_MASK << CRB_DPD_TAP_SOURCE_SHIFT | CRB_DPD_TAP_INDEX_MASK << CRB_DPD_TAP_INDEX_SHIFT;

uint16_t engine_tap_reg(int b) { return uint16_t(CRB_EXT_ADAPT_COEF_BASE + CRB_ADAPT_TAP(b)); }
uint32_t lut_addr(int c, int b, int entry) { return CRB_MEM_LUT_BRANCH(c, b) + 4u * uint32_t(entry); }
uint32_t freq_word(double mhz) { return uint32_t(int64_t(std::llround(mhz / SAMPLE_MHZ * 4294967296.0))); }
uint32_t pack(int i, int q) { return (uint32_t(uint16_t(q)) << 16) | uint16_t(i); }
int part_i(uint32_t word) { return int16_t(uint16_t(word)); }
int part_q(uint32_t word) { return int16_t(uint16_t(word >> 16)); }
uint32_t lane_word(uint64_t beat, int lane) { return uint32_t(beat >> (32 * lane)); }
Complex lane_value(uint64_t beat, int lane) {
  const uint32_t word = lane_word(beat, lane);
  return Complex(part_i(word), part_q(word));
}
double db(double power) { return 10.0 * std::log10(std::max(power, 1e-30)); }

uint32_t car_ctrl(bool enable, uint16_t gain) {
  return (uint32_t(gain) << CRB_CAR_CTRL_GAIN_SHIFT) | (enable ? CRB_CAR_CTRL_ENABLE : 0u);
}

// branch settings

struct Tap {
  int mem = 0;
  int lag = 0;
  int source = SOURCE_U;
  int index = INDEX_U;
};

uint32_t tap_word(const Tap &tap) {
  return uint32_t(tap.mem) << CRB_DPD_TAP_MEM_SHIFT |
         (uint32_t(tap.lag) & CRB_DPD_TAP_LAG_MASK) << CRB_DPD_TAP_LAG_SHIFT |
         uint32_t(tap.source) << CRB_DPD_TAP_SOURCE_SHIFT | uint32_t(tap.index) << CRB_DPD_TAP_INDEX_SHIFT;
}

const char *source_name(int source) {
  static const char *names[] = {"u", "u_A", "u_B", "3"};
  return names[source & 3];
}

const char *index_name(int index) {
  static const char *names[] = {"|u|", "|u_A|", "|u_B|", "joint"};
  return names[index & 3];
}

struct Branch {
  Tap tap;
  std::vector<uint32_t> words;
};

using TableSet = std::vector<Branch>;

int quantize_gain(double value) { return int(std::lround(std::max(-32768.0, std::min(32767.0, value * 16384.0)))); }

std::vector<uint32_t> table(const std::function<Complex(double r)> &gain) {
  std::vector<uint32_t> words(256);
  for (int e = 0; e < 256; e++) {
    const Complex g = gain((e + 0.5) / 256.0);
    words[size_t(e)] = pack(quantize_gain(g.real()), quantize_gain(g.imag()));
  }
  return words;
}

std::vector<uint32_t> constant_table(uint32_t word) { return std::vector<uint32_t>(256, word); }

Complex table_gain(uint32_t word) { return Complex(part_i(word), part_q(word)) / 16384.0; }

// shadow tables and shadow taps of chain c; branches past the set get a zero table
void write_set(Env &env, int c, const TableSet &set) {
  for (int b = 0; b < BRANCHES; b++) {
    const bool used = b < int(set.size());
    const auto words = used ? set[size_t(b)].words : constant_table(0);
    auto write = env.axi_write(lut_addr(c, b, 0), words, 1, uint8_t(b));
    env.check(write->bresp == crb::AXI_OKAY, format("LUT write of chain %d branch %d refused", c, b));
    env.apb_write_ok(chain_reg(c, CRB_CH_DPD_TAP(b)), used ? tap_word(set[size_t(b)].tap) : 0u);
  }
}

void check_active_taps(Env &env, int c, const TableSet &set, const char *what) {
  for (int b = 0; b < BRANCHES; b++) {
    const uint32_t want = b < int(set.size()) ? tap_word(set[size_t(b)].tap) : 0u;
    const uint32_t seen = env.apb_read(chain_reg(c, CRB_CH_DPD_TAP_ACTIVE(b)));
    env.check(seen == want, format("%s: CRB_CH_DPD_TAP_ACTIVE(%d) of chain %d reads %08x, expected %08x", what, b, c,
                                   seen, want));
  }
}

// one-band tables on u and |u|, near unity, with light memory terms
TableSet one_band_set(int variant) {
  TableSet set;
  const double phase = 0.4 * variant;
  set.push_back({{0, 0, SOURCE_U, INDEX_U},
                 table([&](double r) {
                   return (1.0 - 0.12 * r * r) * std::polar(1.0, 0.2 * r * r + 0.01 * variant);
                 })});
  for (int b = 1; b < BRANCHES; b++) {
    const Tap tap{b % 4, (b % 5) - 2, SOURCE_U, INDEX_U};
    set.push_back({tap, table([&](double r) { return 0.03 * r * std::polar(1.0, phase + b); })});
  }
  return set;
}

// two-band tables: a compression per band on its own magnitude and a cross term on the joint magnitude,
// then light terms over every other source and index
TableSet two_band_set(int variant, double gain_a, double gain_b) {
  TableSet set;
  set.push_back({{0, 0, SOURCE_A, INDEX_A},
                 table([&](double r) { return gain_a * (1.0 - 0.25 * r * r) * std::polar(1.0, 0.3 * r * r); })});
  set.push_back({{0, 0, SOURCE_B, INDEX_B},
                 table([&](double r) { return gain_b * (1.0 - 0.2 * r * r) * std::polar(1.0, -0.2 * r * r); })});
  set.push_back({{1, 0, SOURCE_A, INDEX_JOINT},
                 table([&](double r) { return 0.15 * r * r * std::polar(1.0, 1.0 + variant); })});
  for (int b = 3; b < BRANCHES; b++) {
    const int combination = (b + variant) % 12;
    const Tap tap{b % 4, (b % 5) - 2, combination % 3, combination / 3};
    const double size = tap.index == INDEX_JOINT ? 0.05 : 0.03;
    set.push_back({tap, table([&](double r) { return size * r * std::polar(1.0, 0.7 * b + variant); })});
  }
  return set;
}

// carrier stimulus

struct Stimulus {
  std::shared_ptr<const std::vector<uint32_t>> carrier[2];
  uint64_t period_clocks = 0;
};

Stimulus load_stimulus(Env &env) {
  std::string path = plusarg("stimulus");
  if (path.empty()) path = "dv/tests/cases/dualband_carriers.hex";
  std::ifstream file(path);
  env.check(bool(file), "cannot read " + path);
  std::vector<uint32_t> columns[2];
  std::string line;
  int number = 0;
  while (std::getline(file, line)) {
    number++;
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::string first, second, extra;
    fields >> first >> second >> extra;
    env.check(!first.empty() && !second.empty() && extra.empty(),
              format("%s line %d: expected two words", path.c_str(), number));
    columns[0].push_back(uint32_t(std::stoul(first, nullptr, 16)));
    columns[1].push_back(uint32_t(std::stoul(second, nullptr, 16)));
  }
  env.check(columns[0].size() > 1000, path + " holds too few samples");
  Stimulus stimulus;
  for (int k = 0; k < 2; k++) stimulus.carrier[k] = std::make_shared<const std::vector<uint32_t>>(columns[k]);
  // one carrier sample every three clocks
  stimulus.period_clocks = 3 * columns[0].size();
  return stimulus;
}

void file_carriers(Env &env, const Stimulus &stimulus, uint64_t chain_offset) {
  for (int c = 0; c < CHAINS; c++) {
    for (int k = 0; k < CARRIERS; k++) {
      CarrierSource &src = env.source[c][k];
      src.pattern = k < 2 ? CarrierSource::Pattern::FILE : CarrierSource::Pattern::ZERO;
      src.file = k < 2 ? stimulus.carrier[k] : nullptr;
      src.file_offset = chain_offset * uint64_t(c);
      src.valid_prob = 1.0;
    }
  }
}

void constant_carrier(Env &env, int c, int k, int i, int q) {
  CarrierSource &src = env.source[c][k];
  src.pattern = CarrierSource::Pattern::FILE;
  src.file = std::make_shared<const std::vector<uint32_t>>(1, pack(i, q));
  src.valid_prob = 1.0;
}

// carrier plans

struct CarrierSetting {
  uint32_t freq = 0;
  uint16_t gain = 0;
  uint32_t phase = 0;
};

using Plan = std::vector<CarrierSetting>;

Plan dual_band_plan(uint16_t gain) { return {{NCO_MINUS_QUARTER, gain, 0}, {NCO_PLUS_QUARTER, gain, 0}}; }

Plan one_band_plan(uint16_t gain) { return {{freq_word(-50.01), gain, 0}, {freq_word(50.01), gain, 0}}; }

void write_plan(Env &env, int c, const Plan &plan) {
  for (int k = 0; k < CARRIERS; k++) {
    const bool enable = k < int(plan.size());
    const CarrierSetting setting = enable ? plan[size_t(k)] : CarrierSetting{};
    env.apb_write_ok(chain_reg(c, CRB_CH_CAR_FREQ(k)), setting.freq);
    env.apb_write_ok(chain_reg(c, CRB_CH_CAR_PHASE(k)), setting.phase);
    env.apb_write_ok(chain_reg(c, CRB_CH_CAR_CTRL(k)), car_ctrl(enable, setting.gain));
  }
}

void wait_plan_idle(Env &env, int c, uint64_t timeout) {
  env.wait_until([&] { return (register_value(env, chain_reg(c, CRB_CH_STATUS)) & CRB_CH_STATUS_PLAN_LOCK) == 0; },
                 timeout, format("plan of chain %d to complete", c));
}

// timing

void start_timing(Env &env, uint64_t period) {
  env.timing.strobe_on = true;
  env.timing.first = env.since_reset() + 30;
  env.timing.period = period;
}

uint64_t strobe_at_or_after(const Env &env, uint64_t t) {
  const TimingGen &timing = env.timing;
  if (t <= timing.first) return timing.first;
  return timing.first + (t - timing.first + timing.period - 1) / timing.period * timing.period;
}

// the strobe whose marker a swap pending from clock p takes
uint64_t swap_strobe(const Env &env, uint64_t pending) {
  return strobe_at_or_after(env, pending > STROBE_TO_DECISION ? pending - STROBE_TO_DECISION : 0);
}

// an APB write that must be accepted, returning its apply clock counted from the reset like the strobes
uint64_t write_at(Env &env, uint16_t addr, uint32_t data) {
  auto op = env.apb_queue(true, addr, data);
  env.wait_until([&] { return op->done; }, 1000, format("APB write %04x", addr));
  env.check(!op->aborted && !op->slverr, format("APB write %04x data %08x refused", addr, data));
  return op->apply_clock - (env.cycle() - env.since_reset());
}

// waits until a swap request and a plan arm written within `need` clocks both take the next strobe, and
// returns that strobe
uint64_t wait_pairing_window(Env &env, uint64_t need) {
  for (;;) {
    const uint64_t now = env.since_reset();
    const uint64_t next = strobe_at_or_after(env, now + 1);
    if (now + need + 8 <= next && now + 2 > next - env.timing.period + STROBE_TO_DECISION + 2) return next;
    env.tick();
  }
}

void swap_and_wait(Env &env, int c, uint64_t timeout) {
  env.apb_write_ok(chain_reg(c, CRB_CH_IRQ_STATUS), CRB_CH_IRQ_SWAP_DONE);
  env.apb_write_ok(chain_reg(c, CRB_CH_SWAP), CRB_CH_SWAP_REQUEST);
  env.wait_until(
      [&] { return (register_value(env, chain_reg(c, CRB_CH_IRQ_STATUS)) & CRB_CH_IRQ_SWAP_DONE) != 0; }, timeout,
      format("LUT swap of chain %d", c));
}

// DAC beats of every chain while on, the first of them in clock `first`
struct DacLog {
  std::vector<uint64_t> beats[TB_CHAINS];
  uint64_t first = 0;
  bool on = false;

  void attach(Env &env) {
    env.monitors.push_back([this, &env] {
      if (!on) return;
      for (int c = 0; c < CHAINS; c++) beats[c].push_back(env.top().o_dac_tdata[c]);
    });
  }
  void start(Env &env) {
    for (int c = 0; c < CHAINS; c++) beats[c].clear();
    first = env.since_reset();
    on = true;
  }
  uint64_t at(Env &env, int c, uint64_t clock) const {
    env.check(clock >= first && clock - first < beats[c].size(),
              format("no DAC beat of chain %d logged for clock %llu", c, (unsigned long long)clock));
    return beats[c][size_t(clock - first)];
  }
  std::vector<Complex> samples(int c) const {
    std::vector<Complex> out;
    out.reserve(2 * beats[c].size());
    for (uint64_t beat : beats[c])
      for (int lane = 0; lane < 2; lane++) out.push_back(lane_value(beat, lane));
    return out;
  }
};

// spectra

// mixed-radix decimation in time, unscaled; the inverse needs a division by the length
void fft(std::vector<Complex> &x, bool inverse = false) {
  const size_t n = x.size();
  if (n <= 1) return;
  size_t p = 2;
  while (n % p != 0) p++;
  const double sign = inverse ? 1.0 : -1.0;
  if (p == n) {
    std::vector<Complex> out(n);
    for (size_t k = 0; k < n; k++)
      for (size_t j = 0; j < n; j++)
        out[k] += x[j] * std::polar(1.0, sign * 2.0 * M_PI * double(j * k % n) / double(n));
    x = out;
    return;
  }
  const size_t m = n / p;
  std::vector<std::vector<Complex>> part(p, std::vector<Complex>(m));
  for (size_t r = 0; r < p; r++)
    for (size_t k = 0; k < m; k++) part[r][k] = x[k * p + r];
  for (auto &q : part) fft(q, inverse);
  for (size_t k = 0; k < n; k++) {
    Complex sum = 0.0;
    for (size_t r = 0; r < p; r++)
      sum += part[r][k % m] * std::polar(1.0, sign * 2.0 * M_PI * double(r * k % n) / double(n));
    x[k] = sum;
  }
}

double bin_mhz(size_t k, size_t n) {
  const double f = double(k) / double(n);
  return (f < 0.5 ? f : f - 1.0) * SAMPLE_MHZ;
}

bool in_band(double mhz, double centre) { return std::fabs(mhz - centre) <= BAND_HALF_WIDTH_MHZ; }

// negative (0) or positive (1) half outside the guard bands, -1 elsewhere
int half_of(double mhz) {
  const double a = std::fabs(mhz);
  if (a <= GUARD_MHZ || a >= SAMPLE_MHZ / 2 - GUARD_MHZ) return -1;
  return mhz < 0 ? 0 : 1;
}

// mean power in full-scale units of the part of a block's spectrum that a selector keeps
double spectrum_power(const std::vector<Complex> &spectrum, const std::function<bool(double)> &keep) {
  const size_t n = spectrum.size();
  double sum = 0.0;
  for (size_t k = 0; k < n; k++)
    if (keep(bin_mhz(k, n))) sum += std::norm(spectrum[k]);
  return sum / (double(n) * double(n) * 32768.0 * 32768.0);
}

// power of each half of the DAC output per block of samples, with a floor that both halves must keep
struct HalfWatch {
  static constexpr size_t BLOCK = 2048;
  double floor_dbfs = -26.0;
  bool on = false;
  std::vector<Complex> pending[TB_CHAINS];
  uint64_t blocks[TB_CHAINS] = {};
  double lowest[TB_CHAINS][2];

  void attach(Env &env) {
    for (int c = 0; c < CHAINS; c++) lowest[c][0] = lowest[c][1] = 100.0;
    env.monitors.push_back([this, &env] {
      if (!on) return;
      for (int c = 0; c < CHAINS; c++) {
        const uint64_t beat = env.top().o_dac_tdata[c];
        for (int lane = 0; lane < 2; lane++) pending[c].push_back(lane_value(beat, lane));
        if (pending[c].size() < BLOCK) continue;
        judge(env, c);
        pending[c].clear();
      }
    });
  }
  void judge(Env &env, int c) {
    std::vector<Complex> spectrum = pending[c];
    fft(spectrum);
    for (int half = 0; half < 2; half++) {
      const double level = db(spectrum_power(spectrum, [&](double mhz) { return half_of(mhz) == half; }));
      lowest[c][half] = std::min(lowest[c][half], level);
      env.check(level >= floor_dbfs, format("chain %d: the %s half of the DAC output is at %.1f dBFS in a block "
                                            "of %zu samples, under %.1f dBFS",
                                            c, half ? "positive" : "negative", level, BLOCK, floor_dbfs));
    }
    blocks[c]++;
  }
  void restart() {
    for (int c = 0; c < CHAINS; c++) pending[c].clear();
    on = true;
  }
};

// floating-point twin of the two-band actuator on one period of its input, with the bands split by the
// ideal filter; y[n] is in LSB
std::vector<Complex> twin_output(const std::vector<Complex> &u, const TableSet &set) {
  const size_t n = u.size();
  std::vector<Complex> spectrum = u;
  fft(spectrum);
  std::vector<Complex> low(n), high(n);
  for (size_t k = 0; k < n; k++) {
    const double mhz = bin_mhz(k, n);
    const double share_b = k == 0 || 2 * k == n ? 0.5 : (mhz > 0 ? 1.0 : 0.0);
    high[k] = spectrum[k] * share_b;
    low[k] = spectrum[k] * (1.0 - share_b);
  }
  fft(low, true);
  fft(high, true);
  for (size_t k = 0; k < n; k++) {
    low[k] /= double(n);
    high[k] /= double(n);
  }

  auto wrap = [n](long long k) { return size_t(((k % (long long)n) + (long long)n) % (long long)n); };
  std::vector<Complex> y(n);
  for (const Branch &branch : set) {
    const std::vector<Complex> &signal =
        branch.tap.source == SOURCE_A ? low : branch.tap.source == SOURCE_B ? high : u;
    for (size_t k = 0; k < n; k++) {
      const size_t d = wrap((long long)k - 2 - branch.tap.mem);
      const size_t q = wrap((long long)k - 2 - branch.tap.mem - branch.tap.lag);
      double magnitude = std::sqrt(std::norm(low[q]) + std::norm(high[q]));
      if (branch.tap.index == INDEX_U) magnitude = std::abs(u[q]);
      if (branch.tap.index == INDEX_A) magnitude = std::abs(low[q]);
      if (branch.tap.index == INDEX_B) magnitude = std::abs(high[q]);
      const int entry = std::min(255, int(std::floor(magnitude / 128.0)));
      y[k] += signal[d] * table_gain(branch.words[size_t(entry)]);
    }
  }
  return y;
}

// exact band split and actuator for a constant input, where the Hilbert sums are zero

struct Parts {
  int64_t i = 0;
  int64_t q = 0;
};

int64_t floor_shift(int64_t value, int shift) {
  const int64_t divisor = int64_t(1) << shift;
  int64_t quotient = value / divisor;
  if (value % divisor != 0 && value < 0) quotient--;
  return quotient;
}

Parts constant_band_b(Parts u) {
  return {floor_shift(u.i * 32768 + 32768, 16), floor_shift(u.q * 32768 + 32768, 16)};
}

int magnitude_entry(int64_t power) {
  if (power >= (int64_t(1) << 30)) return 255;
  const int64_t x = power >> 14;
  int64_t r = 0;
  while ((r + 1) * (r + 1) <= x) r++;
  return int(r);
}

int64_t power_of(Parts s) { return s.i * s.i + s.q * s.q; }

uint32_t constant_output(Parts u, const TableSet &set) {
  const Parts b = constant_band_b(u);
  const Parts a{u.i - b.i, u.q - b.q};
  int64_t sum_i = 0, sum_q = 0;
  for (const Branch &branch : set) {
    const Parts s = branch.tap.source == SOURCE_A ? a : branch.tap.source == SOURCE_B ? b : u;
    int64_t power = power_of(a) + power_of(b);
    if (branch.tap.index == INDEX_U) power = power_of(u);
    if (branch.tap.index == INDEX_A) power = power_of(a);
    if (branch.tap.index == INDEX_B) power = power_of(b);
    const uint32_t word = branch.words[size_t(magnitude_entry(power))];
    const int64_t gi = part_i(word), gq = part_q(word);
    sum_i += s.i * gi - s.q * gq;
    sum_q += s.i * gq + s.q * gi;
  }
  auto finish = [](int64_t sum) {
    return int(std::max<int64_t>(-32768, std::min<int64_t>(32767, floor_shift(sum + 8192, 14))));
  };
  return pack(finish(sum_i), finish(sum_q));
}

// register fields

// every SOURCE and INDEX value with random delays, SOURCE 3 refused with and without byte lanes, and
// reserved bits dropped; the rule of the lag field applies to the merged word as well
void tap_register_fields(Env &env, uint16_t addr, const std::string &name) {
  uint32_t held = tap_word({1, -1, SOURCE_B, INDEX_A});
  env.apb_write_ok(addr, held);
  env.check(env.apb_read(addr) == held, name + ": first write not read back");

  for (int source = 0; source < 3; source++) {
    for (int index = 0; index < 4; index++) {
      const Tap tap{env.rng().range(0, 3), env.rng().range(-2, 2), source, index};
      held = tap_word(tap);
      env.apb_write_ok(addr, held);
      const uint32_t seen = env.apb_read(addr);
      env.check(seen == held, format("%s: SOURCE %s INDEX %s written as %08x, read %08x", name.c_str(),
                                     source_name(source), index_name(index), held, seen));
    }
  }

  auto refused = [&](uint32_t data, uint8_t strb, const char *what) {
    env.check(env.apb_write(addr, data, strb),
              format("%s: %s (%08x, strobes %x) accepted", name.c_str(), what, data, strb));
    const uint32_t seen = env.apb_read(addr);
    env.check(seen == held, format("%s: refused write of %s changed the register to %08x from %08x", name.c_str(),
                                   what, seen, held));
  };
  auto accepted = [&](uint32_t data, uint8_t strb, const char *what) {
    env.check(!env.apb_write(addr, data, strb),
              format("%s: %s (%08x, strobes %x) refused", name.c_str(), what, data, strb));
    uint32_t mask = 0;
    for (int lane = 0; lane < 4; lane++)
      if (strb & (1u << lane)) mask |= 0xffu << (8 * lane);
    held = ((held & ~mask) | (data & mask)) & TAP_FIELDS;
    const uint32_t seen = env.apb_read(addr);
    env.check(seen == held, format("%s: %s read %08x, expected %08x", name.c_str(), what, seen, held));
  };

  for (int index = 0; index < 4; index++)
    refused(tap_word({2, 1, 0, index}) | 3u << CRB_DPD_TAP_SOURCE_SHIFT, 0xf, "SOURCE 3");
  refused(0xffffffffu, 0xf, "all ones");
  refused(3u << CRB_DPD_TAP_SOURCE_SHIFT, 0x2, "SOURCE 3 in byte lane 1 alone");
  refused(tap_word({0, 0, 1, 1}) | 3u << CRB_DPD_TAP_LAG_SHIFT, 0xf, "LAG 3 with a valid SOURCE");
  accepted(tap_word({3, 2, 0, 0}) | 3u << CRB_DPD_TAP_SOURCE_SHIFT, 0x1, "SOURCE 3 outside the written lanes");
  accepted(tap_word({0, 0, SOURCE_A, INDEX_JOINT}), 0x2, "SOURCE and INDEX alone");
  accepted(0xfffffdffu, 0xf, "reserved bits set");
  accepted(tap_word({0, 0, SOURCE_U, INDEX_U}), 0xf, "reset value");
}

// every branch on a source and index of its own, turning through the twelve combinations from round to
// round; the words change with the entry, so that every index bit shows at the DAC
TableSet combination_set(Env &env, int round) {
  TableSet set;
  const double scale = 1.8 / BRANCHES;
  for (int b = 0; b < BRANCHES; b++) {
    const int combination = (b + 5 * round) % 12;
    const Tap tap{env.rng().range(0, 3), env.rng().range(-2, 2), combination % 3, combination / 3};
    set.push_back({tap, table([&](double r) {
                     return scale * (0.8 + 0.5 * std::cos(9.0 * r + b + round)) * std::polar(1.0, 2.5 * r + 0.6 * b);
                   })});
  }
  return set;
}

// the engine's branch table: the default delays, with band sources on every branch but branch 0 for a
// two-band table, so that branch 0 keeps both bands on air while the fit uses v and |v|
Tap engine_tap(int b, bool two_band) {
  Tap tap{b < 4 ? b : 0, 0, SOURCE_U, INDEX_U};
  if (two_band && b > 0) {
    tap.source = b % 2 ? SOURCE_A : SOURCE_B;
    tap.index = b % 3 == 1 ? INDEX_JOINT : b % 2 ? INDEX_A : INDEX_B;
  }
  return tap;
}

// joint power P_A + P_B of the samples that reach each actuator, counted below, at and past the clamp at
// 2^30; the bands come from a splitter model of its own on the model's last CFR stage output
struct JointPowerCount {
  static constexpr int64_t CLAMP = int64_t(1) << 30;
  crb::BandSplitModel splitter[TB_CHAINS];
  uint64_t near[TB_CHAINS] = {};
  uint64_t at[TB_CHAINS] = {};
  uint64_t past[TB_CHAINS] = {};
  int64_t largest[TB_CHAINS] = {};

  void attach(Env &env) {
    env.monitors.push_back([this, &env] {
      for (int c = 0; c < CHAINS; c++) {
        const crb::SplitBeat split = splitter[c].step(env.model().chain(c).ports().cfr_out[STAGES - 1]);
        if (!split.beat.valid) continue;
        for (int lane = 0; lane < 2; lane++) {
          const crb::BandIq &a = split.band_a[lane], &b = split.band_b[lane];
          const int64_t power = int64_t(a.i) * a.i + int64_t(a.q) * a.q + int64_t(b.i) * b.i + int64_t(b.q) * b.q;
          largest[c] = std::max(largest[c], power);
          if (power >= CLAMP - (int64_t(1) << 15) && power < CLAMP) near[c]++;
          if (power == CLAMP) at[c]++;
          if (power > CLAMP) past[c]++;
        }
      }
    });
  }
};

// raised-cosine gate of the output conditioner, from its formula
constexpr int LEVEL_OPEN = 1024;

int ramp_point(int i) { return int(std::floor(32768.0 * (1.0 - std::cos(M_PI * i / 128.0)) / 2.0 + 0.5)); }

int gate_gain(int level) {
  if (level >= 2 * LEVEL_OPEN) return 32768;
  const int i = level >> 4;
  const int f = level & 15;
  return ramp_point(i) + (((ramp_point(i + 1) - ramp_point(i)) * f + 8) >> 4);
}

uint32_t gated(uint32_t word, int gain) {
  const int64_t i = floor_shift(int64_t(part_i(word)) * gain + (1 << 14), 15);
  const int64_t q = floor_shift(int64_t(part_q(word)) * gain + (1 << 14), 15);
  return pack(int(i), int(q));
}

}  // namespace

// two-band tables on the dual-band plan, swapped in on every chain; the spectrum at the DAC is compared
// band by band with a floating-point twin that splits the bands with an ideal filter
TestRegistrar dualband_tables("dualband_tables", 700000, [](Env &env) {
  const Stimulus stimulus = load_stimulus(env);
  env.reset();
  start_timing(env, SYMBOL_CLOCKS);
  file_carriers(env, stimulus, 1117);
  for (int c = 0; c < CHAINS; c++) {
    write_plan(env, c, dual_band_plan(CRB_CAR_GAIN_UNITY));
    env.apb_write_ok(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
  }

  // band A attenuated and band B passed near unity, different on every chain
  std::vector<TableSet> sets;
  for (int c = 0; c < CHAINS; c++) sets.push_back(two_band_set(c, 0.5 + 0.1 * c, 1.0 + 0.05 * c));
  for (int round = 0; round < 2; round++) {
    for (int c = 0; c < CHAINS; c++) {
      write_set(env, c, sets[size_t(c)]);
      swap_and_wait(env, c, 4 * SYMBOL_CLOCKS);
      env.apb_write_ok(chain_reg(c, CRB_CH_CTRL), CRB_CH_CTRL_DPD_BYPASS);
    }
  }
  for (int c = 0; c < CHAINS; c++) {
    wait_plan_idle(env, c, 4 * SYMBOL_CLOCKS);
    check_active_taps(env, c, sets[size_t(c)], "two-band tables");
  }
  env.run(LATENCY + 2000);

  // the actuator input u of two periods, seen at the DAC in bypass
  const uint64_t period = stimulus.period_clocks;
  DacLog log;
  log.attach(env);
  log.start(env);
  env.run(2 * period);
  log.on = false;
  const uint64_t bypass_first = log.first;
  std::vector<std::vector<Complex>> inputs;
  for (int c = 0; c < CHAINS; c++) {
    for (uint64_t j = 0; j < period; j++)
      env.check(log.beats[c][j] == log.beats[c][j + period],
                format("chain %d: the DAC input does not repeat with the stimulus period of %llu clocks (clock %llu)",
                       c, (unsigned long long)period, (unsigned long long)(bypass_first + j)));
    std::vector<Complex> u = log.samples(c);
    u.resize(size_t(2 * period));
    inputs.push_back(u);
  }

  // the same period through the tables
  for (int c = 0; c < CHAINS; c++) env.apb_write_ok(chain_reg(c, CRB_CH_CTRL), 0);
  const uint64_t earliest = env.since_reset() + LATENCY + 200;
  const uint64_t start = bypass_first + (earliest - bypass_first + period - 1) / period * period;
  env.wait_until([&] { return env.since_reset() >= start; }, 3 * period, "the start of a stimulus period");
  log.start(env);
  env.run(period);
  log.on = false;

  int checked = 0;
  for (int c = 0; c < CHAINS; c++) {
    std::vector<Complex> y = log.samples(c);
    const std::vector<Complex> twin = twin_output(inputs[size_t(c)], sets[size_t(c)]);
    std::vector<Complex> u_spectrum = inputs[size_t(c)], y_spectrum = y, twin_spectrum = twin;
    fft(u_spectrum);
    fft(y_spectrum);
    fft(twin_spectrum);
    const size_t n = y.size();
    for (int band = 0; band < 2; band++) {
      const double centre = band ? BAND_CENTRE_MHZ : -BAND_CENTRE_MHZ;
      auto keep = [&](double mhz) { return in_band(mhz, centre); };
      const double input = db(spectrum_power(u_spectrum, keep));
      const double seen = db(spectrum_power(y_spectrum, keep));
      const double want = db(spectrum_power(twin_spectrum, keep));
      double error = 0.0, reference = 0.0;
      for (size_t k = 0; k < n; k++) {
        if (!keep(bin_mhz(k, n))) continue;
        error += std::norm(y_spectrum[k] - twin_spectrum[k]);
        reference += std::norm(twin_spectrum[k]);
      }
      const double nmse = db(error / reference);
      std::printf("chain %d band %c: input %.2f dBFS, DAC %.2f dBFS, twin %.2f dBFS, NMSE against the twin %.1f dB\n",
                  c, band ? 'B' : 'A', input, seen, want, nmse);
      env.check(input > -22.0, format("chain %d: band %c carries no signal (%.1f dBFS)", c, band ? 'B' : 'A', input));
      env.check(std::fabs(seen - want) <= 0.1,
                format("chain %d: band %c at %.2f dBFS at the DAC, %.2f dBFS expected", c, band ? 'B' : 'A', seen,
                       want));
      env.check(nmse <= -40.0,
                format("chain %d: band %c differs from the twin by %.1f dB NMSE", c, band ? 'B' : 'A', nmse));
      checked++;
    }
  }
  env.check(checked == 2 * CHAINS, "bands left unchecked");
  require_signal(env, 4 * period);
});


// every source and index on every branch over a run of swaps, at drive levels that take the joint
// magnitude to and past its clamp, and the new fields of CRB_CH_DPD_TAP and CRB_ADAPT_TAP
TestRegistrar dualband_sources("dualband_sources", 900000, [](Env &env) {
  const Stimulus stimulus = load_stimulus(env);
  env.reset();
  start_timing(env, SYMBOL_CLOCKS);

  // register fields
  for (int c = 0; c < CHAINS; c++)
    for (int b = 0; b < BRANCHES; b++)
      tap_register_fields(env, chain_reg(c, CRB_CH_DPD_TAP(b)), format("CRB_CH_DPD_TAP(%d) of chain %d", b, c));
  for (int b = 0; b < BRANCHES; b++) tap_register_fields(env, engine_tap_reg(b), format("CRB_ADAPT_TAP(%d)", b));
  for (int c = 0; c < CHAINS; c++) {
    const uint16_t active = chain_reg(c, CRB_CH_DPD_TAP_ACTIVE(0));
    const uint32_t before = env.apb_read(active);
    env.check(!env.apb_write(active, 0xffffffffu), "write to CRB_CH_DPD_TAP_ACTIVE(0) refused");
    env.check(env.apb_read(active) == before, "write to CRB_CH_DPD_TAP_ACTIVE(0) changed it");
  }

  // drive levels: the test plan, +6 dB and +9.5 dB with the combiner clipping, a constant at the most
  // negative code in both parts (P_A = P_B = 2^29, so the joint power is exactly 2^30), and two constant
  // carriers at -fs/4 and +fs/4 with band magnitudes near 0.9 (joint power near 1.6 x 2^30)
  file_carriers(env, stimulus, 2203);
  auto apply_drive = [&](int kind) {
    for (int c = 0; c < CHAINS; c++) wait_plan_idle(env, c, 4 * SYMBOL_CLOCKS);
    if (kind < 3) file_carriers(env, stimulus, 2203);
    for (int c = 0; c < CHAINS; c++) {
      if (kind < 3) {
        const uint16_t gains[3] = {0x4000, 0x8000, 0xc000};
        write_plan(env, c, dual_band_plan(gains[kind]));
      } else if (kind == 3) {
        constant_carrier(env, c, 0, -32768, -32768);
        constant_carrier(env, c, 1, -32768, -32768);
        write_plan(env, c, {{0, CRB_CAR_GAIN_UNITY, 0}, {0, CRB_CAR_GAIN_UNITY, 0}});
      } else {
        constant_carrier(env, c, 0, 29491, 0);
        constant_carrier(env, c, 1, 0, 29491);
        write_plan(env, c, {{NCO_PLUS_QUARTER, CRB_CAR_GAIN_UNITY, 0}, {NCO_MINUS_QUARTER, CRB_CAR_GAIN_UNITY, 0}});
      }
      env.apb_write_ok(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
    }
  };

  // both banks defined before the predistorter is used
  for (int round = 0; round < 2; round++)
    for (int c = 0; c < CHAINS; c++) {
      write_set(env, c, combination_set(env, 11));
      swap_and_wait(env, c, 4 * SYMBOL_CLOCKS);
    }
  for (int c = 0; c < CHAINS; c++) env.apb_write_ok(chain_reg(c, CRB_CH_CTRL), 0);
  JointPowerCount joint;
  joint.attach(env);

  for (int round = 0; round < 12; round++) {
    apply_drive(round % 5);
    for (int c = 0; c < CHAINS; c++) {
      const TableSet set = combination_set(env, round);
      write_set(env, c, set);
      swap_and_wait(env, c, 4 * SYMBOL_CLOCKS);
      check_active_taps(env, c, set, format("round %d", round).c_str());
    }
    env.run(2500);
    for (int c = 0; c < CHAINS; c++) env.apb_read(chain_reg(c, CRB_CH_CNT_DPD_SAT));
  }
  for (int c = 0; c < CHAINS; c++) {
    std::printf("chain %d: joint power within 2^15 under 2^30 in %llu samples, at 2^30 in %llu, past it in %llu, "
                "largest %.3f x 2^30\n",
                c, (unsigned long long)joint.near[c], (unsigned long long)joint.at[c],
                (unsigned long long)joint.past[c],
                double(joint.largest[c]) / double(JointPowerCount::CLAMP));
    env.check(joint.at[c] > 0 && joint.past[c] > 0,
              format("chain %d: the joint power never reached its clamp or never passed it", c));
  }
  require_signal(env, 20000);
});

// swaps between one-band and two-band tables with a carrier plan change at the same strobe, owned by
// software on every chain but chain 0 and by the engine on chain 0, while both halves of every DAC output
// keep their power block by block
TestRegistrar dualband_swap_plan("dualband_swap_plan", 1500000, [](Env &env) {
  constexpr uint64_t period = 3000;
  constexpr int engine_chain = 0;
  const Stimulus stimulus = load_stimulus(env);
  env.reset();

  // a whole-sample loop delay for the engine's chain, because the engine still aligns the total signals
  crb::ObsConfig config = env.obs.config();
  config.loop_delay[engine_chain] = std::round(config.loop_delay[engine_chain]);
  env.obs.configure(config);

  start_timing(env, period);
  file_carriers(env, stimulus, 1499);
  for (int c = 0; c < CHAINS; c++) {
    write_plan(env, c, one_band_plan(CRB_CAR_GAIN_UNITY));
    env.apb_write_ok(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
  }
  identity_luts(env, 3 * period);
  for (int c = 0; c < CHAINS; c++) wait_plan_idle(env, c, 3 * period);
  env.run(LATENCY + 500);
  HalfWatch watch;
  watch.attach(env);
  watch.restart();

  // software-owned swaps
  int software_swaps = 0;
  for (int round = 0; round < 6 && CHAINS > 1; round++) {
    const bool two_band = round % 2 == 0;
    std::vector<TableSet> sets(CHAINS);
    for (int c = 1; c < CHAINS; c++) {
      wait_plan_idle(env, c, 3 * period);
      write_plan(env, c, two_band ? dual_band_plan(CRB_CAR_GAIN_UNITY) : one_band_plan(CRB_CAR_GAIN_UNITY));
      sets[size_t(c)] = two_band ? two_band_set(c + round, 1.0, 1.0) : one_band_set(c + round);
      write_set(env, c, sets[size_t(c)]);
      env.apb_write_ok(chain_reg(c, CRB_CH_IRQ_STATUS), CRB_CH_IRQ_SWAP_DONE);
    }
    const uint64_t strobe = wait_pairing_window(env, 16 * uint64_t(CHAINS));
    for (int c = 1; c < CHAINS; c++) {
      const uint64_t swap = write_at(env, chain_reg(c, CRB_CH_SWAP), CRB_CH_SWAP_REQUEST);
      const uint64_t arm = write_at(env, chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
      env.check(swap_strobe(env, swap + 2) == strobe && arm + 4 <= strobe && strobe_at_or_after(env, arm + 1) == strobe,
                format("chain %d: swap and plan written for different strobes", c));
    }
    for (int c = 1; c < CHAINS; c++) {
      env.wait_until(
          [&] { return (register_value(env, chain_reg(c, CRB_CH_IRQ_STATUS)) & CRB_CH_IRQ_SWAP_DONE) != 0; },
          2 * period, format("the swap of chain %d", c));
      wait_plan_idle(env, c, period);
      check_active_taps(env, c, sets[size_t(c)],
                        two_band ? "software swap to two-band tables" : "software swap to one-band tables");
      software_swaps++;
    }
    env.run(uint64_t(env.rng().range(1500, 3000)));
  }

  // engine-owned swaps: single iterations without capture checks
  env.obs_on = true;
  env.apb_write_ok(engine_reg(CRB_ADAPT_HOLDOFF), 1600);
  env.apb_write_ok(engine_reg(CRB_ADAPT_PEAK_MIN), 0x1000);
  env.apb_write_ok(engine_reg(CRB_ADAPT_CTRL), CRB_ADAPT_MODE_SINGLE | CRB_ADAPT_CTRL_CHECK_OFF);
  env.apb_write_ok(engine_reg(CRB_ADAPT_ENABLE), CRB_ADAPT_ENABLE_CHAIN(engine_chain));
  bool two_band_active = false;
  int paired[2] = {0, 0};
  int iterations = 0, engine_swaps = 0;
  while ((paired[0] == 0 || paired[1] == 0) && iterations < 6) {
    const bool two_band = !two_band_active;
    for (int b = 0; b < BRANCHES; b++) {
      const uint32_t word = tap_word(engine_tap(b, two_band));
      env.apb_write_ok(engine_tap_reg(b), word);
      env.check(env.apb_read(engine_tap_reg(b)) == word, format("CRB_ADAPT_TAP(%d) does not read back %08x", b, word));
    }
    wait_plan_idle(env, engine_chain, 3 * period);
    write_plan(env, engine_chain, two_band ? dual_band_plan(CRB_CAR_GAIN_UNITY) : one_band_plan(CRB_CAR_GAIN_UNITY));

    const uint64_t before = env.model().engine().iterations_ended();
    env.apb_write_ok(engine_reg(CRB_ADAPT_START),
                     CRB_ADAPT_START_START | uint32_t(engine_chain) << CRB_ADAPT_START_CHAIN_SHIFT);
    env.wait_until([&] { return env.model().engine().iterations_ended() > before ||
                                env.model().chain(engine_chain).status().swap_pending; },
                   400000, "the engine's swap request");

    // the plan is armed only where the swap's strobe is known and still ahead
    bool armed = false;
    if (env.model().chain(engine_chain).status().swap_pending) {
      const uint64_t pending = env.since_reset();
      const uint64_t strobe = swap_strobe(env, pending);
      const bool clear =
          pending + 2 <= strobe + STROBE_TO_DECISION && pending >= strobe + 3 + STROBE_TO_DECISION - period;
      if (clear && env.since_reset() + 16 <= strobe) {
        const uint64_t arm = write_at(env, chain_reg(engine_chain, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
        env.check(arm + 4 <= strobe && strobe_at_or_after(env, arm + 1) == strobe,
                  "plan armed too late for the engine's swap");
        armed = true;
      }
    }
    env.wait_until([&] { return env.model().engine().iterations_ended() > before; }, 400000, "the iteration to end");
    env.run(4);
    const uint32_t result = env.apb_read(engine_reg(CRB_ADAPT_LAST_RESULT));
    iterations++;
    const bool swapped = (result & CRB_ADAPT_RESULT_SWAPPED) != 0;
    std::printf("engine iteration %d to %s tables: LAST_RESULT %08x, %s, plan %s\n", iterations,
                two_band ? "two-band" : "one-band", result, swapped ? "swapped" : "not swapped",
                armed ? "changed at the swap strobe" : "not changed");
    if (swapped) {
      TableSet fields;
      for (int b = 0; b < BRANCHES; b++) fields.push_back({engine_tap(b, two_band), {}});
      check_active_taps(env, engine_chain, fields, "engine swap");
      two_band_active = two_band;
      engine_swaps++;
      if (armed) paired[two_band ? 1 : 0]++;
    }
    env.run(period);
  }
  env.apb_write_ok(engine_reg(CRB_ADAPT_ENABLE), 0);
  env.run(2 * HalfWatch::BLOCK);

  for (int c = 0; c < CHAINS; c++)
    std::printf("chain %d: %llu blocks, lowest half power %.1f dBFS (negative) and %.1f dBFS (positive)\n", c,
                (unsigned long long)watch.blocks[c], watch.lowest[c][0], watch.lowest[c][1]);
  std::printf("%d software swaps, %d engine iterations, %d engine swaps, %d to two-band and %d to one-band tables "
              "with the plan at the same strobe\n",
              software_swaps, iterations, engine_swaps, paired[1], paired[0]);
  env.check(CHAINS == 1 || software_swaps == 6 * (CHAINS - 1), "software swaps missing");
  env.check(paired[0] > 0 && paired[1] > 0,
            "the engine made no swap in one of the two directions together with a plan change");
  require_signal(env, 100000);
});

// markers after the band splitter: a swap and a downlink edge mark sample[0] of the beat in clock u + L,
// u being the strobe or the edge; the first ramp sample is that sample and the first sample of a new table
// follows it by the conditioner's delay. The input is a constant, whose outputs the test works out itself
// from the split of a constant.
TestRegistrar dualband_markers("dualband_markers", 400000, [](Env &env) {
  constexpr uint64_t period = 600;
  constexpr uint64_t dl_period = 3000;
  env.reset();
  start_timing(env, period);
  for (int c = 0; c < CHAINS; c++) {
    constant_carrier(env, c, 0, 20001 - 7000 * c, -12001 + 9000 * c);
    for (int k = 1; k < CARRIERS; k++) env.source[c][k].pattern = CarrierSource::Pattern::ZERO;
    write_plan(env, c, {{0, CRB_CAR_GAIN_UNITY, 0}});
    env.apb_write_ok(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
  }
  const TableSet identity = {{{0, 0, SOURCE_U, INDEX_U}, constant_table(0x4000)}};
  for (int round = 0; round < 2; round++)
    for (int c = 0; c < CHAINS; c++) {
      write_set(env, c, identity);
      swap_and_wait(env, c, 4 * period);
    }
  for (int c = 0; c < CHAINS; c++) {
    env.apb_write_ok(chain_reg(c, CRB_CH_CTRL), 0);
    wait_plan_idle(env, c, 4 * period);
  }
  env.run(LATENCY + 400);
  DacLog log;
  log.attach(env);
  log.start(env);
  env.run(32);

  // u through the unity table
  std::vector<Parts> input(CHAINS);
  for (int c = 0; c < CHAINS; c++) {
    const uint64_t beat = log.at(env, c, env.since_reset() - 1);
    for (uint64_t t = env.since_reset() - 30; t < env.since_reset(); t++)
      env.check(log.at(env, c, t) == beat && lane_word(beat, 0) == lane_word(beat, 1),
                format("chain %d: the DAC output of a constant input is not constant", c));
    input[size_t(c)] = {part_i(lane_word(beat, 0)), part_q(lane_word(beat, 0))};
    env.check(input[size_t(c)].i != 0 && input[size_t(c)].q != 0, format("chain %d carries no constant", c));
  }

  auto ramp = [](int base_i, int step_i, int base_q, int step_q) {
    std::vector<uint32_t> words(256);
    for (int e = 0; e < 256; e++) words[size_t(e)] = pack(base_i + step_i * e, base_q + step_q * e);
    return words;
  };
  const std::vector<TableSet> sequence = {
      {{{0, 0, SOURCE_B, INDEX_U}, constant_table(0x4000)}},
      {{{1, -1, SOURCE_A, INDEX_A}, constant_table(pack(0, 0x4000))}},
      {{{0, 0, SOURCE_A, INDEX_U}, constant_table(pack(0x3000, 0))},
       {{2, 1, SOURCE_B, INDEX_B}, constant_table(pack(-20480, 0))}},
      {{{0, 0, SOURCE_U, INDEX_JOINT}, ramp(0x4000, -40, 0, 24)}},
      {{{3, 2, SOURCE_B, INDEX_B}, ramp(0x2000, 40, 0, -8)},
       {{0, 0, SOURCE_U, INDEX_U}, constant_table(0)},
       {{1, 0, SOURCE_A, INDEX_JOINT}, ramp(0, -12, 0x1000, 8)}},
      identity,
      {{{0, -2, SOURCE_B, INDEX_JOINT}, ramp(0x3800, 30, -0x800, 20)},
       {{2, 0, SOURCE_A, INDEX_B}, ramp(0x1000, -10, 0x0400, 5)}},
  };

  // swaps, with the conditioner's integer delay D moved before each; the data reach the DAC D + 1
  // samples after the marker, because the delay step adds one sample to D
  const TableSet *active = &identity;
  int swaps = 0;
  for (const TableSet &set : sequence) {
    const int delay = swaps % 4;
    for (int c = 0; c < CHAINS; c++) {
      env.apb_write_ok(chain_reg(c, CRB_CH_OC_DELAY), uint32_t(delay) << CRB_OC_DELAY_INT_SHIFT);
      write_set(env, c, set);
    }
    const uint64_t strobe = wait_pairing_window(env, 8 * uint64_t(CHAINS));
    for (int c = 0; c < CHAINS; c++) {
      const uint64_t swap = write_at(env, chain_reg(c, CRB_CH_SWAP), CRB_CH_SWAP_REQUEST);
      env.check(swap_strobe(env, swap + 2) == strobe, "swap requests written for different strobes");
    }
    env.wait_until([&] { return env.since_reset() > strobe + LATENCY + 4; }, 2 * period, "the swap at the DAC");
    const uint64_t first_new = 2 * (strobe + LATENCY) + uint64_t(delay) + 1;
    for (int c = 0; c < CHAINS; c++) {
      const uint32_t before = constant_output(input[size_t(c)], *active);
      const uint32_t after = constant_output(input[size_t(c)], set);
      env.check(before != after, format("chain %d: swap %d does not change the output", c, swaps));
      for (uint64_t n = first_new - 3; n < first_new + 3; n++) {
        const uint32_t want = n < first_new ? before : after;
        const uint32_t seen = lane_word(log.at(env, c, n / 2), int(n % 2));
        env.check(seen == want, format("chain %d, swap %d at the strobe of clock %llu with D = %d: DAC beat of clock "
                                       "strobe + %lld sample %d is %08x, expected %08x",
                                       c, swaps, (unsigned long long)strobe, delay, (long long)(n / 2 - strobe),
                                       int(n % 2), seen, want));
      }
      check_active_taps(env, c, set, format("swap %d", swaps).c_str());
    }
    active = &set;
    swaps++;
  }

  // downlink edges on the slot grid, the last table active
  env.timing.dl_always = false;
  env.timing.dl_period = dl_period;
  env.timing.dl_high = dl_period / 2;
  env.timing.dl_offset = (3 - env.timing.first % 3) % 3;
  const std::map<uint64_t, int> edge_code = ramp_code_edges(env, {0, 2, 5, 10}, dl_period);
  const uint64_t last_edge = edge_code.rbegin()->first;
  env.wait_until([&] { return env.since_reset() > last_edge + LATENCY + 600; }, 2 * dl_period,
                 "the last ramp at the DAC");

  int edges = 0;
  for (int c = 0; c < CHAINS; c++) {
    const uint32_t constant = constant_output(input[size_t(c)], *active);
    for (const auto &edge : edge_code) {
      const uint64_t u = edge.first;
      const int code = edge.second;
      const bool rising = env.timing.dl(u);
      const int step = 1 << (10 - code);
      const int beats = (1 << code) / 2 + 3;
      int level = rising ? 0 : LEVEL_OPEN;
      for (uint64_t t = u + LATENCY - 2; t < u + LATENCY + uint64_t(beats); t++) {
        const bool open = (t >= u + LATENCY) == rising;
        const uint64_t seen = log.at(env, c, t);
        for (int lane = 0; lane < 2; lane++) {
          const int next = open ? std::min(level + step, LEVEL_OPEN) : std::max(level - step, 0);
          const uint32_t want = gated(constant, gate_gain(level + next));
          level = next;
          env.check(lane_word(seen, lane) == want,
                    format("chain %d, %s edge in clock %llu, ramp code %d: DAC beat of clock u + %lld sample %d is "
                           "%08x, expected %08x",
                           c, rising ? "rising" : "falling", (unsigned long long)u, code, (long long)(t - u), lane,
                           lane_word(seen, lane), want));
        }
      }
      edges++;
    }
  }
  std::printf("%d swaps and %d downlink edges checked at u + %llu\n", swaps * CHAINS, edges,
              (unsigned long long)LATENCY);
});

// tone pairs through a chain that passes u_B only or u_A only: the tone of the other half stays at least
// 60 dB under the passed one everywhere outside the guard bands
TestRegistrar dualband_split_response("dualband_split_response", 400000, [](Env &env) {
  constexpr int points = 4096;
  constexpr int amplitude = 13107;
  // tones on the bins of a 4096-point transform, from the first bin past 34.32 MHz to the last before
  // 334.32 MHz
  const std::vector<int> bins = {191, 224, 341, 512, 746, 1024, 1302, 1536, 1707, 1792, 1857};
  env.reset();
  start_timing(env, SYMBOL_CLOCKS);
  for (int c = 0; c < CHAINS; c++) {
    constant_carrier(env, c, 0, amplitude, 0);
    constant_carrier(env, c, 1, amplitude, 0);
  }
  std::vector<TableSet> sets;
  for (int c = 0; c < CHAINS; c++)
    sets.push_back({{{0, 0, c % 2 ? SOURCE_A : SOURCE_B, INDEX_U}, constant_table(0x4000)}});
  for (int round = 0; round < 2; round++)
    for (int c = 0; c < CHAINS; c++) {
      write_set(env, c, sets[size_t(c)]);
      swap_and_wait(env, c, 4 * SYMBOL_CLOCKS);
    }
  for (int c = 0; c < CHAINS; c++) env.apb_write_ok(chain_reg(c, CRB_CH_CTRL), 0);

  DacLog log;
  log.attach(env);
  double worst[2] = {-400.0, -400.0};
  for (size_t pair = 0; pair < bins.size(); pair++) {
    const int positive = bins[pair];
    const int negative = bins[(pair + 4) % bins.size()];
    for (int c = 0; c < CHAINS; c++) {
      wait_plan_idle(env, c, 4 * SYMBOL_CLOCKS);
      write_plan(env, c, {{uint32_t(positive) << 20, CRB_CAR_GAIN_UNITY, 0},
                          {uint32_t(-(int64_t(negative) << 20)), CRB_CAR_GAIN_UNITY, 0}});
      env.apb_write_ok(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
    }
    for (int c = 0; c < CHAINS; c++) wait_plan_idle(env, c, 4 * SYMBOL_CLOCKS);
    env.run(LATENCY + 200);
    log.start(env);
    env.run(points / 2);
    log.on = false;

    for (int c = 0; c < CHAINS; c++) {
      const std::vector<Complex> y = log.samples(c);
      auto tone = [&](int bin) {
        Complex sum = 0.0;
        for (int n = 0; n < points; n++)
          sum += y[size_t(n)] * std::polar(1.0, -2.0 * M_PI * double(int64_t(bin) * n % points) / points);
        return std::abs(sum) / points;
      };
      const double high = tone(positive), low = tone(points - negative);
      const bool pass_b = c % 2 == 0;
      const double wanted = pass_b ? high : low, other = pass_b ? low : high;
      const double ratio = 20.0 * std::log10(std::max(other, 1e-9) / wanted);
      const double wanted_mhz = (pass_b ? positive : -negative) * SAMPLE_MHZ / points;
      const double other_mhz = (pass_b ? -negative : positive) * SAMPLE_MHZ / points;
      std::printf("chain %d passing %s: %.2f MHz at %.2f dB of the input, %.2f MHz at %.1f dB under it\n", c,
                  pass_b ? "u_B" : "u_A", wanted_mhz, 20.0 * std::log10(wanted / amplitude), other_mhz, -ratio);
      env.check(std::fabs(20.0 * std::log10(wanted / amplitude)) <= 0.5,
                format("chain %d: the passed tone at %.2f MHz is %.2f dB off the input", c, wanted_mhz,
                       20.0 * std::log10(wanted / amplitude)));
      env.check(ratio <= -60.0,
                format("chain %d passing %s: the tone at %.2f MHz is only %.1f dB under the one at %.2f MHz", c,
                       pass_b ? "u_B" : "u_A", other_mhz, -ratio, wanted_mhz));
      worst[pass_b ? 1 : 0] = std::max(worst[pass_b ? 1 : 0], ratio);
    }
  }
  std::printf("largest other-half level: %.1f dB passing u_A, %.1f dB passing u_B\n", worst[0], worst[1]);
});

// exactly two samples per clock on every chain over 10^6 clocks while the tables swap between one-band
// and two-band sets, the carrier plan moves between the dual-band and a one-band plan, the pulses change
// and the downlink toggles
TestRegistrar throughput_dualband("throughput_dualband", 1200000, [](Env &env) {
  const Stimulus stimulus = load_stimulus(env);
  const uint64_t target = plusarg("clocks").empty() ? 1000000 : std::stoull(plusarg("clocks"));
  env.reset();
  start_timing(env, SYMBOL_CLOCKS);
  file_carriers(env, stimulus, 1777);
  for (int round = 0; round < 2; round++) {
    for (int c = 0; c < CHAINS; c++) {
      write_set(env, c, two_band_set(c, 1.0, 1.0));
      write_pulses(env, c, 0.5);
      swap_and_wait(env, c, 4 * SYMBOL_CLOCKS);
      write_plan(env, c, dual_band_plan(CRB_CAR_GAIN_UNITY));
      env.apb_write_ok(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
    }
  }
  for (int c = 0; c < CHAINS; c++) {
    wait_plan_idle(env, c, 4 * SYMBOL_CLOCKS);
    env.apb_write_ok(chain_reg(c, CRB_CH_CTRL), 0);
    env.apb_write_ok(chain_reg(c, CRB_CH_OC_RAMP), 5);
    for (int s = 0; s < STAGES; s++) {
      env.apb_write_ok(chain_reg(c, CRB_CH_CFR_CTRL(s)), uint32_t(4 + 4 * s));
      env.apb_write_ok(chain_reg(c, CRB_CH_CFR_THRESH(s)), 0x3400);
    }
  }
  env.timing.dl_always = false;
  env.timing.dl_period = 6000;
  env.timing.dl_high = 4500;
  env.timing.dl_offset = env.since_reset() % 6000;

  const uint64_t start = env.beat_clocks;
  uint64_t beats_before[TB_CHAINS];
  for (int c = 0; c < CHAINS; c++) beats_before[c] = env.dac_beats[c];
  int round = 0, swaps[2] = {0, 0};
  while (env.beat_clocks - start < target) {
    if (round % 2 == 0) {
      // part of one table and a whole branch set, one-band and two-band in turn
      const bool two_band = round / 2 % 2 == 0;
      for (int c = 0; c < CHAINS; c++) {
        const TableSet set = two_band ? two_band_set(c + round, 1.0, 1.0) : one_band_set(c + round);
        const int b = round / 4 % BRANCHES;
        const int first = 64 * (round / 2 % 4);
        const auto &words = set[size_t(b)].words;
        axi_write_ok(env, lut_addr(c, b, first),
                     std::vector<uint32_t>(words.begin() + first, words.begin() + first + 64), uint8_t(c));
        for (int k = 0; k < BRANCHES; k++)
          env.apb_write_ok(chain_reg(c, CRB_CH_DPD_TAP(k)), tap_word(set[size_t(k)].tap));
        env.apb_write_ok(chain_reg(c, CRB_CH_IRQ_STATUS), CRB_CH_IRQ_SWAP_DONE);
        env.apb_write_ok(chain_reg(c, CRB_CH_SWAP), CRB_CH_SWAP_REQUEST);
      }
      env.wait_until(
          [&] {
            for (int c = 0; c < CHAINS; c++)
              if (!(register_value(env, chain_reg(c, CRB_CH_IRQ_STATUS)) & CRB_CH_IRQ_SWAP_DONE)) return false;
            return true;
          },
          4 * SYMBOL_CLOCKS, "the LUT swaps of every chain");
      swaps[two_band ? 1 : 0]++;
    } else {
      // the dual-band plan with its carriers moved, or a one-band plan, and a new pulse on one stage
      const bool dual = round / 2 % 2 == 0;
      const double offset = 3.0 * (round % 5);
      for (int c = 0; c < CHAINS; c++) {
        wait_plan_idle(env, c, 4 * SYMBOL_CLOCKS);
        env.wait_until([&] { return !(register_value(env, chain_reg(c, CRB_CH_STATUS)) & CRB_CH_STATUS_PULSE_DRAIN); },
                       SYMBOL_CLOCKS, "the pulse drain");
        const int stage = round / 2 % STAGES;
        axi_write_ok(env, CRB_MEM_PULSE_STAGE(c, stage), sinc_pulse_taps(0.3 + 0.05 * (round % 7)), uint8_t(stage));
        const uint16_t gain = uint16_t(0x3400 + 0x100 * (round % 8));
        const Plan plan =
            dual ? Plan{{freq_word(-BAND_CENTRE_MHZ + offset), gain, 0}, {freq_word(BAND_CENTRE_MHZ - offset), gain, 0}}
                 : Plan{{freq_word(-60.0 + 11.0 * (round % 11)), gain, 0}, {freq_word(45.0 + offset), gain, 0}};
        write_plan(env, c, plan);
        env.apb_write_ok(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
      }
    }
    env.run(uint64_t(env.rng().range(1000, 3000)));
    round++;
  }
  const uint64_t clocks = env.beat_clocks - start;
  for (int c = 0; c < CHAINS; c++)
    env.check(env.dac_beats[c] - beats_before[c] == clocks,
              format("chain %d moved %llu beats in %llu clocks", c,
                     (unsigned long long)(env.dac_beats[c] - beats_before[c]), (unsigned long long)clocks));
  std::printf("%llu clocks, %d rounds, %d swaps to two-band and %d to one-band tables, %llu DAC beats compared\n",
              (unsigned long long)clocks, round, swaps[1], swaps[0], (unsigned long long)env.compared_beats);
  env.check(swaps[0] > 0 && swaps[1] > 0, "no swap in one of the two directions");
  require_signal(env, clocks / 2);
});

// the new fields on chain 3 and branches 3 to 11, which the reduced build lacks: every source and index
// combination on a branch of its own in every round, and the engine's branch table
TestRegistrar shipped_dualband_fields("shipped_dualband_fields", 200000, [](Env &env) {
  env.check(CHAINS == 4 && BRANCHES == 12, "this test needs the shipped build");
  constexpr int c = 3;
  const Stimulus stimulus = load_stimulus(env);
  env.reset();
  start_timing(env, SYMBOL_CLOCKS);
  file_carriers(env, stimulus, 911);
  write_plan(env, c, dual_band_plan(0x6000));
  env.apb_write_ok(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);

  for (int b = 3; b < BRANCHES; b++)
    tap_register_fields(env, chain_reg(c, CRB_CH_DPD_TAP(b)), format("CRB_CH_DPD_TAP(%d) of chain 3", b));
  for (int b = 3; b < BRANCHES; b++) tap_register_fields(env, engine_tap_reg(b), format("CRB_ADAPT_TAP(%d)", b));

  env.apb_write_ok(chain_reg(c, CRB_CH_CTRL), CRB_CH_CTRL_DPD_BYPASS);
  for (int round = 0; round < 4; round++) {
    const TableSet set = combination_set(env, round);
    write_set(env, c, set);
    swap_and_wait(env, c, 4 * SYMBOL_CLOCKS);
    check_active_taps(env, c, set, format("round %d", round).c_str());
    if (round == 1) env.apb_write_ok(chain_reg(c, CRB_CH_CTRL), 0);
    env.run(4000);
  }
  env.apb_read(chain_reg(c, CRB_CH_CNT_DPD_SAT));
  require_signal(env, 8000);
});

}  // namespace tb
