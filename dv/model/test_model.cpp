#include <algorithm>
#include <cctype>
#include <cmath>
#include <cstdarg>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <functional>
#include <iterator>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "../../sw/crb_dfe_regs.h"
#include "crb_duc_tables.h"
#include "crb_model_band.h"
#include "crb_float_cfr.h"
#include "crb_model_cfr.h"
#include "crb_model_dpd.h"
#include "crb_model_duc.h"
#include "crb_model_rf.h"
#include "crb_format.h"
#include "crb_model_timing.h"
#include "crb_model_top.h"

using namespace crb;
using Complex = std::complex<double>;

namespace {

std::string work_dir = ".";
std::string spectrum_script;
int checks_passed = 0;
int checks_failed = 0;
std::vector<std::string> failures;

void check(bool ok, const std::string &name, const std::string &detail = "") {
  if (ok) {
    ++checks_passed;
  } else {
    ++checks_failed;
    failures.push_back(name);
  }
  std::printf("%s %s%s%s\n", ok ? "PASS" : "FAIL", name.c_str(), detail.empty() ? "" : ": ",
              detail.c_str());
}

uint32_t freq_word(double hz) { return uint32_t(int64_t(std::llround(hz / 737.28e6 * 4294967296.0))); }

Iq quantize(Complex value) {
  Iq s;
  s.i = int16_t(saturate(std::llround(value.real() * 32768.0), 16));
  s.q = int16_t(saturate(std::llround(value.imag() * 32768.0), 16));
  return s;
}

Complex to_complex(const Iq &s) { return Complex(s.i, s.q) / 32768.0; }

// interpolator response on the output grid, built from the tables alone
std::vector<double> table_response() {
  std::vector<double> halfband(47, 0.0);
  for (int i = 0; i < duc::HB_TAPS; ++i) halfband[2 * i] = duc::HB_COEF[i] / 32768.0;
  halfband[2 * duc::HB_DELAY + 1] = 1.0;
  std::vector<double> response(3 * 46 + duc::X3_TAPS, 0.0);
  for (int m = 0; m < 47; ++m)
    for (int k = 0; k < duc::X3_TAPS; ++k) response[3 * m + k] += halfband[m] * duc::X3_COEF[k] / 32768.0;
  return response;
}

double x3_phase_gain() {
  double worst = 0.0;
  for (int p = 0; p < duc::X3_PHASES; ++p) {
    double sum = 0.0;
    for (int i = 0; i < duc::X3_PHASE_TAPS; ++i) sum += std::abs(duc::X3_COEF[3 * i + p]) / 32768.0;
    worst = std::max(worst, sum);
  }
  return worst;
}

// one chain's upconverter with the slot timing and the register file's plan handshake
struct DucBench {
  TimingModel timing;
  DucModel duc;
  int carriers;
  bool strobe = false;
  bool dl = true;
  bool flush = false;
  bool armed = false;
  bool inflight = false;
  int inflight_clocks = 0;
  CarrierConfig cfg[NUM_CARRIERS_MAX];
  bool tvalid[NUM_CARRIERS_MAX] = {};
  std::function<Iq(int, uint64_t)> source = [](int, uint64_t) { return Iq{}; };
  uint64_t accepted[NUM_CARRIERS_MAX] = {};
  uint64_t clock = 0;
  TimingOutputs slot;
  Beat out;

  explicit DucBench(int num_carriers) : duc(num_carriers), carriers(num_carriers) {}

