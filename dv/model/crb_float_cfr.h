#ifndef CRB_FLOAT_CFR_H
#define CRB_FLOAT_CFR_H

#include <complex>
#include <cstdint>
#include <vector>

namespace crb {

using cplx = std::complex<double>;

struct FloatCfrStats {
  long long detected = 0;
  long long allocated = 0;
  long long dropped = 0;
  long long clipped = 0;
};

// ideal peak cancellation with the stage structure of the hardware
class FloatCfrStage {
public:
  static constexpr int kTaps = 128;
  static constexpr int kCentreTap = 64;

  // threshold as a magnitude in the signal's own units, generators 0 means unlimited
  void set_threshold(double threshold) { threshold_ = threshold; }
  void set_window(int samples) { window_ = samples; }
  void set_generators(int count) { generators_ = count; }
  void set_pulse(const std::vector<cplx> &pulse) { pulse_ = pulse; }
  void set_half_band(const std::vector<double> &one_side) { half_band_ = one_side; }
  // output clip of the last stage, a sample above the threshold is scaled down to it
  void set_clip(bool clip) { clip_ = clip; }

  std::vector<cplx> run(const std::vector<cplx> &in);
  const FloatCfrStats &stats() const { return stats_; }

private:
  struct Peak {
    long long sample;
    cplx excess;
  };

  std::vector<cplx> interpolate(const std::vector<cplx> &in) const;
  std::vector<Peak> find_peaks(const std::vector<cplx> &in);

  double threshold_ = 1.0;
  int window_ = 8;
  int generators_ = 8;
  bool clip_ = false;
  std::vector<cplx> pulse_;
  std::vector<double> half_band_;
  FloatCfrStats stats_;
};

std::vector<double> lagrange_half_band();
std::vector<cplx> read_pulse_words(const char *path);

}  // namespace crb

#endif
