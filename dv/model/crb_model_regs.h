#ifndef CRB_MODEL_REGS_H
#define CRB_MODEL_REGS_H

#include <cstdint>
#include <string>
#include <vector>

#include "crb_model_stream.h"

namespace crb {

constexpr int DROP_LOG_DEPTH = 16;

// branch word of CRB_CH_DPD_TAP, its active copy and CRB_ADAPT_TAP
constexpr uint32_t TAP_MEM_SHIFT = 0;
constexpr uint32_t TAP_LAG_SHIFT = 4;
constexpr uint32_t TAP_SOURCE_SHIFT = 8;
constexpr uint32_t TAP_INDEX_SHIFT = 12;
constexpr uint32_t TAP_WRITE_MASK = 0x3u << TAP_MEM_SHIFT | 0x7u << TAP_LAG_SHIFT | 0x3u << TAP_SOURCE_SHIFT |
                                    0x3u << TAP_INDEX_SHIFT;

DpdTap decode_tap(uint32_t word);
uint32_t encode_tap(const DpdTap &tap);
// a LAG of 3, -3 or -4 and a SOURCE of 3 are refused
bool tap_refused(uint32_t word);

struct Sizes {
  int chains = NUM_CHAINS_MAX;
  int carriers = NUM_CARRIERS_MAX;
  int stages = NUM_STAGES_MAX;
  int generators = NUM_GENERATORS_MAX;
  int branches = NUM_BRANCHES_MAX;
};

// crb_regs outputs to one chain
struct ChainControl {
  bool flush = false;
  CarrierConfig car[NUM_CARRIERS_MAX];
  uint16_t cfr_thresh[NUM_STAGES_MAX] = {};
  CfrConfig cfr[NUM_STAGES_MAX];
  bool plan_armed = false;
  bool plan_inflight = false;
  bool plan_lock = false;
  bool dpd_bypass = false;
  DpdTap dpd_tap[NUM_BRANCHES_MAX];
  bool swap_req = false;
  OcConfig oc;

  // from the adaptation engine, filled in by DfeModel
  bool lut_own = false;
  bool engine_swap_req = false;
  bool swap_withdraw = false;
  DpdTap engine_tap[NUM_BRANCHES_MAX];
  bool lut_wr_valid = false;
  int lut_wr_entry = 0;
  uint32_t lut_wr_data[NUM_BRANCHES_MAX] = {};

  // from the protection unit, filled in by DfeModel
  bool prot_trip = false;
  bool prot_bypass = false;
};

// unit outputs of one chain that crb_regs receives
struct ChainStatus {
  bool underflow[NUM_CARRIERS_MAX] = {};
  int comb_sat = 0;
  int cfr_sat[NUM_STAGES_MAX] = {};
  int cfr_clip[NUM_STAGES_MAX] = {};
  int peak_det[NUM_STAGES_MAX] = {};
  int peak_drop[NUM_STAGES_MAX] = {};
  bool drop_valid[NUM_STAGES_MAX] = {};
  DropRecord drop[NUM_STAGES_MAX];
  int dpd_sat = 0;
  int out_sat = 0;
  int dac_drop = 0;
  bool plan_taken = false;
  bool plan_done = false;
  bool swap_pending = false;
  bool swap_done = false;
  bool lut_bank = false;
  bool pulse_bank = false;
  bool pulse_draining = false;
  bool running = false;
  bool lut_own = false;
  DpdTap tap_active[NUM_BRANCHES_MAX];
  int duc_sat_gain[NUM_CARRIERS_MAX] = {};
  int duc_sat_halfband[NUM_CARRIERS_MAX] = {};
  int duc_sat_interp[NUM_CARRIERS_MAX] = {};
};

struct ApbReq {
  bool valid = false;
  bool write = false;
  uint16_t addr = 0;
  uint32_t wdata = 0;
  uint8_t strb = 0xf;
};

// rmask holds the read data bits whose value the model defines
struct ApbRsp {
  uint32_t rdata = 0;
  uint32_t rmask = 0xffffffffu;
  bool slverr = false;
};

enum AxiResp : int { AXI_OKAY = 0, AXI_EXOKAY = 1, AXI_SLVERR = 2, AXI_DECERR = 3 };

enum class MemBus { NONE, LUT, PULSE, CAPTURE };

// where crb_axi_mem sends one beat, or the answer it gives itself
struct AxiDecode {
  int resp = AXI_OKAY;
  bool forward = false;
  int chain = 0;
  MemBus bus = MemBus::NONE;
  bool obs = false;
  uint32_t addr = 0;
};

enum class PlanState { IDLE, ARMED, INFLIGHT };

class RegModel {
public:
  explicit RegModel(const Sizes &sizes);

  void reset();

  // outputs during the current clock
  const ChainControl &control(int chain) const { return chains_[chain].control; }
  uint8_t obs_chain_sel() const { return obs_chain_sel_; }
  bool irq() const { return irq_r_; }

