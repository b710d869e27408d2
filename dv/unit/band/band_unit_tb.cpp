#include <verilated.h>

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <functional>
#include <memory>
#include <random>
#include <regex>
#include <string>
#include <vector>

#include "Vcrb_band_unit_top.h"
#include "crb_format.h"

using namespace crb;

namespace {

constexpr int LANES = NUM_LANES;
constexpr int SPEC_LATENCY_TWO_LANES = 18;
constexpr int SAMPLE_BITS = 16;
constexpr int BAND_BITS = 17;
constexpr uint64_t WATCHDOG_CLOCKS = 2000000;

constexpr double SAMPLE_RATE = 737.28e6;
constexpr double GUARD = 34.32e6;
constexpr double REJECTION_MIN = 60.0;
constexpr int SWEEP_SAMPLES = 8192;
constexpr int SWEEP_POINTS = 256;
constexpr int SWEEP_SETTLE = 64;

struct TestFailure {
  std::string message;
};

[[noreturn]] void fail(const std::string &message) { throw TestFailure{message}; }

struct Iq {
  int32_t i = 0;
  int32_t q = 0;
  bool operator==(const Iq &other) const { return i == other.i && q == other.q; }
  bool operator!=(const Iq &other) const { return !(*this == other); }
};

int32_t sign_extend(uint64_t value, int bits) {
  const uint64_t mask = (uint64_t(1) << bits) - 1;
  value &= mask;
  return int32_t(int64_t(value << (64 - bits)) >> (64 - bits));
}

int64_t floor_shift(int64_t value, int shift) {
  const int64_t divisor = int64_t(1) << shift;
  int64_t quotient = value / divisor;
  if (value % divisor != 0 && value < 0) quotient--;
  return quotient;
}

// the pairs are read from the committed package, relative to the tree; the bench computes the rest
std::string coef_path = "rtl/dpd/crb_band_coef_pkg.sv";

std::vector<int64_t> read_coefficients() {
  std::ifstream file(coef_path);
  if (!file) fail("cannot open " + coef_path);
  std::vector<int64_t> coef;
  const std::regex entry("^\\s*16'sd([0-9]+),?\\s*$");
  std::string line;
  std::smatch match;
  while (std::getline(file, line))
    if (std::regex_match(line, match, entry)) coef.push_back(std::stoll(match[1].str()));
  if (coef.size() != 11) fail(format("%zu coefficients in %s, expected 11", coef.size(), coef_path.c_str()));
  return coef;
}

// one input clock as the reference sees it
struct Beat {
  bool valid = false;
  bool kill = false;
  uint32_t mark = 0;
  std::array<Iq, LANES> sample{};
  uint64_t epoch = 0;
};

struct Expected {
  bool valid = false;
  uint32_t mark = 0;
  std::array<Iq, LANES> sample{};
  std::array<Iq, LANES> band_a{};
  std::array<Iq, LANES> band_b{};
};

class Bench {
public:
  explicit Bench(uint64_t seed) : rng(seed), coef(read_coefficients()) {
    context = std::make_unique<VerilatedContext>();
    const std::string seed_arg = format("+verilator+seed+%u", unsigned(seed % 1000000 + 1));
    const char *argv[] = {"band_unit_tb", "+verilator+rand+reset+2", seed_arg.c_str()};
    context->commandArgs(3, argv);
    top = std::make_unique<Vcrb_band_unit_top>(context.get());
    top->i_clk = 0;
    top->i_rst_n = 0;
    top->eval();
    latency = top->o_latency;
    if (LANES == 2 && latency != SPEC_LATENCY_TWO_LANES)
      fail(format("latency %d clocks at two lanes, the specification's is %d", latency, SPEC_LATENCY_TWO_LANES));
    if ((latency * LANES) % 2 != 0) fail(format("latency of %d samples is odd", latency * LANES));
  }

  ~Bench() { top->final(); }

