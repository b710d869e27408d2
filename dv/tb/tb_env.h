#ifndef TB_ENV_H
#define TB_ENV_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <optional>
#include <random>
#include <set>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vcrb_dfe_top.h"
#include "crb_dfe_regs.h"
#include "crb_format.h"
#include "crb_model_rf.h"
#include "crb_model_top.h"

#ifndef TB_CHAINS
#define TB_CHAINS 4
#endif
#ifndef TB_CARRIERS
#define TB_CARRIERS 4
#endif
#ifndef TB_STAGES
#define TB_STAGES 3
#endif
#ifndef TB_GENERATORS
#define TB_GENERATORS 8
#endif
#ifndef TB_BRANCHES
#define TB_BRANCHES 12
#endif

namespace tb {

constexpr int CHAINS = TB_CHAINS;
constexpr int CARRIERS = TB_CARRIERS;
constexpr int STAGES = TB_STAGES;
constexpr int GENERATORS = TB_GENERATORS;
constexpr int BRANCHES = TB_BRANCHES;

// marker latency of the interface chapter: strobe to upconverter output, the CFR stages (the last one
// with its output clip), the band splitter, then the DPD actuator, output conditioner and DAC port
constexpr uint64_t STROBE_TO_CFR = 24;
constexpr uint64_t CLIP_LATENCY = 13;
constexpr uint64_t CFR_LATENCY = 76 * uint64_t(STAGES) + CLIP_LATENCY;
constexpr uint64_t STROBE_TO_DPD = STROBE_TO_CFR + CFR_LATENCY + 18;
constexpr uint64_t MARKER_LATENCY = STROBE_TO_DPD + 18 + 12 + 1;
constexpr uint64_t CFR_TO_DAC = MARKER_LATENCY - STROBE_TO_CFR - CFR_LATENCY;

// chain block and engine registers
constexpr uint16_t chain_reg(int c, uint32_t offset) { return uint16_t(CRB_CHAIN_BASE(c) + offset); }
constexpr uint16_t engine_reg(uint32_t offset) { return uint16_t(CRB_EXT_ADAPT_BASE + offset); }
constexpr uint16_t ENGINE_CTRL = engine_reg(CRB_ADAPT_CTRL);
constexpr uint16_t ENGINE_ENABLE = engine_reg(CRB_ADAPT_ENABLE);
constexpr uint16_t ENGINE_START = engine_reg(CRB_ADAPT_START);
constexpr uint16_t ENGINE_STATUS = engine_reg(CRB_ADAPT_STATUS);
constexpr uint16_t ENGINE_IRQ_STATUS = engine_reg(CRB_ADAPT_IRQ_STATUS);
constexpr uint16_t ENGINE_IRQ_ENABLE = engine_reg(CRB_ADAPT_IRQ_ENABLE);
constexpr uint16_t ENGINE_HOLDOFF = engine_reg(CRB_ADAPT_HOLDOFF);
constexpr uint16_t ENGINE_LEAD_IN = engine_reg(CRB_ADAPT_LEAD_IN);
constexpr uint16_t ENGINE_CLIP = engine_reg(CRB_ADAPT_CLIP);
constexpr uint16_t ENGINE_TX_POWER_MIN = engine_reg(CRB_ADAPT_TX_POWER_MIN);
constexpr uint16_t ENGINE_OBS_POWER_MIN = engine_reg(CRB_ADAPT_OBS_POWER_MIN);
constexpr uint16_t ENGINE_PEAK_MIN = engine_reg(CRB_ADAPT_PEAK_MIN);
constexpr uint16_t ENGINE_RHO = engine_reg(CRB_ADAPT_RHO);
constexpr uint16_t ENGINE_SAT_LIMIT = engine_reg(CRB_ADAPT_SAT_LIMIT);
constexpr uint16_t ENGINE_TIMEOUT = engine_reg(CRB_ADAPT_LEAD_IN_TIMEOUT);
constexpr uint16_t ENGINE_LAST_RESULT = engine_reg(CRB_ADAPT_LAST_RESULT);
constexpr uint16_t ENGINE_LAST_CAPTURE = engine_reg(CRB_ADAPT_LAST_CAPTURE);
constexpr uint16_t ENGINE_LAST_ALIGN = engine_reg(CRB_ADAPT_LAST_ALIGN);
constexpr uint16_t ENGINE_LAST_ILL = engine_reg(CRB_ADAPT_LAST_ILL);
constexpr uint16_t ENGINE_LAST_SAT = engine_reg(CRB_ADAPT_LAST_SAT);

class TestFailure : public std::runtime_error {
public:
  explicit TestFailure(const std::string &what) : std::runtime_error(what) {}
};

extern bool verbose;

// value of +name=value on the command line, empty when absent
std::string plusarg(const std::string &name);
void set_plusargs(int argc, char **argv);

using crb::format;

class Rng {
public:
  explicit Rng(uint64_t seed = 1) : engine_(seed) {}
  uint64_t next() { return engine_(); }
  int range(int lo, int hi) { return lo + int(next() % uint64_t(hi - lo + 1)); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(engine_) < p; }

private:
  std::mt19937_64 engine_;
};

// carrier port source
struct CarrierSource {
  enum class Pattern { ZERO, TONE, RANDOM, RAMP, FILE };
  Pattern pattern = Pattern::ZERO;
  double freq = 0.0;        // cycles per input sample
  double amplitude = 0.0;   // of full scale
  double phase = 0.0;
  double full_scale = 32767.0;
  double valid_prob = 1.0;  // chance to offer the next sample in a clock
  int pause_every = 0;      // clocks between pauses, 0 for none
  int pause_length = 0;
  std::shared_ptr<const std::vector<uint32_t>> file;  // replayed from file_offset, wrapping
  uint64_t file_offset = 0;

