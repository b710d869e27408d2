#include "crb_float_adapt.h"

#include <algorithm>
#include <cmath>

namespace crb {

AdaptFloatModel::Complex AdaptFloatModel::basis(const FitConfig &cfg, const std::vector<FitPair> &pairs,
                                                int j, int n) {
  const BasisEntry &entry = cfg.basis[j];
  if (!entry.used || entry.branch >= NUM_BRANCHES_MAX) return Complex(0, 0);
  const DpdTap &tap = cfg.tap[entry.branch];
  const int count = int(pairs.size());
  // lags of -4 and -3 act as -2, and +3 as +2
  const int lag = std::max(-2, std::min(2, tap.lag));
  const int data_index = n - (tap.mem_delay & 3);
  const int mag_index = data_index - lag;
  if (data_index < 0 || data_index >= count) return Complex(0, 0);
  const Complex data = sample(pairs[data_index].v);
  if (entry.power == 0) return data;
  if (mag_index < 0 || mag_index >= count) return Complex(0, 0);
  return data * std::pow(std::abs(sample(pairs[mag_index].v)), entry.power);
}

void AdaptFloatModel::correlate(const FitConfig &cfg, const std::vector<FitPair> &pairs, Matrix &matrix,
                                Vector &cross) {
  const int count = int(pairs.size());
  std::vector<Vector> phi(count);
  for (int n = 0; n < count; n++)
    for (int j = 0; j < BASIS_MAX; j++) phi[n][j] = basis(cfg, pairs, j, n);

  for (auto &row : matrix) row.fill(Complex(0, 0));
  cross.fill(Complex(0, 0));
  for (int n = 0; n < count; n++) {
    const Complex x = sample(pairs[n].x);
    for (int a = 0; a < BASIS_MAX; a++) {
      const Complex left = std::conj(phi[n][a]);
      if (left == Complex(0, 0)) continue;
      for (int b = 0; b < BASIS_MAX; b++) matrix[a][b] += left * phi[n][b];
      cross[a] += left * x;
    }
  }
}

void AdaptFloatModel::scale(const BlockExps &block_exp, Matrix &matrix, Vector &cross) {
  for (int a = 0; a < BASIS_MAX; a++) {
    for (int b = 0; b < BASIS_MAX; b++) matrix[a][b] *= std::ldexp(1.0, block_exp[a] + block_exp[b]);
    cross[a] *= std::ldexp(1.0, block_exp[a] + block_exp[X_EXP]);
  }
}

void AdaptFloatModel::from_problem(const ProbMemory &entry, Matrix &matrix, Vector &cross) {
  const double unit = std::ldexp(1.0, -30);
  for (int a = 0; a < BASIS_MAX; a++) {
    for (int b = a; b < BASIS_MAX; b++) {
      const ProbEntry &e = entry[matrix_addr(a, b)];
      matrix[a][b] = Complex(double(e.re) * unit, double(e.im) * unit);
      matrix[b][a] = std::conj(matrix[a][b]);
    }
    const ProbEntry &e = entry[cross_addr(a)];
    cross[a] = Complex(double(e.re) * unit, double(e.im) * unit);
  }
}

AdaptFloatModel::Solution AdaptFloatModel::solve(uint32_t used, const Matrix &matrix, const Vector &cross,
                                                 double lambda, double damp_floor) {
  Solution solution;
  std::vector<int> index;
  double diag_sum = 0.0;
  for (int j = 0; j < BASIS_MAX; j++) {
    if (!(used >> j & 1)) continue;
    index.push_back(j);
    diag_sum += matrix[j][j].real();
    solution.max_diag = std::max(solution.max_diag, matrix[j][j].real());
  }
  const int size = int(index.size());
  if (size == 0) return solution;
  solution.damping = lambda * diag_sum / size + damp_floor;

  // cholesky, lower factor
  std::vector<std::vector<Complex>> lower(size, std::vector<Complex>(size, Complex(0, 0)));
  solution.min_pivot = INFINITY;
  for (int i = 0; i < size; i++) {
    for (int k = 0; k <= i; k++) {
      Complex sum = matrix[index[i]][index[k]];
      if (i == k) sum += solution.damping;
      for (int m = 0; m < k; m++) sum -= lower[i][m] * std::conj(lower[k][m]);
      if (i == k) {
        const double pivot = sum.real();
        solution.min_pivot = std::min(solution.min_pivot, pivot);
        if (!(pivot > 0.0)) {
          solution.pivot_ok = false;
          return solution;
        }
        lower[i][i] = std::sqrt(pivot);
      } else {
        lower[i][k] = sum / lower[k][k];
      }
    }
  }

  // forward and back substitution
  std::vector<Complex> y(size);
  for (int i = 0; i < size; i++) {
    Complex sum = cross[index[i]];
    for (int m = 0; m < i; m++) sum -= lower[i][m] * y[m];
    y[i] = sum / lower[i][i];
  }
  std::vector<Complex> c(size);
  for (int i = size - 1; i >= 0; i--) {
    Complex sum = y[i];
    for (int m = i + 1; m < size; m++) sum -= std::conj(lower[m][i]) * c[m];
    c[i] = sum / lower[i][i];
  }
  for (int i = 0; i < size; i++) solution.coef[index[i]] = c[i];
  return solution;
}

AdaptFloatModel::Vector AdaptFloatModel::unscale(const BlockExps &block_exp, const Vector &scaled) {
  Vector coef;
  for (int j = 0; j < BASIS_MAX; j++) coef[j] = scaled[j] * std::ldexp(1.0, block_exp[j] - block_exp[X_EXP]);
  return coef;
}

// The correlation of band-limited signals is band-limited in the lag, so the lag values are
// interpolated with a Kaiser-windowed sinc, as the observation loop model delays its input.
AdaptFloatModel::Alignment AdaptFloatModel::align(const std::vector<Iq> &x, const std::vector<Iq> &y) {
  constexpr int FIRST = 7168;
  constexpr int LAST = 9215;
  constexpr int HALF = 16;
  auto correlation = [&](int lag) {
    Complex sum(0, 0);
    for (int n = FIRST; n <= LAST; n++) sum += sample(y[size_t(n)]) * std::conj(sample(x[size_t(n + 128 - lag)]));
    return sum;
  };

  // coarse peak
  int peak = 0;
  double best = -1.0;
  for (int lag = 0; lag < 256; lag++) {
    const double power = std::norm(correlation(lag));
    if (power > best) {
      best = power;
      peak = lag;
    }
  }

  // interpolated magnitude around the peak
  std::vector<Complex> near(2 * HALF + 1);
  for (int k = -HALF; k <= HALF; k++) near[size_t(k + HALF)] = correlation(peak + k);
  auto bessel0 = [](double value) {
    double sum = 1.0, term = 1.0;
    for (int k = 1; k < 40; k++) {
      term *= (value / (2.0 * k)) * (value / (2.0 * k));
      sum += term;
    }
    return sum;
  };
  auto interpolate = [&](double offset) {
    Complex sum(0, 0);
    for (int k = -HALF; k <= HALF; k++) {
      const double t = offset - k;
      const double ratio = t / (HALF + 1);
      if (std::abs(ratio) >= 1.0) continue;
      const double sinc = std::abs(t) < 1e-12 ? 1.0 : std::sin(M_PI * t) / (M_PI * t);
      sum += near[size_t(k + HALF)] * sinc * bessel0(8.0 * std::sqrt(1.0 - ratio * ratio)) / bessel0(8.0);
    }
    return sum;
  };
  double offset = 0.0;
  best = -1.0;
  for (int step = -1024; step <= 1024; step++) {
    const double power = std::norm(interpolate(step / 1024.0));
    if (power > best) {
      best = power;
      offset = step / 1024.0;
    }
  }

  Alignment result;
  result.lag = peak + offset;
  double power = 0.0;
  const int whole = int(std::lround(result.lag));
  for (int n = FIRST; n <= LAST; n++) power += std::norm(sample(x[size_t(n + 128 - whole)]));
  result.gain = power > 0.0 ? interpolate(offset) / power : Complex(0, 0);
  return result;
}

}  // namespace crb
