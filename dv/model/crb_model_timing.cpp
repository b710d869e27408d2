#include "crb_model_timing.h"

namespace crb {

void TimingModel::reset() {
  strobe_[0] = strobe_[1] = false;
  dl_[0] = dl_[1] = false;
  started_ = false;
  phase_ = 0;
  sym_pending_ = false;
  slot_dl_ = false;
  out_ = TimingOutputs{};
}

TimingOutputs TimingModel::step(bool symbol_strobe, bool tdd_dl_en) {
  const bool strobe = strobe_[1];
  const bool dl = dl_[1];
  TimingOutputs out;

  if (!started_) {
    // the first strobe starts the grid and marks its own slot
    if (strobe) {
      started_ = true;
      phase_ = 0;
      sym_pending_ = true;
    }
  } else {
    phase_ = (phase_ + 1) % 3;
    if (strobe) {
      sym_pending_ = true;
      out.strobe_err = phase_ != 0;
    }
  }

  out.started = started_;
  out.slot_start = started_ && phase_ == 0;
  if (out.slot_start) {
    out.slot_sym = sym_pending_;
    sym_pending_ = false;
    slot_dl_ = dl;
  }
  out.slot_dl = slot_dl_;

  strobe_[1] = strobe_[0];
  dl_[1] = dl_[0];
  strobe_[0] = symbol_strobe;
  dl_[0] = tdd_dl_en;
  out_ = out;
  return out;
}

}  // namespace crb