  bool tvalid = false;
  uint32_t tdata = 0;
  uint64_t sent = 0;
  int pause_left = 0;
  bool pause_due = false;

  uint32_t sample(uint64_t n, Rng &rng) const;
};

// DAC port sink
struct DacSink {
  enum class Ready { ALWAYS, DROPS, STRETCH };
  Ready mode = Ready::ALWAYS;
  double drop_prob = 0.0;   // single clocks low
  int stretch_every = 0;
  int stretch_length = 0;

  bool tready = true;
  uint64_t accepted = 0;
  uint64_t low_clocks = 0;
  bool held = false;
  uint64_t held_tdata = 0;
};

// symbol strobe and downlink enable
struct TimingGen {
  bool strobe_on = false;
  uint64_t first = 30;      // clocks after reset release
  uint64_t period = 3000;   // a multiple of 3 keeps the strobe on the slot grid
  std::set<uint64_t> extra; // single strobes, clocks after reset release
  bool dl_always = true;
  uint64_t dl_period = 0;
  uint64_t dl_high = 0;
  uint64_t dl_offset = 0;

  bool strobe(uint64_t t) const;
  bool dl(uint64_t t) const;
};

struct ApbOp {
  bool write = false;
  uint16_t addr = 0;
  uint32_t wdata = 0;
  uint8_t strb = 0xf;
  bool check = true;

  bool done = false;
  bool aborted = false;
  uint32_t rdata = 0;
  bool slverr = false;
  crb::ApbRsp expected;
  uint64_t apply_clock = 0;
};

struct AxiBurst {
  bool write = false;
  uint8_t id = 0;
  uint32_t addr = 0;
  int beats = 1;
  int size = 2;
  int burst = 1;  // 0 FIXED, 1 INCR, 2 WRAP
  std::vector<uint32_t> data;
  std::vector<uint8_t> strb;
  bool check = true;

  // results
  bool done = false;
  bool aborted = false;
  int bresp = -1;
  std::vector<int> resp;
  std::vector<uint32_t> rdata;
  std::vector<int> expected;
  int beats_sent = 0;
  bool aw_done = false;
  uint64_t ar_clock = 0;
  std::vector<int> predicted;
  std::vector<uint32_t> predicted_data;
  std::vector<bool> predicted_known;

