#include <verilated.h>

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vcrb_accum_unit_top.h"
#include "accum_stimulus.h"
#include "crb_float_adapt.h"
#include "crb_format.h"
#include "crb_model_accum.h"

using namespace crb;

namespace {

constexpr uint64_t WATCHDOG_CLOCKS = 600000;
// branch settings: source and index (unused by the accumulator), data delay, lag
constexpr int TAP_FIELD = 9;
constexpr int BASIS_FIELD = 8;
constexpr int TAP_BITS = NUM_BRANCHES_MAX * TAP_FIELD;
constexpr int EXP_W = 8;
constexpr int ACC_W = 48;

struct TestFailure {
  std::string message;
};

template <typename Wide>
void put_bits(Wide &words, int lsb, int width, uint64_t value) {
  for (int k = 0; k < width; k++) {
    const int bit = lsb + k;
    const uint32_t mask = 1u << (bit % 32);
    if (value >> k & 1)
      words[bit / 32] |= mask;
    else
      words[bit / 32] &= ~mask;
  }
}

template <typename Wide>
uint64_t get_bits(const Wide &words, int lsb, int width) {
  uint64_t value = 0;
  for (int k = 0; k < width; k++) {
    const int bit = lsb + k;
    value |= uint64_t(words[bit / 32] >> (bit % 32) & 1) << k;
  }
  return value;
}

int64_t sign_extend(uint64_t value, int width) {
  const uint64_t sign = uint64_t(1) << (width - 1);
  return int64_t((value ^ sign) - sign);
}

struct Iteration {
  FitConfig cfg;
  uint16_t v_peak = 0;
  std::vector<FitPair> pairs;
  int latency = 1;
};

// what one iteration showed at the ports
struct Outcome {
  uint64_t start = 0;
  uint64_t done = 0;
  BlockExps exps{};
  ProbMemory entry{};
};

class Bench {
public:
  explicit Bench(uint64_t seed) : rng(seed), noise(seed ^ 0x5a5a) {
    context = std::make_unique<VerilatedContext>();
    const std::string seed_arg = format("+verilator+seed+%u", unsigned(seed % 1000000 + 1));
    const char *argv[] = {"accum_unit_tb", "+verilator+rand+reset+2", seed_arg.c_str()};
    context->commandArgs(3, argv);
    top = std::make_unique<Vcrb_accum_unit_top>(context.get());
    top->i_clk = 0;
    top->i_rst_n = 0;
    top->i_start = 0;
    top->i_prob_rd_en = 0;
    top->i_prob_rd_addr = 0;
    top->i_v_peak = 0;
    for (int w = 0; w < 8; w++) top->i_cfg[w] = 0;
    for (int w = 0; w < 3; w++) top->i_pair[w] = 0;
    top->eval();
  }

  ~Bench() { top->final(); }

  std::mt19937_64 rng;
  std::mt19937_64 noise;
  uint64_t cycle = 0;

  // coverage of the run
  int iterations = 0;
  int entries_compared = 0;
  int resets = 0;
  double worst_twin_margin = 0.0;
  std::vector<int> durations;

  int rand_int(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); }

  void fail(const std::string &message) {
    throw TestFailure{format("clock %" PRIu64 ": ", cycle) + message};
  }

  void reset(int length);
  void idle(int clocks) {
    for (int k = 0; k < clocks; k++) clock();
  }
  Outcome run(const Iteration &it, bool read_at_done = true, bool leave_done_clock = false);
  void read_all(Outcome &outcome, bool random_order);
  void check(const Iteration &it, const Outcome &outcome);
  void check_twin(const Iteration &it, const Outcome &outcome);
  void abort_at(const Iteration &it, int offset, int length);
  void apply(const Iteration &it);

private:
  struct Read {
    uint64_t due;
    int addr;
  };

  void clock();
  void drive_pair();
  void sample();
  void check_protocol();

  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vcrb_accum_unit_top> top;

  // inputs of the coming clock
  bool rst_n = true;
  bool previous_rst_n = true;
  bool start = false;
  bool rd_en = false;
  int rd_addr = 0;

  // alignment engine role
  const std::vector<FitPair> *stream = nullptr;
  int latency = 1;
  bool request_open = false;
  uint64_t stream_from = 0;
  int passes_seen = 0;