  // one clock with the given inputs; the outputs seen in that clock are checked
  void step(bool rst_n, bool flush, bool valid, uint32_t mark, const std::array<Iq, LANES> &sample) {
    if (cycle > WATCHDOG_CLOCKS) fail("cycle watchdog expired");
    top->i_rst_n = rst_n;
    top->i_flush = flush;
    top->i_valid = valid;
    top->i_mark = mark;
    for (int l = 0; l < LANES; l++)
      top->i_sample[l] = (uint32_t(uint16_t(sample[l].q)) << 16) | uint16_t(sample[l].i);
    top->i_clk = 0;
    top->eval();

    Beat beat;
    beat.kill = flush || !rst_n;
    beat.valid = valid && !beat.kill;
    beat.mark = mark;
    if (beat.valid) beat.sample = sample;
    epoch += beat.kill;
    beat.epoch = epoch;
    beats.push_back(beat);

    // the registers hold their random power-up values until the first clock edge in reset
    if (reset_seen) check(expected(cycle));
    reset_seen = reset_seen || !rst_n;

    top->i_clk = 1;
    top->eval();
    context->timeInc(1);
    cycle++;
  }

  void idle(bool rst_n = true) { step(rst_n, false, false, 0, {}); }

  void reset(int clocks) {
    for (int c = 0; c < clocks; c++) idle(false);
  }

  std::array<Iq, LANES> random_pair() {
    std::array<Iq, LANES> pair;
    for (auto &s : pair) s = {int32_t(int16_t(rng())), int32_t(int16_t(rng()))};
    return pair;
  }

  std::mt19937_64 rng;
  std::vector<int64_t> coef;
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vcrb_band_unit_top> top;
  int latency = 0;
  uint64_t cycle = 0;
  uint64_t epoch = 0;
  uint64_t valid_out = 0;
  uint64_t kills = 0;
  int32_t largest_band = 0;
  std::vector<Beat> beats;
  std::vector<std::array<Iq, LANES>> seen_a;
  std::vector<std::array<Iq, LANES>> seen_b;
  bool record = false;
  bool reset_seen = false;
  std::string note;

private:
  // a sample of another beat counts only if that beat was valid and no reset or flush came between
  Iq history(int64_t number, uint64_t center_epoch) const {
    const int64_t beat = number >= 0 ? number / LANES : -1;
    if (beat < 0 || beat >= int64_t(beats.size())) return {};
    const Beat &entry = beats[beat];
    if (!entry.valid || entry.epoch != center_epoch) return {};
    return entry.sample[number % LANES];
  }

  Expected expected(uint64_t now) const {
    Expected result;
    if (now < uint64_t(latency)) return result;
    const uint64_t entry = now - latency;
    const Beat &beat = beats[entry];
    if (!beat.valid) return result;
    for (uint64_t c = entry + 1; c < now; c++)
      if (beats[c].kill) return result;
    result.valid = true;
    result.mark = beat.mark;
    for (int l = 0; l < LANES; l++) {
      const int64_t number = int64_t(entry) * LANES + l;
      const Iq center = beat.sample[l];
      int64_t hilbert_i = 0;
      int64_t hilbert_q = 0;
      for (size_t m = 0; m < coef.size(); m++) {
        const int64_t offset = 2 * int64_t(m) + 1;
        const Iq older = history(number - offset, beat.epoch);
        const Iq newer = history(number + offset, beat.epoch);
        hilbert_i += coef[m] * (older.i - newer.i);
        hilbert_q += coef[m] * (older.q - newer.q);
      }
      const int64_t band_b_i = floor_shift(int64_t(center.i) * 32768 - hilbert_q + 32768, 16);
      const int64_t band_b_q = floor_shift(int64_t(center.q) * 32768 + hilbert_i + 32768, 16);
      result.sample[l] = center;
      result.band_b[l] = {int32_t(band_b_i), int32_t(band_b_q)};
      result.band_a[l] = {int32_t(center.i - band_b_i), int32_t(center.q - band_b_q)};
    }
    return result;
  }

