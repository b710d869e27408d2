#ifndef CRB_MODEL_DAC_H
#define CRB_MODEL_DAC_H

#include <cstdint>

#include "crb_model_stream.h"

namespace crb {

class DacPortModel {
public:
  static constexpr int LATENCY = 1;

  struct Events {
    uint64_t tdata = 0;
    bool tvalid = false;
    int drop = 0;
  };

  DacPortModel() = default;

  int latency() const { return LATENCY; }

  void set_tready(bool ready) { tready_ = ready; }
  // i_rst_n low in this clock
  void set_reset(bool reset) { reset_ = reset; }

  // returns the beat held on the port during this clock
  Beat step(const Beat &in);
  const Events &events() const { return events_; }

private:
  bool tready_ = true;
  bool reset_ = false;

  // the model starts as if the clock before was a reset clock
  Beat held_;
  bool tvalid_ = false;
  int drop_ = 0;

  Events events_;
};

}  // namespace crb

#endif
