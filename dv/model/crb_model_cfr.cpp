#include "crb_model_cfr.h"

#include <algorithm>
#include <cmath>
#include <stdexcept>

namespace crb {

namespace {

int clamp_window(int window) {
  if (window < 2) return 2;
  if (window > 16) return 16;
  return window;
}

int clz32(uint32_t value) {
  if (value == 0) return 32;
  return __builtin_clz(value);
}

uint32_t rsqrt_seed(uint32_t index) {
  return uint32_t(std::floor(32768.0 / std::sqrt((index + 0.5) / 64.0) + 0.5));
}

int16_t midpoint(int x0, int x1, int y0, int y1, int z0, int z1) {
  const int64_t s0 = int64_t(x0) + x1;
  const int64_t s1 = int64_t(y0) + y1;
  const int64_t s2 = int64_t(z0) + z1;
  return int16_t(saturate((150 * s0 - 25 * s1 + 3 * s2 + 128) >> 8, 16));
}

struct Excess {
  int64_t a_i;
  int64_t a_q;
  uint16_t magnitude;
};

// steps 1 to 7 of the excess, shared with the output clip
struct Rsqrt {
  int e;
  uint64_t m16;
  uint64_t y1;
};

Rsqrt rsqrt(uint32_t power) {
  Rsqrt r;
  r.e = clz32(power) >> 1;
  const uint32_t m = power << (2 * r.e);
  const uint32_t index = m >> 24;
  r.m16 = m >> 16;
  const uint64_t y0 = rsqrt_seed(index);
  const uint64_t u = (y0 * y0) >> 15;
  const uint64_t v = r.m16 * u;
  const int64_t diff = (int64_t(3) << 29) - int64_t(v);
  const uint64_t w16 = diff < 0 ? 0 : uint64_t(diff) >> 15;
  r.y1 = (y0 * w16) >> 15;
  return r;
}

Excess excess(int i, int q, uint32_t power, uint32_t thresh) {
  const Rsqrt r = rsqrt(power);
  const int e = r.e;
  const uint64_t m16 = r.m16;
  const uint64_t y1 = r.y1;
  const uint64_t z = uint64_t(thresh) * y1;
  const uint64_t zs = z << e;
  const uint64_t g = zs < (uint64_t(1) << 30) ? (uint64_t(1) << 30) - zs : 0;
  const int64_t g15 = std::min<int64_t>(32767, int64_t(g >> 15));

  Excess out;
  out.a_i = round_shift(int64_t(i) * g15, 15);
  out.a_q = round_shift(int64_t(q) * g15, 15);
  const uint64_t mag = uint64_t(round_shift(int64_t(m16 * y1), 14 + e));
  out.magnitude = uint16_t(mag > 65535 ? 65535 : mag);
  return out;
}

uint32_t power_of(const Iq &v) {
  return uint32_t(int64_t(v.i) * v.i + int64_t(v.q) * v.q);
}

}  // namespace

Iq CfrStageModel::clip_sample(const Iq &sample, uint16_t thresh, bool *clipped) {
  if (clipped) *clipped = false;
  const uint32_t power = power_of(sample);
  if (uint64_t(power) <= uint64_t(thresh) * thresh) return sample;

  const Rsqrt r = rsqrt(power);
  const uint64_t zs = (uint64_t(thresh) * r.y1) << r.e;
  const int64_t h = std::max<int64_t>(0, std::min<int64_t>(32767, int64_t(zs >> 15)) - 3);

  // integer division truncates towards zero, as the clip does
  Iq out;
  out.i = int16_t(int64_t(sample.i) * h / 32768);
  out.q = int16_t(int64_t(sample.q) * h / 32768);
  if (clipped) *clipped = true;
  return out;
}

CfrStageModel::CfrStageModel(int stage, int num_generators, bool clip)
    : stage_(stage), generators_(num_generators), clip_(clip) {
  if (num_generators < 1 || num_generators > 8) throw std::invalid_argument("CfrStageModel: generators 1 to 8");
  reset();
}

void CfrStageModel::reset() {
  for (auto &state : history_) state = BeatState{};
  detect_from_ = now_;
  sample_count_ = 0;
  thresh_active_ = 0xffff;
  bank_ = false;
  flipped_ = false;
  inflight_prev_ = false;
  bank_toggles_.clear();
  window_ = Window{};
  peaks_.clear();
  free_from_.assign(generators_, -1000000);
  pulses_.clear();
  events_ = Events{};
  pending_events_ = Events{};
  bound_ = Bound{};
}

Iq CfrStageModel::sample(long long n) const {
  if (n < 0) return Iq{};
  const long long clock = n >> 1;
  if (clock > now_ || clock <= now_ - kHistory) return Iq{};
  return slot(clock).beat.sample[n & 1];
}

Iq CfrStageModel::point(long long j) const {
  if (j < 0) return Iq{};
  if ((j & 1) == 0) return sample(j >> 1);
  const long long n = (j - 1) >> 1;
  const Iq a = sample(n), b = sample(n + 1);
  const Iq c = sample(n - 1), d = sample(n + 2);
  const Iq e = sample(n - 2), f = sample(n + 3);
  Iq m;
  m.i = midpoint(a.i, b.i, c.i, d.i, e.i, f.i);
  m.q = midpoint(a.q, b.q, c.q, d.q, e.q, f.q);
  return m;
}

void CfrStageModel::detect(long long clock) {
  // the threshold changes where the marker beat reaches the comparison, so a flushed marker never applies
  BeatState &state = slot(clock);
  if (state.marker) thresh_active_ = state.marker_thresh;
  state.thresh = thresh_active_;

  uint32_t power[6];
  for (int k = -1; k <= 4; ++k) power[k + 1] = power_of(point(4 * clock + k));

  const uint64_t limit = uint64_t(state.thresh) * state.thresh;
  for (int k = 0; k < 4; ++k) {
    const uint32_t p = power[k + 1];
    const bool candidate = state.beat.valid && !state.bypass && p > limit && p >= power[k] && p > power[k + 2];
    if (!candidate) continue;

    const long long j = 4 * clock + k;
    if (!window_.open) {
      window_ = Window{};
      window_.open = true;
      window_.close = clock + ((k + 2 * state.window - 1) >> 2);
    }
    ++window_.candidates;
    if (window_.candidates > 1 && p <= window_.best_power) continue;
    const Iq v = point(j);
    window_.best_point = j;
    window_.best_power = p;
    window_.best_i = v.i;
    window_.best_q = v.q;
  }

  if (window_.open && window_.close == clock) close_window();
}

void CfrStageModel::close_window() {
  const long long centre = window_.best_point >> 1;
  const long long clock = centre >> 1;
  const BeatState &state = slot(clock);
  const Excess a = excess(window_.best_i, window_.best_q, window_.best_power, state.thresh);

  Peak peak;
  peak.clock = clock;
  peak.lane = int(centre & 1);
  peak.a_i = a.a_i;
  peak.a_q = a.a_q;
  peak.magnitude = a.magnitude;
  peak.index = state.index + uint32_t(peak.lane);
  peak.on_sample = (window_.best_point & 1) == 0;
  peaks_.push_back(peak);
  window_ = Window{};
}

void CfrStageModel::allocate(const Peak &peak) {
  pending_events_.peak_det = 1;
  const long long centre = 2 * peak.clock + peak.lane;
  for (int g = 0; g < generators_; ++g) {
    if (free_from_[g] > peak.clock) continue;
    free_from_[g] = peak.clock + 64 + peak.lane;
    Pulse pulse;
    pulse.centre = centre;
    pulse.first_play = now_ + 1;
    pulse.last_play = now_ + 64 + peak.lane;
    pulse.bank = bank_;
    // the output is formed about ten clocks after the generator reads a tap, and the old bank takes
    // writes again once the drain ends, so the pulse keeps the taps it was allocated with
    pulse.taps = memory_[bank_ ? 1 : 0];
    pulse.a_i = peak.a_i;
    pulse.a_q = peak.a_q;
    pulse.on_sample = peak.on_sample;
    pulses_.push_back(pulse);
    return;
  }

  pending_events_.peak_drop = 1;
  pending_events_.drop_valid = true;
  pending_events_.drop.index = peak.index;
  pending_events_.drop.stage = stage_;
  pending_events_.drop.magnitude = peak.magnitude;
}

Beat CfrStageModel::output(long long clock) {
  bound_ = Bound{};
  if (clock < 0) return Beat{};
  const BeatState &state = slot(clock);
  Beat out = state.beat;
  int saturated = 0;
  if (!out.valid) {
    out.sample[0] = out.sample[1] = Iq{};
  } else if (!state.bypass) {
    for (int lane = 0; lane < 2; ++lane) {
      const long long n = 2 * clock + lane;
      int64_t sum_i = 0, sum_q = 0;
      for (const Pulse &pulse : pulses_) {
        const long long tap = n - pulse.centre + 64;
        if (tap < 0 || tap >= kTaps) continue;
        const Iq p = unpack_iq(pulse.taps[tap]);
        sum_i += pulse.a_i * p.i - pulse.a_q * p.q;
        sum_q += pulse.a_i * p.q + pulse.a_q * p.i;
      }
      bool sat_i = false, sat_q = false;
      const Iq x = out.sample[lane];
      out.sample[lane].i =
          int16_t(saturate(((int64_t(x.i) << 15) + (int64_t(1) << 14) - sum_i) >> 15, 16, &sat_i));
      out.sample[lane].q =
          int16_t(saturate(((int64_t(x.q) << 15) + (int64_t(1) << 14) - sum_q) >> 15, 16, &sat_q));
      if (sat_i || sat_q) ++saturated;
    }
  }
  if (out.valid) set_bound(clock);

  // saturation is counted before the clip
  int clipped = 0;
  for (int lane = 0; lane < 2; ++lane) {
    bound_.unclipped[lane] = out.sample[lane];
    if (!clip_ || !bound_.judged[lane]) continue;
    bool lane_clipped = false;
    out.sample[lane] = clip_sample(out.sample[lane], state.thresh, &lane_clipped);
    bound_.clipped[lane] = lane_clipped;
    if (lane_clipped) ++clipped;
  }
  events_.sat = saturated;
  events_.clip = clipped;
  return out;
}

// the bound is worked out from its own definition, apart from the output arithmetic
void CfrStageModel::set_bound(long long clock) {
  const BeatState &state = slot(clock);
  const double lsb = 1.0 / 32768.0;
  const double thresh = state.thresh * lsb;
  bound_.thresh = state.thresh;
  for (int lane = 0; lane < 2; ++lane) {
    const long long n = 2 * clock + lane;
    const Iq x = state.beat.sample[lane];
    const double input = std::hypot(double(x.i), double(x.q)) * lsb;
    double regrowth = 0.0;
    double own_residue = 0.0;
    bool peak_point = false;
    for (const Pulse &pulse : pulses_) {
      const long long tap = n - pulse.centre + 64;
      if (state.bypass || tap < 0 || tap >= kTaps) continue;
      const double excess = std::hypot(double(pulse.a_i), double(pulse.a_q)) * lsb;
      if (pulse.on_sample && n == pulse.centre) {
        const Iq unit = unpack_iq(pulse.taps[64]);
        peak_point = true;
        own_residue = excess * std::hypot(unit.i * lsb - 1.0, unit.q * lsb);
        continue;
      }
      const Iq p = unpack_iq(pulse.taps[tap]);
      regrowth += excess * std::hypot(double(p.i), double(p.q)) * lsb;
    }

    bound_.checked[lane] = true;
    bound_.judged[lane] = !state.bypass;
    bound_.peak_point[lane] = peak_point;
    bound_.shoulder[lane] = !peak_point && input > thresh;
    if (peak_point) {
      bound_.limit[lane] = thresh * (1.0 + 1.0 / 8192.0) + own_residue + regrowth + 3.0 * lsb;
      bound_.threshold_limit[lane] = bound_.limit[lane];
    } else {
      bound_.limit[lane] = std::max(thresh, input) + regrowth + lsb;
      bound_.threshold_limit[lane] = thresh + regrowth + lsb;
    }
  }
}

void CfrStageModel::flush_now() {
  for (auto &state : history_) state = BeatState{};
  detect_from_ = now_ + 1;
  sample_count_ = 0;
  bank_toggles_.clear();
  window_ = Window{};
  peaks_.clear();
  free_from_.assign(generators_, -1000000);
  pulses_.clear();
  pending_events_ = Events{};

  if (inflight_) {
    thresh_active_ = thresh_in_;
    if (!flipped_) {
      bank_ = !bank_;
      flipped_ = true;
    }
  }
}

MemRsp CfrStageModel::mem_access(const MemReq &req) {
  MemRsp rsp;
  if (!req.valid) return rsp;
  rsp.valid = true;
  const int tap = req.addr & (kTaps - 1);
  const int shadow = bank_ ? 0 : 1;
  bool draining = false;
  for (const Pulse &pulse : pulses_)
    if (pulse.first_play <= now_ && now_ <= pulse.last_play && pulse.bank != bank_) draining = true;

  if (req.write) {
    if (lock_ || draining) {
      rsp.err = true;
      return rsp;
    }
    memory_[shadow][tap] = req.wdata;
    return rsp;
  }
  rsp.rdata = memory_[shadow][tap];
  return rsp;
}

Beat CfrStageModel::step(const Beat &in) {
  const long long t = now_;

  // outputs of this clock
  events_ = pending_events_;
  events_.bank = bank_;
  events_.draining = false;
  for (const Pulse &pulse : pulses_)
    if (pulse.first_play <= t && t <= pulse.last_play && pulse.bank != bank_) events_.draining = true;
  const Beat out = output(t - latency());
  pending_events_ = Events{};

  if (inflight_ && !inflight_prev_) flipped_ = false;
  inflight_prev_ = inflight_;

  // input beat
  BeatState &state = slot(t);
  state = BeatState{};
  if (flush_) {
    flush_now();
  } else {
    state.beat = in;
    if (!in.valid) state.beat.sample[0] = state.beat.sample[1] = Iq{};
    state.bypass = config_.bypass;
    state.window = clamp_window(config_.window);
    if (in.sym && in.flip) {
      state.marker = true;
      state.marker_thresh = thresh_in_;
      bank_toggles_.push_back(t + kDetectDelay);
    }
    state.index = sample_count_;
    if (in.valid) sample_count_ += 2;
  }

  // detection runs two clocks behind for the look-ahead of the interpolator
  if (!flush_ && t - 2 >= detect_from_) detect(t - 2);

  // bank flip and allocation at the fixed playback start
  if (!flush_) {
    while (!bank_toggles_.empty() && bank_toggles_.front() == t) {
      bank_toggles_.pop_front();
      bank_ = !bank_;
      flipped_ = true;
      pending_events_.plan_done = true;
    }
    while (!peaks_.empty() && peaks_.front().clock + kDetectDelay <= t) {
      if (peaks_.front().clock + kDetectDelay < t) throw std::logic_error("CfrStageModel: peak missed its slot");
      allocate(peaks_.front());
      peaks_.pop_front();
    }
  }

  // forget what no output needs any more
  const long long oldest = 2 * (t - latency()) - 64;
  while (!pulses_.empty() && pulses_.front().centre + 64 < oldest) pulses_.pop_front();

  ++now_;
  return out;
}

}  // namespace crb
