#include "crb_model_chain.h"

#include <type_traits>

#include "crb_model_band.h"
#include "crb_model_duc.h"

#if __has_include("crb_model_cfr.h") && __has_include("crb_model_cfr.cpp")
#include "crb_model_cfr.h"
#define CRB_MODEL_HAS_CFR 1
#else
#define CRB_MODEL_HAS_CFR 0
#endif

#if __has_include("crb_model_dpd.h") && __has_include("crb_model_dpd.cpp")
#include "crb_model_dpd.h"
#define CRB_MODEL_HAS_DPD 1
#else
#define CRB_MODEL_HAS_DPD 0
#endif

#if __has_include("crb_model_oc.h") && __has_include("crb_model_oc.cpp")
#include "crb_model_oc.h"
#define CRB_MODEL_HAS_OC 1
#else
#define CRB_MODEL_HAS_OC 0
#endif

#if __has_include("crb_model_dac.h") && __has_include("crb_model_dac.cpp")
#include "crb_model_dac.h"
#define CRB_MODEL_HAS_DAC 1
#else
#define CRB_MODEL_HAS_DAC 0
#endif

namespace crb {

namespace {

// latencies stated in the unit documents, used by the stand-ins only
constexpr int CFR_STAGE_LATENCY = 76;
constexpr int CFR_CLIP_LATENCY = 13;
constexpr int DPD_LATENCY = 18;
constexpr int OC_LATENCY = 12;
constexpr int DAC_LATENCY = 1;

// Delay-only replacement of a unit. It is exact only where the unit's document makes
// the unit a plain delay, so it refuses to run otherwise.
class StandIn {
public:
  StandIn(const char *name, int latency) : name_(name), latency_(latency), line_(latency) {}
  int latency() const { return latency_; }
  void reset() { line_.clear(); }
  void set_flush(bool flush) { flush_ = flush; }
  MemRsp mem_access(const MemReq &) {
    MemRsp rsp;
    rsp.valid = true;
    rsp.err = true;
    return rsp;
  }
  Beat step(const Beat &in, bool exact, bool allow) {
    if (in.valid && !exact && !allow)
      throw ModelIncomplete(std::string(name_) + " has no model yet and is not a plain delay here");
    if (flush_) line_.clear();
    return line_.step(flush_ ? Beat{} : in);
  }

private:
  const char *name_;
  int latency_;
  bool flush_ = false;
  BeatDelay line_;
};

#if !CRB_MODEL_HAS_CFR
class CfrStageModel {
public:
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
  CfrStageModel(int, int, bool clip) : unit_("CFR stage", CFR_STAGE_LATENCY + (clip ? CFR_CLIP_LATENCY : 0)) {}
  int latency() const { return unit_.latency(); }
  void reset() { unit_.reset(); }
  void set_thresh(uint16_t) {}
  void set_config(const CfrConfig &cfg) { cfg_ = cfg; }
  void set_plan(bool, bool) {}
  void set_flush(bool flush) { unit_.set_flush(flush); }
  MemRsp mem_access(const MemReq &req) { return unit_.mem_access(req); }
  Beat step(const Beat &in) { return unit_.step(in, cfg_.bypass, allow); }
  const Events &events() const { return events_; }
  bool allow = false;

private:
  StandIn unit_;
  CfrConfig cfg_;
  Events events_;
};
#endif

#if !CRB_MODEL_HAS_DPD
class DpdActuatorModel {
public:
  struct Events {
    int sat = 0;
    bool swap_pending = false;
    bool swap_done = false;
    bool bank = false;
    DpdTap tap_active[NUM_BRANCHES_MAX];
  };
  explicit DpdActuatorModel(int) : unit_("DPD actuator", DPD_LATENCY) {}
  int latency() const { return unit_.latency(); }
  void reset() { unit_.reset(); }
  void set_bypass(bool bypass) { bypass_ = bypass; }
  void set_tap(int, const DpdTap &) {}
  bool swap_pending() const { return false; }
  void set_swap_req(bool) {}
  void set_swap_withdraw(bool) {}
  void set_lut_own(bool) {}
  void set_engine_write(bool, int, const uint32_t *) {}
  bool swap_done_next() const { return false; }
  void set_flush(bool flush) { unit_.set_flush(flush); }
  MemRsp mem_access(const MemReq &req) { return unit_.mem_access(req); }
  Beat step(const SplitBeat &in) { return unit_.step(in.beat, bypass_, allow); }
  const Events &events() const { return events_; }
  bool allow = false;

private:
  StandIn unit_;
  bool bypass_ = false;
  Events events_;
};
#endif

#if !CRB_MODEL_HAS_OC
class OutCondModel {
public:
  struct Events {
    int sat = 0;
    bool gate_open = false;
  };
  OutCondModel() : unit_("output conditioner", OC_LATENCY) {}
  int latency() const { return unit_.latency(); }
  void reset() { unit_.reset(); }
  void set_config(const OcConfig &) {}
  void set_trip(bool) {}
  void set_flush(bool flush) { unit_.set_flush(flush); }
  Beat step(const Beat &in) { return unit_.step(in, false, allow); }
  const Events &events() const { return events_; }
  bool allow = false;

private:
  StandIn unit_;
  Events events_;
};
#endif

#if !CRB_MODEL_HAS_DAC
class DacPortModel {
public:
  struct Events {
    uint64_t tdata = 0;
    bool tvalid = false;
    int drop = 0;
  };
  DacPortModel() : unit_("DAC port", DAC_LATENCY) {}
  int latency() const { return unit_.latency(); }
  void set_tready(bool) {}
  void set_reset(bool reset) {
    if (reset) unit_.reset();
  }
  Beat step(const Beat &in) {
    Beat out = unit_.step(in, false, allow);
    events_.tdata = pack_pair(out);
    events_.tvalid = out.valid;
    return out;
  }
  const Events &events() const { return events_; }
  bool allow = false;

private:
  StandIn unit_;
  Events events_;
};
#endif

template <typename Unit>
void allow_stand_in(Unit &unit, bool allow, std::false_type) {
  unit.allow = allow;
}

template <typename Unit>
void allow_stand_in(Unit &, bool, std::true_type) {}

}  // namespace

struct ChainUnits {
  DucModel duc;
  std::vector<CfrStageModel> cfr;
  BandSplitModel split;
  DpdActuatorModel dpd;
  OutCondModel oc;
  DacPortModel dac;
  bool engine_swap = false;

