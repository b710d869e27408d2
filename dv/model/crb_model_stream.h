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

// one part of a band sample, 17-bit signed (Q2.15)
struct BandIq {
  int32_t i = 0;
  int32_t q = 0;
  bool operator==(const BandIq &o) const { return i == o.i && q == o.q; }
  bool operator!=(const BandIq &o) const { return !(*this == o); }
};

// band split stream: u in beat, its negative half u_A and positive half u_B
struct SplitBeat {
  Beat beat;
  BandIq band_a[2];
  BandIq band_b[2];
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

// shipped sizes
constexpr int NUM_CHAINS_MAX = 4;
constexpr int NUM_CARRIERS_MAX = 4;
constexpr int NUM_STAGES_MAX = 3;
constexpr int NUM_GENERATORS_MAX = 8;
constexpr int NUM_BRANCHES_MAX = 12;
constexpr int SLOT_CLOCKS = 3;

constexpr int MEM_RSP_LATENCY = 4;

// one request of a unit memory bus, at most one per clock
struct MemReq {
  bool valid = false;
  bool write = false;
  uint32_t addr = 0;
  uint32_t wdata = 0;
};

// the answer of a unit, seen MEM_RSP_LATENCY clocks after its request
struct MemRsp {
  bool valid = false;
  bool err = false;
  uint32_t rdata = 0;
};

// configuration fields as the package defines them
struct CarrierConfig {
  bool enable = false;
  uint16_t gain = 0;
  uint32_t freq = 0;
  uint32_t phase = 0;
};

struct CfrConfig {
  bool bypass = false;
  int window = 0;
};

// source: 0 u, 1 u_A, 2 u_B; index: 0 |u|, 1 |u_A|, 2 |u_B|, 3 joint
struct DpdTap {
  int mem_delay = 0;
  int lag = 0;
  int source = 0;
  int index = 0;
  bool operator==(const DpdTap &o) const {
    return mem_delay == o.mem_delay && lag == o.lag && source == o.source && index == o.index;
  }
  bool operator!=(const DpdTap &o) const { return !(*this == o); }
};

struct OcConfig {
  int int_delay = 0;
  int frac_delay = 0;
  int16_t gain = 0;
  int16_t iq_ii = 0;
  int16_t iq_iq = 0;
  int16_t iq_qi = 0;
  int16_t iq_qq = 0;
  int16_t dc_i = 0;
  int16_t dc_q = 0;
  int ramp_log2 = 0;
};

struct DropRecord {
  uint32_t index = 0;
  int stage = 0;
  uint16_t magnitude = 0;
};

// bus words, {Q, I} with I in the low half
inline uint32_t pack_iq(const Iq &s) {
  return (uint32_t(uint16_t(s.q)) << 16) | uint16_t(s.i);
}

inline Iq unpack_iq(uint32_t word) {
  Iq s;
  s.i = int16_t(uint16_t(word & 0xffffu));
  s.q = int16_t(uint16_t(word >> 16));
  return s;
}

inline uint64_t pack_pair(const Beat &b) {
  return (uint64_t(pack_iq(b.sample[1])) << 32) | pack_iq(b.sample[0]);
}

}  // namespace crb

#endif