  void check(const Expected &want) {
    const bool valid = top->o_valid;
    if (valid != want.valid) fail(format("clock %" PRIu64 ": o_valid %d expected %d", cycle, valid, want.valid));
    if (valid && top->o_mark != want.mark)
      fail(format("clock %" PRIu64 ": o_mark %u expected %u", cycle, unsigned(top->o_mark), want.mark));
    std::array<Iq, LANES> band_a;
    std::array<Iq, LANES> band_b;
    for (int l = 0; l < LANES; l++) {
      const uint32_t word = top->o_sample[l];
      const Iq sample = {sign_extend(word, SAMPLE_BITS), sign_extend(word >> 16, SAMPLE_BITS)};
      const uint64_t a = top->o_band_a[l];
      const uint64_t b = top->o_band_b[l];
      band_a[l] = {sign_extend(a, BAND_BITS), sign_extend(a >> BAND_BITS, BAND_BITS)};
      band_b[l] = {sign_extend(b, BAND_BITS), sign_extend(b >> BAND_BITS, BAND_BITS)};
      // an idle beat carries zero samples
      if (sample != want.sample[l] || band_a[l] != want.band_a[l] || band_b[l] != want.band_b[l])
        fail(format("clock %" PRIu64 " lane %d valid %d: u (%d, %d) u_A (%d, %d) u_B (%d, %d), expected u (%d, %d) "
                    "u_A (%d, %d) u_B (%d, %d)",
                    cycle, l, want.valid, sample.i, sample.q, band_a[l].i, band_a[l].q, band_b[l].i, band_b[l].q,
                    want.sample[l].i, want.sample[l].q, want.band_a[l].i, want.band_a[l].q, want.band_b[l].i,
                    want.band_b[l].q));
      for (int32_t value : {band_a[l].i, band_a[l].q, band_b[l].i, band_b[l].q})
        largest_band = std::max(largest_band, std::abs(value));
    }
    if (valid) valid_out++;
    if (record && valid) {
      seen_a.push_back(band_a);
      seen_b.push_back(band_b);
    }
  }
};

int16_t clamp16(double value) {
  return int16_t(std::lround(std::max(-32768.0, std::min(32767.0, value))));
}

void flush_out(Bench &bench) {
  for (int c = 0; c < bench.latency + 2; c++) bench.idle();
}

void test_random(Bench &bench) {
  bench.reset(3);
  for (int c = 0; c < 20000; c++) {
    const bool valid = bench.rng() % 10 != 0;
    bench.step(true, false, valid, uint32_t(bench.rng() % 8), bench.random_pair());
  }
  flush_out(bench);
}

// steps between the rails' extremes drive the Hilbert sums to their bounds
void test_full_scale(Bench &bench) {
  bench.reset(3);
  std::array<int32_t, 2> level = {32767, -32768};
  std::array<int, 2> left = {0, 0};
  for (int c = 0; c < 20000; c++) {
    std::array<Iq, LANES> pair;
    for (int l = 0; l < LANES; l++) {
      for (int rail = 0; rail < 2; rail++) {
        if (left[rail] == 0) {
          level[rail] = level[rail] == 32767 ? -32768 : 32767;
          left[rail] = int(bench.rng() % 60) + 1;
        }
        left[rail]--;
      }
      // every few blocks, one sample of the opposite extreme in the middle of a step
      const bool flip = bench.rng() % 97 == 0;
      pair[l] = {flip ? -1 - level[0] : level[0], level[1]};
    }
    bench.step(true, false, true, uint32_t(c % 8), pair);
  }
  flush_out(bench);
  if (bench.largest_band < 50000) fail(format("largest u_A or u_B part only %d", bench.largest_band));
}

void test_tones(Bench &bench) {
  bench.reset(3);
  const double frequencies[] = {1.0e6, -50.0e6, 120.0e6, -184.32e6, 184.32e6, 300.0e6, -368.0e6, 368.64e6};
  int64_t number = 0;
  for (double frequency : frequencies) {
    const double step = 2.0 * M_PI * frequency / SAMPLE_RATE;
    for (int c = 0; c < 1500; c++) {
      std::array<Iq, LANES> pair;
      for (int l = 0; l < LANES; l++, number++) {
        pair[l] = {clamp16(32767.0 * std::cos(step * number)), clamp16(32767.0 * std::sin(step * number))};
        // a real tone on I only in every other block
        if ((number / 3000) % 2) pair[l].q = 0;
      }
      bench.step(true, false, true, 0, pair);
    }
  }
  flush_out(bench);
}

void test_sparse_valid(Bench &bench) {
  bench.reset(3);
  for (int c = 0; c < 20000; c++) {
    const int phase = (c / 500) % 3;
    const bool valid = phase == 0 ? bench.rng() % 10 < 3 : phase == 1 ? bench.rng() % 40 != 0 : (c / 17) % 2 == 0;
    bench.step(true, false, valid, uint32_t(bench.rng() % 8), bench.random_pair());
  }
  flush_out(bench);
}

// flushes at random distances, back to back, and one reset, all in mid-stream
void test_flush(Bench &bench) {
  bench.reset(3);
  int next = 40;
  for (int c = 0; c < 20000; c++) {
    bool flush = false;
    if (--next == 0) {
      flush = true;
      const int kind = int(bench.rng() % 5);
      next = kind == 0 ? 1 : kind == 1 ? int(bench.rng() % bench.latency) + 1 : int(bench.rng() % 300) + 1;
      bench.kills++;
    }
    if (c == 10007) {
      bench.reset(4);
      bench.kills++;
    }
    const bool valid = bench.rng() % 8 != 0;
    bench.step(true, flush, valid, uint32_t(bench.rng() % 8), bench.random_pair());
  }
  flush_out(bench);
  if (bench.kills < 50) fail(format("only %" PRIu64 " flushes", bench.kills));
}

// latency of a lone beat after reset
void test_latency(Bench &bench) {
  bench.reset(3);
  bench.step(true, false, true, 5, {});
  int clocks = 1;
  while (!bench.top->o_valid && clocks < 100) {
    bench.idle();
    clocks++;
  }
  // the outputs read after a clock's edge are those of the next clock
  if (clocks != bench.latency) fail(format("lone beat left after %d clocks, expected %d", clocks, bench.latency));
  flush_out(bench);
}

// two tones in each half per run; the other half's level at every tone's own frequency
void test_rejection(Bench &bench) {
  const double bin = SAMPLE_RATE / SWEEP_SAMPLES;
  const int low = int(std::ceil(GUARD / bin));
  const int high = int(std::floor((SAMPLE_RATE / 2.0 - GUARD) / bin));
  const int clocks = (SWEEP_SETTLE + SWEEP_SAMPLES) / LANES;
  const double amplitude = 0.24 * 32767.0;
  std::vector<int> grid;
  for (int point = 0; point < SWEEP_POINTS; point++) grid.push_back(low + (high - low) * point / (SWEEP_POINTS - 1));
  double worst = 1e9;
  double worst_frequency = 0.0;
  for (int run = 0; run < SWEEP_POINTS / 2; run++) {
    const int half = SWEEP_POINTS / 2;
    // positive bins are wanted in u_B, negative bins in u_A
    const std::array<int, 4> tones = {grid[run], grid[run + half], -grid[SWEEP_POINTS - 1 - run],
                                      -grid[half - 1 - run]};
    bench.reset(3);
    bench.seen_a.clear();
    bench.seen_b.clear();
    bench.record = true;
    int64_t number = 0;
    for (int c = 0; c < clocks + bench.latency; c++) {
      std::array<Iq, LANES> pair;
      for (int l = 0; l < LANES; l++, number++) {
        std::complex<double> value = 0;
        for (int t = 0; t < 4; t++)
          value += std::polar(amplitude, 2.0 * M_PI * double(tones[t]) * double(number % SWEEP_SAMPLES) /
                                                 SWEEP_SAMPLES + t);
        pair[l] = {clamp16(value.real()), clamp16(value.imag())};
      }
      bench.step(true, false, true, 0, pair);
    }
    bench.record = false;
    if (int(bench.seen_a.size()) < clocks) fail("too few output beats in the sweep");
    // correlate over whole periods, after the history has filled
    for (int tone : tones) {
      std::complex<double> at_a = 0;
      std::complex<double> at_b = 0;
      for (int n = 0; n < SWEEP_SAMPLES; n++) {
        const int index = SWEEP_SETTLE + n;
        const Iq a = bench.seen_a[index / LANES][index % LANES];
        const Iq b = bench.seen_b[index / LANES][index % LANES];
        const std::complex<double> turn = std::polar(1.0, -2.0 * M_PI * double(tone) * n / SWEEP_SAMPLES);
        at_a += std::complex<double>(a.i, a.q) * turn;
        at_b += std::complex<double>(b.i, b.q) * turn;
      }
      const double wanted = std::abs(tone > 0 ? at_b : at_a);
      const double other = std::max(std::abs(tone > 0 ? at_a : at_b), 1e-9);
      const double rejection = 20.0 * std::log10(wanted / other);
      if (rejection < worst) {
        worst = rejection;
        worst_frequency = tone * bin;
      }
    }
    flush_out(bench);
  }
  bench.note = format(", rejection %.2f dB at %.2f MHz, the worst of %d tones per half from %.2f to %.2f MHz", worst,
                      worst_frequency / 1e6, SWEEP_POINTS, low * bin / 1e6, high * bin / 1e6);
  if (worst < REJECTION_MIN) fail(format("rejection %.2f dB under %.0f dB", worst, REJECTION_MIN));
}

struct Test {
  const char *name;
  std::function<void(Bench &)> run;
};

const Test TESTS[] = {
    {"random", test_random},
    {"full_scale", test_full_scale},
    {"tones", test_tones},
    {"sparse_valid", test_sparse_valid},
    {"flush", test_flush},
    {"latency", test_latency},
    {"rejection", test_rejection},
};

}  // namespace