  // ports seen in the last clock
  bool pass_req = false;
  bool busy = false;
  bool done = false;
  ProbEntry rd_data;
  BlockExps exps{};

  // expected timeline of the running iteration
  bool running = false;
  uint64_t start_clock = 0;
  int expected_duration = 0;
  BlockExps expected_exps{};
  bool exps_known = false;
  BlockExps held_exps{};
  uint64_t overlap_done = ~uint64_t(0);

  std::deque<Read> reads;
  std::vector<std::pair<int, ProbEntry>> answers;
};

void Bench::drive_pair() {
  auto &word = top->i_pair;
  const bool active = stream && request_open && cycle >= stream_from && cycle < stream_from + FIT_PAIRS;
  if (active) {
    const int n = int(cycle - stream_from);
    const FitPair &p = (*stream)[n];
    put_bits(word, 0, 16, uint16_t(p.x.i));
    put_bits(word, 16, 16, uint16_t(p.x.q));
    put_bits(word, 32, 16, uint16_t(p.v.i));
    put_bits(word, 48, 16, uint16_t(p.v.q));
    put_bits(word, 64, 1, n == FIT_PAIRS - 1);
    put_bits(word, 65, 1, n == 0);
    put_bits(word, 66, 1, 1);
    if (n == FIT_PAIRS - 1) request_open = false;
  } else {
    // idle pairs carry random data with valid low
    put_bits(word, 0, 64, noise());
    put_bits(word, 64, 3, 0);
  }
}

void Bench::sample() {
  pass_req = top->o_pass_req;
  busy = top->o_busy;
  done = top->o_done;
  rd_data.re = sign_extend(get_bits(top->o_prob_rd_data, 0, ACC_W), ACC_W);
  rd_data.im = sign_extend(get_bits(top->o_prob_rd_data, ACC_W, ACC_W), ACC_W);
  for (int e = 0; e < BLOCK_EXPS; e++) exps[e] = int(sign_extend(get_bits(top->o_block_exp, EXP_W * e, EXP_W), EXP_W));
}

void Bench::check_protocol() {
  if (!running) {
    if (busy || pass_req || done)
      fail(format("idle unit shows busy %d pass_req %d done %d", busy, pass_req, done));
    if (exps_known && exps != held_exps) fail("o_block_exp changed while idle");
    return;
  }

  const int offset = int(cycle - start_clock);
  const bool busy_expected = offset >= 1 && offset < expected_duration;
  if (busy != busy_expected) fail(format("o_busy %d at start + %d, expected %d", busy, offset, busy_expected));
  if (done != (offset == expected_duration || cycle == overlap_done))
    fail(format("o_done %d at start + %d, expected at start + %d", done, offset, expected_duration));

  bool request_expected = false;
  for (int p = 0; p < CorrAccumModel::PASSES; p++)
    request_expected = request_expected || offset == CorrAccumModel::request_clock(p, latency);
  if (pass_req != request_expected)
    fail(format("o_pass_req %d at start + %d, expected %d (L_a %d)", pass_req, offset, request_expected, latency));

  if (offset >= CorrAccumModel::EXP_DELAY) {
    for (int e = 0; e < BLOCK_EXPS; e++)
      if (exps[e] != expected_exps[e])
        fail(format("o_block_exp[%d] %d expected %d at start + %d", e, exps[e], expected_exps[e], offset));
  } else if (exps_known && exps != held_exps) {
    fail(format("o_block_exp changed at start + %d, before start + %d", offset, CorrAccumModel::EXP_DELAY));
  }
}