  AxiDecode axi_decode(uint32_t addr, bool write, uint8_t strb, uint8_t size) const;

  // SLVERR for every beat of a burst that crb_axi_mem does not serve, else OKAY
  static int axi_burst_resp(uint32_t start, int beats, int size, int burst);

  // One clock. status holds the unit outputs during the clock and apb the access whose
  // apply clock (second access clock) it is. The response is decided with the state and
  // the inputs of this clock and appears on the port two clocks later. The state then
  // moves to the next clock.
  // block_irq holds the interrupt outputs of the external blocks in this clock, bit k for block k
  ApbRsp step(bool started, bool strobe_err, const ChainStatus *status, const ApbReq &apb, uint32_t block_irq = 0);

  // register value as software would read it, without side effects
  bool peek(uint16_t addr, uint32_t *value) const;
  PlanState plan_state(int chain) const { return chains_[chain].plan; }
  const Sizes &sizes() const { return sizes_; }

  // every mapped register with its current value and writable bits
  struct RegInfo {
    uint16_t addr;
    uint32_t value;
    uint32_t write_mask;
    std::string name;
  };
  std::vector<RegInfo> register_list() const;

private:
  static constexpr int CONFIG_WORDS = 0x180 / 4;

  enum class Kind {
    ID, VERSION, CONFIG, CTRL, OBS_CTRL, STATUS, IRQ_STATUS, IRQ_ENABLE,
    CH_CTRL, CH_STATUS, CH_IRQ_STATUS, CH_IRQ_ENABLE, CH_PLAN_ARM, CH_SWAP,
    CAR_CTRL, CAR_FREQ, CAR_PHASE, CFR_THRESH, CFR_CTRL, DPD_TAP, DPD_TAP_ACTIVE,
    OC_DELAY, OC_GAIN, OC_IQ_I, OC_IQ_Q, OC_DC, OC_RAMP,
    CNT_UNDERFLOW, CNT_COMB_SAT, CNT_DPD_SAT, CNT_OUT_SAT, CNT_DAC_DROP,
    CNT_CFR_SAT, CNT_PEAK_DET, CNT_PEAK_DROP, CNT_CFR_CLIP,
    DROPLOG_STATUS, DROPLOG_INDEX, DROPLOG_INFO,
    NONE
  };

  struct Target {
    Kind kind = Kind::NONE;
    int chain = 0;
    int index = 0;
    uint16_t offset = 0;
  };

  struct Chain {
    ChainControl control;
    uint32_t config[CONFIG_WORDS] = {};
    PlanState plan = PlanState::IDLE;
    uint32_t irq_status = 0;
    uint32_t irq_enable = 0;
    uint32_t cnt_underflow[NUM_CARRIERS_MAX] = {};
    uint32_t cnt_comb_sat = 0;
    uint32_t cnt_dpd_sat = 0;
    uint32_t cnt_out_sat = 0;
    uint32_t cnt_dac_drop = 0;
    uint32_t cnt_cfr_sat[NUM_STAGES_MAX] = {};
    uint32_t cnt_peak_det[NUM_STAGES_MAX] = {};
    uint32_t cnt_peak_drop[NUM_STAGES_MAX] = {};
    uint32_t cnt_cfr_clip[NUM_STAGES_MAX] = {};
    DropRecord drop_log[DROP_LOG_DEPTH];
    int drop_count = 0;
    bool drop_overflow = false;
    ChainStatus seen;
    ChainStatus events_r;
  };

  static bool global(Kind kind) { return kind <= Kind::IRQ_ENABLE; }
  Target decode(uint16_t addr) const;
  void update_control(int chain);
  uint32_t read(const Target &t, uint32_t *rmask) const;
  bool refused(const Target &t, uint32_t data, uint32_t byte_mask) const;
  bool out_of_range(const Target &t, uint32_t merged) const;
  void apply_events(int chain, const ChainStatus &events, bool release, const Target &written,
                    bool write_accepted);
  bool irq_level() const;
  uint32_t write_mask(const Target &t) const;
  uint32_t reset_value(const Target &t) const;
  void apply_write(const Target &t, uint32_t data, uint32_t byte_mask);
  uint32_t chain_irq_summary(int chain) const;
  uint32_t chain_irq_mask() const;

  Sizes sizes_;
  std::vector<Chain> chains_;
  uint32_t chain_reset_ = 0;
  uint32_t flush_r_ = 0;
  uint8_t obs_chain_sel_ = 0;
  uint32_t irq_enable_ = 0;
  bool strobe_err_sticky_ = false;
  bool started_ = false;
  bool strobe_err_r_ = false;
  bool irq_r_ = false;
  uint32_t pending_w1c_ = 0;
  uint32_t block_irq_ = 0;
};

}  // namespace crb

#endif
