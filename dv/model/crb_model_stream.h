#ifndef CRB_MODEL_STREAM_H
#define CRB_MODEL_STREAM_H

#include <cstdint>
#include <deque>

namespace crb {

struct Iq {
  int16_t i = 0;
  int16_t q = 0;
  bool operator==(const Iq &o) const { return i == o.i && q == o.q; }
  bool operator!=(const Iq &o) const { return !(*this == o); }
};

// one clock of a chain stream, sample[0] first in time
struct Beat {
  bool valid = false;
  bool sym = false;
  bool flip = false;
  bool dl = false;
  Iq sample[2];
};

// fixed pipeline delay of whole beats
class BeatDelay {
public:
  explicit BeatDelay(int depth = 0) { reset(depth); }
  void reset(int depth) {
    line_.assign(depth, Beat{});
  }
  Beat step(const Beat &in) {
    if (line_.empty()) return in;
    line_.push_back(in);
    Beat out = line_.front();
    line_.pop_front();
    return out;
  }
  void clear() {
    for (auto &b : line_) b = Beat{};
  }

private:
  std::deque<Beat> line_;
};

inline int64_t round_shift(int64_t value, int shift) {
  if (shift <= 0) return value << (-shift);
  return (value + (int64_t(1) << (shift - 1))) >> shift;
}

inline int64_t saturate(int64_t value, int bits, bool *sat = nullptr) {
  const int64_t hi = (int64_t(1) << (bits - 1)) - 1;
  const int64_t lo = -(int64_t(1) << (bits - 1));
  if (value > hi) {
    if (sat) *sat = true;
    return hi;
  }
  if (value < lo) {
    if (sat) *sat = true;
    return lo;
  }
  return value;
}

}  // namespace crb

#endif