void Bench::clock() {
  if (cycle > WATCHDOG_CLOCKS) fail("cycle watchdog expired");

  top->i_rst_n = rst_n;
  top->i_start = start;
  top->i_prob_rd_en = rd_en;
  top->i_prob_rd_addr = rd_addr & 0x1ff;
  drive_pair();
  top->i_clk = 0;
  top->eval();
  sample();

  if (!rst_n && !previous_rst_n && (busy || pass_req || done))
    fail(format("busy %d pass_req %d done %d in a reset clock after the first", busy, pass_req, done));
  previous_rst_n = rst_n;

  if (rst_n) {
    check_protocol();

    // alignment engine answers a request L_a clocks later
    if (pass_req) {
      if (request_open) fail("pass request while the previous pass is still open");
      request_open = true;
      stream_from = cycle + latency;
      passes_seen++;
    }

    if (!reads.empty() && reads.front().due == cycle) {
      answers.push_back({reads.front().addr, rd_data});
      reads.pop_front();
    }
    if (rd_en) reads.push_back({cycle + 2, rd_addr});
  }

  top->i_clk = 1;
  top->eval();
  context->timeInc(1);
  start = false;
  rd_en = false;
  cycle++;
}

void Bench::reset(int length) {
  rst_n = false;
  request_open = false;
  running = false;
  for (int k = 0; k < length; k++) clock();
  rst_n = true;
  reads.clear();
  resets++;
}

void Bench::apply(const Iteration &it) {
  top->i_v_peak = it.v_peak;
  for (int j = 0; j < BASIS_MAX; j++) {
    const BasisEntry &b = it.cfg.basis[j];
    put_bits(top->i_cfg, TAP_BITS + BASIS_FIELD * j, BASIS_FIELD,
             uint64_t(b.used) << 7 | uint64_t(b.branch & 15) << 3 | uint64_t(b.power & 7));
  }
  for (int b = 0; b < NUM_BRANCHES_MAX; b++)
    put_bits(top->i_cfg, TAP_FIELD * b, TAP_FIELD,
             uint64_t(it.cfg.tap[b].mem_delay & 3) << 3 | uint64_t(it.cfg.tap[b].lag & 7));
  stream = &it.pairs;
  latency = it.latency;
}

void Bench::abort_at(const Iteration &it, int offset, int length) {
  apply(it);
  start = true;
  start_clock = cycle;
  expected_duration = CorrAccumModel::duration(latency);
  expected_exps = CorrAccumModel::block_exps(it.cfg, it.v_peak);
  running = true;
  while (int(cycle - start_clock) < offset) clock();

  // the alignment engine shares the reset and stops its pass
  rst_n = false;
  request_open = false;
  running = false;
  exps_known = false;
  for (int k = 0; k < length; k++) clock();
  rst_n = true;
  reads.clear();
  resets++;
}

Outcome Bench::run(const Iteration &it, bool read_at_done, bool leave_done_clock) {
  if (it.pairs.size() != size_t(FIT_PAIRS)) fail("bench error: iteration without 8192 pairs");
  const AccumResult model = CorrAccumModel::run(it.cfg, it.v_peak, it.pairs);
  apply(it);
  passes_seen = 0;
  start = true;
  start_clock = cycle;
  expected_duration = CorrAccumModel::duration(latency);
  expected_exps = model.block_exp;
  running = true;

  Outcome outcome;
  outcome.start = cycle;
  const uint64_t limit = cycle + uint64_t(CorrAccumModel::BUDGET) + 1000;
  answers.clear();
  while (true) {
    // the next start then falls in the done clock, which that run checks
    if (leave_done_clock && int(cycle - start_clock) == expected_duration) {
      outcome.done = cycle;
      overlap_done = cycle;
      break;
    }

    // a read in the done clock must already see the last entry of pass 5
    if (read_at_done && int(cycle - start_clock) == expected_duration) {
      rd_en = true;
      rd_addr = PROB_ENTRIES - 1;
    }
    const uint64_t now = cycle;
    clock();
    if (done && now != overlap_done) {
      outcome.done = now;
      break;
    }
    if (cycle > limit) fail("no o_done within the budget plus 1000 clocks");
  }
  running = false;
  held_exps = model.block_exp;
  exps_known = true;
  if (passes_seen != CorrAccumModel::PASSES) fail(format("%d pass requests, expected 6", passes_seen));

  const int duration = int(outcome.done - outcome.start);
  if (duration > CorrAccumModel::BUDGET) fail(format("duration %d over the budget of 52,000 clocks", duration));
  durations.push_back(duration);
  outcome.exps = exps;
  iterations++;
  return outcome;
}

