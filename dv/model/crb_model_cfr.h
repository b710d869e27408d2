#ifndef CRB_MODEL_CFR_H
#define CRB_MODEL_CFR_H

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "crb_model_stream.h"

namespace crb {

class CfrStageModel {
public:
  static constexpr int kLatency = 76;
  static constexpr int kClipLatency = 13;
  static constexpr int kTaps = 128;
  static constexpr int kDetectDelay = 33;

  struct Events {
    int sat = 0;
    int clip = 0;
    int peak_det = 0;
    int peak_drop = 0;
    bool drop_valid = false;
    DropRecord drop;
    bool plan_done = false;
    bool bank = false;
    bool draining = false;
  };

  // output bound of the beat on o_stream, full-scale units
  struct Bound {
    bool checked[2] = {false, false};
    double limit[2] = {0.0, 0.0};
    bool peak_point[2] = {false, false};
    // input above threshold and not the point of an allocated peak
    bool shoulder[2] = {false, false};
    // threshold plus regrowth, which a shoulder sample can exceed
    double threshold_limit[2] = {0.0, 0.0};

    // output invariant, valid samples of beats with bypass low
    uint16_t thresh = 0;
    bool judged[2] = {false, false};
    Iq unclipped[2];
    bool clipped[2] = {false, false};
  };

  CfrStageModel(int stage, int num_generators, bool clip = false);

  int latency() const { return clip_ ? kLatency + kClipLatency : kLatency; }
  bool clip() const { return clip_; }

  // output clip of one sample, unchanged when its power is at most the threshold squared
  static Iq clip_sample(const Iq &sample, uint16_t thresh, bool *clipped = nullptr);
  void reset();

  void set_thresh(uint16_t thresh) { thresh_in_ = thresh; }
  void set_config(const CfrConfig &config) { config_ = config; }
  // call before mem_access() in the same clock, the lock decides on writes
  void set_plan(bool inflight, bool lock) {
    inflight_ = inflight;
    lock_ = lock;
  }
  void set_flush(bool flush) { flush_ = flush; }

  MemRsp mem_access(const MemReq &req);
  Beat step(const Beat &in);

  const Events &events() const { return events_; }
  const Bound &bound() const { return bound_; }
  bool active_bank() const { return bank_; }
  uint32_t bank_word(int bank, int tap) const { return memory_[bank][tap]; }

private:
  struct BeatState {
    Beat beat;
    bool bypass = false;
    int window = 16;
    uint16_t thresh = 0;
    bool marker = false;
    uint16_t marker_thresh = 0;
    uint32_t index = 0;
  };

  struct Peak {
    long long clock = 0;
    int lane = 0;
    int64_t a_i = 0;
    int64_t a_q = 0;
    uint16_t magnitude = 0;
    uint32_t index = 0;
    bool on_sample = false;
  };

  struct Pulse {
    long long centre = 0;
    long long first_play = 0;
    long long last_play = 0;
    int bank = 0;
    int64_t a_i = 0;
    int64_t a_q = 0;
    bool on_sample = false;
    std::array<uint32_t, kTaps> taps{};
  };

  struct Window {
    bool open = false;
    long long close = 0;
    long long best_point = 0;
    uint32_t best_power = 0;
    int best_i = 0;
    int best_q = 0;
    int candidates = 0;
  };

  BeatState &slot(long long clock) { return history_[clock & (kHistory - 1)]; }
  const BeatState &slot(long long clock) const { return history_[clock & (kHistory - 1)]; }
  Iq sample(long long n) const;
  Iq point(long long j) const;
  void detect(long long clock);
  void close_window();
  void allocate(const Peak &peak);
  Beat output(long long clock);
  void set_bound(long long clock);
  void flush_now();

  static constexpr int kHistory = 256;

  const int stage_;
  const int generators_;
  const bool clip_;

  uint16_t thresh_in_ = 0;
  CfrConfig config_;
  bool inflight_ = false;
  bool lock_ = false;
  bool flush_ = false;

  long long now_ = 0;
  long long detect_from_ = 0;
  std::array<BeatState, kHistory> history_;
  uint32_t sample_count_ = 0;

  uint16_t thresh_active_ = 0;
  bool bank_ = false;
  bool flipped_ = false;
  bool inflight_prev_ = false;
  std::deque<long long> bank_toggles_;

  Window window_;
  std::deque<Peak> peaks_;
  std::vector<long long> free_from_;
  std::deque<Pulse> pulses_;

  std::array<std::array<uint32_t, kTaps>, 2> memory_{};

  Events events_;
  Events pending_events_;
  Bound bound_;
};

}  // namespace crb

#endif
