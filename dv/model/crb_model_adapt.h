#ifndef CRB_MODEL_ADAPT_H
#define CRB_MODEL_ADAPT_H

#include <array>
#include <cstdint>
#include <string>
#include <utility>
#include <vector>

#include "crb_model_accum.h"
#include "crb_model_regs.h"
#include "crb_model_solver.h"
#include "crb_model_stream.h"

namespace crb {

constexpr int CAP_WORDS = 8192;
constexpr int CAP_SAMPLES = 16384;
constexpr int ALIGN_DURATION = 21118;
constexpr int ALIGN_ANSWER_LATENCY = 18;
constexpr int REJECT_REASONS = 10;

// figures of one capture window, crb_cap_meas_t
struct CaptureFigures {
  bool uplink = false;
  bool gap = false;
  bool switch_moved = false;
  bool gate_closed = false;
  int clip_count = 0;
  uint32_t tx_power = 0;
  uint32_t obs_power = 0;
  uint32_t obs_peak = 0;
};

// estimates of the alignment engine, crb_align_res_t
struct AlignResult {
  int lag = 0;
  int frac = 0;
  int gain_i = 0;
  int gain_q = 0;
  bool gain_sat = false;
  bool quality_low = false;
  bool lag_edge = false;
  int v_peak = 0;
};

// the arithmetic of the alignment engine over two capture buffers of 16,384 samples
AlignResult align_estimate(const std::vector<Iq> &tx, const std::vector<Iq> &obs, int rho);
std::vector<FitPair> align_pairs(const std::vector<Iq> &tx, const std::vector<Iq> &obs, const AlignResult &res);

// the LUT synthesizer: word of entry i of every branch, and the saturated word count
struct SynthTables {
  std::array<std::array<uint32_t, 256>, NUM_BRANCHES_MAX> word{};
  int saturated = 0;
};
SynthTables synthesize(const FitConfig &cfg, const std::array<SComplex, BASIS_MAX> &coef, const BlockExps &exps,
                       int v_peak, int num_branches);

// engine outputs during one clock
struct EngineOutputs {
  bool lut_own[NUM_CHAINS_MAX] = {};
  bool swap_req[NUM_CHAINS_MAX] = {};
  bool swap_withdraw[NUM_CHAINS_MAX] = {};
  DpdTap lut_tap[NUM_CHAINS_MAX][NUM_BRANCHES_MAX];
  bool lut_wr_valid = false;
  int lut_wr_chain = 0;
  int lut_wr_entry = 0;
  uint32_t lut_wr_data[NUM_BRANCHES_MAX] = {};
  bool obs_tready = false;
  int obs_chain_sel = 0;
  bool irq = false;
};

// engine inputs during one clock
struct EngineInputs {
  Beat dpd_out[NUM_CHAINS_MAX];
  bool gate_open[NUM_CHAINS_MAX] = {};
  bool chain_flush[NUM_CHAINS_MAX] = {};
  bool swap_pending[NUM_CHAINS_MAX] = {};
  bool swap_done[NUM_CHAINS_MAX] = {};
  bool obs_tvalid = false;
  uint64_t obs_tdata = 0;
  int sw_obs_chain_sel = 0;
};

enum class SeqState : int {
  IDLE = 0, SETTLE = 1, LEAD_IN = 2, CAPTURE = 3, ALIGN = 4, ACCUM = 5, SOLVE = 6, SYNTH_WAIT = 7,
  SYNTH = 8, SWAP = 9, HOLD = 10, CHECK = 11, END = 12, DRAIN = 13
};

class AdaptEngineModel {
public:
  explicit AdaptEngineModel(const Sizes &sizes);

  // full reset
  void reset();

  // Outputs of the current clock, from the state alone. sw_obs_chain_sel is CRB_OBS_CTRL
  // in this clock and swap_done_now the actuators' o_swap_done of this clock.
  EngineOutputs outputs(int sw_obs_chain_sel, const bool *swap_done_now) const;

  // Register access of block 0 or 1 in its apply clock, answered with the state of the
  // clock. A write takes effect at the end of the clock, in step().
  ApbRsp reg_access(int block, const ApbReq &req);

  // capture region beat reaching the capture unit in the current clock
  MemRsp cap_access(bool obs, int sample, bool write) const;

  void step(const EngineInputs &in);

  bool irq() const { return (irq_status_ & irq_enable_) != 0; }

  // every mapped register of blocks 0x8000 and 0x9000 with its name
  std::vector<std::pair<uint16_t, std::string>> register_list() const;
  SeqState state() const { return state_; }
  int chain() const { return chain_; }
  bool buffers_owned() const;
  bool drives_switch() const;

  // figures for tests
  const CaptureFigures &last_capture() const { return capture_fig_; }
  const AlignResult &last_align() const { return align_res_; }
  uint64_t iterations_done() const { return iterations_done_; }
  uint64_t iterations_ended() const { return iterations_ended_; }
  const std::vector<Iq> &tx_buffer() const { return tx_buf_; }
  const std::vector<Iq> &obs_buffer() const { return obs_buf_; }
  // capture buffer words start unknown, as the RAM does, until a capture writes them
  bool sample_known(bool obs, int sample) const { return (obs ? obs_known_ : tx_known_)[size_t((sample & (CAP_SAMPLES - 1)) >> 1)]; }

private:
  enum class CheckKind { NONE, CAPTURE, ALIGN, ACCUM, SOLVE, SYNTH };