void Bench::read_all(Outcome &outcome, bool random_order) {
  std::vector<int> order(PROB_ENTRIES);
  for (int t = 0; t < PROB_ENTRIES; t++) order[t] = t;
  if (random_order) std::shuffle(order.begin(), order.end(), rng);
  for (int t : order) {
    rd_en = true;
    rd_addr = t;
    clock();
    if (random_order && rand_int(0, 3) == 0) clock();
  }
  for (int k = 0; k < 4; k++) clock();

  std::vector<bool> seen(PROB_ENTRIES, false);
  for (const auto &answer : answers) {
    if (seen[answer.first] && outcome.entry[answer.first] != answer.second)
      fail(format("two reads of address %d answered differently", answer.first));
    outcome.entry[answer.first] = answer.second;
    seen[answer.first] = true;
  }
  for (int t = 0; t < PROB_ENTRIES; t++)
    if (!seen[t]) fail(format("no answer for address %d", t));
  answers.clear();
}

std::string entry_name(int t) {
  if (t >= MATRIX_ENTRIES) return format("r~_%d", t - MATRIX_ENTRIES);
  for (int a = 0; a < BASIS_MAX; a++)
    for (int b = a; b < BASIS_MAX; b++)
      if (matrix_addr(a, b) == t) return format("R~(%d,%d)", a, b);
  return "?";
}

void Bench::check(const Iteration &it, const Outcome &outcome) {
  const AccumResult model = CorrAccumModel::run(it.cfg, it.v_peak, it.pairs);
  for (int e = 0; e < BLOCK_EXPS; e++)
    if (outcome.exps[e] != model.block_exp[e])
      fail(format("block exponent %d: %d expected %d", e, outcome.exps[e], model.block_exp[e]));
  for (int t = 0; t < PROB_ENTRIES; t++) {
    if (outcome.entry[t] != model.entry[t])
      fail(format("entry %d %s: (%" PRId64 ", %" PRId64 ") expected (%" PRId64 ", %" PRId64 ")", t,
                  entry_name(t).c_str(), outcome.entry[t].re, outcome.entry[t].im, model.entry[t].re,
                  model.entry[t].im));
    entries_compared++;
  }
  const int duration = int(outcome.done - outcome.start);
  if (duration != CorrAccumModel::duration(it.latency))
    fail(format("duration %d, expected %d", duration, CorrAccumModel::duration(it.latency)));
}

// upper bound of |exact - hardware| of one mantissa part, and the exact value
struct PartBound {
  double exact_i = 0;
  double exact_q = 0;
  double error = 0;
};