int main(int argc, char **argv) {
  const char *only = nullptr;
  uint64_t seed = 1;
  for (int k = 1; k < argc; k++) {
    if (!strcmp(argv[k], "--test") && k + 1 < argc) {
      only = argv[++k];
    } else if (!strcmp(argv[k], "--coef") && k + 1 < argc) {
      coef_path = argv[++k];
    } else if (!strcmp(argv[k], "--seed") && k + 1 < argc) {
      seed = strtoull(argv[++k], nullptr, 0);
    } else if (!strcmp(argv[k], "--list")) {
      for (const Test &test : TESTS) printf("band.%s.l%d\n", test.name, LANES);
      return 0;
    }
  }

  int passed = 0;
  int failed = 0;
  for (const Test &test : TESTS) {
    if (only && strcmp(only, test.name)) continue;
    const std::string name = format("band.%s.l%d", test.name, LANES);
    uint64_t test_seed = seed * 7919 + LANES;
    for (const char *c = test.name; *c; c++) test_seed = test_seed * 31 + uint8_t(*c);
    try {
      Bench bench(test_seed);
      test.run(bench);
      if (bench.valid_out == 0) fail("no valid output beat");
      printf("PASS %s (%" PRIu64 " clocks, %" PRIu64 " beats compared, largest band part %d%s)\n", name.c_str(),
             bench.cycle, bench.valid_out, bench.largest_band, bench.note.c_str());
      passed++;
    } catch (const TestFailure &failure) {
      printf("FAIL %s: %s\n", name.c_str(), failure.message.c_str());
      failed++;
    }
    fflush(stdout);
  }
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
