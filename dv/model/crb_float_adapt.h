#ifndef CRB_FLOAT_ADAPT_H
#define CRB_FLOAT_ADAPT_H

#include <array>
#include <complex>
#include <cstdint>
#include <vector>

#include "crb_model_accum.h"

namespace crb {

// the fit of one iteration in double precision, samples at full scale 1.0
class AdaptFloatModel {
public:
  using Complex = std::complex<double>;
  using Vector = std::array<Complex, BASIS_MAX>;
  using Matrix = std::array<Vector, BASIS_MAX>;

  struct Solution {
    Vector coef{};
    bool pivot_ok = true;
    double damping = 0.0;
    double min_pivot = 0.0;
    double max_diag = 0.0;
  };

  static Complex sample(const Iq &value) { return Complex(value.i / 32768.0, value.q / 32768.0); }

  // phi_j[n], zero for unused entries and for samples outside the pairs
  static Complex basis(const FitConfig &cfg, const std::vector<FitPair> &pairs, int j, int n);

  // R = Phi^H Phi (both triangles summed on their own) and r = Phi^H x
  static void correlate(const FitConfig &cfg, const std::vector<FitPair> &pairs, Matrix &matrix,
                        Vector &cross);

  // R~ and r~ from R and r
  static void scale(const BlockExps &block_exp, Matrix &matrix, Vector &cross);

  // R~ and r~ from the problem memory, lower triangle as conjugates
  static void from_problem(const ProbMemory &entry, Matrix &matrix, Vector &cross);

  // (R + damping I) c = r over the used entries, damping = lambda * mean used diagonal + floor
  static Solution solve(uint32_t used, const Matrix &matrix, const Vector &cross, double lambda,
                        double damp_floor);

  // c_j = c~_j 2^(e_j - e_x)
  static Vector unscale(const BlockExps &block_exp, const Vector &scaled);

  // Delay of the observation y against the TX buffer x over the coarse window of the
  // alignment engine, as the peak lag in samples (delay lag - 128), and the gain y / x.
  struct Alignment {
    double lag = 0.0;
    Complex gain{};
  };
  static Alignment align(const std::vector<Iq> &x, const std::vector<Iq> &y);
};

}  // namespace crb

#endif