void Bench::check_twin(const Iteration &it, const Outcome &outcome) {
  const CorrAccumModel::PeakScale scale = CorrAccumModel::peak_scale(it.v_peak);
  const BlockExps &e = outcome.exps;

  // exact scaled basis values and an error bound of each mantissa
  std::vector<std::array<PartBound, BLOCK_EXPS>> value(FIT_PAIRS);
  for (int j = 0; j < BASIS_MAX; j++) {
    if (!CorrAccumModel::used(it.cfg, j)) continue;
    const int k = it.cfg.basis[j].power & 7;
    const DpdTap &tap = it.cfg.tap[it.cfg.basis[j].branch];
    const int delay = tap.mem_delay & 3;
    const int lag = CorrAccumModel::effective_lag(tap.lag);
    for (int n = 0; n < FIT_PAIRS; n++) {
      PartBound &b = value[n][j];
      const std::complex<double> phi = AdaptFloatModel::basis(it.cfg, it.pairs, j, n) * std::ldexp(32768.0, e[j]);
      b.exact_i = phi.real();
      b.exact_q = phi.imag();
      const int data_index = n - delay;
      if (data_index < 0) continue;
      const int mag_index = data_index - lag;
      const Iq &d = it.pairs[data_index].v;
      double magnitude = 0.0;
      if (mag_index >= 0 && mag_index < FIT_PAIRS)
        magnitude = std::hypot(double(it.pairs[mag_index].v.i), double(it.pairs[mag_index].v.q));

      // powers never exceed their exact values, so only a lower bound is carried
      double exact = 65536.0;
      double low = 65536.0;
      const double w1 = magnitude * std::ldexp(1.0, scale.z);
      const double w1_low = std::max(0.0, std::min(65535.0, w1 - std::ldexp(1.0, scale.z)));
      if (k >= 1) {
        exact = w1;
        low = w1_low;
      }
      for (int p = 2; p <= k; p++) {
        const double factor = std::ldexp(1.0, scale.g[p] - 16);
        exact = exact * w1 * factor;
        low = std::max(0.0, std::min(65535.0, low * w1_low * factor - 1.0));
      }
      const double largest = std::max(std::fabs(double(d.i)), std::fabs(double(d.q)));
      double error = largest * (exact - low) * std::ldexp(1.0, -scale.s[k]) + 0.5;
      if (largest * exact * std::ldexp(1.0, -scale.s[k]) + 0.5 >= 32767.0) error += 1.0;
      b.error = error;
    }
  }
  for (int n = 0; n < FIT_PAIRS; n++) {
    PartBound &b = value[n][X_EXP];
    b.exact_i = std::ldexp(double(it.pairs[n].x.i), e[X_EXP]);
    b.exact_q = std::ldexp(double(it.pairs[n].x.q), e[X_EXP]);
    b.error = std::max(std::fabs(b.exact_i - std::max(-32768.0, std::min(32767.0, b.exact_i))),
                       std::fabs(b.exact_q - std::max(-32768.0, std::min(32767.0, b.exact_q))));
  }

  // twin matrix in units of 2^-30, both triangles summed on their own
  AdaptFloatModel::Matrix matrix;
  AdaptFloatModel::Vector cross;
  AdaptFloatModel::correlate(it.cfg, it.pairs, matrix, cross);
  AdaptFloatModel::scale(e, matrix, cross);

  auto bound_of = [&](int a, int b) {
    double sum = 0.0;
    double magnitude = 0.0;
    for (int n = 0; n < FIT_PAIRS; n++) {
      const PartBound &left = value[n][a];
      const PartBound &right = value[n][b];
      const double left_abs = std::fabs(left.exact_i) + std::fabs(left.exact_q);
      const double right_abs = std::fabs(right.exact_i) + std::fabs(right.exact_q);
      sum += left.error * right_abs + right.error * left_abs + 2 * left.error * right.error;
      magnitude += left_abs * right_abs;
    }
    return sum + 1e-12 * magnitude + 1e-6;
  };

  const double unit = std::ldexp(1.0, 30);
  for (int a = 0; a < BASIS_MAX; a++) {
    const ProbEntry &diagonal = outcome.entry[matrix_addr(a, a)];
    if (diagonal.im != 0) fail(format("R~(%d,%d) has imaginary part %" PRId64, a, a, diagonal.im));
    const bool used_a = CorrAccumModel::used(it.cfg, a);
    for (int b = 0; b < BASIS_MAX; b++) {
      const ProbEntry &stored = outcome.entry[matrix_addr(a, b)];
      // lower triangle as the conjugate of the stored upper entry
      const std::complex<double> seen(double(stored.re), b < a ? -double(stored.im) : double(stored.im));
      const std::complex<double> twin = matrix[a][b] * unit;
      const bool used_b = CorrAccumModel::used(it.cfg, b);
      if (!used_a || !used_b) {
        if (stored.re || stored.im) fail(format("entry R~(%d,%d) of an unused basis function is not zero", a, b));
        continue;
      }
      const double bound = bound_of(a, b);
      const double miss = std::max(std::fabs(seen.real() - twin.real()), std::fabs(seen.imag() - twin.imag()));
      if (miss > bound)
        fail(format("R~(%d,%d) differs from the twin by %.4g, bound %.4g", a, b, miss, bound));
      worst_twin_margin = std::max(worst_twin_margin, miss / bound);
    }
    const ProbEntry &stored = outcome.entry[cross_addr(a)];
    if (!used_a) {
      if (stored.re || stored.im) fail(format("r~_%d of an unused basis function is not zero", a));
      continue;
    }
    const std::complex<double> twin = cross[a] * unit;
    const double bound = bound_of(a, X_EXP);
    const double miss = std::max(std::fabs(double(stored.re) - twin.real()), std::fabs(double(stored.im) - twin.imag()));
    if (miss > bound) fail(format("r~_%d differs from the twin by %.4g, bound %.4g", a, miss, bound));
    worst_twin_margin = std::max(worst_twin_margin, miss / bound);
  }
}

