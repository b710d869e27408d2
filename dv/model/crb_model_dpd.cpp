#include "crb_model_dpd.h"

#include <algorithm>
#include <cmath>
#include <stdexcept>

namespace crb {

namespace {

constexpr int COMPUTE_STAGE = DpdActuatorModel::DECISION_STAGE + 1;

uint32_t isqrt(uint32_t value) {
  uint32_t root = 0;
  uint32_t bit = 1u << 30;
  while (bit > value) bit >>= 2;
  while (bit) {
    if (value >= root + bit) {
      value -= root + bit;
      root = (root >> 1) + bit;
    } else {
      root >>= 1;
    }
    bit >>= 2;
  }
  return root;
}

}  // namespace

DpdActuatorModel::DpdActuatorModel(int num_branches) : num_branches_(num_branches) {
  lut_[0].assign(NUM_BRANCHES_MAX * LUT_ENTRIES, 0);
  lut_[1].assign(NUM_BRANCHES_MAX * LUT_ENTRIES, 0);
  reset();
}

void DpdActuatorModel::reset() {
  engine_valid_ = false;
  bank_ = false;
  pending_ = false;
  decided_ = false;
  done_ = false;
  tap_active_.fill(DpdTap{});
  pipe_.assign(LATENCY, Slot{});
  for (auto &line : history_) line.fill(BandIq{});
  events_ = Events{};
}

void DpdActuatorModel::set_engine_write(bool valid, int entry, const uint32_t *data) {
  engine_valid_ = valid;
  engine_entry_ = entry;
  if (valid)
    for (int b = 0; b < NUM_BRANCHES_MAX; b++) engine_data_[b] = data[b];
}

// The registers refuse source 3, so it never reaches the unit and has no defined output.
void DpdActuatorModel::set_tap(int branch, const DpdTap &tap) {
  if (tap.source < 0 || tap.source > 2 || tap.index < 0 || tap.index > 3)
    throw std::invalid_argument("DpdActuatorModel: branch source or index out of range");
  if (branch >= 0 && branch < NUM_BRANCHES_MAX) tap_shadow_[branch] = tap;
}

uint32_t DpdActuatorModel::lut_word(int bank, int branch, int entry) const {
  return lut_[bank & 1][branch * LUT_ENTRIES + entry];
}

uint64_t DpdActuatorModel::power(const BandIq &sample) {
  return uint64_t(int64_t(sample.i) * sample.i) + uint64_t(int64_t(sample.q) * sample.q);
}

int DpdActuatorModel::power_index(uint64_t power) {
  if (power >= (uint64_t(1) << 30)) return LUT_ENTRIES - 1;
  return int(isqrt(uint32_t(power >> 14)));
}

int DpdActuatorModel::magnitude_index(const BandIq &sample) { return power_index(power(sample)); }

int DpdActuatorModel::magnitude_index(const Iq &sample) { return magnitude_index(BandIq{sample.i, sample.q}); }

MemRsp DpdActuatorModel::mem_access(const MemReq &req) {
  MemRsp rsp;
  rsp.valid = true;
  const int branch = int(req.addr >> 8) & 0xf;
  const int entry = int(req.addr & 0xff);
  if (branch >= num_branches_ || own_) {
    rsp.err = true;
    return rsp;
  }

  // in the clock after a swap decision the old active bank is already the one served
  uint32_t &word = lut_[access_bank()][branch * LUT_ENTRIES + entry];
  if (req.write) {
    if (pending_)
      rsp.err = true;
    else
      word = req.wdata;
  } else {
    rsp.rdata = word;
  }
  return rsp;
}

void DpdActuatorModel::compute(Slot &slot) const {
  slot.sat = 0;
  if (!slot.beat.valid) {
    slot.beat.sample[0] = Iq{};
    slot.beat.sample[1] = Iq{};
    return;
  }
  const Window &u = slot.window[0];
  if (slot.bypass) {
    slot.beat.sample[0] = Iq{int16_t(u[7].i), int16_t(u[7].q)};
    slot.beat.sample[1] = Iq{int16_t(u[8].i), int16_t(u[8].q)};
    return;
  }

  const int bank = bank_ ? 1 : 0;
  for (int lane = 0; lane < 2; lane++) {
    // x[n - d] of this lane is window[7 + lane - d]
    int64_t sum_i = 0;
    int64_t sum_q = 0;
    for (int b = 0; b < num_branches_; b++) {
      const DpdTap &tap = tap_active_[b];
      const int data_at = 7 + lane - 2 - tap.mem_delay;
      const int index_at = data_at - tap.lag;
      const BandIq &data = slot.window[tap.source][data_at];
      int entry = 0;
      if (tap.index == 3)
        entry = power_index(power(slot.window[1][index_at]) + power(slot.window[2][index_at]));
      else
        entry = magnitude_index(slot.window[tap.index][index_at]);
      const Iq gain = unpack_iq(lut_[bank][b * LUT_ENTRIES + entry]);
      sum_i += int64_t(data.i) * gain.i - int64_t(data.q) * gain.q;
      sum_q += int64_t(data.i) * gain.q + int64_t(data.q) * gain.i;
    }
    bool saturated = false;
    Iq &out = slot.beat.sample[lane];
    out.i = int16_t(saturate(round_shift(sum_i, 14), 16, &saturated));
    out.q = int16_t(saturate(round_shift(sum_q, 14), 16, &saturated));
    if (saturated) slot.sat++;
  }
}

Beat DpdActuatorModel::step(const Beat &in) {
  SplitBeat split;
  split.beat = in;
  return step(split);
}

Beat DpdActuatorModel::step(const SplitBeat &in) {
  // outputs during this clock
  const Slot out = pipe_.front();
  pipe_.pop_front();
  events_.sat = out.sat;
  events_.swap_pending = pending_;
  events_.swap_done = done_;
  events_.bank = bank_;
  for (int b = 0; b < NUM_BRANCHES_MAX; b++)
    events_.tap_active[b] = b < num_branches_ ? tap_active_[b] : DpdTap{};

  // pipe_[LATENCY - 1 - s] now holds the beat that entered s clocks ago
  const bool pending_now = pending_;
  const bool decided_now = decided_;

  // the swap beat, decided in the last clock, takes the new bank and delays
  done_ = false;
  if (decided_now) {
    bank_ = !bank_;
    for (int b = 0; b < num_branches_; b++) tap_active_[b] = tap_shadow_[b];
    decided_ = false;
    pending_ = false;
    done_ = true;
  }
  compute(pipe_[LATENCY - 1 - COMPUTE_STAGE]);

  // a withdrawal cancels the pending swap unless its beat was decided in the last clock
  const Slot &decision = pipe_[LATENCY - 1 - DECISION_STAGE];
  if (withdraw_) {
    if (!decided_now) pending_ = false;
  } else {
    if (pending_now && !decided_now && !flush_ && decision.beat.sym) decided_ = true;
    if (swap_req_ && !pending_now) pending_ = true;
  }

  // entry of the new beat with the history it sees
  Slot entry;
  entry.beat = in.beat;
  entry.bypass = bypass_;
  for (int lane = 0; lane < 2; lane++) {
    const Iq &sample = in.beat.sample[lane];
    const bool valid = in.beat.valid;
    entry.window[0][7 + lane] = valid ? BandIq{sample.i, sample.q} : BandIq{};
    entry.window[1][7 + lane] = valid ? in.band_a[lane] : BandIq{};
    entry.window[2][7 + lane] = valid ? in.band_b[lane] : BandIq{};
  }
  for (int source = 0; source < 3; source++) {
    for (int k = 0; k < 7; k++) entry.window[source][k] = history_[source][k];
    for (int k = 0; k < 7; k++) history_[source][k] = entry.window[source][k + 2];
  }
  pipe_.push_back(entry);

  // An engine write lands in the next clock, in the bank that is shadow then. It is
  // applied here because no swap can be decided while it is in flight and no bus
  // request reaches the bank before it lands, and because a reset in the landing
  // clock must not drop it.
  if (engine_valid_) {
    const int shadow = bank_ ? 0 : 1;
    for (int b = 0; b < num_branches_; b++) lut_[shadow][b * LUT_ENTRIES + engine_entry_] = engine_data_[b];
  }

  if (flush_) {
    for (auto &slot : pipe_) slot = Slot{};
    for (auto &line : history_) line.fill(BandIq{});
  }
  return out.beat;
}

DpdActuatorFloatModel::DpdActuatorFloatModel(int num_branches)
    : num_branches_(num_branches), lut_(NUM_BRANCHES_MAX) {
  for (auto &table : lut_) table.fill(Complex(0, 0));
}

void DpdActuatorFloatModel::set_lut_word(int branch, int entry, uint32_t word) {
  const Iq gain = unpack_iq(word);
  lut_[branch][entry] = Complex(gain.i / 16384.0, gain.q / 16384.0);
}

void DpdActuatorFloatModel::set_tap(int branch, const DpdTap &tap) {
  if (tap.source < 0 || tap.source > 2 || tap.index < 0 || tap.index > 3)
    throw std::invalid_argument("DpdActuatorFloatModel: branch source or index out of range");
  tap_[size_t(branch)] = tap;
}

void DpdActuatorFloatModel::clear() {
  for (auto &line : history_) line.fill(Complex(0, 0));
}

int DpdActuatorFloatModel::index(double magnitude) {
  return std::min(LUT_ENTRIES - 1, int(std::floor(magnitude * 256.0)));
}

DpdActuatorFloatModel::Complex DpdActuatorFloatModel::step(Complex in, Complex band_a, Complex band_b) {
  const Complex inputs[3] = {in, band_a, band_b};
  for (int source = 0; source < 3; source++) {
    auto &line = history_[source];
    for (int k = int(line.size()) - 1; k >= 1; k--) line[size_t(k)] = line[size_t(k - 1)];
    line[0] = inputs[source];
  }
  if (bypass_) return in;

  Complex sum(0, 0);
  for (int b = 0; b < num_branches_; b++) {
    const DpdTap &tap = tap_[size_t(b)];
    const size_t data_at = size_t(2 + tap.mem_delay);
    const size_t index_at = size_t(2 + tap.mem_delay + tap.lag);
    // the sum of squares is exact for 17-bit parts, so the bin matches the integer square root
    auto square = [](Complex x) { return x.real() * x.real() + x.imag() * x.imag(); };
    double power = 0.0;
    if (tap.index == 3)
      power = square(history_[1][index_at]) + square(history_[2][index_at]);
    else
      power = square(history_[tap.index][index_at]);
    const double magnitude = std::sqrt(power);
    sum += history_[tap.source][data_at] * lut_[size_t(b)][size_t(index(magnitude))];
  }
  return sum;
}

}  // namespace crb
