#include <algorithm>
#include <cmath>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "crb_dfe_regs.h"
#include "tb_env.h"

namespace tb {

namespace {

unsigned long long ull(uint64_t value) { return (unsigned long long)value; }

constexpr uint64_t FIRST_STROBE = 10;
constexpr uint64_t STROBE_PERIOD = 180;
constexpr uint64_t RUN_CLOCKS = 12000;
constexpr uint64_t LOG_READ_PERIOD = 2000;
constexpr int LAST_THRESHOLD = 8500;
constexpr int THRESHOLD_STEP = 500;
constexpr int CFR_WINDOW = 16;
constexpr int DROP_REACH = 64;
constexpr uint32_t CARRIER_FREQ = 0x18000000u;
constexpr double INPUT_SPAN = 5200.0;

// the output conditioner delays by its integer delay plus one sample, one sample at reset
constexpr uint64_t CONDITIONER_SAMPLES = 1;

// 9500, 9000 and 8500 on three stages
uint16_t threshold(int s) { return uint16_t(LAST_THRESHOLD + THRESHOLD_STEP * (STAGES - 1 - s)); }

// real Hamming-windowed sinc with zeros 3 taps apart
std::vector<uint32_t> pulse_taps() {
  std::vector<uint32_t> taps(128);
  for (int k = 0; k < 128; k++) {
    const double x = (k - 64) / 3.0;
    const double sinc = x == 0.0 ? 1.0 : std::sin(M_PI * x) / (M_PI * x);
    const double window = 0.54 + 0.46 * std::cos(M_PI * (k - 64) / 64.0);
    taps[size_t(k)] = uint16_t(int(std::lround(32767.0 * sinc * window)));
  }
  return taps;
}

std::shared_ptr<ApbOp> transfer(Env &env, bool write, uint16_t addr, uint32_t data = 0) {
  auto op = env.apb_queue(write, addr, data);
  env.wait_until([&] { return op->done; }, 1000, format("APB %s %04x", write ? "write" : "read", addr));
  env.check(!op->aborted, format("APB transfer %04x aborted", addr));
  return op;
}

int16_t lane_i(uint64_t word, int lane) { return int16_t(uint16_t(word >> (32 * lane))); }
int16_t lane_q(uint64_t word, int lane) { return int16_t(uint16_t(word >> (32 * lane + 16))); }

int64_t power(int i, int q) { return int64_t(i) * i + int64_t(q) * q; }

struct Drop {
  uint64_t clock = 0;
  int stage = 0;
  uint32_t index = 0;
  uint16_t magnitude = 0;
  bool logged = false;
};

struct Excess {
  uint64_t clock = 0;
  int64_t index = 0;
  int i = 0;
  int q = 0;
};

struct ChainRecord {
  // last stage output and the sample index of its sample[0], by clock after reset
  std::vector<crb::Beat> last_out;
  std::vector<int64_t> first_index;
  int64_t valid_samples = 0;
  std::vector<uint64_t> markers;

  uint64_t judge_from = ~uint64_t(0);
  uint64_t first_sample = 0;
  uint64_t judged = 0;
  uint64_t invalid = 0;
  int64_t peak_power = 0;
  uint64_t earlier_over[TB_STAGES] = {};
  std::vector<Excess> excess;

  std::vector<Drop> drops;
  uint64_t log_from = 0;
  uint64_t log_checked = 0;
  uint32_t clipped = 0;
  uint32_t clipped_model = 0;
  bool clip_refused = false;
  uint32_t clipped_earlier[TB_STAGES] = {};
};

// Every DAC sample from the first sample of the plan at the port to clock RUN_CLOCKS is judged against
// the last stage's threshold. With the predistorter bypassed and the conditioner at its reset settings,
// DAC sample 2t + lane carries last stage output sample 2(t - CFR_TO_DAC) + lane - CONDITIONER_SAMPLES.
class ClipJudge {
public:
  explicit ClipJudge(Env &env) : env_(env), chains_(size_t(CHAINS)) {
    env.monitors.push_back([this] { clock(); });
  }
  ~ClipJudge() { env_.monitors.clear(); }

  ChainRecord &chain(int c) { return chains_[size_t(c)]; }

