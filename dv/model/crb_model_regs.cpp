#include "crb_model_regs.h"

#include <cstdio>

#include "../../sw/crb_dfe_regs.h"

namespace crb {

namespace {

uint32_t saturating_add(uint32_t counter, int events) {
  const uint64_t sum = uint64_t(counter) + uint64_t(events);
  return sum > 0xffffffffull ? 0xffffffffu : uint32_t(sum);
}

uint32_t byte_mask_of(uint8_t strb) {
  uint32_t mask = 0;
  for (int b = 0; b < 4; b++)
    if (strb & (1u << b)) mask |= 0xffu << (8 * b);
  return mask;
}

int sign_extend(uint32_t value, int bits) {
  const uint32_t sign = 1u << (bits - 1);
  value &= (1u << bits) - 1;
  return int(value ^ sign) - int(sign);
}

}  // namespace

DpdTap decode_tap(uint32_t word) {
  DpdTap tap;
  tap.mem_delay = int((word >> TAP_MEM_SHIFT) & 0x3u);
  tap.lag = sign_extend(word >> TAP_LAG_SHIFT, 3);
  tap.source = int((word >> TAP_SOURCE_SHIFT) & 0x3u);
  tap.index = int((word >> TAP_INDEX_SHIFT) & 0x3u);
  return tap;
}

uint32_t encode_tap(const DpdTap &tap) {
  return (uint32_t(tap.mem_delay) & 0x3u) << TAP_MEM_SHIFT | (uint32_t(tap.lag) & 0x7u) << TAP_LAG_SHIFT |
         (uint32_t(tap.source) & 0x3u) << TAP_SOURCE_SHIFT | (uint32_t(tap.index) & 0x3u) << TAP_INDEX_SHIFT;
}

bool tap_refused(uint32_t word) {
  const DpdTap tap = decode_tap(word);
  return tap.lag < -2 || tap.lag > 2 || tap.source == 3;
}

RegModel::RegModel(const Sizes &sizes) : sizes_(sizes), chains_(sizes.chains) { reset(); }

// register map decode
RegModel::Target RegModel::decode(uint16_t addr) const {
  Target t;
  const uint16_t word = addr & 0xfffcu;
  t.offset = word;

  if (word < 0x1000u) {
    switch (word) {
      case CRB_ID: t.kind = Kind::ID; break;
      case CRB_VERSION: t.kind = Kind::VERSION; break;
      case CRB_CONFIG: t.kind = Kind::CONFIG; break;
      case CRB_CTRL: t.kind = Kind::CTRL; break;
      case CRB_OBS_CTRL: t.kind = Kind::OBS_CTRL; break;
      case CRB_STATUS: t.kind = Kind::STATUS; break;
      case CRB_IRQ_STATUS: t.kind = Kind::IRQ_STATUS; break;
      case CRB_IRQ_ENABLE: t.kind = Kind::IRQ_ENABLE; break;
      default: break;
    }
    return t;
  }

  const int chain = (word >> 12) - 1;
  if (chain >= sizes_.chains) return t;
  t.chain = chain;
  const uint16_t off = word & 0x0fffu;
  t.offset = off;

  switch (off) {
    case CRB_CH_CTRL: t.kind = Kind::CH_CTRL; return t;
    case CRB_CH_STATUS: t.kind = Kind::CH_STATUS; return t;
    case CRB_CH_IRQ_STATUS: t.kind = Kind::CH_IRQ_STATUS; return t;
    case CRB_CH_IRQ_ENABLE: t.kind = Kind::CH_IRQ_ENABLE; return t;
    case CRB_CH_PLAN_ARM: t.kind = Kind::CH_PLAN_ARM; return t;
    case CRB_CH_SWAP: t.kind = Kind::CH_SWAP; return t;
    case CRB_CH_OC_DELAY: t.kind = Kind::OC_DELAY; return t;
    case CRB_CH_OC_GAIN: t.kind = Kind::OC_GAIN; return t;
    case CRB_CH_OC_IQ_I: t.kind = Kind::OC_IQ_I; return t;
    case CRB_CH_OC_IQ_Q: t.kind = Kind::OC_IQ_Q; return t;
    case CRB_CH_OC_DC: t.kind = Kind::OC_DC; return t;
    case CRB_CH_OC_RAMP: t.kind = Kind::OC_RAMP; return t;
    case CRB_CH_CNT_COMB_SAT: t.kind = Kind::CNT_COMB_SAT; return t;
    case CRB_CH_CNT_DPD_SAT: t.kind = Kind::CNT_DPD_SAT; return t;
    case CRB_CH_CNT_OUT_SAT: t.kind = Kind::CNT_OUT_SAT; return t;
    case CRB_CH_CNT_DAC_DROP: t.kind = Kind::CNT_DAC_DROP; return t;
    case CRB_CH_DROPLOG_STATUS: t.kind = Kind::DROPLOG_STATUS; return t;
    default: break;
  }

  // carrier plan shadow
  if (off >= 0x040u && off < 0x080u) {
    const int k = (off - 0x040u) >> 4;
    const int reg = (off >> 2) & 3;
    if (k < sizes_.carriers && reg < 3) {
      t.index = k;
      t.kind = reg == 0 ? Kind::CAR_CTRL : reg == 1 ? Kind::CAR_FREQ : Kind::CAR_PHASE;
    }
    return t;
  }

  // crest factor reduction
  if (off >= 0x080u && off < 0x0c0u) {
    const int s = (off - 0x080u) >> 4;
    const int reg = (off >> 2) & 3;
    if (s < sizes_.stages && reg < 2) {
      t.index = s;
      t.kind = reg == 0 ? Kind::CFR_THRESH : Kind::CFR_CTRL;
    }
    return t;
  }

  // predistortion branch delays
  if (off >= 0x0c0u && off < 0x0c0u + 4u * NUM_BRANCHES_MAX) {
    const int b = (off - 0x0c0u) >> 2;
    if (b < sizes_.branches) {
      t.index = b;
      t.kind = Kind::DPD_TAP;
    }
    return t;
  }
  if (off >= 0x100u && off < 0x100u + 4u * NUM_BRANCHES_MAX) {
    const int b = (off - 0x100u) >> 2;
    if (b < sizes_.branches) {
      t.index = b;
      t.kind = Kind::DPD_TAP_ACTIVE;
    }
    return t;
  }

  // counters
  if (off >= 0x180u && off < 0x190u) {
    const int k = (off - 0x180u) >> 2;
    if (k < sizes_.carriers) {
      t.index = k;
      t.kind = Kind::CNT_UNDERFLOW;
    }
    return t;
  }
  if (off >= 0x1a0u && off < 0x1d0u) {
    const int s = (off - 0x1a0u) >> 4;
    const int reg = (off >> 2) & 3;
    if (s < sizes_.stages) {
      static const Kind kinds[4] = {Kind::CNT_CFR_SAT, Kind::CNT_PEAK_DET, Kind::CNT_PEAK_DROP, Kind::CNT_CFR_CLIP};
      t.index = s;
      t.kind = kinds[reg];
    }
    return t;
  }

  // drop log
  if (off >= 0x240u && off < 0x240u + 8u * DROP_LOG_DEPTH) {
    t.index = (off - 0x240u) >> 3;
    t.kind = (off & 4u) ? Kind::DROPLOG_INFO : Kind::DROPLOG_INDEX;
    return t;
  }
  return t;
}

uint32_t RegModel::chain_irq_mask() const {
  return ((1u << sizes_.carriers) - 1u) | 0xff0u;
}

uint32_t RegModel::write_mask(const Target &t) const {
  switch (t.kind) {
    case Kind::CTRL: return (1u << sizes_.chains) - 1u;
    case Kind::OBS_CTRL: return CRB_OBS_CTRL_CHAIN_SEL_MASK;
    case Kind::IRQ_STATUS: return CRB_IRQ_STROBE_ERR;
    case Kind::IRQ_ENABLE:
      return ((1u << sizes_.chains) - 1u) | CRB_IRQ_STROBE_ERR | CRB_IRQ_BLOCK(0) | CRB_IRQ_BLOCK(1) |
             CRB_IRQ_BLOCK(4) | CRB_IRQ_BLOCK(5);
    case Kind::CH_CTRL: return CRB_CH_CTRL_DPD_BYPASS;
    case Kind::CH_IRQ_STATUS:
    case Kind::CH_IRQ_ENABLE: return chain_irq_mask();
    case Kind::CAR_CTRL: return (CRB_CAR_CTRL_GAIN_MASK << CRB_CAR_CTRL_GAIN_SHIFT) | CRB_CAR_CTRL_ENABLE;
    case Kind::CAR_FREQ:
    case Kind::CAR_PHASE: return 0xffffffffu;
    case Kind::CFR_THRESH: return CRB_CFR_THRESH_MASK;
    case Kind::CFR_CTRL: return CRB_CFR_CTRL_WINDOW_MASK | CRB_CFR_CTRL_BYPASS;
    case Kind::DPD_TAP: return TAP_WRITE_MASK;
    case Kind::OC_DELAY:
      return (CRB_OC_DELAY_INT_MASK << CRB_OC_DELAY_INT_SHIFT) |
             (CRB_OC_DELAY_FRAC_MASK << CRB_OC_DELAY_FRAC_SHIFT);
    case Kind::OC_GAIN: return 0xffffu;
    case Kind::OC_IQ_I:
    case Kind::OC_IQ_Q:
    case Kind::OC_DC: return 0xffffffffu;
    case Kind::OC_RAMP: return CRB_OC_RAMP_LOG2_MASK;
    default: return 0;
  }
}

uint32_t RegModel::reset_value(const Target &t) const {
  switch (t.kind) {
    case Kind::ID: return CRB_ID_VALUE;
    case Kind::VERSION: return CRB_VERSION_VALUE;
    case Kind::CONFIG:
      return (uint32_t(sizes_.chains) << CRB_CONFIG_CHAINS_SHIFT) |
             (uint32_t(sizes_.carriers) << CRB_CONFIG_CARRIERS_SHIFT) |
             (uint32_t(sizes_.stages) << CRB_CONFIG_STAGES_SHIFT) |
             (uint32_t(sizes_.generators) << CRB_CONFIG_GENERATORS_SHIFT) |
             (uint32_t(sizes_.branches) << CRB_CONFIG_BRANCHES_SHIFT);
    case Kind::CH_CTRL: return CRB_CH_CTRL_DPD_BYPASS;
    case Kind::CAR_CTRL: return 0x4000u << CRB_CAR_CTRL_GAIN_SHIFT;
    case Kind::CFR_THRESH: return 0xffffu;
    case Kind::CFR_CTRL: return CRB_CFR_CTRL_BYPASS | 16u;
    case Kind::OC_GAIN: return 0x4000u;
    case Kind::OC_IQ_I: return 0x00004000u;
    case Kind::OC_IQ_Q: return 0x40000000u;
    default: return 0;
  }
}

void RegModel::reset() {
  chain_reset_ = 0;
  flush_r_ = 0;
  obs_chain_sel_ = 0;
  irq_enable_ = 0;
  strobe_err_sticky_ = false;
  strobe_err_r_ = false;
  started_ = false;
  irq_r_ = false;
  block_irq_ = 0;
  for (int c = 0; c < sizes_.chains; c++) {
    Chain &ch = chains_[c];
    ch = Chain{};
    for (int word = 0; word < CONFIG_WORDS; word++) {
      const Target t = decode(uint16_t(CRB_CHAIN_BASE(c) + 4u * word));
      ch.config[word] = reset_value(t);
    }
    update_control(c);
  }
}

void RegModel::update_control(int chain) {
  Chain &ch = chains_[chain];
  ChainControl &ctl = ch.control;
  auto word = [&](uint32_t off) { return ch.config[off >> 2]; };

  ctl.flush = (flush_r_ >> chain) & 1u;
  for (int k = 0; k < NUM_CARRIERS_MAX; k++) {
    if (k >= sizes_.carriers) {
      ctl.car[k] = CarrierConfig{};
      continue;
    }
    const uint32_t car_ctrl = word(CRB_CH_CAR_CTRL(k));
    ctl.car[k].enable = car_ctrl & CRB_CAR_CTRL_ENABLE;
    ctl.car[k].gain = uint16_t((car_ctrl >> CRB_CAR_CTRL_GAIN_SHIFT) & CRB_CAR_CTRL_GAIN_MASK);
    ctl.car[k].freq = word(CRB_CH_CAR_FREQ(k));
    ctl.car[k].phase = word(CRB_CH_CAR_PHASE(k));
  }
  for (int s = 0; s < NUM_STAGES_MAX; s++) {
    if (s >= sizes_.stages) continue;
    ctl.cfr_thresh[s] = uint16_t(word(CRB_CH_CFR_THRESH(s)) & CRB_CFR_THRESH_MASK);
    const uint32_t cfr_ctrl = word(CRB_CH_CFR_CTRL(s));
    ctl.cfr[s].bypass = cfr_ctrl & CRB_CFR_CTRL_BYPASS;
    ctl.cfr[s].window = int(cfr_ctrl & CRB_CFR_CTRL_WINDOW_MASK);
  }
  ctl.dpd_bypass = word(CRB_CH_CTRL) & CRB_CH_CTRL_DPD_BYPASS;
  for (int b = 0; b < NUM_BRANCHES_MAX; b++) {
    if (b >= sizes_.branches) continue;
    ctl.dpd_tap[b] = decode_tap(word(CRB_CH_DPD_TAP(b)));
  }
  const uint32_t delay = word(CRB_CH_OC_DELAY);
  ctl.oc.int_delay = int((delay >> CRB_OC_DELAY_INT_SHIFT) & CRB_OC_DELAY_INT_MASK);
  ctl.oc.frac_delay = int((delay >> CRB_OC_DELAY_FRAC_SHIFT) & CRB_OC_DELAY_FRAC_MASK);
  ctl.oc.gain = int16_t(word(CRB_CH_OC_GAIN) & 0xffffu);
  ctl.oc.iq_ii = int16_t(word(CRB_CH_OC_IQ_I) & 0xffffu);
  ctl.oc.iq_iq = int16_t(word(CRB_CH_OC_IQ_I) >> 16);
  ctl.oc.iq_qi = int16_t(word(CRB_CH_OC_IQ_Q) & 0xffffu);
  ctl.oc.iq_qq = int16_t(word(CRB_CH_OC_IQ_Q) >> 16);
  ctl.oc.dc_i = int16_t(word(CRB_CH_OC_DC) & 0xffffu);
  ctl.oc.dc_q = int16_t(word(CRB_CH_OC_DC) >> 16);
  ctl.oc.ramp_log2 = int(word(CRB_CH_OC_RAMP) & CRB_OC_RAMP_LOG2_MASK);
  ctl.plan_armed = ch.plan == PlanState::ARMED;
  ctl.plan_inflight = ch.plan == PlanState::INFLIGHT;
  ctl.plan_lock = ch.plan != PlanState::IDLE;
}

uint32_t RegModel::chain_irq_summary(int chain) const {
  const Chain &ch = chains_[chain];
  return ch.irq_status & ch.irq_enable;
}

bool RegModel::irq_level() const {
  uint32_t status = (strobe_err_sticky_ ? CRB_IRQ_STROBE_ERR : 0u) | (block_irq_ & 0x33u) << 16;
  for (int c = 0; c < sizes_.chains; c++)
    if (chain_irq_summary(c)) status |= CRB_IRQ_CHAIN(c);
  return (status & irq_enable_) != 0;
}

uint32_t RegModel::read(const Target &t, uint32_t *rmask) const {
  *rmask = 0xffffffffu;
  if (t.kind == Kind::NONE) return 0;
  if (global(t.kind)) {
    switch (t.kind) {
      case Kind::ID:
      case Kind::VERSION:
      case Kind::CONFIG: return reset_value(t);
      case Kind::CTRL: return chain_reset_;
      case Kind::OBS_CTRL: return obs_chain_sel_;
      case Kind::STATUS: return started_ ? CRB_STATUS_STARTED : 0u;
      case Kind::IRQ_STATUS: {
        uint32_t status = (strobe_err_sticky_ ? CRB_IRQ_STROBE_ERR : 0u) | (block_irq_ & 0x33u) << 16;
        for (int c = 0; c < sizes_.chains; c++)
          if (chain_irq_summary(c)) status |= CRB_IRQ_CHAIN(c);
        return status;
      }
      case Kind::IRQ_ENABLE: return irq_enable_;
      default: return 0;
    }
  }

  const Chain &ch = chains_[t.chain];
  switch (t.kind) {
    case Kind::CH_STATUS: {
      uint32_t status = 0;
      if (ch.plan == PlanState::ARMED) status |= CRB_CH_STATUS_PLAN_ARMED;
      if (ch.plan != PlanState::IDLE) status |= CRB_CH_STATUS_PLAN_LOCK;
      if (ch.seen.swap_pending) status |= CRB_CH_STATUS_SWAP_PENDING;
      if (ch.seen.lut_bank) status |= CRB_CH_STATUS_LUT_BANK;
      if (ch.seen.pulse_bank) status |= CRB_CH_STATUS_PULSE_BANK;
      if (ch.seen.pulse_draining) status |= CRB_CH_STATUS_PULSE_DRAIN;
      if ((flush_r_ >> t.chain) & 1u) status |= CRB_CH_STATUS_IN_RESET;
      if (ch.seen.running) status |= CRB_CH_STATUS_RUNNING;
      if (!ch.seen.lut_own) status |= CRB_CH_STATUS_LUT_SW_OWN;
      return status;
    }
    case Kind::CH_IRQ_STATUS: return ch.irq_status;
    case Kind::CH_IRQ_ENABLE: return ch.irq_enable;
    case Kind::CH_PLAN_ARM:
    case Kind::CH_SWAP: return 0;
    case Kind::DPD_TAP_ACTIVE: return encode_tap(ch.seen.tap_active[t.index]);
    case Kind::CNT_UNDERFLOW: return ch.cnt_underflow[t.index];
    case Kind::CNT_COMB_SAT: return ch.cnt_comb_sat;
    case Kind::CNT_DPD_SAT: return ch.cnt_dpd_sat;
    case Kind::CNT_OUT_SAT: return ch.cnt_out_sat;
    case Kind::CNT_DAC_DROP: return ch.cnt_dac_drop;
    case Kind::CNT_CFR_SAT: return ch.cnt_cfr_sat[t.index];
    case Kind::CNT_PEAK_DET: return ch.cnt_peak_det[t.index];
    case Kind::CNT_PEAK_DROP: return ch.cnt_peak_drop[t.index];
    case Kind::CNT_CFR_CLIP: return ch.cnt_cfr_clip[t.index];
    case Kind::DROPLOG_STATUS:
      return uint32_t(ch.drop_count) | (ch.drop_overflow ? CRB_DROPLOG_OVERFLOW : 0u);
    case Kind::DROPLOG_INDEX:
    case Kind::DROPLOG_INFO: {
      if (t.index >= ch.drop_count) return 0;
      const DropRecord &rec = ch.drop_log[t.index];
      if (t.kind == Kind::DROPLOG_INDEX) return rec.index;
      return (uint32_t(rec.magnitude) & CRB_DROPLOG_INFO_MAG_MASK) |
             (uint32_t(rec.stage) & CRB_DROPLOG_INFO_STAGE_MASK) << CRB_DROPLOG_INFO_STAGE_SHIFT;
    }
    default: return ch.config[t.offset >> 2];
  }
}

bool RegModel::peek(uint16_t addr, uint32_t *value) const {
  uint32_t rmask;
  const Target t = decode(addr);
  if (t.kind == Kind::NONE) return false;
  *value = read(t, &rmask);
  return true;
}

bool RegModel::out_of_range(const Target &t, uint32_t merged) const {
  switch (t.kind) {
    case Kind::OBS_CTRL: return (merged & CRB_OBS_CTRL_CHAIN_SEL_MASK) >= uint32_t(sizes_.chains);
    case Kind::CFR_CTRL: {
      const uint32_t window = merged & CRB_CFR_CTRL_WINDOW_MASK;
      return window < 2 || window > 16;
    }
    case Kind::DPD_TAP: return tap_refused(merged);
    case Kind::OC_RAMP: return (merged & CRB_OC_RAMP_LOG2_MASK) > 10;
    default: return false;
  }
}

bool RegModel::refused(const Target &t, uint32_t data, uint32_t byte_mask) const {
  if (t.kind == Kind::NONE) return true;

  uint32_t rmask;
  const uint32_t mask = write_mask(t) & byte_mask;
  const uint32_t merged = (read(t, &rmask) & ~mask) | (data & mask);
  if (out_of_range(t, merged)) return true;
  if (global(t.kind)) return false;

  const Chain &ch = chains_[t.chain];
  const bool lock = ch.plan != PlanState::IDLE;
  const bool swap_busy = ch.seen.swap_pending || ch.control.swap_req || ch.seen.lut_own;
  switch (t.kind) {
    case Kind::CAR_CTRL:
    case Kind::CAR_FREQ:
    case Kind::CAR_PHASE:
    case Kind::CFR_THRESH:
    case Kind::CH_PLAN_ARM: return lock;
    case Kind::CH_SWAP:
    case Kind::DPD_TAP: return swap_busy;
    default: return false;
  }
}

void RegModel::apply_write(const Target &t, uint32_t data, uint32_t byte_mask) {
  const uint32_t mask = write_mask(t) & byte_mask;
  switch (t.kind) {
    case Kind::CTRL: chain_reset_ = (chain_reset_ & ~mask) | (data & mask); return;
    case Kind::OBS_CTRL: obs_chain_sel_ = uint8_t((obs_chain_sel_ & ~mask) | (data & mask)); return;
    case Kind::IRQ_STATUS:
      if ((data & mask & CRB_IRQ_STROBE_ERR) && !strobe_err_r_) strobe_err_sticky_ = false;
      return;
    case Kind::IRQ_ENABLE: irq_enable_ = (irq_enable_ & ~mask) | (data & mask); return;
    default: break;
  }
  if (global(t.kind)) return;

  Chain &ch = chains_[t.chain];
  switch (t.kind) {
    case Kind::CH_IRQ_STATUS: return;
    case Kind::CH_IRQ_ENABLE: ch.irq_enable = (ch.irq_enable & ~mask) | (data & mask); return;
    case Kind::CH_PLAN_ARM:
      if (data & byte_mask & CRB_CH_PLAN_ARM_ARM) ch.plan = PlanState::ARMED;
      return;
    case Kind::CH_SWAP:
      if (data & byte_mask & CRB_CH_SWAP_REQUEST) ch.control.swap_req = true;
      return;
    case Kind::CNT_UNDERFLOW:
    case Kind::CNT_COMB_SAT:
    case Kind::CNT_DPD_SAT:
    case Kind::CNT_OUT_SAT:
    case Kind::CNT_DAC_DROP:
    case Kind::CNT_CFR_SAT:
    case Kind::CNT_PEAK_DET:
    case Kind::CNT_PEAK_DROP:
    case Kind::CNT_CFR_CLIP:
    case Kind::DROPLOG_STATUS: return;
    default: break;
  }
  if (t.offset < 4u * CONFIG_WORDS) {
    uint32_t &word = ch.config[t.offset >> 2];
    word = (word & ~mask) | (data & mask);
  }
}

void RegModel::apply_events(int chain, const ChainStatus &st, bool release, const Target &written,
                            bool write_accepted) {
  Chain &ch = chains_[chain];
  auto cleared = [&](Kind kind, int index) {
    return write_accepted && written.kind == kind && written.chain == chain && written.index == index;
  };

  // a clear keeps the events of its own edge
  auto count = [&](uint32_t &counter, int events, Kind kind, int index) {
    counter = saturating_add(cleared(kind, index) ? 0u : counter, events);
  };

  uint32_t set = 0;
  for (int k = 0; k < sizes_.carriers; k++) {
    count(ch.cnt_underflow[k], st.underflow[k] ? 1 : 0, Kind::CNT_UNDERFLOW, k);
    if (st.underflow[k]) set |= CRB_CH_IRQ_UNDERFLOW(k);
  }
  count(ch.cnt_comb_sat, st.comb_sat, Kind::CNT_COMB_SAT, 0);
  count(ch.cnt_dpd_sat, st.dpd_sat, Kind::CNT_DPD_SAT, 0);
  count(ch.cnt_out_sat, st.out_sat, Kind::CNT_OUT_SAT, 0);
  count(ch.cnt_dac_drop, st.dac_drop, Kind::CNT_DAC_DROP, 0);
  if (st.comb_sat) set |= CRB_CH_IRQ_COMB_SAT;
  if (st.dpd_sat) set |= CRB_CH_IRQ_DPD_SAT;
  if (st.out_sat) set |= CRB_CH_IRQ_OUT_SAT;
  if (st.dac_drop) set |= CRB_CH_IRQ_DAC_DROP;

  if (cleared(Kind::DROPLOG_STATUS, 0)) {
    ch.drop_count = 0;
    ch.drop_overflow = false;
  }
  bool logged = false;
  for (int s = 0; s < sizes_.stages; s++) {
    count(ch.cnt_cfr_sat[s], st.cfr_sat[s], Kind::CNT_CFR_SAT, s);
    count(ch.cnt_peak_det[s], st.peak_det[s], Kind::CNT_PEAK_DET, s);
    count(ch.cnt_peak_drop[s], st.peak_drop[s], Kind::CNT_PEAK_DROP, s);
    count(ch.cnt_cfr_clip[s], st.cfr_clip[s], Kind::CNT_CFR_CLIP, s);
    if (st.cfr_sat[s]) set |= CRB_CH_IRQ_CFR_SAT;
    if (st.peak_drop[s]) set |= CRB_CH_IRQ_PEAK_DROP;
    if (!st.drop_valid[s]) continue;
    if (!logged && ch.drop_count < DROP_LOG_DEPTH) {
      ch.drop_log[ch.drop_count++] = st.drop[s];
    } else {
      ch.drop_overflow = true;
    }
    logged = true;
  }
  if (release) set |= CRB_CH_IRQ_PLAN_DONE;
  if (st.swap_done) set |= CRB_CH_IRQ_SWAP_DONE;

  // set wins over a W1C of the same edge
  uint32_t w1c = 0;
  if (cleared(Kind::CH_IRQ_STATUS, 0)) w1c = pending_w1c_;

  // PLAN_DONE comes with the release of the lock, the other flags from registered events
  ch.irq_status = ((ch.irq_status & ~w1c) | set) & chain_irq_mask();
}

ApbRsp RegModel::step(bool started, bool strobe_err, const ChainStatus *status, const ApbReq &apb,
                      uint32_t block_irq) {
  for (int c = 0; c < sizes_.chains; c++) chains_[c].seen = status[c];
  started_ = started;
  block_irq_ = block_irq;

  // access in its apply clock
  ApbRsp rsp;
  Target target;
  bool write_accepted = false;
  uint32_t byte_mask = 0;
  if (apb.valid) {
    target = decode(apb.addr);
    const bool misaligned = (apb.addr & 3u) != 0;
    if (misaligned) target.kind = Kind::NONE;
    if (apb.write) {
      byte_mask = byte_mask_of(apb.strb);
      rsp.slverr = refused(target, apb.wdata, byte_mask);
      write_accepted = !rsp.slverr;
    } else if (target.kind == Kind::NONE) {
      rsp.slverr = true;
    } else {
      rsp.rdata = read(target, &rsp.rmask);
    }
  }
  pending_w1c_ = write_accepted ? (apb.wdata & byte_mask & write_mask(target)) : 0u;

  const bool irq_next = irq_level();

  // plan state from the units, seen without delay
  bool release[NUM_CHAINS_MAX] = {};
  for (int c = 0; c < sizes_.chains; c++) {
    Chain &ch = chains_[c];
    const ChainStatus &st = status[c];
    if (ch.plan == PlanState::ARMED && st.plan_taken) {
      ch.plan = PlanState::INFLIGHT;
    } else if (ch.plan == PlanState::INFLIGHT && (st.plan_done || ch.control.flush)) {
      ch.plan = PlanState::IDLE;
      release[c] = true;
    }
    ch.control.swap_req = false;
  }

  // the chain reset bit reaches o_chain_flush through one more register
  flush_r_ = chain_reset_;
  if (write_accepted) apply_write(target, apb.wdata, byte_mask);

  // events are registered once before they reach the counters, flags and drop log
  for (int c = 0; c < sizes_.chains; c++) {
    Chain &ch = chains_[c];
    apply_events(c, ch.events_r, release[c], target, write_accepted);
    ch.events_r = status[c];
  }
  if (strobe_err_r_) strobe_err_sticky_ = true;
  strobe_err_r_ = strobe_err;
  irq_r_ = irq_next;

  for (int c = 0; c < sizes_.chains; c++) update_control(c);
  return rsp;
}

AxiDecode RegModel::axi_decode(uint32_t addr, bool write, uint8_t strb, uint8_t size) const {
  AxiDecode d;
  addr &= 0xfffffu;
  if (size != 2) {
    d.resp = AXI_SLVERR;
    return d;
  }
  const uint32_t region = addr >> 16;

  if (region == 0) {
    d.chain = int(addr >> 14);
    const int branch = int((addr >> 10) & 0xfu);
    if (d.chain >= sizes_.chains || branch >= sizes_.branches) {
      d.resp = AXI_DECERR;
      return d;
    }
    d.bus = MemBus::LUT;
    d.addr = uint32_t(branch) << 8 | ((addr >> 2) & 0xffu);
  } else if (region == 2 || region == 3) {
    if (write && (strb & 0xfu) != 0xfu) {
      d.resp = AXI_SLVERR;
      return d;
    }
    d.bus = MemBus::CAPTURE;
    d.obs = region == 3;
    d.addr = (addr & 0xffffu) >> 2;
    d.forward = true;
    return d;
  } else if (region == 1 && (addr & 0xffffu) < 0x2000u) {
    d.chain = int((addr >> 11) & 3u);
    const int stage = int((addr >> 9) & 3u);
    if (d.chain >= sizes_.chains || stage >= sizes_.stages) {
      d.resp = AXI_DECERR;
      return d;
    }
    d.bus = MemBus::PULSE;
    d.addr = uint32_t(stage) << 7 | ((addr >> 2) & 0x7fu);
  } else {
    d.resp = AXI_DECERR;
    return d;
  }

  if (write && (strb & 0xfu) != 0xfu) {
    d.resp = AXI_SLVERR;
    d.bus = MemBus::NONE;
    return d;
  }
  d.forward = true;
  return d;
}

int RegModel::axi_burst_resp(uint32_t start, int beats, int size, int burst) {
  if (size != 2 || burst == 3 || (start & 3u) != 0) return AXI_SLVERR;
  if (burst == 2 && beats != 2 && beats != 4 && beats != 8 && beats != 16) return AXI_SLVERR;
  return AXI_OKAY;
}

std::vector<RegModel::RegInfo> RegModel::register_list() const {
  std::vector<RegInfo> list;
  auto add = [&](uint16_t addr, const char *name) {
    const Target t = decode(addr);
    if (t.kind == Kind::NONE) return;
    uint32_t rmask;
    list.push_back({addr, read(t, &rmask), write_mask(t), name});
  };
  add(CRB_ID, "ID");
  add(CRB_VERSION, "VERSION");
  add(CRB_CONFIG, "CONFIG");
  add(CRB_CTRL, "CTRL");
  add(CRB_OBS_CTRL, "OBS_CTRL");
  add(CRB_STATUS, "STATUS");
  add(CRB_IRQ_STATUS, "IRQ_STATUS");
  add(CRB_IRQ_ENABLE, "IRQ_ENABLE");
  char name[64];
  for (int c = 0; c < sizes_.chains; c++) {
    const uint16_t base = uint16_t(CRB_CHAIN_BASE(c));
    auto add_chain = [&](uint32_t off, const char *reg, int index) {
      if (index < 0)
        std::snprintf(name, sizeof name, "CH%d_%s", c, reg);
      else
        std::snprintf(name, sizeof name, "CH%d_%s%d", c, reg, index);
      add(uint16_t(base + off), name);
    };
    add_chain(CRB_CH_CTRL, "CTRL", -1);
    add_chain(CRB_CH_STATUS, "STATUS", -1);
    add_chain(CRB_CH_IRQ_STATUS, "IRQ_STATUS", -1);
    add_chain(CRB_CH_IRQ_ENABLE, "IRQ_ENABLE", -1);
    add_chain(CRB_CH_PLAN_ARM, "PLAN_ARM", -1);
    add_chain(CRB_CH_SWAP, "SWAP", -1);
    for (int k = 0; k < sizes_.carriers; k++) {
      add_chain(CRB_CH_CAR_CTRL(k), "CAR_CTRL", k);
      add_chain(CRB_CH_CAR_FREQ(k), "CAR_FREQ", k);
      add_chain(CRB_CH_CAR_PHASE(k), "CAR_PHASE", k);
    }
    for (int s = 0; s < sizes_.stages; s++) {
      add_chain(CRB_CH_CFR_THRESH(s), "CFR_THRESH", s);
      add_chain(CRB_CH_CFR_CTRL(s), "CFR_CTRL", s);
    }
    for (int b = 0; b < sizes_.branches; b++) add_chain(CRB_CH_DPD_TAP(b), "DPD_TAP", b);
    for (int b = 0; b < sizes_.branches; b++) add_chain(CRB_CH_DPD_TAP_ACTIVE(b), "DPD_TAP_ACTIVE", b);
    add_chain(CRB_CH_OC_DELAY, "OC_DELAY", -1);
    add_chain(CRB_CH_OC_GAIN, "OC_GAIN", -1);
    add_chain(CRB_CH_OC_IQ_I, "OC_IQ_I", -1);
    add_chain(CRB_CH_OC_IQ_Q, "OC_IQ_Q", -1);
    add_chain(CRB_CH_OC_DC, "OC_DC", -1);
    add_chain(CRB_CH_OC_RAMP, "OC_RAMP", -1);
    for (int k = 0; k < sizes_.carriers; k++) add_chain(CRB_CH_CNT_UNDERFLOW(k), "CNT_UNDERFLOW", k);
    add_chain(CRB_CH_CNT_COMB_SAT, "CNT_COMB_SAT", -1);
    add_chain(CRB_CH_CNT_DPD_SAT, "CNT_DPD_SAT", -1);
    add_chain(CRB_CH_CNT_OUT_SAT, "CNT_OUT_SAT", -1);
    add_chain(CRB_CH_CNT_DAC_DROP, "CNT_DAC_DROP", -1);
    for (int s = 0; s < sizes_.stages; s++) {
      add_chain(CRB_CH_CNT_CFR_SAT(s), "CNT_CFR_SAT", s);
      add_chain(CRB_CH_CNT_PEAK_DET(s), "CNT_PEAK_DET", s);
      add_chain(CRB_CH_CNT_PEAK_DROP(s), "CNT_PEAK_DROP", s);
      add_chain(CRB_CH_CNT_CFR_CLIP(s), "CNT_CFR_CLIP", s);
    }
    add_chain(CRB_CH_DROPLOG_STATUS, "DROPLOG_STATUS", -1);
  }
  return list;
}

}  // namespace crb
