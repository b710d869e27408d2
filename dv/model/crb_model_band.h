#ifndef CRB_MODEL_BAND_H
#define CRB_MODEL_BAND_H

#include <array>
#include <complex>
#include <cstdint>
#include <deque>

#include "crb_model_stream.h"

namespace crb {

// Hilbert coefficients c_0 to c_10 of the offsets 1, 3, ..., 21, units of 2^-15, from the
// constant package that dv/scripts/gen_band_coef.py generates
constexpr int BAND_PAIRS = 11;
constexpr std::array<int32_t, BAND_PAIRS> BAND_COEF = {
    20740, 6598, 3602, 2227, 1421, 900, 551, 319, 170, 80, 33};

// farthest offset of a nonzero tap, and the filter's delay in samples
constexpr int BAND_SPAN = 2 * BAND_PAIRS - 1;

class BandSplitModel {
public:
  static constexpr int LATENCY = 18;

  BandSplitModel() { reset(); }

  int latency() const { return LATENCY; }
  void reset();
  void set_flush(bool flush) { flush_ = flush; }
  SplitBeat step(const Beat &in);

  // bands of x[BAND_SPAN] from the samples x[0] to x[2 BAND_SPAN]
  static void split(const Iq *window, BandIq *band_a, BandIq *band_b);

private:
  // samples of the last HISTORY input samples, newest last, zero where not valid
  static constexpr int HISTORY = 2 * LATENCY + BAND_SPAN;

  bool flush_ = false;
  std::deque<Beat> pipe_;
  std::deque<Iq> history_;
};

// Double-precision twin of the splitter, one sample at a time, with the quantized coefficients
// and no rounding. Its output is the band pair of the sample BAND_SPAN samples before the input.
class BandSplitFloatModel {
public:
  using Complex = std::complex<double>;

  BandSplitFloatModel() { clear(); }
  void clear() { history_.fill(Complex(0, 0)); }
  void step(Complex in, Complex *band_a, Complex *band_b);

  // response of u_A and u_B to exp(j 2 pi f n), f in cycles per sample
  static double gain_b(double f);
  static double gain_a(double f) { return 1.0 - gain_b(f); }

private:
  std::array<Complex, 2 * BAND_SPAN + 1> history_{};
};

}  // namespace crb

#endif