  void clock() {
    const uint64_t t = env_.since_reset();
    const int last = STAGES - 1;
    for (int c = 0; c < CHAINS; c++) {
      ChainRecord &r = chain(c);
      const crb::ChainPorts &ports = env_.model().chain(c).ports();
      const crb::ChainStatus &status = env_.model().chain(c).status();
      const crb::Beat &out = ports.cfr_out[last];
      if (r.last_out.size() != t) env_.fail("clip judge: a clock was not recorded");
      r.last_out.push_back(out);
      r.first_index.push_back(out.valid ? r.valid_samples : -1);
      if (out.valid) r.valid_samples += 2;
      if (out.valid && out.sym && out.flip) r.markers.push_back(t);

      for (int s = 0; s < STAGES; s++)
        if (status.drop_valid[s])
          r.drops.push_back({env_.cycle(), s, status.drop[s].index, status.drop[s].magnitude, false});

      if (t < r.judge_from || env_.cycle() >= RUN_CLOCKS) continue;

      for (int s = 0; s < last; s++) {
        const crb::Beat &beat = ports.cfr_out[s];
        const int64_t limit = int64_t(threshold(s)) * threshold(s);
        for (int lane = 0; lane < 2 && beat.valid; lane++)
          r.earlier_over[s] += power(beat.sample[lane].i, beat.sample[lane].q) > limit;
      }

      const uint64_t word = env_.top().o_dac_tdata[c];
      const int64_t limit = int64_t(LAST_THRESHOLD + 1) * (LAST_THRESHOLD + 1);
      for (int lane = 0; lane < 2; lane++) {
        const uint64_t n = 2 * (t - CFR_TO_DAC) + uint64_t(lane) - CONDITIONER_SAMPLES;
        if (n < r.first_sample) continue;
        const crb::Beat &source = r.last_out[n / 2];
        const int64_t index = source.valid ? r.first_index[n / 2] + int64_t(n % 2) : -1;
        const int i = lane_i(word, lane), q = lane_q(word, lane);
        const crb::Iq &expected = source.sample[n % 2];
        r.invalid += !source.valid;
        if (source.valid && (expected.i != i || expected.q != q))
          env_.fail(format("chain %d: DAC sample %d is %d%+di, last stage output sample %llu was %d%+di", c, lane, i,
                           q, ull(n), expected.i, expected.q));
        const int64_t p = power(i, q);
        r.judged++;
        r.peak_power = std::max(r.peak_power, p);
        if (p > limit) r.excess.push_back({env_.cycle(), index, i, q});
      }
    }
  }

  // the log holds the lowest stage of each clock with a drop since the clear, from clock log_from
  void read_log(int c, bool clear) {
    ChainRecord &r = chain(c);
    auto status = transfer(env_, false, chain_reg(c, CRB_CH_DROPLOG_STATUS));
    std::vector<Drop *> records;
    bool overflow = false;
    for (size_t n = 0; n < r.drops.size(); n++) {
      Drop &drop = r.drops[n];
      if (drop.clock + 1 < r.log_from || drop.clock + 2 > status->apply_clock) continue;
      if (!records.empty() && records.back()->clock == drop.clock) {
        overflow = true;
        continue;
      }
      records.push_back(&drop);
    }
    const uint32_t count = uint32_t(std::min<size_t>(records.size(), CRB_DROPLOG_DEPTH));
    overflow = overflow || records.size() > CRB_DROPLOG_DEPTH;
    const uint32_t expected = count | (overflow ? CRB_DROPLOG_OVERFLOW : 0u);
    env_.check(status->rdata == expected, format("chain %d: DROPLOG_STATUS %03x, the dropped peaks give %03x", c,
                                                 status->rdata, expected));
    for (uint32_t e = 0; e < count; e++) {
      const uint32_t index = transfer(env_, false, chain_reg(c, CRB_CH_DROPLOG_INDEX(e)))->rdata;
      const uint32_t info = transfer(env_, false, chain_reg(c, CRB_CH_DROPLOG_INFO(e)))->rdata;
      const Drop &drop = *records[e];
      const uint32_t want = uint32_t(drop.stage) << CRB_DROPLOG_INFO_STAGE_SHIFT | drop.magnitude;
      env_.check(index == drop.index && info == want,
                 format("chain %d: drop log entry %u is index %u info %08x, the peak dropped by stage %d in clock %llu "
                        "is index %u info %08x",
                        c, e, index, info, drop.stage, ull(drop.clock), drop.index, want));
      records[e]->logged = true;
      r.log_checked++;
    }
    if (clear) r.log_from = transfer(env_, true, chain_reg(c, CRB_CH_DROPLOG_STATUS))->apply_clock;
  }

