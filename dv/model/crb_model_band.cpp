#include "crb_model_band.h"

#include <cmath>

namespace crb {

void BandSplitModel::reset() {
  pipe_.assign(LATENCY, Beat{});
  history_.assign(HISTORY, Iq{});
}

void BandSplitModel::split(const Iq *window, BandIq *band_a, BandIq *band_b) {
  int64_t hilbert_i = 0;
  int64_t hilbert_q = 0;
  for (int m = 0; m < BAND_PAIRS; m++) {
    const int k = 2 * m + 1;
    const Iq &past = window[BAND_SPAN - k];
    const Iq &future = window[BAND_SPAN + k];
    hilbert_i += int64_t(BAND_COEF[size_t(m)]) * (int64_t(past.i) - future.i);
    hilbert_q += int64_t(BAND_COEF[size_t(m)]) * (int64_t(past.q) - future.q);
  }

  // half up: the shift is a floor
  const Iq &centre = window[BAND_SPAN];
  const int64_t half = int64_t(1) << 15;
  band_b->i = int32_t((int64_t(centre.i) * half - hilbert_q + half) >> 16);
  band_b->q = int32_t((int64_t(centre.q) * half + hilbert_i + half) >> 16);
  band_a->i = centre.i - band_b->i;
  band_a->q = centre.q - band_b->q;
}

SplitBeat BandSplitModel::step(const Beat &in) {
  // the beat that entered LATENCY clocks ago, whose samples are history_[HISTORY - 2 LATENCY + lane]
  SplitBeat out;
  out.beat = pipe_.front();
  pipe_.pop_front();
  if (out.beat.valid) {
    for (int lane = 0; lane < 2; lane++) {
      Iq window[2 * BAND_SPAN + 1];
      const int centre = HISTORY - 2 * LATENCY + lane;
      for (int k = 0; k <= 2 * BAND_SPAN; k++) window[k] = history_[size_t(centre - BAND_SPAN + k)];
      split(window, &out.band_a[lane], &out.band_b[lane]);
    }
  } else {
    out.beat.sample[0] = Iq{};
    out.beat.sample[1] = Iq{};
  }

  pipe_.push_back(in);
  for (int lane = 0; lane < 2; lane++) {
    history_.pop_front();
    history_.push_back(in.valid ? in.sample[lane] : Iq{});
  }

  if (flush_) {
    for (auto &beat : pipe_) beat = Beat{};
    for (auto &sample : history_) sample = Iq{};
  }
  return out;
}

void BandSplitFloatModel::step(Complex in, Complex *band_a, Complex *band_b) {
  for (size_t k = history_.size() - 1; k >= 1; k--) history_[k] = history_[k - 1];
  history_[0] = in;

  // history_[BAND_SPAN] is the output sample, history_[BAND_SPAN - k] lies k samples after it
  Complex hilbert(0, 0);
  for (int m = 0; m < BAND_PAIRS; m++) {
    const int k = 2 * m + 1;
    hilbert += BAND_COEF[size_t(m)] / 32768.0 * (history_[size_t(BAND_SPAN + k)] - history_[size_t(BAND_SPAN - k)]);
  }
  const Complex centre = history_[BAND_SPAN];
  *band_b = 0.5 * centre + Complex(0, 0.5) * hilbert;
  *band_a = centre - *band_b;
}

double BandSplitFloatModel::gain_b(double f) {
  double sum = 0.5;
  for (int m = 0; m < BAND_PAIRS; m++) sum += BAND_COEF[size_t(m)] / 32768.0 * std::sin(2.0 * M_PI * f * (2 * m + 1));
  return sum;
}

}  // namespace crb