  Beat step() {
    slot = timing.step(strobe, dl);
    duc.set_slot(slot.slot_start, slot.slot_sym, slot.slot_dl);
    duc.set_flush(flush);
    duc.set_plan(armed, inflight);
    for (int k = 0; k < carriers; ++k) {
      duc.set_carrier(k, cfg[k]);
      duc.set_input(k, tvalid[k], pack_iq(source(k, accepted[k])));
    }
    out = duc.step();
    for (int k = 0; k < carriers; ++k)
      if (tvalid[k] && duc.events().tready[k]) ++accepted[k];

    // register file: taken ends armed, flush returns an in-flight plan to idle
    if (duc.events().plan_taken) {
      armed = false;
      inflight = true;
      inflight_clocks = 0;
    }
    if (inflight && (flush || ++inflight_clocks > 300)) inflight = false;
    ++clock;
    return out;
  }
};

void test_timing() {
  TimingModel timing;
  std::vector<int> strobes = {5, 20, 31, 32, 40};
  int errors = 0;
  int syms = 0;
  bool ok = true;
  for (int t = 0; t < 60; ++t) {
    bool strobe = false;
    for (int s : strobes) strobe = strobe || s == t;
    const bool dl = t >= 30;
    TimingOutputs o = timing.step(strobe, dl);
    const bool slot_clock = t >= 7 && (t - 7) % 3 == 0;
    ok = ok && o.started == (t >= 7) && o.slot_start == slot_clock;
    const bool expect_sym = t == 7 || t == 22 || t == 34 || t == 43;
    const bool expect_err = t == 33 || t == 42;
    ok = ok && o.slot_sym == expect_sym && o.strobe_err == expect_err;
    if (slot_clock) ok = ok && o.slot_dl == (t - 2 >= 30);
    errors += o.strobe_err;
    syms += o.slot_sym;
  }
  check(ok, "timing: grid, on- and off-grid strobes, dl", format("%d sym, %d errors", syms, errors));
}

void test_nco() {
  double worst = 0.0;
  double worst_bound = 0.0;
  bool in_range = true;
  for (uint32_t phase = 0; phase < (1u << 17); ++phase) {
    const uint32_t theta = phase << 15;
    const Oscillator osc = nco_lookup(theta);
    const Complex value(osc.cos, osc.sin);
    const double turn = 2.0 * M_PI / 131072.0;
    worst = std::max(worst, std::abs(value - 32767.0 * std::polar(1.0, turn * (phase + 0.5))));
    for (double edge : {0.0, 1.0})
      worst_bound = std::max(worst_bound, std::abs(value - 32768.0 * std::polar(1.0, turn * (phase + edge))));
    in_range = in_range && std::abs(osc.cos) <= 32767 && std::abs(osc.sin) <= 32767;
  }
  check(in_range && worst <= 1.05, "nco: every 17-bit phase against 32767 exp(j theta)",
        format("peak error %.3f LSB, documented 1.04", worst));
  check(worst_bound < 3.0, "nco: error bound over the dropped phase bits",
        format("%.3f LSB against full scale", worst_bound));
}

void test_tables() {
  bool table_ok = true;
  for (int j = 0; j < duc::NCO_TABLE_SIZE; ++j)
    table_ok = table_ok && duc::NCO_TABLE[j] == std::lround(65534.0 * std::sin((j + 0.5) * M_PI / 512.0));
  check(table_ok, "tables: NCO quarter wave is round(65534 sin((j + 0.5) pi / 512))");

  int hb_sum = 0;
  bool symmetric = true;
  for (int i = 0; i < duc::HB_TAPS; ++i) {
    hb_sum += duc::HB_COEF[i];
    symmetric = symmetric && duc::HB_COEF[i] == duc::HB_COEF[duc::HB_TAPS - 1 - i];
  }
  for (int i = 0; i < duc::X3_TAPS; ++i) symmetric = symmetric && duc::X3_COEF[i] == duc::X3_COEF[duc::X3_TAPS - 1 - i];
  bool phases = true;
  for (int p = 0; p < duc::X3_PHASES; ++p) {
    int sum = 0;
    for (int i = 0; i < duc::X3_PHASE_TAPS; ++i) sum += duc::X3_COEF[3 * i + p];
    phases = phases && sum == 32768;
  }
  check(hb_sum == 32768 && symmetric && phases,
        "tables: filters symmetric, half-band and every x3 phase sum to 32768", format("half-band %d", hb_sum));
}

void test_impulse() {
  const std::vector<double> response = table_response();
  double sum = 0.0;
  for (double r : response) sum += r;
  check(std::abs(sum - 6.0) < 1e-9, "tables: half-band and x3 sum to the interpolation gain",
        format("%.9f", sum));

  DucBench bench(1);
  bench.cfg[0] = CarrierConfig{true, 0x4000, 0, 0};
  bench.armed = true;
  bench.tvalid[0] = true;
  const uint64_t impulse_at = 40;
  const int amplitude = 16384;
  bench.source = [&](int, uint64_t n) {
    Iq s;
    if (n == impulse_at) s.i = int16_t(amplitude);
    return s;
  };

  std::vector<Iq> samples;
  int64_t first_valid = -1;
  int64_t first_sym = -1;
  int64_t taken_at = -1;
  for (int t = 0; t < 600; ++t) {
    bench.strobe = t == 0;
    Beat b = bench.step();
    if (bench.duc.events().plan_taken) taken_at = t;
    if (b.valid) {
      if (first_valid < 0) first_valid = t;
      if (b.sym && first_sym < 0) first_sym = t;
      samples.push_back(b.sample[0]);
      samples.push_back(b.sample[1]);
    }
  }

  // strobe in clock 0, first slot in clock 2, its first pair LATENCY later
  check(taken_at == 3 && first_valid == 2 + DucModel::LATENCY && first_sym == first_valid,
        "impulse: plan taken at slot + 1, first pair at slot + 22 with sym",
        format("taken %lld, first valid %lld, sym %lld", (long long)taken_at, (long long)first_valid,
               (long long)first_sym));

  const double bound = (0.5 * x3_phase_gain() + 0.5) + 0.5;
  double worst = 0.0;
  int peak_index = -1;
  double peak = 0.0;
  const size_t start = 6 * impulse_at;
  for (size_t j = 0; j < samples.size(); ++j) {
    double expect_i = 0.0;
    double expect_q = 0.0;
    if (j >= start && j < start + response.size()) {
      expect_i = amplitude * response[j - start] * 32767.0 / 32768.0;
      expect_q = amplitude * response[j - start] / 32768.0;
    }
    worst = std::max(worst, std::abs(samples[j].i - expect_i));
    worst = std::max(worst, std::abs(samples[j].q - expect_q));
    if (samples[j].i > peak) {
      peak = samples[j].i;
      peak_index = int(j) - int(start);
    }
  }
  check(samples.size() > start + response.size() && worst <= bound,
        "impulse: output equals the table response",
        format("%zu samples, worst error %.2f LSB, bound %.2f", samples.size(), worst, bound));
  check(peak_index == 80 || peak_index == 81, "impulse: response centre 80.5 samples after the input",
        format("peak at %d", peak_index));
}

void test_float_twin(bool quantized) {
  const int carriers = 3;
  DucBench bench(carriers);
  DucFloatModel twin(carriers);
  twin.use_quantized_coefficients(quantized);
  const uint16_t gains[carriers] = {0x4000, 0x3000, 0x5000};
  const double freqs[carriers] = {-150.0e6, 20.0e6, 171.3e6};
  const uint32_t phases[carriers] = {0, 0x40000000u, 0x12345678u};
  for (int k = 0; k < carriers; ++k) {
    bench.cfg[k] = CarrierConfig{true, gains[k], freq_word(freqs[k]), phases[k]};
    twin.set_carrier(k, true, gains[k] / 16384.0, freq_word(freqs[k]), phases[k]);
    bench.tvalid[k] = true;
  }
  bench.armed = true;

  std::mt19937 rng(7);
  std::uniform_real_distribution<double> uniform(-0.2, 0.2);
  std::vector<std::vector<Iq>> inputs(carriers);
  for (int k = 0; k < carriers; ++k)
    for (int n = 0; n < 4000; ++n) inputs[k].push_back(quantize(Complex(uniform(rng), uniform(rng))));
  bench.source = [&](int k, uint64_t n) { return n < inputs[k].size() ? inputs[k][n] : Iq{}; };

  std::vector<Complex> fixed;
  uint32_t start_acc[carriers] = {};
  for (int t = 0; t < 3 * 3900; ++t) {
    bench.strobe = t == 0;
    Beat b = bench.step();
    // accumulator of NCO clock first slot + 13, for the twin's first sample
    if (t == 2 + 13)
      for (int k = 0; k < carriers; ++k) start_acc[k] = bench.duc.accumulator(k) - 2u * bench.cfg[k].freq;
    if (b.valid) {
      fixed.push_back(to_complex(b.sample[0]));
      fixed.push_back(to_complex(b.sample[1]));
    }
  }
  for (int k = 0; k < carriers; ++k) twin.set_accumulator(k, start_acc[k]);

  std::vector<Complex> ideal;
  for (size_t n = 0; ideal.size() < fixed.size(); ++n) {
    std::vector<Complex> in(carriers);
    for (int k = 0; k < carriers; ++k) in[k] = n < inputs[k].size() ? to_complex(inputs[k][n]) : Complex{};
    for (const Complex &y : twin.slot(in)) ideal.push_back(y);
  }

  // error bound from the tables: rounding, coefficient quantization, oscillator
  double hb_gain = 0.0, hb_quant = 0.0, x3_quant = 0.0;
  for (int i = 0; i < duc::HB_TAPS; ++i) {
    hb_gain += std::abs(duc::HB_COEF[i]) / 32768.0;
    if (!quantized) hb_quant += std::abs(duc::HB_COEF[i] / 32768.0 - duc::HB_COEF_IDEAL[i]);
  }
  for (int p = 0; p < duc::X3_PHASES; ++p) {
    double q = 0.0;
    for (int i = 0; !quantized && i < duc::X3_PHASE_TAPS; ++i)
      q += std::abs(duc::X3_COEF[3 * i + p] / 32768.0 - duc::X3_COEF_IDEAL[3 * i + p]);
    x3_quant = std::max(x3_quant, q);
  }
  double nco_error = 0.0;
  for (uint32_t phase = 0; phase < (1u << 17); ++phase) {
    const Oscillator osc = nco_lookup(phase << 15);
    for (double edge : {0.0, 1.0})
      nco_error = std::max(nco_error, std::abs(Complex(osc.cos, osc.sin) / 32768.0 -
                                               std::polar(1.0, 2.0 * M_PI / 131072.0 * (phase + edge))));
  }
  const double lsb = std::sqrt(0.5) / 32768.0;
  double bound = 0.0;
  for (int k = 0; k < carriers; ++k) {
    const double x_max = 0.2 * std::sqrt(2.0) * gains[k] / 16384.0;
    const double u_max = x_max * hb_gain;
    const double y_max = u_max * x3_phase_gain();
    const double e_x = lsb;
    const double e_u = e_x * hb_gain + hb_quant * x_max + lsb;
    const double e_y = e_u * x3_phase_gain() + x3_quant * u_max + lsb;
    bound += e_y + y_max * nco_error;
  }
  bound += lsb;

  // expected error power: independent uniform roundings and the oscillator's mean error
  const std::vector<double> response = table_response();
  double response_energy = 0.0, hb_energy = 0.0, x3_energy = 0.0, nco_power = 0.0;
  for (double r : response) response_energy += r * r;
  for (int i = 0; i < duc::HB_TAPS; ++i) hb_energy += std::pow(duc::HB_COEF[i] / 32768.0, 2);
  for (int p = 0; p < duc::X3_PHASES; ++p) {
    double e = 0.0;
    for (int i = 0; i < duc::X3_PHASE_TAPS; ++i) e += std::pow(duc::X3_COEF[3 * i + p] / 32768.0, 2);
    x3_energy += e / duc::X3_PHASES;
  }
  for (uint32_t phase = 0; phase < (1u << 17); ++phase) {
    const Oscillator osc = nco_lookup(phase << 15);
    for (double part : {0.125, 0.375, 0.625, 0.875})
      nco_power += std::norm(Complex(osc.cos, osc.sin) / 32768.0 -
                             std::polar(1.0, 2.0 * M_PI / 131072.0 * (phase + part))) / 4.0;
  }
  nco_power /= 131072.0;
  const double rounding = 2.0 / 12.0 / (32768.0 * 32768.0);
  double expected_power = rounding;
  for (int k = 0; k < carriers; ++k) {
    const double x_power = 2.0 * 0.04 / 3.0 * std::pow(gains[k] / 16384.0, 2);
    const double u_power = (rounding * (hb_energy + 1.0) / 2.0 + rounding / 2.0);
    expected_power += u_power * x3_energy + rounding + x_power * response_energy / 6.0 * nco_power;
  }

  double worst = 0.0, power = 0.0, error_power = 0.0;
  Complex bias;
  const size_t settle = 6 * 30;
  for (size_t j = settle; j < fixed.size(); ++j) {
    bias += fixed[j] - ideal[j];
    const double error = std::abs(fixed[j] - ideal[j]);
    worst = std::max(worst, error);
    error_power += error * error;
    power += std::norm(ideal[j]);
  }
  const size_t count = fixed.size() - settle;
  const double rms = std::sqrt(error_power / count), expected_rms = std::sqrt(expected_power);
  // round half up leaves no bias worth measuring, a truncation would leave half an LSB
  bias /= double(count);
  if (quantized)
    check(std::abs(bias.real()) * 32768.0 < 0.1 && std::abs(bias.imag()) * 32768.0 < 0.1,
          "float twin, fixed coefficients: no rounding bias",
          format("mean error %.3f%+.3fj LSB, limit 0.1", bias.real() * 32768.0, bias.imag() * 32768.0));
  if (quantized)
    check(rms <= 1.25 * expected_rms, "float twin, fixed coefficients: error power as rounding predicts",
          format("rms %.3f LSB, predicted %.3f LSB, limit 1.25 x", rms * 32768.0, expected_rms * 32768.0));
  check(count > 20000 && worst <= bound,
        quantized ? "float twin, fixed coefficients: fixed model within the rounding bound"
                  : "float twin, design coefficients: fixed model within the quantization bound",
        format("%zu samples, worst %.2f LSB, bound %.2f LSB, rms %.3f LSB, SNR %.1f dB", count,
               worst * 32768.0, bound * 32768.0, std::sqrt(error_power / count) * 32768.0,
               10.0 * std::log10(power / error_power)));
}

void test_fifo() {
  DucBench bench(2);
  bench.cfg[0] = CarrierConfig{true, 0x4000, 0, 0};
  bench.cfg[1] = CarrierConfig{false, 0x4000, 0, 0};
  bench.armed = true;
  std::mt19937 rng(11);
  std::bernoulli_distribution half(0.5);

  int full_ready = 0, disabled_ready = 0, underflows = 0, disabled_underflows = 0;
  uint64_t slots = 0, valid_pairs = 0, gaps = 0;
  bool running = false;
  for (int t = 0; t < 30000; ++t) {
    bench.strobe = t == 0;
    bench.tvalid[0] = t < 10 || half(rng);
    bench.tvalid[1] = true;
    const int level = bench.duc.fifo_level(0);
    Beat b = bench.step();
    if (bench.duc.events().tready[0] && level >= DucModel::FIFO_DEPTH) ++full_ready;
    if (t > 10 && bench.duc.events().tready[1]) ++disabled_ready;
    underflows += bench.duc.events().underflow[0];
    disabled_underflows += bench.duc.events().underflow[1];
    slots += bench.slot.slot_start;
    if (b.valid) {
      running = true;
      ++valid_pairs;
    } else if (running) {
      ++gaps;
    }
  }
  const uint64_t popped = slots - underflows;
  check(full_ready == 0 && disabled_ready == 0 && disabled_underflows == 0,
        "fifo: tready low when full and for a disabled carrier",
        format("%d, %d, %d", full_ready, disabled_ready, disabled_underflows));
  const int64_t balance = int64_t(bench.accepted[0]) - int64_t(popped) - bench.duc.fifo_level(0);
  check(underflows == 0 && gaps == 0 && std::llabs(balance) <= 1,
        "fifo: no underflow at half rate, every accepted beat consumed once, no output gap",
        format("%llu accepted, %llu slots, level %d, %llu pairs", (unsigned long long)bench.accepted[0],
               (unsigned long long)slots, bench.duc.fifo_level(0), (unsigned long long)valid_pairs));

  // starved carrier: every slot after the FIFO runs dry underflows
  DucBench starve(1);
  starve.cfg[0] = CarrierConfig{true, 0x4000, 0, 0};
  starve.armed = true;
  int starve_slots = 0, starve_underflows = 0;
  for (int t = 0; t < 300; ++t) {
    starve.strobe = t == 0;
    starve.tvalid[0] = t < 6;
    starve.step();
    starve_slots += starve.slot.slot_start;
    starve_underflows += starve.duc.events().underflow[0];
  }
  // the pop of the last slot falls after the run
  check(starve.accepted[0] == 4 && starve_underflows == starve_slots - 1 - 4,
        "fifo: underflow pulse for each slot without a sample",
        format("accepted %llu, %d slots, %d underflows", (unsigned long long)starve.accepted[0],
               starve_slots, starve_underflows));
}

void test_enable() {
  // a plan that disables a carrier closes and empties its FIFO, an armed enable opens it early
  DucBench bench(1);
  bench.cfg[0] = CarrierConfig{true, 0x4000, 0, 0};
  bench.armed = true;
  bench.tvalid[0] = true;
  int64_t closed_at = -1, first_ready = -1;
  bool stays_empty = true;
  int level_before_take = -1;
  for (int t = 0; t < 700; ++t) {
    bench.strobe = t == 0 || t == 330 || t == 660;
    if (t == 300) {
      bench.cfg[0].enable = false;
      bench.armed = true;
    }
    if (t == 600) {
      bench.cfg[0].enable = true;
      bench.armed = true;
    }
    bench.step();
    const int level = bench.duc.fifo_level(0);
    if (t > 332 && level == 0 && closed_at < 0) closed_at = t;
    if (t > 340 && t < 600 && (level != 0 || bench.duc.events().tready[0])) stays_empty = false;
    if (t >= 600 && bench.duc.events().tready[0] && first_ready < 0) first_ready = t;
    if (t == 661) level_before_take = level;
  }
  // slot 332 takes the plan, the active enable falls in clock 334 and the FIFO empties at its end
  check(closed_at == 334 && stays_empty, "enable: a disabling plan empties and closes the FIFO",
        format("empty after clock %lld", (long long)closed_at));
  check(first_ready == 602 && level_before_take == DucModel::FIFO_DEPTH,
        "enable: an armed enable opens the port before its strobe",
        format("tready from %lld, level %d at the strobe slot", (long long)first_ready, level_before_take));
}

void test_flush_plan() {
  const uint32_t f1 = freq_word(3.0e6), f2 = freq_word(-71.0e6);
  const int strobe = 300, slot = strobe + 2;
  struct Case {
    int flush_offset;
    int64_t switch_clock;
  };
  // a flush up to 11 clocks after the taking slot moves the switch to the flush + 2
  const Case cases[] = {{1, slot + 1 + 2}, {5, slot + 5 + 2}, {11, slot + 11 + 2}, {12, slot + 13}, {40, slot + 13}};
  for (const Case &c : cases) {
    DucBench bench(1);
    bench.cfg[0] = CarrierConfig{true, 0x4000, f1, 0};
    bench.armed = true;
    bench.tvalid[0] = true;
    for (int t = 0; t < 500; ++t) {
      bench.strobe = t == 0 || t == strobe;
      if (t == 200) {
        bench.cfg[0].freq = f2;
        bench.armed = true;
      }
      bench.flush = t >= slot + c.flush_offset && t < slot + c.flush_offset + 20;
      bench.step();
    }
    // the first plan reaches the NCO in clock 2 + 13
    uint32_t expect = 0;
    for (int64_t t = 0; t < 500; ++t) expect += 2u * (t < 15 ? 0u : t < c.switch_clock ? f1 : f2);
    const bool ok = bench.duc.accumulator(0) == expect;
    check(ok, format("flush in flight: frequency switches at clock %lld for a flush at slot + %d",
                     (long long)(c.switch_clock), c.flush_offset),
          format("accumulator %08x, expected %08x", bench.duc.accumulator(0), expect));
  }

  // flush while armed: the plan waits for the first strobe slot after the flush
  DucBench bench(1);
  bench.cfg[0] = CarrierConfig{true, 0x4000, f1, 0};
  bench.armed = true;
  bench.tvalid[0] = true;
  int64_t taken = -1;
  for (int t = 0; t < 600; ++t) {
    bench.strobe = t == 0 || t == 300 || t == 420;
    if (t == 200) {
      bench.cfg[0].freq = f2;
      bench.armed = true;
    }
    bench.flush = t >= 290 && t < 310;
    bench.step();
    if (t > 10 && bench.duc.events().plan_taken) taken = t;
  }
  check(taken == 423, "flush while armed: plan taken at the first strobe after the flush",
        format("taken in clock %lld", (long long)taken));
}

void test_plan() {
  // constant input, so the output phase steps by the frequency word of each sample
  DucBench bench(1);
  const uint32_t f1 = freq_word(10.0e6), f2 = freq_word(-37.0e6);
  const uint32_t p2 = 0x20000000u;
  bench.cfg[0] = CarrierConfig{true, 0x4000, f1, 0};
  bench.armed = true;
  bench.tvalid[0] = true;
  bench.source = [](int, uint64_t) { return quantize(Complex(0.5, 0.0)); };

  const int strobe2 = 600;
  int64_t flip_clock = -1, taken_clock = -1;
  std::vector<std::pair<int, Beat>> beats;
  for (int t = 0; t < 900; ++t) {
    bench.strobe = t == 0 || t == strobe2;
    if (t == 500) {
      bench.cfg[0] = CarrierConfig{true, 0x2000, f2, p2};
      bench.armed = true;
    }
    Beat b = bench.step();
    if (t > 3 && bench.duc.events().plan_taken) taken_clock = t;
    if (b.flip && t > 30) flip_clock = t;
    beats.push_back({t, b});
  }
  const int64_t slot = strobe2 + 2;
  check(taken_clock == slot + 1 && flip_clock == slot + DucModel::LATENCY,
        "plan: taken at slot + 1, sym and flip at slot + 22",
        format("taken %lld, flip %lld", (long long)taken_clock, (long long)flip_clock));

  // phase step between consecutive samples, and the amplitude change of the gain
  const double cycle = 4294967296.0;
  auto step_of = [&](const Iq &a, const Iq &b) {
    const double d = std::arg(to_complex(b) / to_complex(a)) / (2.0 * M_PI);
    return d;
  };
  bool old_ok = true, new_ok = true, jump_ok = true;
  const double expect_old = int32_t(f1) / cycle, expect_new = int32_t(f2) / cycle;
  for (int t = int(flip_clock) - 60; t < int(flip_clock) + 200; ++t) {
    const Beat &b = beats[t].second;
    const Beat &prev = beats[t - 1].second;
    const double inner = step_of(b.sample[0], b.sample[1]);
    const double across = step_of(prev.sample[1], b.sample[0]);
    if (t < flip_clock) {
      old_ok = old_ok && std::abs(inner - expect_old) < 1e-3 && std::abs(across - expect_old) < 1e-3;
    } else if (t == flip_clock) {
      // the accumulator step into the marked pair still uses the old word
      const double jump = std::remainder(across - expect_old - p2 / cycle, 1.0);
      jump_ok = std::abs(inner - expect_new) < 1e-3 && std::abs(jump) < 1e-3;
    } else if (t > flip_clock + 30) {
      new_ok = new_ok && std::abs(inner - expect_new) < 1e-3 && std::abs(across - expect_new) < 1e-3;
    }
  }
  check(old_ok && jump_ok && new_ok, "plan: frequency and phase change at the marked pair",
        format("before %d, at marker %d, after %d", old_ok, jump_ok, new_ok));
}

void test_flush() {
  DucBench bench(1);
  bench.cfg[0] = CarrierConfig{true, 0x4000, freq_word(5.0e6), 0};
  bench.armed = true;
  bench.tvalid[0] = true;
  bench.source = [](int, uint64_t) { return quantize(Complex(0.3, 0.1)); };
  const int flush_on = 400, flush_off = 450;
  int64_t invalid_from = -1, valid_again = -1, first_slot_after = -1;
  bool ready_ok = true;
  uint32_t acc_before = 0;
  for (int t = 0; t < 700; ++t) {
    bench.strobe = t == 0;
    bench.flush = t >= flush_on && t < flush_off;
    if (t == flush_on) acc_before = bench.duc.accumulator(0);
    Beat b = bench.step();
    if (t >= flush_on && t <= flush_off && bench.duc.events().tready[0]) ready_ok = false;
    if (t > flush_on && !b.valid && invalid_from < 0) invalid_from = t;
    if (t > flush_off && b.valid && valid_again < 0) valid_again = t;
    if (t >= flush_off && bench.slot.slot_start && first_slot_after < 0) first_slot_after = t;
  }
  const uint32_t expect_acc = acc_before + uint32_t(300) * 2u * freq_word(5.0e6);
  check(ready_ok && invalid_from == flush_on + 2 && valid_again == first_slot_after + DucModel::LATENCY,
        "flush: tready low, valid low from t + 2, back at the first valid slot + 22",
        format("invalid %lld, valid %lld, slot %lld", (long long)invalid_from, (long long)valid_again,
               (long long)first_slot_after));
  check(bench.duc.accumulator(0) == expect_acc, "flush: NCO accumulator keeps running",
        format("%08x", bench.duc.accumulator(0)));
}

// capture of the fixed model, judged by the same script that judges the RTL capture
void test_spectrum(double input_hz, double nco_hz, const char *name) {
  DucBench bench(1);
  bench.cfg[0] = CarrierConfig{true, 0x4000, freq_word(nco_hz), 0x1234567u};
  bench.armed = true;
  bench.tvalid[0] = true;
  bench.source = [&](int, uint64_t n) {
    return quantize(0.7 * std::polar(1.0, 2.0 * M_PI * input_hz / 122.88e6 * double(n)));
  };
  const std::string path = work_dir + "/duc_capture_" + name + ".txt";
  std::ofstream file(path);
  int written = 0;
  for (int t = 0; written < 33000; ++t) {
    bench.strobe = t == 0;
    Beat b = bench.step();
    if (b.valid) {
      file << format("%016llx\n", (unsigned long long)pack_pair(b));
      ++written;
    }
  }
  file.close();

  if (spectrum_script.empty()) {
    check(false, std::string("spectrum ") + name, "no --spectrum script given");
    return;
  }
  const double expect = input_hz + nco_hz;
  const std::string command = "python3 " + spectrum_script + " " + path + " --skip 512 --expect-hz=" +
                              format("%.1f", expect) + " > " + path + ".log 2>&1";
  const int status = std::system(command.c_str());
  std::ifstream log(path + ".log");
  std::string line, text;
  while (std::getline(log, line)) {
    if (line.rfind("pass", 0) == 0 || line.rfind("FAIL", 0) == 0 || line.rfind("carrier", 0) == 0 ||
        line.rfind("duc_spectrum", 0) == 0)
      text += "\n    " + line;
  }
  check(status == 0, std::string("spectrum ") + name + ": images and NCO spurs of the model output", text);

  // the script must also reject a capture with an image added at -60 dBc
  if (status == 0) {
    std::ifstream in(path);
    std::ofstream bad(path + ".bad");
    const double image_hz = expect + 122.88e6;
    int beat = 0;
    while (std::getline(in, line)) {
      Beat b;
      const uint64_t word = std::stoull(line, nullptr, 16);
      b.sample[0] = unpack_iq(uint32_t(word));
      b.sample[1] = unpack_iq(uint32_t(word >> 32));
      for (int lane = 0; lane < 2; ++lane) {
        const Complex image =
            0.7 * 1e-3 * std::polar(1.0, 2.0 * M_PI * image_hz / 737.28e6 * double(2 * beat + lane));
        b.sample[lane] = quantize(to_complex(b.sample[lane]) + image);
      }
      bad << format("%016llx\n", (unsigned long long)pack_pair(b));
      ++beat;
    }
    bad.close();
    const int rejected =
        std::system(("python3 " + spectrum_script + " " + path + ".bad --skip 512 > /dev/null 2>&1").c_str());
    check(rejected != 0, std::string("spectrum ") + name + ": script rejects a -60 dBc image");
  }
}

void test_memory() {
  DfeModel model(Sizes{2, 2, 2, 2, 2});
  uint32_t data = 0;
  const uint32_t lut = 0x4000u + 0x400u + 4u * 17u;
  const uint32_t pulse = 0x10000u + 0x800u + 0x200u + 4u * 100u;
  const int write_lut = model.axi_access(lut, true, 0x12345678u, 0xf, 2, nullptr);
  const int write_pulse = model.axi_access(pulse, true, 0x0badcafeu, 0xf, 2, nullptr);
  model.reset();
  const int read_lut = model.axi_access(lut, false, 0, 0xf, 2, &data);
  const uint32_t lut_data = data;
  const int read_pulse = model.axi_access(pulse, false, 0, 0xf, 2, &data);
  const uint32_t pulse_data = data;
  const int missing = model.axi_access(0x4000u + 0x400u * 2u, false, 0, 0xf, 2, &data);
  // the plan lock rises the clock after the arm's apply clock and refuses a pulse write in that clock
  DfeInputs in;
  const int before = model.axi_access(pulse, true, 1u, 0xf, 2, nullptr);
  in.apb = ApbReq{true, true, uint16_t(0x2000u + 0x010u), 1u, 0xf};
  model.step(in);
  const int during = model.axi_access(pulse, true, 2u, 0xf, 2, nullptr);
  check(before == AXI_OKAY && during == AXI_SLVERR && model.regs().control(1).plan_lock,
        "memory: a pulse write in the first locked clock is refused", format("%d then %d", before, during));

  check(write_lut == AXI_OKAY && write_pulse == AXI_OKAY && read_lut == AXI_OKAY && read_pulse == AXI_OKAY &&
            lut_data == 0x12345678u && pulse_data == 0x0badcafeu && missing == AXI_DECERR,
        "memory: shadow words survive a full reset, a missing branch answers DECERR",
        format("LUT %08x, pulse %08x, responses %d %d %d %d %d", lut_data, pulse_data, write_lut, write_pulse,
               read_lut, read_pulse, missing));
}

void test_top(const Sizes &sizes) {
  DfeModel model(sizes);
  const std::vector<std::string> missing = model.stand_ins();
  std::string names;
  for (const auto &n : missing) names += n + " ";
  if (!missing.empty()) {
    // a stand-in must refuse to run where its unit is active
    bool threw = false;
    try {
      DfeInputs in;
      in.tdd_dl_en = true;
      for (int t = 0; t < 1000; ++t) {
        in.symbol_strobe = t == 0;
        model.step(in);
      }
    } catch (const ModelIncomplete &) {
      threw = true;
    }
    check(threw, "top: stand-ins refuse to run with their unit active", names);
    check(false, "top: every unit has its model", "missing " + names);
    return;
  }

  // one carrier through the register file, every later unit at its reset setting (bypass, unity)
  auto apb_write = [&](uint16_t addr, uint32_t data) {
    DfeInputs in;
    in.tdd_dl_en = true;
    in.apb = ApbReq{true, true, addr, data, 0xf};
    return model.step(in).apb.slverr;
  };
  const uint32_t base = 0x1000u;
  bool refused = apb_write(base + 0x040u, (0x4000u << 16) | 1u);
  refused = apb_write(base + 0x044u, freq_word(23.0e6)) || refused;
  refused = apb_write(base + 0x010u, 1u) || refused;

  std::mt19937 rng(3);
  std::uniform_int_distribution<int> value(-12000, 12000);
  std::bernoulli_distribution jitter(0.6);
  DfeInputs in;
  in.tdd_dl_en = true;
  std::vector<Iq> duc_samples, dac_samples;
  int valid_clocks = 0, accepted = 0, slots = 0;
  const int total = 6000;
  Iq next{int16_t(value(rng)), int16_t(value(rng))};
  for (int t = 0; t < total; ++t) {
    in.symbol_strobe = t == 0;
    in.car_tvalid[0][0] = jitter(rng);
    in.car_tdata[0][0] = pack_iq(next);
    const DfeOutputs out = model.step(in);
    if (in.car_tvalid[0][0] && out.car_tready[0][0]) {
      ++accepted;
      next = Iq{int16_t(value(rng)), int16_t(value(rng))};
    }
    slots += model.timing().slot_start;
    bool every_chain = true;
    for (int c = 0; c < sizes.chains; ++c) every_chain = every_chain && out.dac_tvalid[c];
    valid_clocks += every_chain;
    const Beat &duc = model.chain(0).ports().duc_out;
    duc_samples.push_back(duc.sample[0]);
    duc_samples.push_back(duc.sample[1]);
    dac_samples.push_back(unpack_iq(uint32_t(out.dac_tdata[0])));
    dac_samples.push_back(unpack_iq(uint32_t(out.dac_tdata[0] >> 32)));
  }

  // the output conditioner adds one sample at zero delay
  const int delay = 2 * model.chain(0).back_end_latency() + 1;
  size_t first = 0;
  while (first < duc_samples.size() && duc_samples[first] == Iq{}) ++first;
  int mismatches = 0, compared = 0;
  for (size_t j = first + delay + 16; j < dac_samples.size(); ++j, ++compared)
    if (dac_samples[j] != duc_samples[j - delay]) ++mismatches;
  check(!refused && compared > 2000 && mismatches == 0,
        format("top %d/%d/%d/%d/%d: bypassed chain carries the upconverter output to the DAC port", sizes.chains,
               sizes.carriers, sizes.stages, sizes.generators, sizes.branches),
        format("delay %d samples, %d compared, %d differ", delay, compared, mismatches));

  // beats taken minus slots served is what the FIFO holds, the last pop may still be due
  uint32_t underflows = 0;
  const bool counter = model.regs().peek(uint16_t(base + 0x180u), &underflows);
  const int held = accepted - (slots - int(underflows));
  check(counter && valid_clocks == total && held >= -1 && held <= DucModel::FIFO_DEPTH,
        format("top %d/%d/%d/%d/%d: DAC tvalid every clock, carrier beats consumed one per slot", sizes.chains,
               sizes.carriers, sizes.stages, sizes.generators, sizes.branches),
        format("%d clocks valid, %d accepted, %d slots, %u underflows", valid_clocks, accepted, slots,
               underflows));
}

// PA, observation loop, RF switch and ADC of the testbench
void test_rf() {
  // the reference taps follow the curve they were fitted to
  const PaModel::Coefficients coef = PaModel::reference();
  double worst_fit = 0.0;
  for (int n = 0; n <= 70; ++n) {
    const double r = n / 100.0;
    Complex gain(0, 0);
    for (int k = 0; k < PaModel::ORDERS; ++k) gain += coef[0][k] * std::pow(r, k);
    worst_fit = std::max(worst_fit, std::abs(gain - PaModel::reference_curve(r)));
  }
  check(worst_fit < 0.01, "rf: PA tap 0 follows its Rapp and AM/PM curve up to magnitude 0.7",
        format("worst gain error %.4f", worst_fit));

  // a small impulse shows the linear part of every tap in order
  PaModel pa;
  double worst_tap = 0.0;
  for (int n = 0; n < PaModel::TAPS + 2; ++n) {
    const Complex y = pa.step(n == 0 ? Complex(1e-6, 0) : Complex(0, 0));
    const Complex expect = n < PaModel::TAPS ? coef[n][0] * 1e-6 : Complex(0, 0);
    worst_tap = std::max(worst_tap, std::abs(y - expect) / 1e-6);
  }
  check(worst_tap < 1e-4, "rf: PA impulse response carries the linear tap of each memory delay",
        format("worst relative error %.2e", worst_tap));

  // compression and phase turn at the CFR peak level, constant envelope
  pa.reset();
  Complex steady(0, 0);
  for (int n = 0; n < 8; ++n) steady = pa.step(Complex(0.45, 0));
  const Complex small = [&] {
    PaModel linear;
    Complex y(0, 0);
    for (int n = 0; n < 8; ++n) y = linear.step(Complex(0.01, 0));
    return y / 0.01;
  }();
  const double compression = 20 * std::log10(std::abs(steady / 0.45) / std::abs(small));
  const double turn = std::arg(steady / small);
  check(compression < -0.3 && compression > -1.5 && turn > 0.1 && turn < 0.25,
        "rf: PA compresses and turns the phase at the CFR peak level",
        format("%.2f dB and %.3f rad at magnitude 0.45", compression, turn));

  // Wiener-Hammerstein PA: a small impulse passes both match filters in turn
  WienerPaModel wiener;
  wiener.reset();
  double worst_wiener_tap = 0.0;
  const int span = WienerPaModel::INPUT_TAPS + WienerPaModel::OUTPUT_TAPS - 1;
  for (int n = 0; n < span + 2; ++n) {
    const Complex y = wiener.step(n == 0 ? Complex(1e-6, 0) : Complex(0, 0));
    Complex expect(0, 0);
    for (int q = 0; q < WienerPaModel::OUTPUT_TAPS; ++q)
      if (n - q >= 0 && n - q < WienerPaModel::INPUT_TAPS)
        expect += WienerPaModel::OUTPUT_FILTER[size_t(q)] * WienerPaModel::INPUT_FILTER[size_t(n - q)] * 1e-6;
    worst_wiener_tap = std::max(worst_wiener_tap, std::abs(y - expect) / 1e-6);
  }
  check(worst_wiener_tap < 1e-4, "rf: Wiener-Hammerstein PA impulse response is the product of its match filters",
        format("worst relative error %.2e", worst_wiener_tap));

  // a step shows the curve alone in its first sample and the lagging envelope term once settled
  const double level = 0.45;
  wiener.reset();
  const Complex first = wiener.step(Complex(level, 0));
  Complex settled(0, 0);
  for (int n = 0; n < 16; ++n) settled = wiener.step(Complex(level, 0));
  Complex input_sum(0, 0), output_sum(0, 0);
  double weight_sum = 0.0;
  for (const Complex &tap : WienerPaModel::INPUT_FILTER) input_sum += tap;
  for (const Complex &tap : WienerPaModel::OUTPUT_FILTER) output_sum += tap;
  for (double weight : WienerPaModel::ENVELOPE_WEIGHTS) weight_sum += weight;
  const Complex v = input_sum * level;
  const double drive = std::norm(v) / (WienerPaModel::SATURATION * WienerPaModel::SATURATION);
  const Complex expect_settled = output_sum * v * WienerPaModel::curve(std::abs(v)) *
                                 (1.0 + WienerPaModel::ENVELOPE_GAIN * weight_sum * drive);
  const Complex expect_first = level * WienerPaModel::curve(level);
  const double step_error = std::max(std::abs(first - expect_first), std::abs(settled - expect_settled));
  const double wiener_compression = 20 * std::log10(std::abs(settled / v) / std::abs(output_sum));
  check(step_error < 1e-12 && wiener_compression < -0.3,
        "rf: Wiener-Hammerstein PA step, curve alone in the first sample, lagging envelope term once settled",
        format("worst error %.2e, %.2f dB compression at magnitude %.2f", step_error, wiener_compression, level));

  // observation loop: gain and fractional delay on tones across the band
  double worst_loop = 0.0;
  for (double delay : {16.0, 41.37, 60.5, 77.93}) {
    for (double freq : {0.01, 0.07, 0.14, 0.21}) {
      ObsLoop loop;
      const Complex gain = std::polar(0.7, 1.1);
      loop.configure(gain, delay);
      for (int n = 0; n < 400; ++n) {
        const Complex y = loop.step(std::polar(1.0, 2.0 * M_PI * freq * n));
        if (n < 200) continue;
        const Complex expect = gain * std::polar(1.0, 2.0 * M_PI * freq * (n - delay));
        worst_loop = std::max(worst_loop, std::abs(y - expect));
      }
    }
  }
  check(worst_loop < 1e-3, "rf: observation loop gain and delay on tones up to 0.21 cycles per sample",
        format("worst error %.2e of the tone", worst_loop));

  // switch: latency, a wrong signal while settling, the new chain afterwards
  RfSwitch rf_switch;
  rf_switch.configure(256, 90);
  rf_switch.reset(0);
  const Complex inputs[2] = {Complex(1, 0), Complex(0, 1)};
  int first_change = -1;
  double early_error = 0.0, late_error = 0.0;
  for (int n = 0; n < 4000; ++n) {
    const Complex out = rf_switch.step(inputs, n < 10 ? 0 : 1);
    if (first_change < 0 && std::abs(out - inputs[0]) > 1e-12) first_change = n;
    if (n >= 10 + RfSwitch::LATENCY + 20 && n < 10 + RfSwitch::LATENCY + 600)
      early_error = std::max(early_error, std::abs(out - inputs[1]));
    if (n >= 10 + RfSwitch::LATENCY + 12 * 256) late_error = std::max(late_error, std::abs(out - inputs[1]));
  }
  check(first_change == 10 + RfSwitch::LATENCY + 1 && early_error > 0.5 && late_error < 1e-5,
        "rf: switch follows the select after its latency and settles over twelve time constants",
        format("first change at %d, error %.3f while settling, %.1e after", first_change, early_error, late_error));

  // ADC: rounding, clipping at full scale and the noise level
  ObsAdc adc;
  adc.configure(1.0, 0.0, 1);
  const Iq rounded = adc.convert(Complex(100.5 / 32768.0, -100.4 / 32768.0));
  const Iq high = adc.convert(Complex(1.5, -0.2));
  const Iq low = adc.convert(Complex(-0.1, -1.0));
  const bool adc_ok = rounded.i == 101 && rounded.q == -100 && high.i == 32767 && low.q == -32768 &&
                      adc.clipped() == 2;
  adc.configure(1.0, 3.0, 7);
  double power = 0.0;
  const int draws = 200000;
  for (int n = 0; n < draws; ++n) {
    const Iq code = adc.convert(Complex(0, 0));
    power += double(code.i) * code.i + double(code.q) * code.q;
  }
  const double noise = std::sqrt(power / (2.0 * draws));
  check(adc_ok && std::abs(noise - std::sqrt(9.0 + 1.0 / 12.0)) < 0.05,
        "rf: ADC rounds, clips at full scale, counts clipped samples and adds the set noise",
        format("codes %d %d %d %d, %lld clipped, noise %.3f LSB", rounded.i, rounded.q, high.i, low.q,
               (long long)adc.clipped(), noise));

  // front end: a gap is one clock of tvalid low, a beat not taken is held
  ObsConfig config;
  config.adc_noise = 0.0;
  ObsFrontEnd front(2, config);
  uint64_t beats[2] = {0x1000200030004000ull, 0};
  bool taken[2] = {true, true};
  bool protocol_ok = true;
  uint64_t held = 0;
  for (int t = 0; t < 200; ++t) {
    front.gap = t == 100;
    const bool ready = t != 150 && t != 151;
    const uint64_t offered = front.tdata();
    const bool offered_valid = front.tvalid();
    front.step(beats, taken, 0, ready);
    if (t == 100) protocol_ok = protocol_ok && !front.tvalid();
    if (t == 101) protocol_ok = protocol_ok && front.tvalid();
    if (t == 150) held = offered;
    if ((t == 150 || t == 151) && offered_valid) protocol_ok = protocol_ok && front.tdata() == held;
  }
  check(protocol_ok, "rf: observation gap drops tvalid for one clock, a beat not taken is held");
}

// Error of the PA output against the DPD input after the best delay and a complex gain. The delay is
// searched in whole samples from 55 to 75 (whole_db) and then to 1/64 sample within one sample of the
// best whole one, with the interpolator of the observation loop model.
double nmse_db(const std::vector<Complex> &u, const std::vector<Complex> &y, double *whole_db, double *delay) {
  double best = 1e9;
  int best_lag = 55;
  for (int lag = 55; lag <= 75; ++lag) {
    Complex cross(0, 0);
    double power = 0.0;
    for (size_t n = 100; n + lag < y.size(); ++n) {
      cross += y[n + lag] * std::conj(u[n]);
      power += std::norm(u[n]);
    }
    const Complex gain = cross / power;
    double error = 0.0;
    for (size_t n = 100; n + lag < y.size(); ++n) error += std::norm(y[n + lag] - gain * u[n]);
    const double value = 10 * std::log10(error / (std::norm(gain) * power));
    if (value < best) {
      best = value;
      best_lag = lag;
    }
  }
  *whole_db = best;

  best = 1e9;
  for (int step = -64; step <= 64; ++step) {
    ObsLoop loop;
    loop.configure(Complex(1, 0), best_lag + step / 64.0);
    std::vector<Complex> shifted(u.size());
    for (size_t n = 0; n < u.size(); ++n) shifted[n] = loop.step(u[n]);
    Complex cross(0, 0);
    double power = 0.0;
    for (size_t n = 200; n < y.size(); ++n) {
      cross += y[n] * std::conj(shifted[n]);
      power += std::norm(shifted[n]);
    }
    const Complex gain = cross / power;
    double error = 0.0;
    for (size_t n = 200; n < y.size(); ++n) error += std::norm(y[n] - gain * shifted[n]);
    const double value = 10 * std::log10(error / (std::norm(gain) * power));
    if (value < best) {
      best = value;
      *delay = best_lag + step / 64.0;
    }
  }
  return best;
}

// the engine model closing the loop over the PA model, chain 0 of a reduced build
void test_adapt_loop() {
  const Sizes sizes{2, 2, 3, 2, 4};
  DfeModel model(sizes);
  ObsConfig obs_config;
  ObsFrontEnd front(sizes.chains, obs_config);
  DfeInputs in;
  in.tdd_dl_en = true;
  auto step = [&]() {
    in.obs_tvalid = front.tvalid();
    in.obs_tdata = front.tdata();
    const DfeOutputs out = model.step(in);
    uint64_t beats[NUM_CHAINS_MAX] = {};
    bool taken[NUM_CHAINS_MAX] = {};
    for (int c = 0; c < sizes.chains; ++c) {
      beats[c] = out.dac_tdata[c];
      taken[c] = out.dac_tvalid[c];
    }
    front.step(beats, taken, out.obs_chain_sel, out.obs_tready);
    in.apb = ApbReq{};
    in.symbol_strobe = false;
    return out;
  };
  auto apb = [&](uint16_t addr, uint32_t data, bool write) {
    in.apb = ApbReq{true, write, addr, data, 0xf};
    return step().apb;
  };

  // both LUT banks of chain 0 hold the identity, then the predistorter runs
  for (int bank = 0; bank < 2; ++bank) {
    for (int b = 0; b < sizes.branches; ++b)
      for (int i = 0; i < 256; ++i) {
        uint32_t unused;
        model.axi_access(0x400u * b + 4u * i, true, b == 0 ? 0x4000u : 0u, 0xf, 2, &unused);
      }
    apb(0x1014, 1, true);
    in.symbol_strobe = true;
    step();
    for (int t = 0; t < 600; ++t) step();
  }
  apb(0x1000, 0, true);

  // two carriers of Gaussian samples at -50 and +50 MHz
  apb(0x1040, (0x4000u << 16) | 1u, true);
  apb(0x1044, freq_word(-50.01e6), true);
  apb(0x1050, (0x4000u << 16) | 1u, true);
  apb(0x1054, freq_word(50.01e6), true);
  apb(0x1010, 1, true);
  std::mt19937 rng(11);
  std::normal_distribution<double> normal(0.0, 0.1 * 32768.0 / std::sqrt(2.0));
  auto draw = [&]() { return int16_t(std::max(-32767.0, std::min(32767.0, std::round(normal(rng))))); };

  // the engine adapts chain 0 continuously
  // branches 0 to 2 with data delays 0 to 2 and powers 0 to 4
  for (int b = 0; b < 3; ++b) {
    apb(uint16_t(0x9080 + 4 * b), uint32_t(b), true);
    for (int k = 0; k < 5; ++k) apb(uint16_t(0x9000 + 4 * (5 * b + k)), 0x100u | uint32_t(k) << 4 | uint32_t(b), true);
  }
  apb(0x9080 + 12, 0, true);
  apb(0x8020, 2048, true);
  apb(0x8038, 0x2000, true);
  apb(0x8004, 1, true);
  const int64_t limit = 700000;
  int64_t t = 0;
  int last_state = -1;
  std::vector<std::pair<int64_t, int>> states;
  std::vector<double> error_db, whole_db, delays;
  std::vector<Complex> dpd_in, pa_out;
  int64_t record_from = 30000;
  int iterations = 0;
  for (; t < limit && iterations < 4; ++t) {
    for (int k = 0; k < 2; ++k) {
      in.car_tvalid[0][k] = true;
      in.car_tdata[0][k] = pack_iq(Iq{draw(), draw()});
    }
    in.symbol_strobe = t % 3000 == 0;
    const DfeOutputs out = step();
    for (int k = 0; k < 2; ++k)
      if (out.car_tready[0][k]) in.car_tdata[0][k] = pack_iq(Iq{draw(), draw()});
    const int state = int(model.engine().state());
    if (state != last_state) states.push_back({t, state});
    last_state = state;

    // PA output against the DPD input over 8,192 clocks from 4,000 clocks after each swap
    for (int lane = 0; lane < 2; ++lane) {
      dpd_in.push_back(to_complex(model.chain(0).ports().dpd_in.sample[lane]));
      pa_out.push_back(front.pa_out(0, lane));
    }
    if (int(model.engine().iterations_done()) > iterations) {
      iterations = int(model.engine().iterations_done());
      record_from = t + 4000;
    }
    if (t == record_from) {
      dpd_in.clear();
      pa_out.clear();
    }
    if (t == record_from + 8192) {
      double whole = 0.0, delay = 0.0;
      error_db.push_back(nmse_db(dpd_in, pa_out, &whole, &delay));
      whole_db.push_back(whole);
      delays.push_back(delay);
    }
  }
  std::string trace;
  for (const auto &entry : states) trace += format("%lld:%d ", (long long)entry.first, entry.second);
  uint32_t done = 0, result = 0, clocks = 0;
  ApbRsp rsp = apb(0x8100, 0, false);
  done = rsp.rdata;
  result = apb(0x8080, 0, false).rdata;
  clocks = apb(0x80ac, 0, false).rdata;
  check(iterations >= 3, "adapt loop: the engine model completes iterations on the PA model",
        format("%d done (register %u), last result %08x, %u clocks; states %s", iterations, done, result, clocks,
               trace.substr(0, 300).c_str()));
  std::string figures;
  for (double value : error_db) figures += format("%.1f ", value);
  figures += "(after the best whole-sample delay ";
  for (double value : whole_db) figures += format("%.1f ", value);
  figures += "dB; delays ";
  for (double value : delays) figures += format("%.4f ", value);
  figures += "samples)";
  double worst_after = -1e9;
  for (size_t n = 1; n < error_db.size(); ++n) worst_after = std::max(worst_after, error_db[n]);
  check(error_db.size() >= 4 && worst_after < error_db.front() - 5.0,
        "adapt loop: every swap leaves the PA output error at least 5 dB under the unadapted one",
        "NMSE dB before and after each swap: " + figures);
}


// band splitter and two-band actuator

std::string band_package;

// integers of the BAND_COEF table in the generated package, empty when it cannot be read
std::vector<int64_t> package_coefficients(const std::string &path, std::string *why) {
  std::ifstream file(path);
  if (!file) {
    *why = "cannot open " + path;
    return {};
  }
  const std::string text((std::istreambuf_iterator<char>(file)), std::istreambuf_iterator<char>());
  const size_t name = text.find("BAND_COEF[");
  const size_t open = name == std::string::npos ? name : text.find("'{", name);
  const size_t close = open == std::string::npos ? open : text.find('}', open);
  if (close == std::string::npos) {
    *why = "no BAND_COEF table in " + path;
    return {};
  }

  // each entry is a decimal literal, sized or not, with an optional sign
  std::vector<int64_t> values;
  std::string body = text.substr(open + 2, close - open - 2);
  size_t start = 0;
  while (start <= body.size()) {
    size_t end = body.find(',', start);
    if (end == std::string::npos) end = body.size();
    std::string token;
    for (char ch : body.substr(start, end - start))
      if (!std::isspace(static_cast<unsigned char>(ch))) token += ch;
    start = end + 1;
    bool negative = false;
    if (!token.empty() && token[0] == '-') {
      negative = true;
      token.erase(0, 1);
    }
    const size_t tick = token.find('\'');
    if (tick != std::string::npos) {
      std::string base = token.substr(tick + 1);
      if (!base.empty() && (base[0] == 's' || base[0] == 'S')) base.erase(0, 1);
      if (base.empty() || (base[0] != 'd' && base[0] != 'D')) {
        *why = "entry not decimal: " + token;
        return {};
      }
      token = base.substr(1);
    }
    if (token.empty() || token.find_first_not_of("0123456789_") != std::string::npos) {
      *why = "unparsed entry '" + token + "'";
      return {};
    }
    int64_t value = 0;
    for (char ch : token)
      if (ch != '_') value = value * 10 + (ch - '0');
    values.push_back(negative ? -value : value);
  }
  return values;
}

void test_band_table() {
  std::string why;
  const std::vector<int64_t> package = package_coefficients(band_package, &why);
  bool equal = package.size() == BAND_COEF.size();
  std::string listed;
  for (size_t m = 0; m < package.size(); m++) {
    listed += format("%lld ", static_cast<long long>(package[m]));
    if (m < BAND_COEF.size() && package[m] != BAND_COEF[m]) equal = false;
  }
  check(!package.empty() && equal, "band: model coefficients equal the generated package",
        package.empty() ? why : format("%zu entries: ", package.size()) + listed);

  int64_t sum = 0;
  for (int32_t c : BAND_COEF) sum += c;
  const double peak = 0.5 + sum / 32768.0;
  check(peak < 2.0 - 1.0 / 16384.0, "band: no band part can leave 17 bits",
        format("0.5 + sum c = %.5f", peak));
}

// guard bands of 34.32 MHz at 0 and fs/2, fs = 737.28 MHz
constexpr double BAND_GUARD = 34.32 / 737.28;

void test_band_response() {
  double worst = 0.0, worst_f = 0.0, ripple = 0.0;
  const int points = 20000;
  for (int k = 0; k <= points; k++) {
    const double f = BAND_GUARD + (0.5 - 2 * BAND_GUARD) * k / points;
    const double wanted = BandSplitFloatModel::gain_b(f);
    const double other = BandSplitFloatModel::gain_a(f);
    const double leak = std::abs(other) / std::abs(wanted);
    if (leak > worst) {
      worst = leak;
      worst_f = f;
    }
    ripple = std::max(ripple, std::abs(20.0 * std::log10(std::abs(wanted))));
    // the negative half mirrors the positive one
    const double mirror = std::abs(BandSplitFloatModel::gain_b(-f)) / std::abs(BandSplitFloatModel::gain_a(-f));
    worst = std::max(worst, mirror);
  }
  const double worst_db = 20.0 * std::log10(worst);
  check(worst_db <= -60.0, "band: other half at least 60 dB down outside the guard bands",
        format("worst %.2f dB at %.2f MHz, ripple %.4f dB", worst_db, worst_f * 737.28, ripple));
}

// samples as the splitter counts them, numbered from clock 0 lane 0
struct BandReference {
  std::vector<Iq> samples;
  Iq at(int64_t n) const { return n < 0 || n >= int64_t(samples.size()) ? Iq{} : samples[size_t(n)]; }
  void bands(int64_t n, BandIq *band_a, BandIq *band_b) const {
    Iq window[2 * BAND_SPAN + 1];
    for (int k = 0; k <= 2 * BAND_SPAN; k++) window[k] = at(n - BAND_SPAN + k);
    BandSplitModel::split(window, band_a, band_b);
  }
};

void test_band_stream() {
  std::mt19937 rng(11);
  std::uniform_int_distribution<int> part(-32768, 32767);
  std::bernoulli_distribution gap(0.05), mark(0.2), flush_now(0.004);
  const int L = BandSplitModel::LATENCY;

  BandSplitModel split;
  BandReference ref;
  std::vector<Beat> inputs;
  std::vector<int> flushed_at;
  int compared = 0, wrong_markers = 0, wrong_u = 0, wrong_bands = 0, not_sum = 0, wide = 0, idle_wrong = 0;
  int32_t peak = 0;
  int64_t last_flush = -1000;
  const int clocks = 60000;
  for (int t = 0; t < clocks; t++) {
    Beat in;
    in.valid = !gap(rng);
    in.sym = mark(rng);
    in.flip = mark(rng);
    in.dl = mark(rng);
    for (auto &s : in.sample) s = Iq{int16_t(part(rng)), int16_t(part(rng))};
    // every 5000 clocks a burst of extreme samples drives the Hilbert sums to their limits
    if (t % 5000 < 30) {
      const int16_t level = (t % 5000) < 15 ? 32767 : -32768;
      for (auto &s : in.sample) s = Iq{level, int16_t(-level - 1)};
    }
    const bool flush = t > 100 && flush_now(rng);
    split.set_flush(flush);
    const SplitBeat out = split.step(in);

    // samples of beats up to a flush count as zero afterwards
    inputs.push_back(in);
    ref.samples.push_back(in.valid ? in.sample[0] : Iq{});
    ref.samples.push_back(in.valid ? in.sample[1] : Iq{});

    if (t >= L) {
      const int64_t source = t - L;
      if (source >= last_flush - (L - 1) && source <= last_flush) {
        const bool all_zero = !out.beat.valid && !out.beat.sym && !out.beat.flip && !out.beat.dl &&
                              out.beat.sample[0] == Iq{} && out.beat.sample[1] == Iq{};
        idle_wrong += !all_zero;
      } else {
        const Beat &expect = inputs[size_t(source)];
        wrong_markers += out.beat.valid != expect.valid || out.beat.sym != expect.sym ||
                         out.beat.flip != expect.flip || out.beat.dl != expect.dl;
        if (expect.valid) {
          compared++;
          for (int lane = 0; lane < 2; lane++) {
            BandIq a, b;
            ref.bands(2 * source + lane, &a, &b);
            wrong_u += out.beat.sample[lane] != expect.sample[lane];
            wrong_bands += out.band_a[lane] != a || out.band_b[lane] != b;
            const Iq &u = out.beat.sample[lane];
            not_sum += out.band_a[lane].i + out.band_b[lane].i != u.i || out.band_a[lane].q + out.band_b[lane].q != u.q;
            for (int32_t v : {out.band_a[lane].i, out.band_a[lane].q, out.band_b[lane].i, out.band_b[lane].q}) {
              wide += v < -65536 || v > 65535;
              peak = std::max(peak, std::abs(v));
            }
          }
        }
      }
    }
    if (flush) {
      last_flush = t;
      flushed_at.push_back(t);
      for (int64_t n = 0; n < 2 * int64_t(t + 1); n++) ref.samples[size_t(n)] = Iq{};
    }
  }
  check(compared > 50000 && wrong_markers == 0 && wrong_u == 0 && wrong_bands == 0 && idle_wrong == 0,
        "band: output beat 18 clocks after its input with its markers, u and bands, flushed beats idle",
        format("%d valid beats, %zu flushes, markers %d, u %d, bands %d, idle %d differ", compared,
               flushed_at.size(), wrong_markers, wrong_u, wrong_bands, idle_wrong));
  check(compared > 50000 && not_sum == 0 && wide == 0, "band: u_A + u_B equals u exactly, every part within 17 bits",
        format("%d samples not summing, %d parts too wide, largest part %d", not_sum, wide, peak));
}

// the fixed model against its twin on random full-scale data
void test_band_twin() {
  std::mt19937 rng(12);
  std::uniform_int_distribution<int> part(-32768, 32767);
  BandSplitModel split;
  BandSplitFloatModel twin;
  std::vector<BandIq> fixed_b;
  std::vector<BandSplitFloatModel::Complex> twin_b;
  for (int t = 0; t < 20000; t++) {
    Beat in;
    in.valid = true;
    for (auto &s : in.sample) s = Iq{int16_t(part(rng)), int16_t(part(rng))};
    const SplitBeat out = split.step(in);
    for (int lane = 0; lane < 2; lane++) {
      fixed_b.push_back(out.band_b[lane]);
      BandSplitFloatModel::Complex a, b;
      twin.step(BandSplitFloatModel::Complex(in.sample[lane].i, in.sample[lane].q), &a, &b);
      twin_b.push_back(b);
    }
  }

  // the model answers for the sample 2 LATENCY before its input, the twin BAND_SPAN before
  const size_t fixed_delay = 2 * BandSplitModel::LATENCY;
  double worst = 0.0;
  int compared = 0;
  for (size_t n = 2 * BAND_SPAN; n + fixed_delay < fixed_b.size(); n++) {
    const BandIq &f = fixed_b[n + fixed_delay];
    const BandSplitFloatModel::Complex &d = twin_b[n + BAND_SPAN];
    worst = std::max({worst, std::abs(f.i - d.real()), std::abs(f.q - d.imag())});
    compared++;
  }
  check(compared > 30000 && worst <= 0.5, "band: fixed model within its rounding of the twin on random data",
        format("%d samples, worst %.4f LSB, bound 0.5", compared, worst));
}

void test_band_tones() {
  int64_t sum = 0;
  for (int32_t c : BAND_COEF) sum += c;
  // input rounding of 0.5 LSB per part through the other half, and the output rounding
  const double noise = 0.25 + 0.5 * sum / 32768.0 + 0.5;
  const double amplitude = 0.7 * 32768.0;

  for (double mhz : {60.0, 184.32, 300.0, -60.0, -184.32, -300.0}) {
    const double f = mhz / 737.28;
    BandSplitModel split;
    BandSplitFloatModel twin;
    std::vector<Complex> tone;
    std::vector<SplitBeat> outputs;
    std::vector<Complex> twin_a, twin_b;
    const int clocks = 4000;
    for (int t = 0; t < clocks; t++) {
      Beat in;
      in.valid = true;
      for (int lane = 0; lane < 2; lane++) {
        const Complex exact = amplitude * std::polar(1.0, 2.0 * M_PI * f * (2 * t + lane));
        tone.push_back(exact);
        in.sample[lane] = Iq{int16_t(std::lround(exact.real())), int16_t(std::lround(exact.imag()))};
        BandSplitFloatModel::Complex a, b;
        twin.step(BandSplitFloatModel::Complex(in.sample[lane].i, in.sample[lane].q), &a, &b);
        twin_a.push_back(a);
        twin_b.push_back(b);
      }
      outputs.push_back(split.step(in));
    }

    // wanted half is u_B for a positive tone and u_A for a negative one
    const bool positive = f > 0;
    const double leak = std::abs(positive ? BandSplitFloatModel::gain_a(f) : BandSplitFloatModel::gain_b(f));
    const double bound_other = leak * amplitude + noise;
    const double bound_wanted = bound_other + 0.5;
    double worst_twin = 0.0, worst_wanted = 0.0, worst_other = 0.0, other_power = 0.0;
    int compared = 0;
    for (int t = 2 * BandSplitModel::LATENCY; t < clocks; t++) {
      for (int lane = 0; lane < 2; lane++) {
        const size_t n = size_t(2 * (t - BandSplitModel::LATENCY) + lane);
        if (n < size_t(2 * BAND_SPAN) || n + BAND_SPAN >= twin_b.size()) continue;
        const SplitBeat &out = outputs[size_t(t)];
        const BandIq &wanted = positive ? out.band_b[lane] : out.band_a[lane];
        const BandIq &other = positive ? out.band_a[lane] : out.band_b[lane];
        const Complex &twin_wanted = positive ? twin_b[n + BAND_SPAN] : twin_a[n + BAND_SPAN];
        worst_twin = std::max({worst_twin, std::abs(wanted.i - twin_wanted.real()), std::abs(wanted.q - twin_wanted.imag())});
        worst_wanted = std::max({worst_wanted, std::abs(wanted.i - tone[n].real()), std::abs(wanted.q - tone[n].imag())});
        worst_other = std::max({worst_other, std::abs(double(other.i)), std::abs(double(other.q))});
        other_power += double(other.i) * other.i + double(other.q) * other.q;
        compared++;
      }
    }
    const double other_dbc = 10.0 * std::log10(other_power / compared / (amplitude * amplitude) + 1e-30);
    check(compared > 7000 && worst_twin <= 0.5 && worst_wanted <= bound_wanted && worst_other <= bound_other,
          format("band: %+.2f MHz tone in the %s half", mhz, positive ? "B" : "A"),
          format("fixed against twin %.3f LSB (bound 0.5), wanted against the tone %.2f LSB (bound %.2f), "
                 "other half peak %.2f LSB (bound %.2f), %.1f dBc",
                 worst_twin, worst_wanted, bound_wanted, worst_other, bound_other, other_dbc));
  }
}

// random table word with parts of at most limit
uint32_t random_word(std::mt19937 &rng, int limit) {
  std::uniform_int_distribution<int> part(-limit, limit);
  return pack_iq(Iq{int16_t(part(rng)), int16_t(part(rng))});
}

// fills the shadow bank through the memory bus, one word per clock with idle beats
void load_shadow(DpdActuatorModel &dpd, int branches, const std::vector<uint32_t> &words) {
  for (int b = 0; b < branches; b++) {
    for (int e = 0; e < DpdActuatorModel::LUT_ENTRIES; e++) {
      MemReq req;
      req.valid = true;
      req.write = true;
      req.addr = uint32_t(b << 8 | e);
      req.wdata = words[size_t(b * DpdActuatorModel::LUT_ENTRIES + e)];
      if (dpd.mem_access(req).err) throw std::runtime_error("LUT write refused");
    }
  }
}

// With every branch at u and |u| the bands must not change a single output bit.
void test_actuator_default() {
  const int branches = NUM_BRANCHES_MAX;
  std::mt19937 rng(21);
  std::uniform_int_distribution<int> part(-32768, 32767), mem(0, 3), lag(-2, 2);
  DpdActuatorModel with_bands(branches), without(branches);
  std::vector<uint32_t> words(size_t(branches * DpdActuatorModel::LUT_ENTRIES));
  for (auto &w : words) w = random_word(rng, 6000);
  load_shadow(with_bands, branches, words);
  load_shadow(without, branches, words);
  for (int b = 0; b < branches; b++) {
    DpdTap tap;
    tap.mem_delay = mem(rng);
    tap.lag = lag(rng);
    with_bands.set_tap(b, tap);
    without.set_tap(b, tap);
  }

  BandSplitModel split;
  int differ = 0, compared = 0, saturated = 0;
  bool swapped = false;
  for (int t = 0; t < 20000; t++) {
    Beat in;
    in.valid = t % 997 != 5;
    in.sym = t % 500 == 20;
    for (auto &s : in.sample) s = Iq{int16_t(part(rng)), int16_t(part(rng))};
    with_bands.set_swap_req(t == 2);
    without.set_swap_req(t == 2);
    const SplitBeat split_beat = split.step(in);
    const Beat y_bands = with_bands.step(split_beat);
    const Beat y_plain = without.step(split_beat.beat);
    swapped = swapped || with_bands.events().swap_done;
    if (!swapped) continue;
    compared++;
    saturated += with_bands.events().sat;
    differ += y_bands.valid != y_plain.valid || y_bands.sample[0] != y_plain.sample[0] ||
              y_bands.sample[1] != y_plain.sample[1] || with_bands.events().sat != without.events().sat;
  }
  check(compared > 19000 && differ == 0, "actuator: branches at u and |u| ignore the bands",
        format("%d beats compared, %d saturated samples, %d differ", compared, saturated, differ));
}

// every source and index against the twin, through two swaps that change all four fields
void test_actuator_sources() {
  const int branches = NUM_BRANCHES_MAX;
  const int entries = DpdActuatorModel::LUT_ENTRIES;
  std::mt19937 rng(22);
  std::uniform_int_distribution<int> mem(0, 3), lag(-2, 2);
  std::normal_distribution<double> gauss(0.0, 6000.0);

  // the first set has each of the twelve pairs of source and index once, the second a shuffle
  std::vector<DpdTap> first(branches), second(branches);
  for (int b = 0; b < branches; b++) {
    first[size_t(b)].source = b / 4;
    first[size_t(b)].index = b % 4;
    first[size_t(b)].mem_delay = mem(rng);
    first[size_t(b)].lag = lag(rng);
  }
  second = first;
  std::shuffle(second.begin(), second.end(), rng);
  for (auto &tap : second) {
    tap.mem_delay = mem(rng);
    tap.lag = lag(rng);
  }
  std::vector<uint32_t> table_first(size_t(branches * entries)), table_second(size_t(branches * entries));
  for (auto &w : table_first) w = random_word(rng, 3000);
  for (auto &w : table_second) w = random_word(rng, 3000);

  DpdActuatorModel dpd(branches);
  DpdActuatorFloatModel twin_first(branches), twin_second(branches);
  for (int b = 0; b < branches; b++) {
    twin_first.set_tap(b, first[size_t(b)]);
    twin_second.set_tap(b, second[size_t(b)]);
    for (int e = 0; e < entries; e++) {
      twin_first.set_lut_word(b, e, table_first[size_t(b * entries + e)]);
      twin_second.set_lut_word(b, e, table_second[size_t(b * entries + e)]);
    }
  }
  load_shadow(dpd, branches, table_first);
  for (int b = 0; b < branches; b++) dpd.set_tap(b, first[size_t(b)]);

  // swap beats entered in clocks 20 and 3000, the second bank is written in between
  const int first_swap = 20, second_swap = 3000, clocks = 6000;
  BandSplitModel split;
  std::vector<Complex> ideal_first, ideal_second;
  int compared = 0, saturated = 0, both_differ = 0;
  double worst = 0.0;
  bool taps_ok = false;
  for (int t = 0; t < clocks; t++) {
    if (t == 1000) {
      load_shadow(dpd, branches, table_second);
      for (int b = 0; b < branches; b++) dpd.set_tap(b, second[size_t(b)]);
    }
    Beat in;
    in.valid = true;
    in.sym = t == first_swap || t == second_swap;
    for (auto &s : in.sample) s = Iq{int16_t(saturate(std::lround(gauss(rng)), 16)), int16_t(saturate(std::lround(gauss(rng)), 16))};
    dpd.set_swap_req(t == 2 || t == 2000);
    const SplitBeat split_beat = split.step(in);
    const Beat y = dpd.step(split_beat);
    const auto &events = dpd.events();
    if (events.swap_done && t > second_swap) {
      taps_ok = true;
      for (int b = 0; b < branches; b++) taps_ok = taps_ok && events.tap_active[b] == second[size_t(b)];
    }

    // the twins see the same u, u_A and u_B as the actuator
    for (int lane = 0; lane < 2; lane++) {
      const Iq &u = split_beat.beat.sample[lane];
      const BandIq &a = split_beat.band_a[lane];
      const BandIq &b = split_beat.band_b[lane];
      const Complex cu(u.i / 32768.0, u.q / 32768.0), ca(a.i / 32768.0, a.q / 32768.0), cb(b.i / 32768.0, b.q / 32768.0);
      ideal_first.push_back(twin_first.step(cu, ca, cb) * 32768.0);
      ideal_second.push_back(twin_second.step(cu, ca, cb) * 32768.0);
    }

    // output beat t carries the beat that entered the actuator in t - 18, which entered the splitter 18 earlier
    const int beat = t - DpdActuatorModel::LATENCY - BandSplitModel::LATENCY;
    if (beat < first_swap) continue;
    if (events.sat) {
      saturated += events.sat;
      continue;
    }
    for (int lane = 0; lane < 2; lane++) {
      const size_t n = size_t(2 * (t - DpdActuatorModel::LATENCY) + lane);
      const Complex &expect = beat < second_swap ? ideal_first[n] : ideal_second[n];
      const Complex &other = beat < second_swap ? ideal_second[n] : ideal_first[n];
      worst = std::max({worst, std::abs(y.sample[lane].i - expect.real()), std::abs(y.sample[lane].q - expect.imag())});
      both_differ += std::abs(expect - other) > 2.0;
      compared++;
    }
  }
  check(compared > 10000 && worst <= 0.5 && saturated < compared / 100 && both_differ > compared / 2,
        "actuator: every source and index against the twin, before and after a swap of all four fields",
        format("%d samples, worst %.4f LSB (bound 0.5), %d saturated, %d where the two sets differ", compared,
               worst, saturated, both_differ));
  check(taps_ok, "actuator: o_tap_active shows the four fields of the swap");
}

// the branch fields through the register file, a software swap and the engine's branch table
void test_tap_registers() {
  const Sizes sizes{1, 1, 3, 2, 4};
  DfeModel model(sizes);
  DfeInputs in;
  in.tdd_dl_en = true;
  int64_t clock = 0;
  auto step = [&]() {
    in.symbol_strobe = clock % 3000 == 0;
    const DfeOutputs out = model.step(in);
    in.apb.valid = false;
    clock++;
    return out;
  };
  auto access = [&](bool write, uint16_t addr, uint32_t data, uint32_t *read) {
    in.apb = ApbReq{true, write, addr, data, 0xf};
    const DfeOutputs out = step();
    if (read) *read = out.apb.rdata;
    return out.apb.slverr;
  };

  // field positions of the model against the register header
  const bool header = TAP_MEM_SHIFT == CRB_DPD_TAP_MEM_SHIFT && TAP_LAG_SHIFT == CRB_DPD_TAP_LAG_SHIFT &&
                      TAP_SOURCE_SHIFT == CRB_DPD_TAP_SOURCE_SHIFT && TAP_INDEX_SHIFT == CRB_DPD_TAP_INDEX_SHIFT &&
                      TAP_WRITE_MASK == (CRB_DPD_TAP_MEM_MASK << CRB_DPD_TAP_MEM_SHIFT |
                                         CRB_DPD_TAP_LAG_MASK << CRB_DPD_TAP_LAG_SHIFT |
                                         CRB_DPD_TAP_SOURCE_MASK << CRB_DPD_TAP_SOURCE_SHIFT |
                                         CRB_DPD_TAP_INDEX_MASK << CRB_DPD_TAP_INDEX_SHIFT) &&
                      CRB_DPD_SOURCE_A == 1u && CRB_DPD_SOURCE_B == 2u && CRB_DPD_INDEX_JOINT == 3u;
  check(header, "registers: branch fields of the model at the bits of sw/crb_dfe_regs.h",
        format("write mask %04x", TAP_WRITE_MASK));

  const uint16_t chain = uint16_t(CRB_CHAIN_BASE(0));
  const uint16_t branch_tap = uint16_t(chain + CRB_CH_DPD_TAP(1));
  const uint16_t active_tap = uint16_t(chain + CRB_CH_DPD_TAP_ACTIVE(1));
  const uint16_t engine_tap = uint16_t(0x9000u + CRB_ADAPT_TAP(1));
  DpdTap wanted;
  wanted.mem_delay = 1;
  wanted.lag = -1;
  wanted.source = 2;
  wanted.index = 3;
  const uint32_t word = encode_tap(wanted);
  uint32_t value = 0, before = 0, after = 0;

  std::string detail;
  bool ok = !access(true, branch_tap, word, nullptr);
  ok = !access(false, branch_tap, 0, &value) && value == word && ok;
  detail += format("written %04x read %04x", word, value);
  access(false, branch_tap, 0, &before);
  const bool bad_source = access(true, branch_tap, word | 3u << TAP_SOURCE_SHIFT, nullptr);
  const bool bad_lag = access(true, branch_tap, (word & ~(7u << TAP_LAG_SHIFT)) | 3u << TAP_LAG_SHIFT, nullptr);
  access(false, branch_tap, 0, &after);
  ok = ok && bad_source && bad_lag && after == before;
  detail += format(", SOURCE 3 %s, LAG 3 %s, word after %04x", bad_source ? "refused" : "taken",
                   bad_lag ? "refused" : "taken", after);
  check(ok, "registers: CRB_CH_DPD_TAP takes SOURCE and INDEX and refuses SOURCE 3", detail);

  // a software swap under traffic brings the fields to the active copy
  access(true, uint16_t(chain + 0x040u), (0x4000u << 16) | 1u, nullptr);
  access(true, uint16_t(chain + 0x044u), freq_word(23.0e6), nullptr);
  access(true, uint16_t(CRB_CHAIN_BASE(0) + 0x010u), 1u, nullptr);
  for (int k = 0; k < 400; k++) step();
  access(true, uint16_t(chain + CRB_CH_SWAP), CRB_CH_SWAP_REQUEST, nullptr);
  bool done = false;
  for (int k = 0; k < 8000 && !done; k++) {
    step();
    done = model.chain(0).status().swap_done;
  }
  for (int k = 0; k < 4; k++) step();
  access(false, active_tap, 0, &value);
  check(done && value == word && model.chain(0).status().tap_active[1] == wanted,
        "registers: CRB_CH_DPD_TAP_ACTIVE shows the fields after a software swap",
        format("swap %s, active %04x", done ? "done" : "not seen", value));

  // the engine's branch table has the same fields and refusal
  ok = !access(true, engine_tap, word, nullptr);
  ok = !access(false, engine_tap, 0, &value) && value == word && ok;
  detail = format("written %04x read %04x", word, value);
  const bool engine_bad = access(true, engine_tap, word | 3u << TAP_SOURCE_SHIFT, nullptr);
  access(false, engine_tap, 0, &after);
  check(ok && engine_bad && after == word, "registers: CRB_ADAPT_TAP takes SOURCE and INDEX and refuses SOURCE 3",
        detail + format(", SOURCE 3 %s, word after %04x", engine_bad ? "refused" : "taken", after));
}

// strobe to DAC port, and the actuator input tap as the splitter's delayed CFR output
void test_chain_latency(const Sizes &sizes) {
  DfeModel model(sizes);
  DfeInputs in;
  in.tdd_dl_en = true;
  const uint16_t chain = uint16_t(CRB_CHAIN_BASE(0));
  const ApbReq writes[3] = {{true, true, uint16_t(chain + 0x040u), (0x4000u << 16) | 1u, 0xf},
                            {true, true, uint16_t(chain + 0x044u), freq_word(23.0e6), 0xf},
                            {true, true, uint16_t(chain + 0x010u), 1u, 0xf}};
  std::mt19937 rng(31);
  std::uniform_int_distribution<int> part(-12000, 12000);
  const int64_t strobe = 99;
  int64_t marked = -1;
  std::deque<Beat> cfr_out;
  int compared = 0, differ = 0;
  for (int64_t t = 0; t < 1500; t++) {
    in.symbol_strobe = t == strobe;
    in.apb = t < 3 ? writes[t] : ApbReq{};
    in.car_tvalid[0][0] = true;
    in.car_tdata[0][0] = pack_iq(Iq{int16_t(part(rng)), int16_t(part(rng))});
    if (model.step(in).apb.slverr) throw std::runtime_error("carrier setup refused");
    const ChainPorts &ports = model.chain(0).ports();
    if (marked < 0 && ports.oc_out.sym) marked = t;
    cfr_out.push_back(ports.cfr_out[sizes.stages - 1]);
    if (cfr_out.size() > size_t(BandSplitModel::LATENCY)) {
      const Beat &late = cfr_out.front();
      const Beat &tap = ports.dpd_in;
      differ += late.valid != tap.valid || late.sym != tap.sym || late.flip != tap.flip || late.dl != tap.dl ||
                (late.valid && (late.sample[0] != tap.sample[0] || late.sample[1] != tap.sample[1]));
      compared += late.valid;
      cfr_out.pop_front();
    }
  }
  // the DAC port adds its one clock after the conditioner
  const int64_t latency = marked + 1 - strobe;
  // interface latency table: the last CFR stage carries the output clip
  const int64_t expect = 24 + 76 * (sizes.stages - 1) + 89 + 18 + 18 + 12 + 1;
  check(marked >= 0 && latency == expect && compared > 1000 && differ == 0,
        format("chain %d stages: strobe to DAC port, actuator input 18 clocks after the last CFR stage", sizes.stages),
        format("L = %lld (expected %lld), %d valid beats compared, %d differ", static_cast<long long>(latency),
               static_cast<long long>(expect), compared, differ));
}

// clip arithmetic against its own rules: below the threshold after a clip, close to it, and
// untouched at or under it
void test_cfr_clip_arithmetic() {
  std::mt19937_64 rng(41);
  std::uniform_int_distribution<int> part(-32768, 32767);
  const uint16_t edges[] = {0, 1, 2, 3, 100, 9000, 13723, 23170, 32767, 32768, 46340, 46341, 50000, 65535};
  const Iq corners[] = {{-32768, -32768}, {-32768, 0}, {0, -32768}, {32767, -32768}, {32767, 32767},
                        {-32768, 32767}, {1, 0}, {0, -1}, {1, 1}};
  long long samples = 0, clipped = 0, wrong = 0;
  double worst_under = 0.0;
  auto judge = [&](const Iq &x, uint16_t thresh) {
    bool was_clipped = false;
    const Iq y = CfrStageModel::clip_sample(x, thresh, &was_clipped);
    const uint64_t before = uint64_t(int64_t(x.i) * x.i + int64_t(x.q) * x.q);
    const uint64_t after = uint64_t(int64_t(y.i) * y.i + int64_t(y.q) * y.q);
    const uint64_t limit = uint64_t(thresh) * thresh;
    ++samples;
    if (before <= limit) {
      wrong += was_clipped || y != x;
      return;
    }
    ++clipped;
    const bool towards_zero = std::abs(int(y.i)) <= std::abs(int(x.i)) && std::abs(int(y.q)) <= std::abs(int(x.q)) &&
                              (y.i == 0 || (y.i > 0) == (x.i > 0)) && (y.q == 0 || (y.q > 0) == (x.q > 0));
    // a threshold of 0 can only give zero, which is not under it
    const bool under = thresh == 0 ? y == Iq{} : after < limit;
    wrong += !was_clipped || !under || !towards_zero || thresh >= 46341;
    if (thresh > 0) worst_under = std::max(worst_under, thresh - std::sqrt(double(after)));
  };
  for (uint16_t thresh : edges) {
    for (const Iq &x : corners) judge(x, thresh);
    for (int k = 0; k < 20000; ++k) judge(Iq{int16_t(part(rng)), int16_t(part(rng))}, thresh);
  }
  // exactly at and just above the threshold, and around it in magnitude
  for (int k = 0; k < 200000; ++k) {
    const uint16_t thresh = uint16_t(1 + rng() % 46340);
    const double angle = (rng() % 100000) * 2.0 * M_PI / 100000.0;
    const double radius = thresh + (int(rng() % 41) - 20);
    const long long i = std::llround(radius * std::cos(angle)), q = std::llround(radius * std::sin(angle));
    if (i < -32768 || i > 32767 || q < -32768 || q > 32767) continue;
    judge(Iq{int16_t(i), int16_t(q)}, thresh);
  }
  judge(Iq{20000, 0}, 20000);
  judge(Iq{20000, 1}, 20000);
  judge(Iq{-12000, 16000}, 20000);
  check(wrong == 0 && clipped > 0,
        "cfr clip: clipped samples under the threshold towards zero, none at or under it or at 46341 and above",
        format("%lld samples, %lld clipped, %lld wrong, clipped samples at most %.2f LSB under the threshold",
               samples, clipped, wrong, worst_under));
}

// the clip stage is the plain stage followed by the clip, 13 clocks later
void test_cfr_clip_stage() {
  CfrStageModel plain(2, 2), clipping(2, 2, true);
  const int latency = clipping.latency();
  bool ok = plain.latency() == 76 && latency == 89 && latency == plain.latency() + CfrStageModel::kClipLatency;
  std::mt19937_64 rng(43);
  std::normal_distribution<double> normal(0.0, 4000.0);
  const uint16_t thresh = 9000;
  const int marker = 140;
  std::deque<std::pair<Beat, CfrStageModel::Events>> delayed;
  std::vector<bool> bypass_of;
  const int flush_from = 12000, flush_to = 12002;
  long long compared = 0, clipped = 0, differ = 0, saturated_and_clipped = 0;
  CfrConfig cfg{false, 8};
  for (int t = 0; t < 20000; ++t) {
    // a windowed sinc pulse into the shadow bank, which the marker makes active
    MemReq req;
    if (t < 128) {
      const double x = (t - 64) / 2.5;
      const double value = (t == 64 ? 1.0 : std::sin(M_PI * x) / (M_PI * x)) * (0.5 + 0.5 * std::cos(M_PI * (t - 64) / 64.0));
      req.valid = req.write = true;
      req.addr = uint32_t(t);
      req.wdata = pack_iq(Iq{int16_t(saturate(std::llround(32767.0 * value), 16)), 0});
    }
    Beat in;
    in.valid = t > 200 && rng() % 31 != 0;
    for (auto &x : in.sample) {
      const double scale = (t % 400) < 20 ? 6.0 : 1.0;
      x.i = int16_t(saturate(std::llround(scale * normal(rng)), 16));
      x.q = int16_t(saturate(std::llround(scale * normal(rng)), 16));
    }
    in.valid = in.valid || t == marker;
    in.sym = in.flip = t == marker;
    if (t % 997 == 0) cfg.bypass = !cfg.bypass;
    for (CfrStageModel *stage : {&plain, &clipping}) {
      stage->set_thresh(thresh);
      stage->set_config(cfg);
      stage->set_plan(t > marker - 5 && t < marker + 40, t > marker - 5 && t < marker + 40);
      stage->set_flush(t >= flush_from && t <= flush_to);
      stage->mem_access(req);
    }
    bypass_of.push_back(cfg.bypass);
    const Beat early = plain.step(in);
    delayed.emplace_back(early, plain.events());
    const Beat late = clipping.step(in);
    const CfrStageModel::Events &events = clipping.events();
    if (delayed.size() <= size_t(CfrStageModel::kClipLatency)) continue;
    const Beat want = delayed.front().first;
    const CfrStageModel::Events want_events = delayed.front().second;
    delayed.pop_front();
    if (t < latency) continue;

    // the beats that left the plain stage in the 13 clocks before a flush are still in the clip
    const long long source = t - latency;
    Beat expect = want;
    int expect_sat = want_events.sat;
    if (source > flush_from - latency && source <= flush_to) {
      expect = Beat{};
      expect_sat = 0;
    }
    const bool judged = expect.valid && !bypass_of[source];
    int count = 0;
    for (int lane = 0; lane < 2 && judged; ++lane) {
      bool lane_clipped = false;
      expect.sample[lane] = CfrStageModel::clip_sample(want.sample[lane], clipping.bound().thresh, &lane_clipped);
      count += lane_clipped;
    }
    differ += late.valid != expect.valid || late.sample[0] != expect.sample[0] || late.sample[1] != expect.sample[1] ||
              events.clip != count || events.sat != expect_sat || plain.events().clip != 0 ||
              clipping.bound().judged[0] != judged || (judged && clipping.bound().thresh != thresh);
    compared += late.valid;
    clipped += events.clip;
    saturated_and_clipped += events.clip && events.sat;
  }
  ok = ok && differ == 0 && compared > 10000 && clipped > 0;
  check(ok, "cfr clip: the clip stage equals the plain stage clipped 13 clocks later, sat counted before the clip",
        format("latency %d and %d, %lld valid beats, %lld clipped samples, %lld beats saturated and clipped, "
               "%lld differ",
               plain.latency(), latency, compared, clipped, saturated_and_clipped, differ));
}

// the twin's clip scales every sample above the threshold down to it and leaves the rest
void test_cfr_twin_clip() {
  std::mt19937_64 rng(53);
  std::normal_distribution<double> normal(0.0, 3000.0);
  std::vector<cplx> in(20000);
  for (auto &x : in) x = cplx(normal(rng), normal(rng));
  std::vector<cplx> pulse(FloatCfrStage::kTaps);
  for (int k = 0; k < FloatCfrStage::kTaps; ++k) {
    const double x = (k - FloatCfrStage::kCentreTap) / 2.5;
    pulse[k] = k == FloatCfrStage::kCentreTap ? 1.0 : std::sin(M_PI * x) / (M_PI * x);
  }
  const double thresh = 7000.0;
  FloatCfrStage plain, clipping;
  for (FloatCfrStage *stage : {&plain, &clipping}) {
    stage->set_threshold(thresh);
    stage->set_window(8);
    stage->set_generators(2);
    stage->set_pulse(pulse);
  }
  clipping.set_clip(true);
  const std::vector<cplx> before = plain.run(in);
  const std::vector<cplx> after = clipping.run(in);
  long long above = 0, differ = 0;
  for (size_t n = 0; n < in.size(); ++n) {
    const double magnitude = std::abs(before[n]);
    if (magnitude > thresh) {
      ++above;
      differ += std::abs(std::abs(after[n]) - thresh) > 1e-9 || std::abs(std::arg(after[n] / before[n])) > 1e-12;
    } else {
      differ += after[n] != before[n];
    }
  }
  check(differ == 0 && above > 0 && clipping.stats().clipped == above && plain.stats().clipped == 0 &&
            clipping.stats().dropped > 0,
        "cfr twin: the clip scales every sample above the threshold to it and counts it",
        format("%lld samples above the threshold before the clip, %lld counted, %lld dropped peaks, %lld differ",
               above, clipping.stats().clipped, clipping.stats().dropped, differ));
}

// only the last stage clips, and CRB_CH_CNT_CFR_CLIP counts its clip events
void test_cfr_clip_counter(const Sizes &sizes) {
  DfeModel model(sizes);
  const uint16_t chain = uint16_t(CRB_CHAIN_BASE(0));
  std::vector<ApbReq> writes = {{true, true, uint16_t(chain + CRB_CH_CAR_CTRL(0)), (0x4000u << 16) | 1u, 0xf},
                                {true, true, uint16_t(chain + CRB_CH_CAR_FREQ(0)), freq_word(23.0e6), 0xf}};
  for (int s = 0; s < sizes.stages; ++s) {
    writes.push_back({true, true, uint16_t(chain + CRB_CH_CFR_THRESH(s)), 3000u, 0xf});
    writes.push_back({true, true, uint16_t(chain + CRB_CH_CFR_CTRL(s)), 8u, 0xf});
  }
  writes.push_back({true, true, uint16_t(chain + CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM, 0xf});
  DfeInputs in;
  in.tdd_dl_en = true;
  std::mt19937 rng(47);
  std::uniform_int_distribution<int> part(-12000, 12000);
  const int64_t total = 3000;
  long long events[NUM_STAGES_MAX] = {};
  bool refused = false;
  for (int64_t t = 0; t < total; t++) {
    in.symbol_strobe = t == 40;
    in.apb = t < int64_t(writes.size()) ? writes[t] : ApbReq{};
    in.car_tvalid[0][0] = true;
    in.car_tdata[0][0] = pack_iq(Iq{int16_t(part(rng)), int16_t(part(rng))});
    refused = model.step(in).apb.slverr || refused;
    // the register file registers the events once, so the last clock is not counted yet
    if (t < total - 1)
      for (int s = 0; s < sizes.stages; ++s) events[s] += model.chain(0).status().cfr_clip[s];
  }
  bool ok = !refused;
  std::string detail;
  for (int s = 0; s < sizes.stages; ++s) {
    uint32_t value = 0;
    const bool mapped = model.regs().peek(uint16_t(chain + CRB_CH_CNT_CFR_CLIP(s)), &value);
    const bool last = s == sizes.stages - 1;
    ok = ok && mapped && value == uint32_t(events[s]) && (last ? value > 0 : value == 0);
    detail += format("%sstage %d: %u counted, %lld events", s ? ", " : "", s, value, events[s]);
  }
  uint32_t beyond = 0;
  const bool unmapped = !model.regs().peek(uint16_t(chain + CRB_CH_CNT_CFR_CLIP(sizes.stages)), &beyond);
  ok = ok && (sizes.stages == NUM_STAGES_MAX || unmapped);
  check(ok, format("cfr clip: %d stages, CRB_CH_CNT_CFR_CLIP counts the last stage only", sizes.stages), detail);
}

}  // namespace

int main(int argc, char **argv) {
  std::string result_file;
  for (int i = 1; i + 1 < argc; i += 2) {
    const std::string option = argv[i];
    if (option == "--work") work_dir = argv[i + 1];
    else if (option == "--spectrum") spectrum_script = argv[i + 1];
    else if (option == "--result") result_file = argv[i + 1];
    else if (option == "--band-package") band_package = argv[i + 1];
    else {
      std::fprintf(stderr, "unknown option %s\n", option.c_str());
      return 2;
    }
  }

  const std::vector<std::pair<const char *, std::function<void()>>> tests = {
      {"timing", test_timing},
      {"nco", test_nco},
      {"tables", test_tables},
      {"impulse", test_impulse},
      {"float twin", [] { test_float_twin(false); }},
      {"float twin quantized", [] { test_float_twin(true); }},
      {"fifo", test_fifo},
      {"plan", test_plan},
      {"enable", test_enable},
      {"flush plan", test_flush_plan},
      {"flush", test_flush},
      {"spectrum centre", [] { test_spectrum(10.1e6, 60.0e6, "centre"); }},
      {"spectrum edge", [] { test_spectrum(-49.0e6, -150.0e6, "edge"); }},
      {"memory", test_memory},
      {"top reduced", [] { test_top(Sizes{2, 2, 3, 2, 2}); }},
      {"top shipped", [] { test_top(Sizes{}); }},
      {"top smallest", [] { test_top(Sizes{1, 1, 1, 1, 1}); }},
      {"rf", test_rf},
      {"adapt loop", test_adapt_loop},
      {"band table", test_band_table},
      {"band response", test_band_response},
      {"band stream", test_band_stream},
      {"band twin", test_band_twin},
      {"band tones", test_band_tones},
      {"actuator default", test_actuator_default},
      {"actuator sources", test_actuator_sources},
      {"tap registers", test_tap_registers},
      {"chain latency shipped", [] { test_chain_latency(Sizes{}); }},
      {"chain latency one stage", [] { test_chain_latency(Sizes{1, 1, 1, 1, 1}); }},
      {"cfr clip arithmetic", test_cfr_clip_arithmetic},
      {"cfr clip stage", test_cfr_clip_stage},
      {"cfr twin clip", test_cfr_twin_clip},
      {"cfr clip counter reduced", [] { test_cfr_clip_counter(Sizes{2, 2, 3, 2, 2}); }},
      {"cfr clip counter one stage", [] { test_cfr_clip_counter(Sizes{1, 1, 1, 1, 1}); }},
  };
  for (const auto &test : tests) {
    try {
      test.second();
    } catch (const std::exception &error) {
      check(false, test.first, std::string("exception: ") + error.what());
    }
  }

  const std::string summary = format("%d passed, %d failed", checks_passed, checks_failed);
  std::printf("%s\n", summary.c_str());
  for (const auto &name : failures) std::printf("failed: %s\n", name.c_str());
  if (!result_file.empty()) {
    std::ofstream out(result_file);
    out << summary << "\n";
    if (!out) {
      std::fprintf(stderr, "cannot write %s\n", result_file.c_str());
      return 1;
    }
  }
  return checks_failed == 0 ? 0 : 1;
}