// stimulus

FitConfig random_config(Bench &bench, int used_count) {
  FitConfig cfg;
  for (int b = 0; b < NUM_BRANCHES_MAX; b++) {
    cfg.tap[b].mem_delay = bench.rand_int(0, 3);
    cfg.tap[b].lag = bench.rand_int(-4, 3);
  }
  std::vector<int> order(BASIS_MAX);
  for (int j = 0; j < BASIS_MAX; j++) order[j] = j;
  std::shuffle(order.begin(), order.end(), bench.rng);
  for (int k = 0; k < used_count; k++) {
    BasisEntry &entry = cfg.basis[order[k]];
    entry.used = true;
    entry.branch = bench.rand_int(0, NUM_BRANCHES_MAX - 1);
    entry.power = bench.rand_int(0, 7);
  }
  return cfg;
}

// generalized memory polynomial of twelve branches, two powers each
FitConfig gmp_config() {
  FitConfig cfg;
  static const int delays[NUM_BRANCHES_MAX][2] = {{0, 0}, {1, 0}, {2, 0}, {3, 0}, {0, 1},  {0, -1},
                                                  {1, 1}, {1, -1}, {0, 2}, {0, -2}, {2, 1}, {2, -1}};
  for (int b = 0; b < NUM_BRANCHES_MAX; b++) {
    cfg.tap[b].mem_delay = delays[b][0];
    cfg.tap[b].lag = delays[b][1];
  }
  for (int j = 0; j < BASIS_MAX; j++) {
    cfg.basis[j].used = true;
    cfg.basis[j].branch = j < 8 ? 0 : 1 + (j - 8) % 11;
    cfg.basis[j].power = j < 8 ? j : (j < 19 ? 2 : 4);
  }
  return cfg;
}

uint16_t peak_of(const std::vector<FitPair> &pairs) {
  uint32_t largest = 0;
  for (const auto &p : pairs) largest = std::max(largest, uint32_t(int32_t(p.v.i) * p.v.i) + uint32_t(int32_t(p.v.q) * p.v.q));
  // smallest integer bound of the magnitude
  uint32_t root = CorrAccumModel::isqrt(largest);
  if (root * root < largest) root++;
  return uint16_t(root);
}

Iteration make_iteration(FitConfig cfg, std::vector<FitPair> pairs, int latency) {
  Iteration it;
  it.cfg = cfg;
  it.pairs = std::move(pairs);
  it.v_peak = peak_of(it.pairs);
  it.latency = latency;
  return it;
}

void full_check(Bench &bench, const Iteration &it, bool twin = true) {
  Outcome outcome = bench.run(it);
  bench.read_all(outcome, true);
  bench.check(it, outcome);
  if (twin) bench.check_twin(it, outcome);
}

// tests

void test_random(Bench &bench) {
  Iteration it = make_iteration(random_config(bench, BASIS_MAX), random_pairs(bench.rng, 32767), 3);
  full_check(bench, it);
}

void test_ofdm(Bench &bench) {
  Iteration it = make_iteration(gmp_config(), ofdm_pairs(bench.rng, 0.9), 2);
  full_check(bench, it);
}

// every data delay with every lag, powers 0 and 7 on each, over two iterations
void test_shapes(Bench &bench) {
  std::vector<std::pair<int, int>> shapes;
  for (int m = 0; m <= 3; m++)
    for (int l = -2; l <= 2; l++) shapes.push_back({m, l});
  shapes.push_back({1, -4});
  shapes.push_back({2, -3});
  shapes.push_back({3, 3});
  shapes.push_back({0, 3});
  for (int round = 0; round < 2; round++) {
    FitConfig cfg;
    for (int b = 0; b < NUM_BRANCHES_MAX; b++) {
      const auto &shape = shapes[(round * NUM_BRANCHES_MAX + b) % shapes.size()];
      cfg.tap[b].mem_delay = shape.first;
      cfg.tap[b].lag = shape.second;
      cfg.basis[2 * b].used = true;
      cfg.basis[2 * b].branch = b;
      cfg.basis[2 * b].power = 0;
      cfg.basis[2 * b + 1].used = true;
      cfg.basis[2 * b + 1].branch = b;
      cfg.basis[2 * b + 1].power = 7;
    }
    full_check(bench, make_iteration(cfg, ofdm_pairs(bench.rng, 0.95), 1 + round));
  }
}

