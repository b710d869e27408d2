#include "crb_model_oc.h"

#include <algorithm>
#include <cmath>

namespace crb {

namespace {

constexpr double PI = 3.14159265358979323846;

int64_t floor_div(int64_t num, int64_t den) {
  int64_t q = num / den;
  if ((num % den != 0) && ((num < 0) != (den < 0))) q--;
  return q;
}

int ramp_step(const OcConfig &config) { return 1 << (10 - std::min(config.ramp_log2, 10)); }

}  // namespace

int OutCondModel::farrow_weight(int mu, int j) {
  const int64_t m = mu;
  int64_t n = 0;
  switch (j) {
    case 0: n = -m * (m - 64) * (m - 128); break;
    case 1: n = 3 * (m + 64) * (m - 64) * (m - 128); break;
    case 2: n = -3 * (m + 64) * m * (m - 128); break;
    default: n = (m + 64) * m * (m - 64); break;
  }
  return int(floor_div(n + 48, 96));
}

int OutCondModel::ramp_table(int i) {
  return int(std::floor(32768.0 * (1.0 - std::cos(PI * i / 128.0)) / 2.0 + 0.5));
}

int OutCondModel::gate_gain(int v) {
  if (v >= 2048) return UNITY;
  const int i = v >> 4;
  const int f = v & 15;
  const int low = ramp_table(i);
  const int high = ramp_table(i + 1);
  return low + (((high - low) * f + 8) >> 4);
}

OutCondModel::OutCondModel() { reset(); }

void OutCondModel::reset() {
  pipe_.assign(LATENCY, Slot{});
  history_.fill(Iq{});
  level_ = 0;
  events_ = Events{};
}

void OutCondModel::delay(Slot &slot) const {
  for (int lane = 0; lane < 2; lane++) {
    const int64_t n = slot.first + lane;
    int64_t sum_i = 0;
    int64_t sum_q = 0;
    for (int j = 0; j < 4; j++) {
      const int64_t position = n - config_.int_delay - j;
      const Iq x = history_[size_t(((position % HISTORY) + HISTORY) % HISTORY)];
      const int weight = farrow_weight(config_.frac_delay, j);
      sum_i += int64_t(weight) * x.i;
      sum_q += int64_t(weight) * x.q;
    }
    bool sat = false;
    slot.value_i[lane] = int(saturate(round_shift(sum_i, 14), 16, &sat));
    slot.value_q[lane] = int(saturate(round_shift(sum_q, 14), 16, &sat));
    slot.sat[lane] = slot.sat[lane] || sat;
  }
}

void OutCondModel::scale(Slot &slot) const {
  for (int lane = 0; lane < 2; lane++) {
    bool sat = false;
    slot.value_i[lane] = int(saturate(round_shift(int64_t(config_.gain) * slot.value_i[lane], 14), 16, &sat));
    slot.value_q[lane] = int(saturate(round_shift(int64_t(config_.gain) * slot.value_q[lane], 14), 16, &sat));
    slot.sat[lane] = slot.sat[lane] || sat;
  }
}

void OutCondModel::correct(Slot &slot) const {
  for (int lane = 0; lane < 2; lane++) {
    const int64_t a_i = slot.value_i[lane];
    const int64_t a_q = slot.value_q[lane];
    bool sat = false;
    slot.value_i[lane] = int(saturate(round_shift(config_.iq_ii * a_i + config_.iq_iq * a_q, 14), 16, &sat));
    slot.value_q[lane] = int(saturate(round_shift(config_.iq_qi * a_i + config_.iq_qq * a_q, 14), 16, &sat));
    slot.sat[lane] = slot.sat[lane] || sat;
  }
}

void OutCondModel::gate(Slot &slot) {
  const bool open = slot.beat.valid && slot.beat.dl && !trip_;
  const int step = ramp_step(config_);
  for (int lane = 0; lane < 2; lane++) {
    const int next = open ? std::min(level_ + step, GATE_OPEN) : std::max(level_ - step, 0);
    slot.gain[lane] = gate_gain(level_ + next);
    level_ = next;
  }
}

void OutCondModel::offset(Slot &slot) const {
  for (int lane = 0; lane < 2; lane++) {
    bool sat = false;
    const int64_t c_i = saturate(int64_t(slot.value_i[lane]) + config_.dc_i, 16, &sat);
    const int64_t c_q = saturate(int64_t(slot.value_q[lane]) + config_.dc_q, 16, &sat);
    slot.sat[lane] = slot.sat[lane] || sat;
    slot.value_i[lane] = int((c_i * slot.gain[lane] + (1 << 14)) >> 15);
    slot.value_q[lane] = int((c_q * slot.gain[lane] + (1 << 14)) >> 15);
  }
}

Beat OutCondModel::step(const Beat &in) {
  // outputs during this clock
  const Slot out = pipe_.front();
  pipe_.pop_front();
  Beat beat = out.beat;
  if (beat.valid) {
    for (int lane = 0; lane < 2; lane++) {
      beat.sample[lane].i = int16_t(out.value_i[lane]);
      beat.sample[lane].q = int16_t(out.value_q[lane]);
    }
  } else {
    beat.sample[0] = Iq{};
    beat.sample[1] = Iq{};
  }
  events_.sat = beat.valid ? int(out.sat[0]) + int(out.sat[1]) : 0;
  events_.gate_open = out.gain[0] == UNITY && out.gain[1] == UNITY;

  // pipe_[LATENCY - 1 - s] now holds the beat that entered s clocks ago
  auto at = [&](int stage) -> Slot & { return pipe_[size_t(LATENCY - 1 - stage)]; };
  delay(at(DELAY_STAGE));
  scale(at(GAIN_STAGE));
  correct(at(IQ_STAGE));
  gate(at(GATE_STAGE));
  offset(at(DC_STAGE));

  // entry, samples of a beat without valid count as zero
  Slot entry;
  entry.beat = in;
  entry.first = next_sample_;
  for (int lane = 0; lane < 2; lane++)
    history_[size_t((next_sample_ + lane) % HISTORY)] = in.valid ? in.sample[lane] : Iq{};
  next_sample_ += 2;
  pipe_.push_back(entry);

  if (flush_) {
    for (auto &slot : pipe_) slot = Slot{};
    history_.fill(Iq{});
    level_ = 0;
  }
  return beat;
}

void OutCondFloatModel::clear() {
  history_.fill(Complex(0, 0));
  level_ = 0;
}

OutCondFloatModel::Complex OutCondFloatModel::step(Complex in, bool open) {
  for (int k = int(history_.size()) - 1; k >= 1; k--) history_[k] = history_[k - 1];
  history_[0] = in;

  // cubic Lagrange through x[n - D - j], j = 0 to 3, at 1 + mu from x[n - D]
  const double t = 1.0 + config_.frac_delay / 64.0;
  Complex z(0, 0);
  for (int j = 0; j < 4; j++) {
    double weight = 1.0;
    for (int k = 0; k < 4; k++)
      if (k != j) weight *= (t - k) / double(j - k);
    z += weight * history_[config_.int_delay + j];
  }

  const Complex a = z * (config_.gain / 16384.0);
  const Complex b(config_.iq_ii / 16384.0 * a.real() + config_.iq_iq / 16384.0 * a.imag(),
                  config_.iq_qi / 16384.0 * a.real() + config_.iq_qq / 16384.0 * a.imag());
  const Complex c = b + Complex(config_.dc_i / 32768.0, config_.dc_q / 32768.0);

  const double step = 1.0 / double(1 << std::min(config_.ramp_log2, 10));
  const double next = open ? std::min(level_ + step, 1.0) : std::max(level_ - step, 0.0);
  const double gain = (1.0 - std::cos(PI * (level_ + next) / 2.0)) / 2.0;
  level_ = next;
  return c * gain;
}

}  // namespace crb