  // every dropped peak is counted by its stage
  void read_drop_counters(int c) {
    ChainRecord &r = chain(c);
    for (int s = 0; s < STAGES; s++) {
      auto read = transfer(env_, false, chain_reg(c, CRB_CH_CNT_PEAK_DROP(s)));
      uint32_t dropped = 0;
      for (const Drop &drop : r.drops) dropped += drop.stage == s && drop.clock + 2 <= read->apply_clock;
      env_.check(read->rdata == dropped, format("chain %d: CNT_PEAK_DROP(%d) reads %u, %u peaks were dropped", c, s,
                                                read->rdata, dropped));
    }
  }

  // judged after the invariant, so that a build without the counter still reports its samples
  void read_clip_counters(int c) {
    ChainRecord &r = chain(c);
    for (int s = 0; s < STAGES; s++) {
      auto read = transfer(env_, false, chain_reg(c, CRB_CH_CNT_CFR_CLIP(s)));
      if (s < STAGES - 1) {
        r.clipped_earlier[s] = read->rdata;
        continue;
      }
      r.clipped = read->rdata;
      r.clipped_model = read->expected.rdata;
      r.clip_refused = read->slverr;
    }
  }

  // a sample over the threshold is allowed only near a dropped peak of its chain, one that the drop
  // counters read at the end include
  const Drop *covering(int c, const Excess &sample) const {
    for (const Drop &drop : chains_[size_t(c)].drops)
      if (drop.clock < RUN_CLOCKS && sample.index >= 0 && std::llabs(int64_t(drop.index) - sample.index) <= DROP_REACH)
        return &drop;
    return nullptr;
  }

private:
  Env &env_;
  std::vector<ChainRecord> chains_;
};

// carriers from 0 up at +CARRIER_FREQ and -CARRIER_FREQ in turn, I and Q uniform in -span to +span, with
// the span shared so that the total power stays that of one carrier at INPUT_SPAN
struct ClipStimulus {
  int carriers = 1;
  bool drops_expected = false;
  int span() const { return int(std::lround(INPUT_SPAN / std::sqrt(double(carriers)))); }
};

void clip_invariant(Env &env, const ClipStimulus &stimulus) {
  env.reset(3);
  ClipJudge judge(env);
  env.timing.strobe_on = true;
  env.timing.first = FIRST_STROBE - env.cycle();
  env.timing.period = STROBE_PERIOD;
  for (int c = 0; c < CHAINS; c++)
    for (int k = 0; k < CARRIERS; k++) {
      CarrierSource &src = env.source[c][k];
      src.valid_prob = k < stimulus.carriers ? 1.0 : 0.0;
      src.pattern = CarrierSource::Pattern::RANDOM;
      src.full_scale = stimulus.span();
      src.amplitude = 1.0;
    }

  // the same pulse in both banks of every stage, one bank on each side of a plan
  const std::vector<uint32_t> taps = pulse_taps();
  for (int bank = 0; bank < 2; bank++) {
    for (int c = 0; c < CHAINS; c++)
      env.wait_until(
          [&] { return !chain_status_has(env, c, CRB_CH_STATUS_PLAN_LOCK | CRB_CH_STATUS_PULSE_DRAIN); },
          4 * STROBE_PERIOD, format("the pulse banks of chain %d", c));
    std::vector<std::shared_ptr<AxiBurst>> writes;
    for (int c = 0; c < CHAINS; c++)
      for (int s = 0; s < STAGES; s++) {
        auto write = std::make_shared<AxiBurst>();
        write->write = true;
        write->addr = CRB_MEM_PULSE_STAGE(c, s);
        write->beats = int(taps.size());
        write->id = uint8_t(s);
        write->data = taps;
        write->strb.assign(taps.size(), 0xf);
        env.axi_queue(write);
        writes.push_back(write);
      }
    for (const auto &write : writes) {
      env.axi_wait(write);
      env.check(write->bresp == crb::AXI_OKAY, format("pulse write at %05x answered %d", write->addr, write->bresp));
    }
    if (bank == 0)
      for (int c = 0; c < CHAINS; c++) env.apb_write_ok(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
  }

  // the plan; CFR control acts at once, and the stages find nothing above 0xFFFF until the plan
  for (int c = 0; c < CHAINS; c++) {
    for (int k = 0; k < CARRIERS; k++) {
      const bool enable = k < stimulus.carriers;
      env.apb_write_ok(chain_reg(c, CRB_CH_CAR_FREQ(k)), enable ? (k % 2 ? 0u - CARRIER_FREQ : CARRIER_FREQ) : 0u);
      env.apb_write_ok(chain_reg(c, CRB_CH_CAR_CTRL(k)),
                       CRB_CAR_GAIN_UNITY << CRB_CAR_CTRL_GAIN_SHIFT | (enable ? CRB_CAR_CTRL_ENABLE : 0u));
    }
    for (int s = 0; s < STAGES; s++) {
      env.apb_write_ok(chain_reg(c, CRB_CH_CFR_THRESH(s)), threshold(s));
      env.apb_write_ok(chain_reg(c, CRB_CH_CFR_CTRL(s)), CFR_WINDOW);
    }
  }
  uint64_t strobe[TB_CHAINS];
  for (int c = 0; c < CHAINS; c++) {
    auto arm = transfer(env, true, chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
    env.check(!arm->slverr, format("plan arm of chain %d refused", c));

    // a strobe in clock u takes an arm applied in u + 1 or earlier
    const uint64_t applied = arm->apply_clock - (env.cycle() - env.since_reset());
    strobe[c] = env.timing.first;
    while (strobe[c] + 1 < applied) strobe[c] += STROBE_PERIOD;
    judge.chain(c).judge_from = strobe[c] + MARKER_LATENCY;
    judge.chain(c).first_sample = 2 * (strobe[c] + MARKER_LATENCY - CFR_TO_DAC);
  }

  // the drop log is read and cleared every LOG_READ_PERIOD clocks, so that more records are seen than
  // its 16 entries hold
  uint64_t next_log = env.cycle() + LOG_READ_PERIOD;
  while (env.cycle() < RUN_CLOCKS) {
    if (env.cycle() < next_log) {
      env.run(std::min(next_log, RUN_CLOCKS) - env.cycle());
      continue;
    }
    for (int c = 0; c < CHAINS; c++) judge.read_log(c, true);
    next_log += LOG_READ_PERIOD;
  }
  for (int c = 0; c < CHAINS; c++) {
    judge.read_clip_counters(c);
    judge.read_drop_counters(c);
    judge.read_log(c, false);
  }

  uint64_t judged = 0, clipped = 0, dropped = 0, logged = 0, violations = 0, excused = 0;
  uint64_t earlier[TB_STAGES] = {};
  double worst = 0.0;
  for (int c = 0; c < CHAINS; c++) {
    const ChainRecord &r = judge.chain(c);
    uint64_t chain_violations = 0;
    for (const Excess &sample : r.excess) {
      const double magnitude = std::sqrt(double(power(sample.i, sample.q)));
      const Drop *drop = judge.covering(c, sample);
      if (drop) {
        excused++;
        std::printf("chain %d clock %llu sample %lld: %d%+di, magnitude %.1f, near the peak dropped by stage %d at "
                    "index %u (magnitude %u%s)\n",
                    c, ull(sample.clock), (long long)sample.index, sample.i, sample.q, magnitude, drop->stage,
                    drop->index, drop->magnitude, drop->logged ? ", read back from the log" : "");
        continue;
      }
      worst = std::max(worst, magnitude - LAST_THRESHOLD);
      if (chain_violations++ < 20)
        std::printf("chain %d clock %llu sample %lld: %d%+di, magnitude %.1f over %d, no dropped peak within %d "
                    "samples\n",
                    c, ull(sample.clock), (long long)sample.index, sample.i, sample.q, magnitude, LAST_THRESHOLD,
                    DROP_REACH);
    }
    std::string over;
    for (int s = 0; s < STAGES - 1; s++) over += format(" %llu", ull(r.earlier_over[s]));
    std::printf("chain %d: %llu samples judged from clock %llu after reset (%llu in invalid beats), largest "
                "magnitude %.1f, %u clipped by the last stage, over threshold at the earlier stages:%s, %zu dropped "
                "(%llu read back from the log), %llu over %d + 1 LSB, %llu of them without a dropped peak\n",
                c, ull(r.judged), ull(r.judge_from), ull(r.invalid), std::sqrt(double(r.peak_power)), r.clipped,
                over.c_str(), r.drops.size(), ull(r.log_checked), ull(r.excess.size()), LAST_THRESHOLD,
                ull(chain_violations));
    judged += r.judged;
    clipped += r.clipped;
    dropped += r.drops.size();
    logged += r.log_checked;
    violations += chain_violations;
    for (int s = 0; s < STAGES - 1; s++) earlier[s] += r.earlier_over[s];
  }
  std::printf("all chains: %llu samples judged, %llu clipped, %llu peaks dropped (%llu read back from the log), "
              "%llu samples over %d + 1 LSB near a dropped peak, %llu without one\n",
              ull(judged), ull(clipped), ull(dropped), ull(logged), ull(excused), LAST_THRESHOLD, ull(violations));

  env.check(violations == 0, format("%llu DAC samples over %d + 1 LSB with no dropped peak within %d samples, up to "
                                    "%.0f LSB over",
                                    ull(violations), LAST_THRESHOLD, DROP_REACH, worst));

  // the plan's marker leaves the last stage CFR_TO_DAC clocks before its DAC beat
  for (int c = 0; c < CHAINS; c++) {
    const ChainRecord &r = judge.chain(c);
    env.check(!r.markers.empty() && r.markers.back() + CFR_TO_DAC == r.judge_from,
              format("chain %d: the plan marker left the last stage in clock %lld after reset, expected %llu", c,
                     r.markers.empty() ? -1LL : (long long)r.markers.back(), ull(r.judge_from - CFR_TO_DAC)));
  }

  // the last stage counts its clipped samples, the others read 0 although their output passes their
  // thresholds
  for (int c = 0; c < CHAINS; c++) {
    const ChainRecord &r = judge.chain(c);
    env.check(r.judged >= RUN_CLOCKS, format("chain %d: only %llu samples judged, fewer than half the run", c,
                                             ull(r.judged)));
    env.check(!r.clip_refused && r.clipped == r.clipped_model,
              format("chain %d: CNT_CFR_CLIP(%d) reads %u (error %d), the model counts %u", c, STAGES - 1, r.clipped,
                     r.clip_refused, r.clipped_model));
    env.check(r.clipped > 0, format("chain %d: the last stage clipped nothing, so the clip was not exercised", c));
    for (int s = 0; s < STAGES - 1; s++)
      env.check(r.clipped_earlier[s] == 0, format("chain %d: CNT_CFR_CLIP(%d) of a stage without the clip reads %u", c,
                                                  s, r.clipped_earlier[s]));
    if (stimulus.drops_expected)
      env.check(!r.drops.empty() && r.log_checked > 0, format("chain %d: no dropped peak was read from the log", c));
  }
  for (int s = 0; s < STAGES - 1; s++)
    env.check(earlier[s] > 0, format("stage %d never passed a sample over its threshold, so its clip counter of 0 "
                                     "shows nothing",
                                     s));
}

}  // namespace

TestRegistrar shipped_cfr_clip("shipped_cfr_clip", 40000, [](Env &env) {
  env.check(CHAINS == 4 && CARRIERS == 4 && STAGES == 3 && GENERATORS == 8 && BRANCHES == 12,
            "this test needs the shipped build");
  clip_invariant(env, ClipStimulus{});
});

// both carriers of the reduced build, whose peaks come often enough for two generators to drop some
TestRegistrar cfr_clip_drops("cfr_clip_drops", 40000, [](Env &env) {
  ClipStimulus stimulus;
  stimulus.carriers = CARRIERS;
  stimulus.drops_expected = true;
  clip_invariant(env, stimulus);
});

}  // namespace tb