// every power 0 to 7 on every branch shape of the GMP table with a random used mask
void test_unused(Bench &bench) {
  FitConfig cfg = gmp_config();
  for (int j = 0; j < BASIS_MAX; j++) {
    cfg.basis[j].power = j % 8;
    if (bench.rand_int(0, 2) == 0) cfg.basis[j].used = false;
  }
  // used bit set with a branch beyond the twelve counts as unused
  cfg.basis[5].used = true;
  cfg.basis[5].branch = 12;
  cfg.basis[17].used = true;
  cfg.basis[17].branch = 15;
  full_check(bench, make_iteration(cfg, random_pairs(bench.rng, 20000), 4));
}

void test_vpeak_small(Bench &bench) {
  Iteration it = make_iteration(random_config(bench, BASIS_MAX), ofdm_pairs(bench.rng, 300.0 / 32768), 2);
  full_check(bench, it);
  it = make_iteration(random_config(bench, BASIS_MAX), random_pairs(bench.rng, 3), 2);
  full_check(bench, it);
}

// x far above v, so that its mantissas clamp while the basis values do not
void test_x_clamp(Bench &bench) {
  std::vector<FitPair> pairs = ofdm_pairs(bench.rng, 300.0 / 32768);
  const std::vector<FitPair> loud = random_pairs(bench.rng, 32768);
  for (int n = 0; n < FIT_PAIRS; n++) pairs[n].x = loud[n].x;
  full_check(bench, make_iteration(random_config(bench, BASIS_MAX), pairs, 2));
}

void test_vpeak_full(Bench &bench) {
  std::vector<FitPair> pairs = random_pairs(bench.rng, 32768);
  static const int16_t corners[] = {-32768, 32767};
  for (int k = 0; k < 64; k++) {
    FitPair &p = pairs[bench.rand_int(0, FIT_PAIRS - 1)];
    p.v = Iq{corners[bench.rand_int(0, 1)], corners[bench.rand_int(0, 1)]};
  }
  pairs[0].v = Iq{-32768, -32768};
  pairs[FIT_PAIRS - 1].v = Iq{-32768, -32768};
  Iteration it = make_iteration(random_config(bench, BASIS_MAX), pairs, 1);
  full_check(bench, it);

  // the largest bound the port can carry
  it.v_peak = 65535;
  full_check(bench, it);
}

void test_vpeak_zero(Bench &bench) {
  std::vector<FitPair> pairs = random_pairs(bench.rng, 32767);
  for (auto &p : pairs) p.v = Iq{};
  Iteration it = make_iteration(random_config(bench, BASIS_MAX), pairs, 2);
  it.v_peak = 0;
  full_check(bench, it);
}

// samples beyond i_v_peak saturate their mantissas, where the twin bound does not hold
void test_saturation(Bench &bench) {
  Iteration it = make_iteration(random_config(bench, BASIS_MAX), ofdm_pairs(bench.rng, 0.9), 2);
  it.v_peak = uint16_t(it.v_peak / 3);
  full_check(bench, it, false);
}

// single samples far beyond i_v_peak, one basis entry per power, so each entry is one product
void test_saturation_single(Bench &bench) {
  FitConfig cfg;
  for (int j = 0; j < 8; j++) {
    cfg.basis[j].used = true;
    cfg.basis[j].branch = 0;
    cfg.basis[j].power = j;
  }
  struct Case {
    uint16_t v_peak;
    Iq v;
  };
  // the second case has g_k = 1 at k = 2, 3, 5, 6 and 7
  const Case cases[] = {{1000, Iq{20000, -3000}}, {9830, Iq{-9038, 11945}}, {30000, Iq{-32768, -32768}}};
  for (const Case &c : cases) {
    std::vector<FitPair> pairs(FIT_PAIRS);
    pairs[100].v = c.v;
    pairs[100].x = Iq{1000, 1};
    Iteration it = make_iteration(cfg, pairs, 1);
    it.v_peak = c.v_peak;
    full_check(bench, it, false);
  }
}

