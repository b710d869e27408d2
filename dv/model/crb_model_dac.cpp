#include "crb_model_dac.h"

namespace crb {

Beat DacPortModel::step(const Beat &in) {
  // outputs during this clock
  Beat out = held_;
  out.valid = tvalid_;
  events_.tdata = pack_pair(held_);
  events_.tvalid = tvalid_;
  events_.drop = drop_;

  // registers
  drop_ = 0;
  if (reset_) {
    held_ = Beat{};
  } else if (!tvalid_ || tready_) {
    held_ = in;
    if (!in.valid) {
      held_.sample[0] = Iq{};
      held_.sample[1] = Iq{};
    }
  } else if (in.valid) {
    drop_ = 2;
  }
  tvalid_ = !reset_;
  return out;
}

}  // namespace crb
