#ifndef CRB_MODEL_OC_H
#define CRB_MODEL_OC_H

#include <array>
#include <complex>
#include <cstdint>
#include <deque>

#include "crb_model_stream.h"

namespace crb {

class OutCondModel {
public:
  static constexpr int LATENCY = 12;
  static constexpr int DELAY_STAGE = 1;
  static constexpr int GAIN_STAGE = 5;
  static constexpr int IQ_STAGE = 7;
  static constexpr int GATE_STAGE = 7;
  static constexpr int DC_STAGE = 9;
  static constexpr int GATE_OPEN = 1024;
  static constexpr int UNITY = 32768;

  struct Events {
    int sat = 0;
    bool gate_open = false;
  };

  OutCondModel();

  int latency() const { return LATENCY; }

  // full reset: gate closed, delay line cleared, beats in flight idle
  void reset();

  void set_config(const OcConfig &config) { config_ = config; }
  void set_trip(bool trip) { trip_ = trip; }
  void set_flush(bool flush) { flush_ = flush; }

  Beat step(const Beat &in);
  const Events &events() const { return events_; }

  int gate_level() const { return level_; }

  // constant tables
  static int farrow_weight(int mu, int j);
  static int ramp_table(int i);
  static int gate_gain(int v);

private:
  struct Slot {
    Beat beat;
    int64_t first = 0;
    int value_i[2] = {0, 0};
    int value_q[2] = {0, 0};
    int gain[2] = {0, 0};
    bool sat[2] = {false, false};
  };

  static constexpr int HISTORY = 64;

  void delay(Slot &slot) const;
  void scale(Slot &slot) const;
  void correct(Slot &slot) const;
  void gate(Slot &slot);
  void offset(Slot &slot) const;

  OcConfig config_;
  bool trip_ = false;
  bool flush_ = false;

  std::deque<Slot> pipe_;
  std::array<Iq, HISTORY> history_{};
  int64_t next_sample_ = 0;
  int level_ = 0;

  Events events_;
};

// double-precision twin with ideal Lagrange weights and raised-cosine ramp,
// without rounding or saturation; one sample per call, no pipeline latency
class OutCondFloatModel {
public:
  using Complex = std::complex<double>;

  void set_config(const OcConfig &config) { config_ = config; }
  void clear();

  // gate target open for this sample (valid, dl and no trip)
  Complex step(Complex in, bool open);

private:
  OcConfig config_;
  std::array<Complex, 40> history_{};
  double level_ = 0;
};

}  // namespace crb

#endif