  struct Regs {
    uint32_t ctrl = 0;
    uint32_t enable = 0;
    uint32_t holdoff = 0x200;
    uint32_t lead_in = 0x100;
    uint32_t obs_delay = 0;
    uint32_t clip = 0x7fff;
    uint32_t tx_power_min = 1;
    uint32_t obs_power_min = 1;
    uint32_t peak_min = 0x4000;
    uint32_t rho = 0xe666;
    uint32_t sat_limit = 0;
    uint32_t lead_in_timeout = 0x400000;
    uint32_t solver[5] = {0x39000000u, 0x33800000u, 0x37800000u, 0x37800000u, 0x35800000u};
    uint32_t basis[BASIS_MAX] = {};
    uint32_t tap[NUM_BRANCHES_MAX] = {};
  };

  int mode() const { return int(regs_.ctrl & 3u); }
  bool check_off() const { return regs_.ctrl & 0x10u; }
  bool obs_override() const { return regs_.ctrl & 0x20u; }
  bool reset_bit() const { return regs_.ctrl & 0x100u; }
  bool held(int c) const { return ((regs_.enable >> c) & 1u) && !reset_bit(); }
  bool eligible(int c, const EngineInputs &in) const { return held(c) && own_[c] && !in.chain_flush[c]; }
  uint32_t status_word() const;
  FitConfig fit_config() const;
  bool unit_busy() const;
  void go_end(bool swapped, int reason);
  void write_capture_figures();
  void write_check_figures(CheckKind kind);
  void start_iteration(int c, bool capture_only);
  void write_register(int block, uint16_t offset, uint32_t data, uint32_t byte_mask);
  void capture_clock(const EngineInputs &in, int select);
  void finish_capture();

  Sizes sizes_;
  Regs regs_;
  bool reset_r_ = false;  // units held in reset in this clock

  // pending register write of this clock
  bool write_pending_ = false;
  int write_block_ = 0;
  uint16_t write_offset_ = 0;
  uint32_t write_data_ = 0;
  uint32_t write_mask_ = 0;
  bool start_pulse_ = false;  // START reached the sequencer
  int start_chain_ = 0;
  bool release_pulse_ = false;

  // sequencer
  SeqState state_ = SeqState::IDLE;
  CheckKind check_ = CheckKind::NONE;
  int chain_ = 0;
  int last_chain_ = 0;
  bool capture_only_ = false;
  int64_t clock_ = 0;
  int64_t timer_ = 0;       // clock of the pending done pulse of the running unit
  int64_t lead_count_ = 0;  // consecutive dl-high clocks in LEAD_IN
  int64_t lead_start_ = 0;
  uint32_t holdoff_ = 0;
  uint32_t lead_in_ = 0;
  uint32_t lead_timeout_ = 0;
  int64_t capture_start_ = 0;  // capture start pulse clock
  int switch_chain_ = 0;
  bool obs_ready_ = false;
  int64_t unit_start_ = 0;
  int64_t unit_done_ = -1;
  int64_t unit_busy_until_ = -1;
  bool synth_stop_ = false;

  // ownership and swap requests
  bool own_[NUM_CHAINS_MAX] = {};
  bool releasing_[NUM_CHAINS_MAX] = {};
  bool outstanding_[NUM_CHAINS_MAX] = {};
  bool withdraw_next_[NUM_CHAINS_MAX] = {};
  bool own_next_[NUM_CHAINS_MAX] = {};
  bool flush_r_[NUM_CHAINS_MAX] = {};
  bool swap_req_next_[NUM_CHAINS_MAX] = {};
  DpdTap lut_tap_[NUM_CHAINS_MAX][NUM_BRANCHES_MAX];

  // capture unit
  bool cap_busy_ = false;
  int64_t cap_s_ = 0;
  int64_t cap_t0_ = 0;
  int cap_delay_ = 0;
  int cap_chain_ = 0;
  int cap_clip_level_ = 0;
  int prev_select_ = 0;
  std::vector<Iq> tx_buf_;
  std::vector<Iq> obs_buf_;
  std::vector<bool> tx_known_ = std::vector<bool>(CAP_WORDS, false);
  std::vector<bool> obs_known_ = std::vector<bool>(CAP_WORDS, false);
  CaptureFigures cap_meas_;

  // iteration results
  FitConfig fit_;
  AlignResult align_new_;
  AccumResult accum_;
  SolverResult solver_;
  int64_t solver_start_ = -1;
  int64_t solver_done_ = -1;
  std::array<SComplex, BASIS_MAX> store_{};
  IllFlag ill_;
  bool all_zero_ = false;
  SynthTables tables_;
  int64_t synth_start_ = 0;

  // registers that software reads
  uint32_t irq_status_ = 0;
  uint32_t irq_enable_ = 0;
  uint32_t cnt_done_[NUM_CHAINS_MAX] = {};
  uint32_t cnt_reject_[NUM_CHAINS_MAX][REJECT_REASONS] = {};
  uint32_t last_result_ = 0;
  uint32_t last_capture_ = 0;
  CaptureFigures capture_fig_;
  AlignResult align_res_;
  uint32_t last_ill_ = 0;
  uint32_t last_sat_ = 0;
  uint32_t last_clocks_ = 0;
  bool end_swapped_ = false;
  bool end_rejected_ = false;
  int end_reason_ = 0;
  bool end_captured_ = false;
  uint64_t iterations_done_ = 0;
  uint64_t iterations_ended_ = 0;
};

}  // namespace crb

#endif
