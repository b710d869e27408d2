#ifndef CRB_MODEL_RF_H
#define CRB_MODEL_RF_H

#include <array>
#include <complex>
#include <cstdint>
#include <deque>
#include <random>
#include <vector>

#include "crb_model_stream.h"

namespace crb {

using Complex = std::complex<double>;

// Memory polynomial power amplifier on DAC full scale (1.0 = 32768 LSB).
// y[n] = sum over q, k of coef[q][k] x[n - q] |x[n - q]|^k, odd and even orders.
class PaModel {
public:
  static constexpr int TAPS = 3;
  static constexpr int ORDERS = 5;
  using Coefficients = std::array<std::array<Complex, ORDERS>, TAPS>;

  PaModel() : coef_(reference()) {}
  explicit PaModel(const Coefficients &coef) : coef_(coef) {}

  // the amplifier that the closed-loop targets use, about 33 dBc ACLR on the
  // two-carrier stimulus after CFR at 15 dB back-off
  static Coefficients reference();

  // memoryless curve the reference was fitted to, for the self-test
  static Complex reference_curve(double magnitude);

  // unit gain without memory, so the loop alone sets the delay
  static Coefficients linear();

  void reset() { history_.fill(Complex(0, 0)); }
  void configure(const Coefficients &coef) { coef_ = coef; }
  Complex step(Complex x);
  const Coefficients &coefficients() const { return coef_; }

private:
  Coefficients coef_;
  std::array<Complex, TAPS> history_{};
};

// Wiener-Hammerstein power amplifier on DAC full scale: an input match filter, a Saleh
// AM/AM curve with a cubic AM/PM, an envelope term that lags the signal by one to four
// samples (bias network) and an output match filter.
class WienerPaModel {
public:
  static constexpr int INPUT_TAPS = 4;
  static constexpr int ENVELOPE_TAPS = 4;
  static constexpr int OUTPUT_TAPS = 3;

  // input magnitude that the Saleh curve takes as 1, which puts the uncorrected ACLR on
  // the closed-loop stimulus at about 33 dBc
  static constexpr double SATURATION = 1.18;

  static constexpr std::array<Complex, INPUT_TAPS> INPUT_FILTER{
      {{1.0, 0.0}, {0.062, -0.078}, {-0.041, -0.017}, {0.007, 0.019}}};
  static constexpr std::array<double, ENVELOPE_TAPS> ENVELOPE_WEIGHTS{{0.4, 0.3, 0.2, 0.1}};
  static constexpr Complex ENVELOPE_GAIN{0.17, -0.18};
  static constexpr std::array<Complex, OUTPUT_TAPS> OUTPUT_FILTER{{{1.0, 0.0}, {-0.05, 0.035}, {0.018, 0.01}}};

  void reset();
  Complex step(Complex x);

  // the static curve alone, for the self-test
  static Complex curve(double magnitude);

private:
  std::array<Complex, INPUT_TAPS> input_{};
  std::array<double, ENVELOPE_TAPS + 1> envelope_{};
  std::array<Complex, OUTPUT_TAPS> output_{};
};

enum class PaKind { POLYNOMIAL, WIENER };

// PA output to the observation port of one chain: complex loop gain and a delay of
// delay samples (integer and fractional part), at least FIR_TAPS / 2
class ObsLoop {
public:
  static constexpr int FIR_TAPS = 32;

  ObsLoop() { configure(Complex(1, 0), double(FIR_TAPS)); }
  void configure(Complex gain, double delay);
  void reset();
  Complex step(Complex pa_out);
  Complex gain() const { return gain_; }
  double delay() const { return delay_; }

private:
  Complex gain_;
  double delay_ = 0;
  int bulk_ = 0;
  std::vector<double> fir_;
  std::deque<Complex> line_;
};

// RF switch: follows the chain select after LATENCY samples and settles with a
// decaying, ringing blend of the old and the new chain
class RfSwitch {
public:
  static constexpr int LATENCY = 4;

  void configure(double tau_samples, double ring_period_samples) {
    tau_ = tau_samples;
    ring_ = ring_period_samples;
  }
  void reset(int chain);
  // one sample, with the select as the top drives it in this sample's clock
  Complex step(const Complex *chains, int select);
  bool settling() const { return since_ < int64_t(12 * tau_); }
  int chain() const { return to_; }

private:
  double tau_ = 256;
  double ring_ = 90;
  std::deque<int> select_line_;
  int from_ = 0;
  int to_ = 0;
  int64_t since_ = 1 << 30;
};

// observation ADC: gain to codes, Gaussian noise, rounding and clipping at full scale
class ObsAdc {
public:
  void configure(double gain, double noise_lsb, uint64_t seed) {
    gain_ = gain;
    noise_ = noise_lsb;
    rng_.seed(seed);
  }
  Iq convert(Complex value);
  int64_t clipped() const { return clipped_; }

private:
  double gain_ = 1.0;
  double noise_ = 0.0;
  std::mt19937_64 rng_{1};
  std::normal_distribution<double> normal_{0.0, 1.0};
  int64_t clipped_ = 0;
};

// the PAs of every chain, their loops, the switch and the ADC, clocked like the top
struct ObsConfig {
  PaModel::Coefficients pa = PaModel::reference();
  PaKind pa_kind = PaKind::POLYNOMIAL;
  Complex loop_gain[NUM_CHAINS_MAX];
  double loop_delay[NUM_CHAINS_MAX];
  double switch_tau = 256;
  double switch_ring = 90;
  double adc_gain = 1.0;
  double adc_noise = 1.5;
  uint64_t seed = 1;

  ObsConfig();
};

class ObsFrontEnd {
public:
  explicit ObsFrontEnd(int chains, const ObsConfig &config = ObsConfig());

  void configure(const ObsConfig &config);
  const ObsConfig &config() const { return config_; }
  void reset();

  // One clock: the DAC beat each chain hands to its DAC in this clock (zero when not taken)
  // and the select on o_obs_chain_sel. The beat for the observation port of the next
  // clock is then in tdata() and tvalid().
  void step(const uint64_t *dac_beat, const bool *dac_taken, int chain_sel, bool obs_tready);
  uint64_t tdata() const { return tdata_; }
  bool tvalid() const { return tvalid_; }

  // tvalid low in the next clock when set before step()
  bool gap = false;

  // the two PA output samples of each chain in the last clock
  Complex pa_out(int chain, int lane) const { return pa_out_[chain][lane]; }
  Complex pa_in(int chain, int lane) const { return pa_in_[chain][lane]; }
  // what the switch would pass from the chain if it had settled on it, for the next clock's beat
  Complex observed(int chain, int lane) const { return observed_[lane][chain]; }
  int64_t adc_clipped() const { return adc_.clipped(); }
  bool switch_settling() const { return switch_.settling(); }

private:
  int chains_;
  ObsConfig config_;
  std::vector<PaModel> pa_;
  std::vector<WienerPaModel> wiener_;
  std::vector<ObsLoop> loop_;
  RfSwitch switch_;
  ObsAdc adc_;
  Complex pa_out_[NUM_CHAINS_MAX][2];
  Complex pa_in_[NUM_CHAINS_MAX][2];
  Complex observed_[2][NUM_CHAINS_MAX];
  uint64_t tdata_ = 0;
  bool tvalid_ = false;
  bool held_ = false;
};

}  // namespace crb

#endif