  uint32_t beat_addr(int beat) const;
};

class Env {
public:
  Env(const std::string &test, uint64_t seed, uint64_t max_cycles);
  ~Env();

  crb::Sizes sizes() const;
  Rng &rng() { return rng_; }
  crb::DfeModel &model() { return *model_; }
  Vcrb_dfe_top &top() { return *top_; }
  uint64_t cycle() const { return cycle_; }
  uint64_t since_reset() const { return cycle_ - reset_end_; }

  // clocking
  void tick();
  void run(uint64_t clocks);
  void wait_until(const std::function<bool()> &done, uint64_t timeout, const std::string &what);
  void reset(int clocks = 8);
  void set_reset(bool asserted) { rst_asserted_ = asserted; }

  // register port
  void apb_queue(const std::shared_ptr<ApbOp> &op);
  std::shared_ptr<ApbOp> apb_queue(bool write, uint16_t addr, uint32_t data = 0, uint8_t strb = 0xf);
  bool apb_write(uint16_t addr, uint32_t data, uint8_t strb = 0xf);
  uint32_t apb_read(uint16_t addr, bool *slverr = nullptr);
  void apb_write_ok(uint16_t addr, uint32_t data);
  bool apb_idle() const { return apb_queue_.empty() && !apb_active_; }
  const std::shared_ptr<ApbOp> &apb_current() const { return apb_active_; }
  int apb_gap_max = 0;
  bool apb_hold_in_reset = false;  // keep psel and penable through a full reset and finish the transfer after it

  // memory port
  void axi_queue(const std::shared_ptr<AxiBurst> &burst);
  std::shared_ptr<AxiBurst> axi_write(uint32_t addr, const std::vector<uint32_t> &data, int burst = 1,
                                      uint8_t id = 0, uint8_t strb = 0xf);
  std::shared_ptr<AxiBurst> axi_read(uint32_t addr, int beats, int burst = 1, uint8_t id = 0);
  void axi_wait(const std::shared_ptr<AxiBurst> &burst);
  bool axi_idle() const;
  double axi_valid_prob = 1.0;
  double axi_ready_prob = 1.0;

  // streams and timing
  CarrierSource source[TB_CHAINS][TB_CARRIERS];
  DacSink sink[TB_CHAINS];
  TimingGen timing;
  uint64_t dac_beats[TB_CHAINS] = {};
  uint64_t clocks_out_of_reset = 0;
  uint64_t beat_clocks = 0;  // clocks in which every DAC port must offer a beat

  // observation receiver: PA of every chain, loop, RF switch and ADC; the port stays idle
  // unless obs_on is set
  bool obs_on = false;
  crb::ObsFrontEnd obs{TB_CHAINS};
  uint64_t obs_gap_from = 0;  // observation tvalid low from this clock after reset
  uint64_t obs_gap_to = 0;    // up to, not including, this one
  std::vector<std::function<void()>> monitors;  // called once per clock after the comparison

  // comparison
  bool compare_dac = true;
  uint64_t compared_beats = 0;
  uint64_t compared_nonzero = 0;

  // checks left at the end of a test
  void finish();

  void fail(const std::string &what) const;
  void check(bool condition, const std::string &what) const {
    if (!condition) fail(what);
  }

private:
  void drive_inputs();
  void check_reset_ports();
  void apb_drive();
  void apb_sample(const crb::DfeOutputs &out);
  crb::ApbReq apb_apply_request();
  void axi_drive();
  void axi_sample_before_model();
  void axi_sample_after();
  int axi_precheck(const AxiBurst &b, int beat);
  int axi_unit(const AxiBurst &b, int beat, uint32_t *rdata);
  void compare(const crb::DfeOutputs &out);
  void abort_transfers();

  std::string test_;
  uint64_t seed_;
  uint64_t max_cycles_;
  Rng rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vcrb_dfe_top> top_;
  std::unique_ptr<crb::DfeModel> model_;
  uint64_t cycle_ = 0;
  uint64_t reset_end_ = 0;
  bool rst_asserted_ = true;
  bool in_reset_ = true;
  int reset_clocks_ = 0;

