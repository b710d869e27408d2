#ifndef CRB_MODEL_TIMING_H
#define CRB_MODEL_TIMING_H

#include <cstdint>

namespace crb {

// crb_timing outputs during one clock
struct TimingOutputs {
  bool slot_start = false;
  bool slot_sym = false;
  bool slot_dl = false;
  bool started = false;
  bool strobe_err = false;
};

class TimingModel {
public:
  static constexpr int LATENCY = 2;

  TimingModel() { reset(); }
  void reset();
  TimingOutputs step(bool symbol_strobe, bool tdd_dl_en);
  const TimingOutputs &outputs() const { return out_; }

private:
  // inputs of the two previous clocks, index 1 is the older one
  bool strobe_[2] = {};
  bool dl_[2] = {};
  bool started_ = false;
  int phase_ = 0;
  bool sym_pending_ = false;
  bool slot_dl_ = false;
  TimingOutputs out_;
};

}  // namespace crb

#endif
