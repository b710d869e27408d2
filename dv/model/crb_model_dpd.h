#ifndef CRB_MODEL_DPD_H
#define CRB_MODEL_DPD_H

#include <array>
#include <complex>
#include <cstdint>
#include <deque>
#include <vector>

#include "crb_model_stream.h"

namespace crb {

class DpdActuatorModel {
public:
  static constexpr int LATENCY = 18;
  static constexpr int DECISION_STAGE = 7;
  static constexpr int LUT_ENTRIES = 256;

  struct Events {
    int sat = 0;
    bool swap_pending = false;
    bool swap_done = false;
    bool bank = false;
    DpdTap tap_active[NUM_BRANCHES_MAX];
  };

  explicit DpdActuatorModel(int num_branches = NUM_BRANCHES_MAX);

  int latency() const { return LATENCY; }

  // full reset: control state and beats in flight, the tables are kept
  void reset();

  void set_bypass(bool bypass) { bypass_ = bypass; }
  void set_tap(int branch, const DpdTap &tap);
  void set_swap_req(bool request) { swap_req_ = request; }
  void set_swap_withdraw(bool withdraw) { withdraw_ = withdraw; }
  void set_flush(bool flush) { flush_ = flush; }

  // engine port: ownership of the shadow bank and one entry of every branch per clock
  void set_lut_own(bool own) { own_ = own; }
  void set_engine_write(bool valid, int entry, const uint32_t *data);

  MemRsp mem_access(const MemReq &req);
  Beat step(const SplitBeat &in);
  // a stream without bands, u_A and u_B being zero
  Beat step(const Beat &in);
  const Events &events() const { return events_; }

  // state for the coming clock, as the registered outputs will show it
  bool active_bank() const { return bank_; }
  bool swap_pending() const { return pending_; }
  // o_swap_done of the coming clock, known before its step()
  bool swap_done_next() const { return decided_; }
  // bank that a memory request in this clock reaches
  int access_bank() const { return decided_ ? int(bank_) : int(!bank_); }
  uint32_t lut_word(int bank, int branch, int entry) const;
  static int magnitude_index(const Iq &sample);
  static int magnitude_index(const BandIq &sample);
  static int power_index(uint64_t power);
  static uint64_t power(const BandIq &sample);

private:
  // u[2k - 7] to u[2k + 1] around beat k, for each source
  using Window = std::array<BandIq, 9>;

  struct Slot {
    Beat beat;
    Window window[3]{};
    bool bypass = false;
    int sat = 0;
  };

  void compute(Slot &slot) const;

  int num_branches_;
  bool bypass_ = false;
  bool swap_req_ = false;
  bool withdraw_ = false;
  bool flush_ = false;
  bool own_ = false;
  bool engine_valid_ = false;
  int engine_entry_ = 0;
  std::array<uint32_t, NUM_BRANCHES_MAX> engine_data_{};
  std::array<DpdTap, NUM_BRANCHES_MAX> tap_shadow_{};

  std::vector<uint32_t> lut_[2];
  bool bank_ = false;
  bool pending_ = false;
  bool decided_ = false;
  bool done_ = false;
  std::array<DpdTap, NUM_BRANCHES_MAX> tap_active_{};

  // beats that entered LATENCY clocks ago up to the last clock, oldest first
  std::deque<Slot> pipe_;
  std::array<BandIq, 7> history_[3]{};

  Events events_;
};

// double-precision twin: the same branch structure, sources and table index, with no
// rounding or saturation of the output
class DpdActuatorFloatModel {
public:
  using Complex = std::complex<double>;
  static constexpr int LUT_ENTRIES = 256;

  explicit DpdActuatorFloatModel(int num_branches = NUM_BRANCHES_MAX);

  void set_bypass(bool bypass) { bypass_ = bypass; }
  void set_tap(int branch, const DpdTap &tap);
  void set_lut(int branch, int entry, Complex gain) { lut_[branch][entry] = gain; }
  void set_lut_word(int branch, int entry, uint32_t word);
  void clear();

  // one input sample u[n] with its bands in, y[n] out; bypass returns u[n]
  Complex step(Complex in, Complex band_a, Complex band_b);
  Complex step(Complex in) { return step(in, Complex(0, 0), Complex(0, 0)); }

  static int index(double magnitude);

private:
  int num_branches_;
  bool bypass_ = false;
  std::array<DpdTap, NUM_BRANCHES_MAX> tap_{};
  std::vector<std::array<Complex, LUT_ENTRIES>> lut_;
  std::array<Complex, 8> history_[3]{};
};

}  // namespace crb

#endif
