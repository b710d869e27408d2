#include "crb_model_rf.h"

#include <cmath>

namespace crb {

// Fitted over magnitudes 0 to 0.8 to a Rapp curve (smoothness 2, saturation 0.6) with
// AM/PM of r^2 / (1 + r^2) radians. Taps 1 and 2 scale the linear and the nonlinear
// parts separately, so the memory is not a plain filter ahead of a static curve.
PaModel::Coefficients PaModel::reference() {
  return {{
      {{{1.0011, 0.0008}, {-0.0665, -0.0395}, {0.8095, 1.3987}, {-3.3472, -1.2666}, {2.1856, 0.1093}}},
      {{{0.0601, -0.0300}, {-0.0060, -0.0126}, {-0.0184, 0.2908}, {-0.3754, -0.5247}, {0.3169, 0.2350}}},
      {{{-0.0150, 0.0100}, {0.0025, 0.0033}, {-0.0125, -0.0861}, {0.1420, 0.1303}, {-0.1071, -0.0492}}},
  }};
}

PaModel::Coefficients PaModel::linear() {
  Coefficients coef{};
  coef[0][0] = Complex(1, 0);
  return coef;
}

Complex PaModel::reference_curve(double magnitude) {
  const double saturation = 0.6;
  const double gain = 1.0 / std::pow(1.0 + std::pow(magnitude / saturation, 4.0), 0.25);
  const double turn = magnitude * magnitude / (1.0 + magnitude * magnitude);
  return std::polar(gain, turn);
}

Complex PaModel::step(Complex x) {
  for (int q = TAPS - 1; q > 0; q--) history_[q] = history_[q - 1];
  history_[0] = x;
  Complex y(0, 0);
  for (int q = 0; q < TAPS; q++) {
    const double r = std::abs(history_[q]);
    Complex gain(0, 0);
    double power = 1.0;
    for (int k = 0; k < ORDERS; k++) {
      gain += coef_[q][k] * power;
      power *= r;
    }
    y += history_[q] * gain;
  }
  return y;
}

namespace {

// Saleh's travelling-wave tube AM/AM shape, normalized to unit small-signal gain
constexpr double SALEH_BETA = 1.1517;


}  // namespace

Complex WienerPaModel::curve(double magnitude) {
  const double r = magnitude / SATURATION;
  const double gain = 1.0 / (1.0 + SALEH_BETA * r * r);
  const double turn = -0.6 * r * r + 0.35 * r * r * r;
  return std::polar(gain, turn);
}

void WienerPaModel::reset() {
  input_.fill(Complex(0, 0));
  envelope_.fill(0.0);
  output_.fill(Complex(0, 0));
}

Complex WienerPaModel::step(Complex x) {
  for (int q = INPUT_TAPS - 1; q > 0; q--) input_[q] = input_[q - 1];
  input_[0] = x;
  Complex v(0, 0);
  for (int q = 0; q < INPUT_TAPS; q++) v += INPUT_FILTER[q] * input_[q];

  // the envelope term sees only past samples
  for (int q = ENVELOPE_TAPS; q > 0; q--) envelope_[q] = envelope_[q - 1];
  envelope_[0] = std::norm(v) / (SATURATION * SATURATION);
  double lagging = 0.0;
  for (int q = 0; q < ENVELOPE_TAPS; q++) lagging += ENVELOPE_WEIGHTS[q] * envelope_[q + 1];
  const Complex z = v * curve(std::abs(v)) * (1.0 + ENVELOPE_GAIN * lagging);

  for (int q = OUTPUT_TAPS - 1; q > 0; q--) output_[q] = output_[q - 1];
  output_[0] = z;
  Complex y(0, 0);
  for (int q = 0; q < OUTPUT_TAPS; q++) y += OUTPUT_FILTER[q] * output_[q];
  return y;
}

void ObsLoop::configure(Complex gain, double delay) {
  gain_ = gain;
  delay_ = std::max(delay, double(FIR_TAPS / 2));

  // Kaiser-windowed sinc centred on tap FIR_TAPS / 2 - 1 + fraction
  const double whole = std::floor(delay_);
  const double fraction = delay_ - whole;
  bulk_ = int(whole) - (FIR_TAPS / 2 - 1);
  fir_.assign(FIR_TAPS, 0.0);
  const double beta = 8.0;
  auto bessel0 = [](double x) {
    double sum = 1.0, term = 1.0;
    for (int k = 1; k < 40; k++) {
      term *= (x / (2.0 * k)) * (x / (2.0 * k));
      sum += term;
    }
    return sum;
  };
  const double centre = FIR_TAPS / 2 - 1 + fraction;
  const double half = FIR_TAPS / 2.0;
  double sum = 0.0;
  for (int j = 0; j < FIR_TAPS; j++) {
    const double t = j - centre;
    const double sinc = std::abs(t) < 1e-12 ? 1.0 : std::sin(M_PI * t) / (M_PI * t);
    const double ratio = t / half;
    const double window = std::abs(ratio) < 1.0 ? bessel0(beta * std::sqrt(1.0 - ratio * ratio)) / bessel0(beta) : 0.0;
    fir_[j] = sinc * window;
    sum += fir_[j];
  }
  for (double &tap : fir_) tap /= sum;
  reset();
}

void ObsLoop::reset() { line_.assign(size_t(bulk_ + FIR_TAPS), Complex(0, 0)); }

Complex ObsLoop::step(Complex pa_out) {
  line_.push_front(pa_out);
  line_.pop_back();
  Complex sum(0, 0);
  for (int j = 0; j < FIR_TAPS; j++) sum += fir_[j] * line_[size_t(bulk_ + j)];
  return gain_ * sum;
}

void RfSwitch::reset(int chain) {
  select_line_.assign(LATENCY, chain);
  from_ = chain;
  to_ = chain;
  since_ = int64_t(1) << 30;
}

Complex RfSwitch::step(const Complex *chains, int select) {
  select_line_.push_back(select);
  const int target = select_line_.front();
  select_line_.pop_front();
  if (target != to_) {
    from_ = to_;
    to_ = target;
    since_ = 0;
  }

  // the new path rises with a ringing envelope while the old one leaks through
  const double t = double(since_);
  const double residue = std::exp(-t / tau_) * std::cos(2.0 * M_PI * t / ring_);
  if (since_ < (int64_t(1) << 30)) since_++;
  return chains[to_] * (1.0 - residue) + chains[from_] * residue;
}

Iq ObsAdc::convert(Complex value) {
  const double scale = 32768.0 * gain_;
  double parts[2] = {value.real() * scale + noise_ * normal_(rng_), value.imag() * scale + noise_ * normal_(rng_)};
  bool clip = false;
  int16_t codes[2];
  for (int p = 0; p < 2; p++) {
    double code = std::floor(parts[p] + 0.5);
    if (code >= 32767.0) {
      code = 32767.0;
      clip = true;
    } else if (code <= -32768.0) {
      code = -32768.0;
      clip = true;
    }
    codes[p] = int16_t(code);
  }
  clipped_ += clip;
  Iq out;
  out.i = codes[0];
  out.q = codes[1];
  return out;
}

ObsConfig::ObsConfig() {
  for (int c = 0; c < NUM_CHAINS_MAX; c++) {
    loop_gain[c] = std::polar(0.72 - 0.04 * c, 0.7 + 1.45 * c);
    loop_delay[c] = 41.37 + 9.21 * c;
  }
}

ObsFrontEnd::ObsFrontEnd(int chains, const ObsConfig &config)
    : chains_(chains), pa_(size_t(chains)), wiener_(size_t(chains)), loop_(size_t(chains)) {
  configure(config);
}

void ObsFrontEnd::configure(const ObsConfig &config) {
  config_ = config;
  for (auto &pa : pa_) pa.configure(config.pa);
  for (int c = 0; c < chains_; c++) loop_[size_t(c)].configure(config.loop_gain[c], config.loop_delay[c]);
  switch_.configure(config.switch_tau, config.switch_ring);
  adc_.configure(config.adc_gain, config.adc_noise, config.seed);
  reset();
}

void ObsFrontEnd::reset() {
  for (auto &pa : pa_) pa.reset();
  for (auto &pa : wiener_) pa.reset();
  for (auto &loop : loop_) loop.reset();
  switch_.reset(0);
  tdata_ = 0;
  tvalid_ = false;
  held_ = false;
  for (int c = 0; c < NUM_CHAINS_MAX; c++)
    for (int lane = 0; lane < 2; lane++) pa_out_[c][lane] = pa_in_[c][lane] = observed_[lane][c] = Complex(0, 0);
}

void ObsFrontEnd::step(const uint64_t *dac_beat, const bool *dac_taken, int chain_sel, bool obs_tready) {
  Complex (&observed)[2][NUM_CHAINS_MAX] = observed_;
  for (int c = 0; c < chains_; c++) {
    for (int lane = 0; lane < 2; lane++) {
      const Iq sample = unpack_iq(uint32_t(dac_beat[c] >> (32 * lane)));
      const Complex x = dac_taken[c] ? Complex(sample.i, sample.q) / 32768.0 : Complex(0, 0);
      pa_in_[c][lane] = x;
      pa_out_[c][lane] =
          config_.pa_kind == PaKind::WIENER ? wiener_[size_t(c)].step(x) : pa_[size_t(c)].step(x);
      observed[lane][c] = loop_[size_t(c)].step(pa_out_[c][lane]);
    }
  }

  Iq codes[2];
  for (int lane = 0; lane < 2; lane++) codes[lane] = adc_.convert(switch_.step(observed[lane], chain_sel));

  // a beat the port has not taken stays on offer, and the ADC samples behind it are lost
  held_ = tvalid_ && !obs_tready;
  if (!held_) {
    Beat beat;
    beat.sample[0] = codes[0];
    beat.sample[1] = codes[1];
    tdata_ = pack_pair(beat);
    tvalid_ = !gap;
  }
}

}  // namespace crb
