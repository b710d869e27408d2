#include "crb_float_cfr.h"

#include <cmath>
#include <fstream>
#include <stdexcept>
#include <string>

namespace crb {

std::vector<double> lagrange_half_band() {
  // six-point lagrange midpoint, the interpolator of the hardware
  return {150.0 / 256.0, -25.0 / 256.0, 3.0 / 256.0};
}

std::vector<cplx> read_pulse_words(const char *path) {
  std::ifstream file(path);
  if (!file) throw std::runtime_error(std::string("cannot open ") + path);
  std::vector<cplx> pulse;
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    const uint32_t word = std::stoul(line, nullptr, 16);
    const int16_t i = int16_t(word & 0xffff);
    const int16_t q = int16_t(word >> 16);
    pulse.emplace_back(i / 32768.0, q / 32768.0);
  }
  if (pulse.size() != size_t(FloatCfrStage::kTaps))
    throw std::runtime_error(std::string("pulse file needs 128 words: ") + path);
  return pulse;
}

std::vector<cplx> FloatCfrStage::interpolate(const std::vector<cplx> &in) const {
  // midpoint between sample n and n + 1
  const long long count = in.size();
  const int side = half_band_.size();
  std::vector<cplx> mid(count);
  for (long long n = 0; n < count; ++n) {
    cplx acc = 0.0;
    for (int k = 0; k < side; ++k) {
      const long long left = n - k;
      const long long right = n + 1 + k;
      if (left >= 0) acc += half_band_[k] * in[left];
      if (right < count) acc += half_band_[k] * in[right];
    }
    mid[n] = acc;
  }
  return mid;
}

std::vector<FloatCfrStage::Peak> FloatCfrStage::find_peaks(const std::vector<cplx> &in) {
  const std::vector<cplx> mid = interpolate(in);
  const long long points = 2 * (long long)in.size();
  auto point = [&](long long j) { return (j & 1) ? mid[j >> 1] : in[j >> 1]; };
  auto power = [&](long long j) { return std::norm(point(j)); };
  const double limit = threshold_ * threshold_;

  // local maxima above threshold, grouped in windows opened by the first candidate
  // and extended to the end of the clock that holds their last point
  std::vector<Peak> peaks;
  long long window_end = -1;
  long long best = -1;
  auto close_window = [&]() {
    if (best < 0) return;
    const cplx value = point(best);
    const double magnitude = std::abs(value);
    peaks.push_back({best >> 1, value * (1.0 - threshold_ / magnitude)});
    best = -1;
  };

  for (long long j = 1; j + 1 < points; ++j) {
    if (best >= 0 && j >= window_end) close_window();
    const double p = power(j);
    if (!(p > limit && p >= power(j - 1) && p > power(j + 1))) continue;
    if (best < 0) {
      best = j;
      window_end = ((j + 2LL * window_ - 1) / 4 + 1) * 4;
    } else if (p > power(best)) {
      best = j;
    }
  }
  close_window();
  return peaks;
}

std::vector<cplx> FloatCfrStage::run(const std::vector<cplx> &in) {
  stats_ = FloatCfrStats{};
  if (half_band_.empty()) half_band_ = lagrange_half_band();
  const std::vector<Peak> peaks = find_peaks(in);
  stats_.detected = peaks.size();

  std::vector<cplx> out(in);
  std::vector<long long> free_from;
  const long long count = in.size();
  for (const Peak &peak : peaks) {
    const long long first = peak.sample - kCentreTap;
    const long long clock = peak.sample >> 1;

    // lowest free generator, busy for 64 clocks, 65 for a centre on the second sample
    if (generators_ > 0) {
      int found = -1;
      free_from.resize(generators_, -1);
      for (int g = 0; g < generators_; ++g) {
        if (free_from[g] <= clock) {
          found = g;
          break;
        }
      }
      if (found < 0) {
        ++stats_.dropped;
        continue;
      }
      free_from[found] = clock + 64 + (peak.sample & 1);
    }
    ++stats_.allocated;

    for (int k = 0; k < kTaps; ++k) {
      const long long n = first + k;
      if (n >= 0 && n < count) out[n] -= peak.excess * pulse_[k];
    }
  }

  if (clip_) {
    for (cplx &value : out) {
      const double magnitude = std::abs(value);
      if (magnitude <= threshold_) continue;
      value *= threshold_ / magnitude;
      ++stats_.clipped;
    }
  }
  return out;
}

}  // namespace crb