  // APB manager
  std::deque<std::shared_ptr<ApbOp>> apb_queue_;
  std::shared_ptr<ApbOp> apb_active_;
  int apb_phase_ = 0;  // 0 idle, 1 setup, 2.. access clocks
  int apb_gap_ = 0;
  uint8_t apb_prot_ = 0;
  std::deque<std::shared_ptr<ApbOp>> apb_response_due_;

  // AXI manager
  std::deque<std::shared_ptr<AxiBurst>> aw_queue_;
  std::deque<std::shared_ptr<AxiBurst>> w_queue_;
  std::deque<std::shared_ptr<AxiBurst>> b_queue_;
  std::deque<std::shared_ptr<AxiBurst>> ar_queue_;
  std::deque<std::shared_ptr<AxiBurst>> r_queue_;
  bool awvalid_ = false, wvalid_ = false, arvalid_ = false;
  uint64_t aw_since_ = 0, ar_since_ = 0;
  bool bready_ = true, rready_ = true;
  bool w_fire_ = false, r_fire_ = false;
  std::vector<std::pair<std::shared_ptr<AxiBurst>, int>> deferred_writes_;
  int r_beat_ = 0;
  bool prev_bvalid_stall_ = false, prev_rvalid_stall_ = false;
  uint64_t b_handshake_ = ~uint64_t(0) - 4;
  uint32_t prev_bword_ = 0;
  uint64_t prev_rword_ = 0;

  // DAC stability
  bool dac_stall_[TB_CHAINS] = {};
  uint64_t dac_prev_[TB_CHAINS] = {};
};

// steps shared by tests
uint32_t register_value(Env &env, uint16_t addr);
bool chain_status_has(Env &env, int c, uint32_t bits);
void require_signal(Env &env, uint64_t minimum);
void hold_downlink_low(Env &env);
// one downlink fall per ramp code, the code written before its fall for that fall and the next rise;
// returns the code of every edge
std::map<uint64_t, int> ramp_code_edges(Env &env, const std::vector<int> &codes, uint64_t dl_period);
void axi_write_ok(Env &env, uint32_t addr, const std::vector<uint32_t> &data, uint8_t id = 0);
std::vector<uint32_t> sinc_pulse_taps(double scale);
void write_pulses(Env &env, int c, double scale);
void swap_luts(Env &env, int c);
void identity_luts(Env &env, uint64_t swap_timeout, uint32_t swap_wait = CRB_CH_STATUS_SWAP_PENDING);

// symbol period, swap wait and engine settings of the adaptation traffic; an empty setting keeps its
// reset value
struct TrafficSetup {
  uint64_t symbol = 1200;
  uint32_t swap_wait = CRB_CH_STATUS_SWAP_PENDING;  // chain status bits that must clear after each swap round
  uint32_t holdoff = 1600;
  std::optional<uint32_t> lead_in;
  std::optional<uint32_t> sat_limit;
  uint32_t irq_enable = 0;  // engine interrupts routed to o_irq
};
void adaptation_traffic(Env &env, double amplitude, uint64_t swap_timeout, const TrafficSetup &setup = {});
void load_luts(Env &env, int c, const std::vector<std::vector<uint32_t>> &tables, const std::vector<uint32_t> &taps);

// statistics window results
struct StatsResults {
  uint32_t samples = 0;
  uint64_t power = 0;
  uint32_t peak = 0;
  std::array<uint32_t, crb::stats_reg::THRESHOLDS> ccdf{};
  bool operator==(const StatsResults &o) const {
    return samples == o.samples && power == o.power && peak == o.peak && ccdf == o.ccdf;
  }
};
StatsResults read_stats_results(Env &env);

// tests
using TestFunction = std::function<void(Env &)>;
struct TestCase {
  std::string name;
  TestFunction body;
  uint64_t max_cycles;
};
std::vector<TestCase> &test_registry();
struct TestRegistrar {
  TestRegistrar(const std::string &name, uint64_t max_cycles, TestFunction body) {
    test_registry().push_back({name, std::move(body), max_cycles});
  }
};

}  // namespace tb

#endif