  ChainUnits(int carriers, int stages, int generators, int branches)
      : duc(carriers), dpd(branches) {
    // the last stage clips its output
    for (int s = 0; s < stages; ++s) cfr.emplace_back(s, generators, s == stages - 1);
  }
};

ChainModel::ChainModel(int num_carriers, int num_stages, int num_generators, int num_branches)
    : num_carriers_(num_carriers),
      num_stages_(num_stages),
      num_generators_(num_generators),
      num_branches_(num_branches),
      units_(new ChainUnits(num_carriers, num_stages, num_generators, num_branches)) {
  if (num_carriers < 1 || num_carriers > NUM_CARRIERS_MAX || num_stages < 1 ||
      num_stages > NUM_STAGES_MAX || num_generators < 1 || num_generators > NUM_GENERATORS_MAX ||
      num_branches < 1 || num_branches > NUM_BRANCHES_MAX)
    throw std::invalid_argument("chain build parameter out of range");
}

ChainModel::~ChainModel() = default;
ChainModel::ChainModel(ChainModel &&) noexcept = default;
ChainModel &ChainModel::operator=(ChainModel &&) noexcept = default;

// memory contents survive a full reset, so the units are reset rather than rebuilt
void ChainModel::reset() {
  ChainUnits &u = *units_;
  u.duc.reset();
  for (auto &stage : u.cfr) stage.reset();
  u.split.reset();
  u.dpd.reset();
  u.oc.reset();
  u.dac.set_reset(true);
  u.dac.step(Beat{});
  u.dac.set_reset(false);
  u.engine_swap = false;
  status_ = ChainStatus{};
  ports_ = ChainPorts{};
}

int ChainModel::back_end_latency() const {
  int latency = 0;
  for (const auto &stage : units_->cfr) latency += stage.latency();
  return latency + units_->split.latency() + units_->dpd.latency() + units_->oc.latency() +
         units_->dac.latency();
}

std::vector<std::string> ChainModel::stand_ins() const {
  std::vector<std::string> names;
  if (!CRB_MODEL_HAS_CFR) names.push_back("crb_cfr_stage");
  if (!CRB_MODEL_HAS_DPD) names.push_back("crb_dpd_actuator");
  if (!CRB_MODEL_HAS_OC) names.push_back("crb_out_cond");
  if (!CRB_MODEL_HAS_DAC) names.push_back("crb_dac_port");
  return names;
}

bool ChainModel::swap_done_next() const { return units_->dpd.swap_done_next(); }

uint32_t ChainModel::lut_word(int branch, int entry) const {
#if CRB_MODEL_HAS_DPD
  return units_->dpd.lut_word(units_->dpd.active_bank(), branch, entry);
#else
  (void)branch;
  (void)entry;
  return 0;
#endif
}

MemRsp ChainModel::lut_access(const MemReq &req) {
  if (!req.valid) return MemRsp{};
  return units_->dpd.mem_access(req);
}

MemRsp ChainModel::pulse_access(const MemReq &req) {
  if (!req.valid) return MemRsp{};
  const int stage = int((req.addr >> 7) & 0x3u);
  if (stage >= num_stages_) return MemRsp{};
  MemReq tap = req;
  tap.addr &= 0x7fu;
  return units_->cfr[stage].mem_access(tap);
}

// a unit decides a memory access with the control inputs of its clock, so they go in first
void ChainModel::apply_control(const ChainControl &control) {
  ChainUnits &u = *units_;
  u.duc.set_flush(control.flush);
  u.duc.set_plan(control.plan_armed, control.plan_inflight);
  for (int k = 0; k < num_carriers_; ++k) u.duc.set_carrier(k, control.car[k]);

  for (int s = 0; s < num_stages_; ++s) {
    CfrStageModel &stage = u.cfr[s];
    stage.set_flush(control.flush);
    stage.set_thresh(control.cfr_thresh[s]);
    stage.set_config(control.cfr[s]);
    stage.set_plan(control.plan_inflight, control.plan_lock);
  }

  // A swap takes the branch delays of the side that requested it, so the ownership level is
  // recorded with every request that makes a swap pending.
  u.split.set_flush(control.flush);

  const bool request = control.swap_req || control.engine_swap_req;
  if (request && !control.swap_withdraw && !u.dpd.swap_pending()) u.engine_swap = control.lut_own;
  u.dpd.set_flush(control.flush);
  u.dpd.set_bypass(control.dpd_bypass || control.prot_bypass);
  for (int b = 0; b < num_branches_; ++b) u.dpd.set_tap(b, u.engine_swap ? control.engine_tap[b] : control.dpd_tap[b]);
  u.dpd.set_swap_req(control.swap_req || control.engine_swap_req);
  u.dpd.set_swap_withdraw(control.swap_withdraw);
  u.dpd.set_lut_own(control.lut_own);
  u.dpd.set_engine_write(control.lut_wr_valid, control.lut_wr_entry, control.lut_wr_data);

  u.oc.set_flush(control.flush);
  u.oc.set_config(control.oc);
  u.oc.set_trip(control.prot_trip);
}

void ChainModel::step(const ChainControl &control, const ChainInputs &in) {
  apply_control(control);
  ChainUnits &u = *units_;
  ChainStatus &st = status_;
  ChainPorts &ports = ports_;

  for (auto &stage : u.cfr)
    allow_stand_in(stage, allow_stand_ins_, std::integral_constant<bool, CRB_MODEL_HAS_CFR>{});
  allow_stand_in(u.dpd, allow_stand_ins_, std::integral_constant<bool, CRB_MODEL_HAS_DPD>{});
  allow_stand_in(u.oc, allow_stand_ins_, std::integral_constant<bool, CRB_MODEL_HAS_OC>{});
  allow_stand_in(u.dac, allow_stand_ins_, std::integral_constant<bool, CRB_MODEL_HAS_DAC>{});

  // upconverter
  u.duc.set_slot(in.slot_start, in.slot_sym, in.slot_dl);
  for (int k = 0; k < num_carriers_; ++k) u.duc.set_input(k, in.car_tvalid[k], in.car_tdata[k]);
  Beat beat = u.duc.step();
  ports.duc_out = beat;
  const DucModel::Events &duc_events = u.duc.events();
  for (int k = 0; k < NUM_CARRIERS_MAX; ++k) {
    ports.car_tready[k] = k < num_carriers_ && duc_events.tready[k];
    st.underflow[k] = k < num_carriers_ && duc_events.underflow[k];
    st.duc_sat_gain[k] = k < num_carriers_ ? duc_events.sat_gain[k] : 0;
    st.duc_sat_halfband[k] = k < num_carriers_ ? duc_events.sat_halfband[k] : 0;
    st.duc_sat_interp[k] = k < num_carriers_ ? duc_events.sat_interp[k] : 0;
  }
  st.comb_sat = duc_events.comb_sat;
  st.plan_taken = duc_events.plan_taken;
  st.running = beat.valid;

  // crest factor reduction
  for (int s = 0; s < num_stages_; ++s) {
    CfrStageModel &stage = u.cfr[s];
    beat = stage.step(beat);
    ports.cfr_out[s] = beat;
    const auto &ev = stage.events();
    st.cfr_sat[s] = ev.sat;
    st.cfr_clip[s] = ev.clip;
    st.peak_det[s] = ev.peak_det;
    st.peak_drop[s] = ev.peak_drop;
    st.drop_valid[s] = ev.drop_valid;
    st.drop[s] = ev.drop;
    if (s == 0) {
      st.pulse_bank = ev.bank;
      st.pulse_draining = false;
    }
    st.pulse_draining = st.pulse_draining || ev.draining;
    if (s == num_stages_ - 1) st.plan_done = ev.plan_done;
  }

  // band split and predistortion
  const SplitBeat split = u.split.step(beat);
  ports.dpd_in = split.beat;
  beat = u.dpd.step(split);
  ports.dpd_out = beat;
  const auto &dpd_events = u.dpd.events();
  st.dpd_sat = dpd_events.sat;
  st.swap_pending = dpd_events.swap_pending;
  st.swap_done = dpd_events.swap_done;
  st.lut_own = control.lut_own;
  st.lut_bank = dpd_events.bank;
  for (int b = 0; b < NUM_BRANCHES_MAX; ++b)
    st.tap_active[b] = b < num_branches_ ? dpd_events.tap_active[b] : DpdTap{};

  // output conditioning and DAC port
  beat = u.oc.step(beat);
  ports.oc_out = beat;
  st.out_sat = u.oc.events().sat;
  ports.gate_open = u.oc.events().gate_open;

  u.dac.set_tready(in.dac_tready);
  u.dac.step(beat);
  ports.dac_tdata = u.dac.events().tdata;
  ports.dac_tvalid = u.dac.events().tvalid;
  st.dac_drop = u.dac.events().drop;
}

}  // namespace crb