// the alignment engine answers after 18 clocks, and 380 is the largest latency within the budget
void test_latency(Bench &bench) {
  full_check(bench, make_iteration(gmp_config(), ofdm_pairs(bench.rng, 0.7), 1));
  full_check(bench, make_iteration(gmp_config(), ofdm_pairs(bench.rng, 0.8), 18));
  full_check(bench, make_iteration(random_config(bench, 20), ofdm_pairs(bench.rng, 0.7), 380));
}

// a second start in the done clock, and the exponents held until start + 16
void test_back_to_back(Bench &bench) {
  Iteration first = make_iteration(gmp_config(), ofdm_pairs(bench.rng, 0.5), 2);
  Iteration second = make_iteration(random_config(bench, 16), random_pairs(bench.rng, 9000), 5);
  Outcome outcome = bench.run(first, true, true);
  outcome = bench.run(second);
  bench.read_all(outcome, false);
  bench.check(second, outcome);
  bench.check_twin(second, outcome);
  outcome = bench.run(first);
  bench.read_all(outcome, true);
  bench.check(first, outcome);
}

void test_reset(Bench &bench) {
  bench.reset(3);
  Iteration it = make_iteration(random_config(bench, BASIS_MAX), ofdm_pairs(bench.rng, 0.8), 2);
  const int duration = CorrAccumModel::duration(it.latency);
  // inside the exponent setup, mid-pass, in the write burst of pass 2, and one clock before done
  const int offsets[] = {5, CorrAccumModel::request_clock(1, it.latency) + 4000,
                         CorrAccumModel::write_clock(130, it.latency), duration - 1};
  for (int offset : offsets) {
    bench.abort_at(it, offset, bench.rand_int(1, 3));
    Iteration clean = make_iteration(random_config(bench, BASIS_MAX), random_pairs(bench.rng, 32767), 3);
    full_check(bench, clean);
  }
}

// more power-ups from random state, each with a short reset and idle clocks
void test_power_on(Bench &bench) {
  for (int k = 0; k < 64; k++) {
    Bench other(bench.rng());
    other.reset(2);
    other.idle(16);
  }
}

struct Test {
  const char *name;
  void (*run)(Bench &);
};

const Test TESTS[] = {
    {"random", test_random},
    {"ofdm", test_ofdm},
    {"shapes", test_shapes},
    {"unused", test_unused},
    {"vpeak_small", test_vpeak_small},
    {"vpeak_full", test_vpeak_full},
    {"x_clamp", test_x_clamp},
    {"vpeak_zero", test_vpeak_zero},
    {"saturation", test_saturation},
    {"saturation_single", test_saturation_single},
    {"latency", test_latency},
    {"back_to_back", test_back_to_back},
    {"reset", test_reset},
    {"power_on", test_power_on},
};

}  // namespace

int main(int argc, char **argv) {
  const char *only = nullptr;
  uint64_t seed = 1;
  for (int k = 1; k < argc; k++) {
    if (!strcmp(argv[k], "--test") && k + 1 < argc) {
      only = argv[++k];
    } else if (!strcmp(argv[k], "--seed") && k + 1 < argc) {
      seed = strtoull(argv[++k], nullptr, 0);
    } else if (!strcmp(argv[k], "--list")) {
      for (const Test &test : TESTS) printf("accum.%s\n", test.name);
      return 0;
    }
  }

  int passed = 0;
  int failed = 0;
  for (const Test &test : TESTS) {
    if (only && strcmp(only, test.name)) continue;
    const std::string name = format("accum.%s", test.name);
    uint64_t test_seed = seed * 7919;
    for (const char *c = test.name; *c; c++) test_seed = test_seed * 31 + uint8_t(*c);
    try {
      Bench bench(test_seed);
      bench.reset(4);
      test.run(bench);
      std::string durations;
      for (int d : bench.durations) durations += format(" %d", d);
      printf("PASS %s (%" PRIu64 " clocks, %d iterations, %d entries compared, twin margin %.3f, durations%s)\n",
             name.c_str(), bench.cycle, bench.iterations, bench.entries_compared, bench.worst_twin_margin,
             durations.c_str());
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
