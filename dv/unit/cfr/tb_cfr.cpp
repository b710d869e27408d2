#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <fstream>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vcrb_cfr_tb_top.h"
#include "crb_model_cfr.h"
#include "verilated.h"

using namespace crb;

namespace {

constexpr long long kWatchdog = 200000;
// distance in samples from a dropped peak's centre within which a sample may stay above the threshold
constexpr long long kDropReach = 64;

struct Drive {
  Beat beat;
  bool flush = false;
  uint16_t thresh = 0;
  CfrConfig cfg{false, 16};
  bool inflight = false;
  bool lock = false;
  MemReq req;
};

struct Record {
  Beat in;
  bool flush = false;
  bool bypass = false;
  // sample index of the input beat's first sample, and the reset or flush it follows
  uint32_t index = 0;
  int epoch = 0;
  Beat out;
  bool bank = false;
  bool draining = false;
  bool plan_done = false;
  int sat = 0;
  int clip = 0;
  // the model's view of the output beat
  uint16_t thresh = 0;
  bool model_clipped[2] = {false, false};
  Iq unclipped[2];
  int peak_det = 0;
  int peak_drop = 0;
  bool drop_valid = false;
  DropRecord drop;
  MemRsp rsp;
};

// a sample of a clip stage above its threshold by more than the tolerance
struct OverSample {
  uint32_t index;
  double magnitude;
  uint16_t thresh;
  bool excused;
  DropRecord drop;
};

class Bench {
public:
  Bench(const std::vector<std::string> &args, int generators, int stage = 0, bool clip = false,
        bool judge_invariant = false)
      : model_(stage, generators, clip), judge_(clip || judge_invariant), context_(new VerilatedContext) {
    // a fresh context per test, so each starts at time zero from its own random state
    std::vector<const char *> argv;
    for (const auto &arg : args) argv.push_back(arg.c_str());
    context_->commandArgs(int(argv.size()), argv.data());
    context_->fatalOnError(false);
    dut_.reset(new Vcrb_cfr_tb_top(context_.get()));
    dut_->i_clk = 0;
    dut_->i_rst_n = 0;
    drive_inputs(Drive{});
    for (int c = 0; c < 4; ++c) tick();
    dut_->i_rst_n = 1;
    if (context_->gotError()) {
      fail("an RTL assertion failed in reset");
      context_->gotError(false);
    }
    model_.reset();
  }

  ~Bench() {
    dut_->final();
    dut_.reset();
  }

  // one clock on both sides, compared
  const Record &clock(const Drive &drive) {
    if (now_ >= kWatchdog) throw std::runtime_error("cycle watchdog expired at clock " + std::to_string(now_));
    drive_inputs(drive);
    dut_->eval();

    model_.set_thresh(drive.thresh);
    model_.set_config(drive.cfg);
    model_.set_plan(drive.inflight, drive.lock);
    model_.set_flush(drive.flush);
    const MemRsp expected_rsp = model_.mem_access(drive.req);
    if (drive.req.valid) pending_rsp_[now_ + MEM_RSP_LATENCY] = {expected_rsp, drive.req};
    if (trace_) {
      if (drive.req.valid)
        std::printf("clock %lld %s tap %u data %08x bank %d lock %d err %d\n", now_, drive.req.write ? "write" : "read",
                    drive.req.addr & 127, drive.req.write ? drive.req.wdata : expected_rsp.rdata,
                    model_.active_bank(), drive.lock, expected_rsp.err);
      if (drive.beat.sym && drive.beat.flip)
        std::printf("clock %lld marker valid %d bypass %d thresh %u\n", now_, drive.beat.valid, drive.cfg.bypass,
                    drive.thresh);
      if (drive.cfg.bypass != trace_bypass_) std::printf("clock %lld bypass %d\n", now_, drive.cfg.bypass);
      trace_bypass_ = drive.cfg.bypass;
      if (drive.flush) std::printf("clock %lld flush\n", now_);
    }
    const Beat expected = model_.step(drive.beat);
    const CfrStageModel::Events &events = model_.events();
    const CfrStageModel::Bound &bound = model_.bound();

    Record record;
    record.in = drive.beat;
    record.flush = drive.flush;
    record.bypass = drive.cfg.bypass;
    if (drive.flush) {
      next_index_ = 0;
      ++epoch_;
    }
    record.index = next_index_;
    record.epoch = epoch_;
    if (drive.beat.valid && !drive.flush) next_index_ += 2;
    record.thresh = bound.thresh;
    for (int lane = 0; lane < 2; ++lane) {
      record.model_clipped[lane] = bound.clipped[lane];
      record.unclipped[lane] = bound.unclipped[lane];
    }
    record.out.valid = dut_->o_valid;
    record.out.sym = dut_->o_sym;
    record.out.flip = dut_->o_flip;
    record.out.dl = dut_->o_dl;
    record.out.sample[0] = unpack_iq(dut_->o_sample0);
    record.out.sample[1] = unpack_iq(dut_->o_sample1);
    record.bank = dut_->o_bank;
    record.draining = dut_->o_draining;
    record.plan_done = dut_->o_plan_done;
    record.sat = dut_->o_sat;
    record.clip = dut_->o_clip;
    record.peak_det = dut_->o_peak_det;
    record.peak_drop = dut_->o_peak_drop;
    record.drop_valid = dut_->o_drop_valid;
    record.drop.index = dut_->o_drop_index;
    record.drop.stage = dut_->o_drop_stage;
    record.drop.magnitude = dut_->o_drop_magnitude;
    record.rsp.valid = dut_->o_rsp_valid;
    record.rsp.err = dut_->o_rsp_err;
    record.rsp.rdata = dut_->o_rsp_rdata;

    compare(expected, events, record);
    check_bound(record.out);
    if (record.drop_valid) drops_.push_back({now_, record.drop});
    if (judge_) judge_invariant(record);

    tick();
    if (context_->gotError()) {
      fail("an RTL assertion failed");
      context_->gotError(false);
    }
    records_.push_back(record);
    ++now_;
    return records_.back();
  }

  // i_rst_n low in mid-traffic, with nothing compared while it is low
  void reset_midway(int clocks) {
    drive_inputs(Drive{});
    dut_->i_rst_n = 0;
    for (int c = 0; c < clocks; ++c) {
      tick();
      records_.push_back(Record{});
      ++now_;
    }
    dut_->i_rst_n = 1;
    model_.reset();
    pending_rsp_.clear();
    next_index_ = 0;
    ++epoch_;
  }

  void fail(const std::string &message) {
    ++failures_;
    if (messages_.size() < 8) messages_.push_back("clock " + std::to_string(now_) + ": " + message);
  }

  bool passed() const { return failures_ == 0; }
  std::string summary() const {
    std::string text;
    for (const auto &m : messages_) text += "\n    " + m;
    if (failures_ > int(messages_.size())) text += "\n    (" + std::to_string(failures_) + " failures in all)";
    return text;
  }

  long long now() const { return now_; }
  int latency() const { return model_.latency(); }
  bool judging() const { return judge_; }
  const std::vector<Record> &records() const { return records_; }

  // invariant figures of a clip stage
  void expect_clip() { expect_clip_ = true; }
  bool clip_expected() const { return expect_clip_; }
  long long judged() const { return judged_; }
  long long above_before_clip() const { return above_before_clip_; }
  long long clipped() const { return clipped_; }
  const std::vector<OverSample> &over() const { return over_; }
  long long excused() const { return excused_; }
  void note_landing_clipped() { ++landing_clipped_; }
  long long landing_clipped() const { return landing_clipped_; }
  const std::vector<std::string> &reports() const { return reports_; }
  long long bound_checks() const { return bound_checks_; }
  long long bound_violations() const { return bound_violations_; }
  long long peak_point_checks() const { return peak_point_checks_; }
  long long shoulders_over_threshold() const { return shoulders_over_threshold_; }
  CfrStageModel &model() { return model_; }

private:
  void drive_inputs(const Drive &d) {
    dut_->i_flush = d.flush;
    dut_->i_valid = d.beat.valid;
    dut_->i_sym = d.beat.sym;
    dut_->i_flip = d.beat.flip;
    dut_->i_dl = d.beat.dl;
    dut_->i_sample0 = pack_iq(d.beat.sample[0]);
    dut_->i_sample1 = pack_iq(d.beat.sample[1]);
    dut_->i_thresh = d.thresh;
    dut_->i_bypass = d.cfg.bypass;
    dut_->i_window = d.cfg.window;
    dut_->i_plan_inflight = d.inflight;
    dut_->i_plan_lock = d.lock;
    dut_->i_req_valid = d.req.valid;
    dut_->i_req_write = d.req.write;
    dut_->i_req_addr = d.req.addr;
    dut_->i_req_wdata = d.req.wdata;
  }

  void tick() {
    context_->timeInc(1);
    dut_->i_clk = 1;
    dut_->eval();
    context_->timeInc(1);
    dut_->i_clk = 0;
    dut_->eval();
  }

  void compare(const Beat &expected, const CfrStageModel::Events &events, const Record &seen) {
    char text[256];
    const Beat &out = seen.out;
    if (out.valid != expected.valid || out.sym != expected.sym || out.flip != expected.flip ||
        out.dl != expected.dl || out.sample[0] != expected.sample[0] || out.sample[1] != expected.sample[1]) {
      std::snprintf(text, sizeof text,
                    "o_stream v%d s%d f%d d%d %08x %08x, model v%d s%d f%d d%d %08x %08x", out.valid, out.sym,
                    out.flip, out.dl, pack_iq(out.sample[0]), pack_iq(out.sample[1]), expected.valid, expected.sym,
                    expected.flip, expected.dl, pack_iq(expected.sample[0]), pack_iq(expected.sample[1]));
      fail(text);
    }
    if (seen.sat != events.sat) fail("o_sat " + std::to_string(seen.sat) + ", model " + std::to_string(events.sat));
    if (seen.clip != events.clip)
      fail("o_clip " + std::to_string(seen.clip) + ", model " + std::to_string(events.clip));
    if (seen.peak_det != events.peak_det || seen.peak_drop != events.peak_drop || seen.drop_valid != events.drop_valid) {
      std::snprintf(text, sizeof text, "peak_det %d drop %d drop_valid %d, model %d %d %d", seen.peak_det,
                    seen.peak_drop, seen.drop_valid, events.peak_det, events.peak_drop, events.drop_valid);
      fail(text);
    }
    if (seen.drop_valid && events.drop_valid &&
        (seen.drop.index != events.drop.index || seen.drop.stage != events.drop.stage ||
         seen.drop.magnitude != events.drop.magnitude)) {
      std::snprintf(text, sizeof text, "drop record %u/%d/%u, model %u/%d/%u", seen.drop.index, seen.drop.stage,
                    seen.drop.magnitude, events.drop.index, events.drop.stage, events.drop.magnitude);
      fail(text);
    }
    if (seen.plan_done != events.plan_done) fail("o_plan_done " + std::to_string(seen.plan_done));
    if (seen.bank != events.bank) fail("o_bank " + std::to_string(seen.bank));
    if (seen.draining != events.draining) fail("o_draining " + std::to_string(seen.draining));

    auto due = pending_rsp_.find(now_);
    if (due == pending_rsp_.end()) {
      if (seen.rsp.valid) fail("o_mem_rsp valid with no request");
    } else {
      const MemRsp &want = due->second.first;
      const MemReq &req = due->second.second;
      if (!seen.rsp.valid || seen.rsp.err != want.err || seen.rsp.rdata != want.rdata) {
        std::snprintf(text, sizeof text, "o_mem_rsp v%d e%d %08x for %s tap %u, model e%d %08x", seen.rsp.valid,
                      seen.rsp.err, seen.rsp.rdata, req.write ? "write" : "read", req.addr, want.err, want.rdata);
        fail(text);
      }
      pending_rsp_.erase(due);
    }
  }

  // output bound of the stage on every valid sample
  void check_bound(const Beat &out) {
    const CfrStageModel::Bound &bound = model_.bound();
    for (int lane = 0; lane < 2; ++lane) {
      if (!out.valid) continue;
      if (!bound.checked[lane]) {
        fail("valid output sample without a bound");
        continue;
      }
      ++bound_checks_;
      if (bound.peak_point[lane]) ++peak_point_checks_;
      const double magnitude = std::hypot(double(out.sample[lane].i), double(out.sample[lane].q)) / 32768.0;
      // the clip hides the shoulders, so a clip stage counts them on the model's sample before it
      const Iq &before = bound.unclipped[lane];
      const double shoulder = model_.clip() ? std::hypot(double(before.i), double(before.q)) / 32768.0 : magnitude;
      if (bound.shoulder[lane] && shoulder > bound.threshold_limit[lane] + 1e-12) ++shoulders_over_threshold_;
      if (magnitude > bound.limit[lane] + 1e-12) {
        ++bound_violations_;
        char text[160];
        std::snprintf(text, sizeof text, "invariant: |y| %.6f over %.6f at lane %d", magnitude, bound.limit[lane],
                      lane);
        fail(text);
      }
    }
  }

  // every valid output sample of a beat with bypass low, within one LSB of magnitude of its threshold
  void judge_invariant(const Record &seen) {
    clipped_ += seen.clip;
    const long long source = now_ - model_.latency();
    if (!seen.out.valid || source < 0) return;
    const Record &beat = records_[source];
    if (beat.bypass || beat.flush) return;
    for (int lane = 0; lane < 2; ++lane) {
      ++judged_;
      const int64_t limit = int64_t(seen.thresh) * seen.thresh;
      const Iq &before = seen.unclipped[lane];
      if (int64_t(before.i) * before.i + int64_t(before.q) * before.q > limit) ++above_before_clip_;
      const int64_t i = seen.out.sample[lane].i, q = seen.out.sample[lane].q;
      const int64_t tolerance = int64_t(seen.thresh) + 1;
      if (i * i + q * q <= tolerance * tolerance) continue;

      OverSample sample{beat.index + uint32_t(lane), std::hypot(double(i), double(q)), seen.thresh, false, {}};
      for (const auto &drop : drops_) {
        const long long centre_clock = drop.first - CfrStageModel::kDetectDelay - 1;
        if (centre_clock < 0 || records_[centre_clock].epoch != beat.epoch) continue;
        if (std::llabs((long long)drop.second.index - (long long)sample.index) > kDropReach) continue;
        sample.excused = true;
        sample.drop = drop.second;
        break;
      }
      over_.push_back(sample);
      char text[200];
      if (sample.excused) {
        ++excused_;
        if (excused_ <= 4) {
          std::snprintf(text, sizeof text,
                        "sample %u |y| %.2f over threshold %u, beside the dropped peak at sample %u (magnitude %u)",
                        sample.index, sample.magnitude, sample.thresh, sample.drop.index, sample.drop.magnitude);
          reports_.push_back("clock " + std::to_string(now_) + ": " + text);
        }
      } else {
        std::snprintf(text, sizeof text, "invariant: sample %u |y| %.2f over threshold %u + 1 with no dropped peak",
                      sample.index, sample.magnitude, sample.thresh);
        fail(text);
      }
    }
  }

  CfrStageModel model_;
  const bool judge_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vcrb_cfr_tb_top> dut_;
  const bool trace_ = std::getenv("CFR_TRACE") != nullptr;
  bool trace_bypass_ = false;
  long long now_ = 0;
  std::map<long long, std::pair<MemRsp, MemReq>> pending_rsp_;
  std::vector<Record> records_;
  int failures_ = 0;
  std::vector<std::string> messages_;
  long long bound_checks_ = 0;
  long long bound_violations_ = 0;
  long long peak_point_checks_ = 0;
  long long shoulders_over_threshold_ = 0;

  uint32_t next_index_ = 0;
  int epoch_ = 0;
  std::vector<std::pair<long long, DropRecord>> drops_;
  bool expect_clip_ = false;
  long long judged_ = 0;
  long long above_before_clip_ = 0;
  long long clipped_ = 0;
  long long excused_ = 0;
  long long landing_clipped_ = 0;
  std::vector<OverSample> over_;
  std::vector<std::string> reports_;
};

// pulses and stimulus

std::vector<uint32_t> load_pulse(const std::string &path) {
  std::ifstream file(path);
  std::vector<uint32_t> words;
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    words.push_back(uint32_t(std::stoul(line, nullptr, 16)));
  }
  if (words.size() != 128) throw std::runtime_error("pulse file " + path + " needs 128 words");
  return words;
}

// the plan pulse with an odd ramp on Q, so a tap played on the wrong sample shows
std::vector<uint32_t> marked_pulse(const std::vector<uint32_t> &base, int slope) {
  std::vector<uint32_t> words(128);
  for (int k = 0; k < 128; ++k) {
    Iq tap = unpack_iq(base[k]);
    tap.q = int16_t(saturate(tap.q + slope * (k - 64), 16));
    words[k] = pack_iq(tap);
  }
  return words;
}

struct Stimulus {
  std::vector<Iq> samples;
  std::vector<bool> valid;

  explicit Stimulus(size_t beats) : samples(2 * beats), valid(beats, true) {}
  void add(long long n, double i, double q) {
    if (n < 0 || n >= (long long)samples.size()) return;
    samples[n].i = int16_t(saturate(llround(samples[n].i + i), 16));
    samples[n].q = int16_t(saturate(llround(samples[n].q + q), 16));
  }
  Beat beat(long long t) const {
    Beat b;
    if (t < 0 || t >= (long long)valid.size()) return b;
    b.valid = valid[t];
    b.sample[0] = samples[2 * t];
    b.sample[1] = samples[2 * t + 1];
    return b;
  }
};

void add_noise(Stimulus &stimulus, std::mt19937_64 &rng, double sigma) {
  std::normal_distribution<double> normal(0.0, sigma);
  std::vector<double> white_i(stimulus.samples.size() + 4), white_q(stimulus.samples.size() + 4);
  for (auto &v : white_i) v = normal(rng);
  for (auto &v : white_q) v = normal(rng);
  const double taps[5] = {1, 2, 3, 2, 1};
  for (size_t n = 0; n < stimulus.samples.size(); ++n) {
    double i = 0, q = 0;
    for (int k = 0; k < 5; ++k) {
      i += taps[k] * white_i[n + k];
      q += taps[k] * white_q[n + k];
    }
    stimulus.add(n, i / 4.36, q / 4.36);
  }
}

// a peak on sample n, or on the midpoint after n when two equal samples are set
void add_spike(Stimulus &stimulus, long long n, double amplitude, double phase, bool midpoint) {
  stimulus.add(n, amplitude * std::cos(phase), amplitude * std::sin(phase));
  if (midpoint) stimulus.add(n + 1, amplitude * std::cos(phase), amplitude * std::sin(phase));
}

struct Plan {
  uint16_t thresh = 0;
  CfrConfig cfg{false, 16};
};

Drive idle_drive(const Plan &plan) {
  Drive d;
  d.thresh = plan.thresh;
  d.cfg = plan.cfg;
  return d;
}

void write_shadow(Bench &bench, const Plan &plan, const std::vector<uint32_t> &words) {
  for (int k = 0; k < 128; ++k) {
    Drive d = idle_drive(plan);
    d.req.valid = true;
    d.req.write = true;
    d.req.addr = k;
    d.req.wdata = words[k];
    bench.clock(d);
  }
  for (int c = 0; c < MEM_RSP_LATENCY + 1; ++c) bench.clock(idle_drive(plan));
}

void flip_plan(Bench &bench, const Plan &plan) {
  Drive d = idle_drive(plan);
  d.lock = true;
  d.inflight = true;
  bench.clock(d);
  d.beat.valid = true;
  d.beat.sym = true;
  d.beat.flip = true;
  bench.clock(d);
  d.beat = Beat{};
  for (int c = 0; c < 40; ++c) bench.clock(d);
  for (int c = 0; c < 4; ++c) bench.clock(idle_drive(plan));
}

// bank set-up through plan flips, so both banks hold known pulses
void load_banks(Bench &bench, const Plan &plan, const std::vector<uint32_t> &active,
                const std::vector<uint32_t> &shadow) {
  write_shadow(bench, plan, active);
  flip_plan(bench, plan);
  write_shadow(bench, plan, shadow);
  flip_plan(bench, plan);
  write_shadow(bench, plan, active);
  flip_plan(bench, plan);
}

// every tap of an isolated pulse lands on its own sample
struct Expected {
  long long centre;
  double a_i, a_q;
  const std::vector<uint32_t> *pulse;
};

double point_value(const Stimulus &s, long long j, bool imag) {
  auto x = [&](long long n) -> double {
    if (n < 0 || n >= (long long)s.samples.size()) return 0.0;
    return imag ? s.samples[n].q : s.samples[n].i;
  };
  if ((j & 1) == 0) return x(j / 2);
  const long long n = (j - 1) / 2;
  return (150.0 * (x(n) + x(n + 1)) - 25.0 * (x(n - 1) + x(n + 2)) + 3.0 * (x(n - 2) + x(n + 3))) / 256.0;
}

Expected expect_peak(const Stimulus &s, long long near, uint16_t thresh, const std::vector<uint32_t> &pulse) {
  long long best = 2 * near;
  double best_power = -1;
  for (long long j = 2 * near - 4; j <= 2 * near + 4; ++j) {
    const double i = point_value(s, j, false), q = point_value(s, j, true);
    if (i * i + q * q > best_power) {
      best_power = i * i + q * q;
      best = j;
    }
  }
  const double i = point_value(s, best, false), q = point_value(s, best, true);
  const double scale = 1.0 - thresh / std::sqrt(best_power);
  return {best / 2, i * scale, q * scale, &pulse};
}

int check_landing(Bench &bench, const Stimulus &s, long long first_clock, const std::vector<Expected> &peaks,
                  long long from, long long to) {
  int bad = 0;
  for (long long n = std::max(0LL, from); n < to && n < (long long)s.samples.size(); ++n) {
    double want_i = 0, want_q = 0;
    for (const Expected &e : peaks) {
      const long long k = n - e.centre + 64;
      if (k < 0 || k > 127) continue;
      const Iq p = unpack_iq((*e.pulse)[k]);
      want_i += (e.a_i * p.i - e.a_q * p.q) / 32768.0;
      want_q += (e.a_i * p.q + e.a_q * p.i) / 32768.0;
    }
    const long long clock = first_clock + n / 2 + bench.latency();
    if (clock >= (long long)bench.records().size()) break;
    const Record &record = bench.records()[clock];
    const Iq y = record.out.sample[n & 1];

    // a clipped sample no longer shows the pulse, it must lie under its threshold instead
    if (record.model_clipped[n & 1]) {
      bench.note_landing_clipped();
      if (int64_t(y.i) * y.i + int64_t(y.q) * y.q > int64_t(record.thresh) * record.thresh) {
        if (bad < 3) bench.fail("sample " + std::to_string(n) + ": clipped above its threshold");
        ++bad;
      }
      continue;
    }
    const double got_i = s.samples[n].i - y.i, got_q = s.samples[n].q - y.q;
    if (std::fabs(got_i - want_i) > 3.0 || std::fabs(got_q - want_q) > 3.0) {
      if (bad < 3) {
        char text[200];
        std::snprintf(text, sizeof text, "sample %lld: removed (%.1f, %.1f), expected (%.1f, %.1f)", n, got_i,
                      got_q, want_i, want_q);
        bench.fail(text);
      }
      ++bad;
    }
  }
  return bad;
}

// run a stimulus through the bench, one beat per clock
long long play(Bench &bench, const Stimulus &s, const Plan &plan,
               const std::function<void(long long, Drive &)> &extra = nullptr) {
  const long long first = bench.now();
  const long long beats = s.valid.size();
  for (long long t = 0; t < beats + bench.latency() + 4; ++t) {
    Drive d = idle_drive(plan);
    d.beat = s.beat(t);
    if (extra) extra(t, d);
    bench.clock(d);
  }
  return first;
}

struct Context {
  std::vector<std::string> args;
  int generators;
  int stage;
  bool clip;
  bool judge_invariant;
  std::string stimulus_path;
  std::string pulse_path;
  std::vector<uint32_t> pulse;
  int thresh = -1;
  int window = -1;
};

using Test = std::function<bool(Context &, std::string &)>;

bool finish(Bench &bench, std::string &detail, bool extra_ok = true) {
  detail += " bound checks " + std::to_string(bench.bound_checks()) + ", " +
            std::to_string(bench.peak_point_checks()) + " on peak points";
  if (bench.bound_checks() == 0) {
    bench.fail("invariant never checked");
  }
  if (bench.judging()) {
    detail += ", invariant " + std::to_string(bench.judged()) + " judged, " +
              std::to_string(bench.above_before_clip()) + " above the threshold before the clip, " +
              std::to_string(bench.clipped()) + " clipped, " + std::to_string(bench.over().size()) +
              " over the threshold by more than 1 LSB, " + std::to_string(bench.excused()) + " of them beside drops";
    if (bench.landing_clipped()) detail += ", " + std::to_string(bench.landing_clipped()) + " clipped in the landing check";
    if (bench.judged() == 0) bench.fail("invariant judged no sample");
    if (bench.clip_expected() && bench.above_before_clip() == 0)
      bench.fail("no sample above the threshold before the clip");
  }
  for (const auto &line : bench.reports()) detail += "\n    " + line;
  detail += bench.summary();
  return bench.passed() && extra_ok;
}

// isolated peaks at every point of a clock and every place in the grouping window
bool test_isolated_peaks(Context &ctx, std::string &detail) {
  Bench bench(ctx.args, ctx.generators, ctx.stage, ctx.clip, ctx.judge_invariant);
  const std::vector<uint32_t> pulse = marked_pulse(ctx.pulse, 37);
  bool ok = true;
  long long episodes = 0;

  for (int window : {16, 2, 7}) {
    Plan plan;
    plan.thresh = 8000;
    plan.cfg.window = window;
    load_banks(bench, plan, pulse, marked_pulse(ctx.pulse, -29));

    // gap is the distance in points from the opening candidate, 0 for none
    const int spacing = 80;
    std::vector<std::pair<int, int>> cases;
    for (int point = 0; point < 4; ++point)
      for (int gap = 0; gap <= 2 * window - 1; ++gap)
        if (gap == 0 || gap >= 4) cases.emplace_back(point, gap);

    Stimulus s(cases.size() * spacing + 40);
    std::vector<Expected> expected;
    std::mt19937_64 rng(window);
    std::uniform_real_distribution<double> phase(-M_PI, M_PI);
    long long index = 0;
    for (const auto &c : cases) {
      const int point = c.first;
      const int gap = c.second;
      const long long clock = 40 + index * spacing;
      const long long n = 2 * clock + (point >> 1);
      const bool midpoint = point & 1;
      // the opener sits on a sample, at most gap points before the peak and at least four
      const long long peak_point = 2 * n + (midpoint ? 1 : 0);
      const long long opener = (peak_point - gap + 1) / 2;
      if (gap && peak_point - 2 * opener < 4) continue;
      add_spike(s, n, midpoint ? 12000.0 : 14000.0, phase(rng), midpoint);
      if (gap) add_spike(s, opener, 9000.0, phase(rng), false);
      expected.push_back(expect_peak(s, n, plan.thresh, pulse));
      ++index;
      ++episodes;
    }

    const long long first = play(bench, s, plan);
    const int bad = check_landing(bench, s, first, expected, 0, 2 * (long long)s.valid.size());
    if (bad) ok = false;

    // one peak each, none dropped
    int detected = 0, dropped = 0;
    for (long long c = first; c < bench.now(); ++c) {
      detected += bench.records()[c].peak_det;
      dropped += bench.records()[c].peak_drop;
    }
    if (detected != (int)expected.size() || dropped != 0) {
      bench.fail("window " + std::to_string(window) + ": " + std::to_string(detected) + " peaks, " +
                 std::to_string(dropped) + " dropped, expected " + std::to_string(expected.size()));
      ok = false;
    }
  }
  detail = std::to_string(episodes) + " episodes,";
  return finish(bench, detail, ok);
}

// threshold zero, so the excess is the whole peak and the gain sits at its limit
bool test_zero_threshold(Context &ctx, std::string &detail) {
  Bench bench(ctx.args, ctx.generators, ctx.stage, ctx.clip, ctx.judge_invariant);
  bench.expect_clip();
  const std::vector<uint32_t> pulse = marked_pulse(ctx.pulse, 13);
  Plan plan;
  plan.thresh = 0;
  // the interpolator ripple around a spike is a candidate too at this threshold, and the
  // longest window keeps it in the spike's own window
  plan.cfg.window = 16;
  load_banks(bench, plan, pulse, ctx.pulse);

  const int spacing = 80;
  Stimulus s(40 + 12 * spacing);
  std::vector<Expected> expected;
  for (int p = 0; p < 12; ++p) {
    const long long n = 2 * (40 + p * spacing) + (p & 1);
    add_spike(s, n, 3000.0 + 2500.0 * p, 0.8 * p, p & 2);
    expected.push_back(expect_peak(s, n, plan.thresh, pulse));
  }
  const long long first = play(bench, s, plan);
  const bool ok = check_landing(bench, s, first, expected, 0, 2 * (long long)s.valid.size()) == 0;
  detail = "12 peaks,";
  return finish(bench, detail, ok);
}

// the earlier of two equal candidates in a window is the peak
bool test_window_tie(Context &ctx, std::string &detail) {
  Bench bench(ctx.args, ctx.generators, ctx.stage, ctx.clip, ctx.judge_invariant);
  const std::vector<uint32_t> pulse = marked_pulse(ctx.pulse, 19);
  Plan plan;
  plan.thresh = 8000;
  plan.cfg.window = 16;
  load_banks(bench, plan, pulse, ctx.pulse);

  const int spacing = 80;
  Stimulus s(40 + 2 * 28 * spacing);
  std::vector<Expected> expected;
  int episodes = 0;
  for (int gap = 2; gap <= 15; ++gap)
    for (int lane = 0; lane < 2; ++lane) {
      const long long n = 2 * (40 + episodes * spacing) + lane;
      add_spike(s, n, 13000.0, 0.5 * gap, false);
      add_spike(s, n + gap, 13000.0, 0.5 * gap, false);
      expected.push_back(expect_peak(s, n, plan.thresh, pulse));
      ++episodes;
    }
  const long long first = play(bench, s, plan);
  const bool ok = check_landing(bench, s, first, expected, 0, 2 * (long long)s.valid.size()) == 0;
  detail = std::to_string(episodes) + " ties,";
  return finish(bench, detail, ok);
}

// a cluster larger than the generators, every drop counted and logged
bool test_cluster_drops(Context &ctx, std::string &detail) {
  Bench bench(ctx.args, ctx.generators, ctx.stage, ctx.clip, ctx.judge_invariant);
  bench.expect_clip();
  Plan plan;
  plan.thresh = 8000;
  plan.cfg.window = 2;
  load_banks(bench, plan, ctx.pulse, marked_pulse(ctx.pulse, 20));

  // peaks three clocks apart, each in its own window
  const int peaks = 40;
  const long long start = 40;
  Stimulus s(start + peaks * 3 + 100);
  std::vector<long long> centres;
  for (int p = 0; p < peaks; ++p) {
    const long long n = 2 * (start + 3 * p) + (p & 1);
    add_spike(s, n, 14000.0, 0.3 * p, false);
    centres.push_back(n);
  }

  // occupancy by the allocation rule, worked out here on its own
  std::vector<long long> free_from(ctx.generators, -1000);
  std::vector<long long> expected_drops;
  for (long long n : centres) {
    const long long clock = n / 2;
    bool found = false;
    for (auto &f : free_from)
      if (f <= clock) {
        f = clock + 64 + (n & 1);
        found = true;
        break;
      }
    if (!found) expected_drops.push_back(n);
  }

  const long long first = play(bench, s, plan);

  // the sample index counts valid samples since reset, so add the set-up beats
  long long valid_before = 0;
  for (long long c = 0; c < first; ++c)
    if (bench.records()[c].in.valid && !bench.records()[c].flush) valid_before += 2;

  std::vector<DropRecord> logged;
  int det = 0, drop = 0;
  for (long long c = first; c < bench.now(); ++c) {
    const Record &r = bench.records()[c];
    det += r.peak_det;
    drop += r.peak_drop;
    if (r.drop_valid) logged.push_back(r.drop);
  }
  bool ok = det == peaks && drop == (int)expected_drops.size() && logged.size() == expected_drops.size();
  for (size_t d = 0; ok && d < logged.size(); ++d)
    if (logged[d].index != uint32_t(valid_before + expected_drops[d]) || logged[d].stage != ctx.stage ||
        std::abs(int(logged[d].magnitude) - 14000) > 3)
      ok = false;
  if (!ok)
    bench.fail("peaks " + std::to_string(det) + " dropped " + std::to_string(drop) + " logged " +
               std::to_string(logged.size()) + ", expected " + std::to_string(peaks) + "/" +
               std::to_string(expected_drops.size()));
  detail = std::to_string(drop) + " drops logged,";
  return finish(bench, detail, ok && drop > 0);
}

// a plan change in mid-symbol, each pulse played from the one bank its beat selects
bool test_plan_change(Context &ctx, std::string &detail) {
  Bench bench(ctx.args, ctx.generators, ctx.stage, ctx.clip, ctx.judge_invariant);
  std::vector<uint32_t> old_pulse = marked_pulse(ctx.pulse, 31);
  std::vector<uint32_t> new_pulse = marked_pulse(ctx.pulse, -31);
  Plan plan;
  plan.thresh = 9000;
  plan.cfg.window = 4;
  load_banks(bench, plan, old_pulse, new_pulse);
  bool ok = true;
  int refused = 0, wrong_answers = 0;

  for (int offset : {-1, 0, 1, 20, -20}) {
    const long long spacing = 70;
    const int count = 6;
    const long long start = 40;
    Stimulus s(start + count * spacing + 40);
    std::vector<long long> clocks;
    for (int p = 0; p < count; ++p) {
      const long long clock = start + p * spacing;
      add_spike(s, 2 * clock + (p & 1), 15000.0, 0.7 * p, false);
      clocks.push_back(clock);
    }
    const long long marker = clocks[3] + offset;
    const uint16_t new_thresh = 8500;
    std::vector<Expected> expected;
    for (long long clock : clocks) {
      const bool is_new = clock >= marker;
      expected.push_back(expect_peak(s, 2 * clock + ((clock - start) / spacing & 1), is_new ? new_thresh : plan.thresh,
                                     is_new ? new_pulse : old_pulse));
    }

    // the plan stays locked from before the marker until o_plan_done, and writes are tried every clock
    bool locked = false;
    bool done = false;
    long long last_old_play = 0;
    for (size_t p = 0; p < clocks.size(); ++p)
      if (clocks[p] < marker) last_old_play = clocks[p] + 33 + 64 + (p & 1);
    const long long first = bench.now();
    play(bench, s, plan, [&](long long t, Drive &d) {
      if (t > 0 && bench.records().back().plan_done) {
        locked = false;
        done = true;
      }
      if (t == marker - 10) locked = true;
      if (locked) {
        d.lock = true;
        d.inflight = true;
        d.thresh = new_thresh;
      }
      if (t == marker) {
        d.beat.sym = true;
        d.beat.flip = true;
      }
      if (done) d.thresh = new_thresh;
      if (t > marker - 20 && t < marker + 120) {
        d.req.valid = true;
        d.req.write = true;
        d.req.addr = t & 127;
        d.req.wdata = new_pulse[t & 127];
      }
    });

    for (long long c = first; c < bench.now(); ++c) {
      const Record &r = bench.records()[c];
      if (!r.rsp.valid) continue;
      const long long request = c - first - MEM_RSP_LATENCY;
      // refused from the lock until o_plan_done, and on while an old-bank pulse plays
      const bool expect_err = request >= marker - 10 && (request <= marker + 34 || request <= last_old_play);
      if (r.rsp.err) ++refused;
      if (r.rsp.err != expect_err) {
        ++wrong_answers;
        if (std::getenv("CFR_TRACE"))
          std::printf("offset %d marker %lld last old play %lld write at %lld err %d\n", offset, marker,
                      last_old_play, request, r.rsp.err);
      }
    }
    if (check_landing(bench, s, first, expected, 0, 2 * (long long)s.valid.size())) ok = false;

    // back to the old bank, whose words the late writes may have changed
    plan.thresh = new_thresh;
    for (int c = 0; c < 80; ++c) bench.clock(idle_drive(plan));
    write_shadow(bench, plan, old_pulse);
    plan.thresh = 9000;
    flip_plan(bench, plan);
    write_shadow(bench, plan, new_pulse);
  }
  if (wrong_answers) {
    bench.fail(std::to_string(wrong_answers) + " write answers differ from the lock and drain windows");
    ok = false;
  }
  if (refused == 0) {
    bench.fail("no write was refused during lock and drain");
    ok = false;
  }
  detail = std::to_string(refused) + " writes refused,";
  return finish(bench, detail, ok);
}

// reads of the shadow bank during a sustained cluster answer in four clocks with the written word
bool test_shadow_read(Context &ctx, std::string &detail) {
  Bench bench(ctx.args, ctx.generators, ctx.stage, ctx.clip, ctx.judge_invariant);
  Plan plan;
  plan.thresh = 8000;
  plan.cfg.window = 2;
  const std::vector<uint32_t> shadow = marked_pulse(ctx.pulse, 11);
  load_banks(bench, plan, ctx.pulse, shadow);

  const long long beats = 900;
  Stimulus s(beats);
  for (long long clock = 20; clock < beats - 20; clock += 3) add_spike(s, 2 * clock, 13000.0, clock * 0.1, false);
  std::mt19937_64 rng(5);
  std::vector<uint32_t> taps;
  const long long first = play(bench, s, plan, [&](long long t, Drive &d) {
    if (t < 40 || t >= beats) return;
    d.req.valid = true;
    d.req.addr = rng() & 127;
    taps.push_back(d.req.addr);
  });

  size_t seen = 0;
  bool ok = true;
  long long busy = 0;
  for (long long c = first; c < bench.now(); ++c) {
    const Record &r = bench.records()[c];
    if (r.rsp.valid) {
      if (seen >= taps.size() || r.rsp.err || r.rsp.rdata != shadow[taps[seen]]) ok = false;
      if (c - first - MEM_RSP_LATENCY != 40 + (long long)seen) ok = false;
      ++seen;
    }
    busy += r.peak_drop;
  }
  if (seen != taps.size()) ok = false;
  if (!ok) bench.fail("shadow reads: " + std::to_string(seen) + " of " + std::to_string(taps.size()) + " answered right");
  detail = std::to_string(seen) + " reads, " + std::to_string(busy) + " drops in the cluster,";
  return finish(bench, detail, ok && busy > 0);
}

// random traffic on a fixed seed, with window, bypass and valid changes
bool random_traffic(Context &ctx, std::string &detail, uint64_t seed, bool with_flush) {
  Bench bench(ctx.args, ctx.generators, ctx.stage, ctx.clip, ctx.judge_invariant);
  std::mt19937_64 rng(seed);
  Plan plan;
  plan.thresh = 7000 + rng() % 3000;
  plan.cfg.window = 2 + rng() % 15;
  if (ctx.thresh >= 0) plan.thresh = ctx.thresh;
  if (ctx.window >= 0) plan.cfg.window = ctx.window;
  load_banks(bench, plan, ctx.pulse, marked_pulse(ctx.pulse, 15));

  const long long beats = 6000;
  Stimulus s(beats);
  add_noise(s, rng, 2200.0);
  std::uniform_int_distribution<long long> where(0, 2 * beats - 1);
  for (int p = 0; p < 120; ++p) add_spike(s, where(rng), 6000.0 + rng() % 9000, (rng() % 628) / 100.0, rng() & 1);

  // a few bursts denser than the generators
  for (int burst = 0; burst < 3; ++burst) {
    const long long start = where(rng);
    for (int p = 0; p < 30; ++p) add_spike(s, start + 7 * p, 11000.0 + rng() % 4000, p * 0.9, false);
  }
  for (long long t = 0; t < beats; ++t)
    if (rng() % 97 == 0) s.valid[t] = false;

  // shadow writes take taps of valid pulses, so a flipped-in bank still cancels
  const std::vector<uint32_t> pulses[3] = {ctx.pulse, marked_pulse(ctx.pulse, 15), marked_pulse(ctx.pulse, -15)};
  CfrConfig cfg = plan.cfg;
  long long flush_until = -10;
  long long flushes = 0, plan_changes = 0;
  std::vector<long long> flush_ends;
  bool locked = false;
  long long marker_at = -1;
  const long long first = play(bench, s, plan, [&](long long t, Drive &d) {
    if (rng() % 300 == 0 && ctx.window < 0) cfg.window = rng() % 32;
    if (rng() % 500 == 0) cfg.bypass = !cfg.bypass;
    if (cfg.bypass && rng() % 40 == 0) cfg.bypass = false;
    d.cfg = cfg;
    if (rng() % 7 == 0) {
      d.req.valid = true;
      d.req.write = rng() & 1;
      d.req.addr = rng() & 0xfff;
      d.req.wdata = pulses[rng() % 3][d.req.addr & 127];
    }
    if (rng() % 200 == 0) d.beat.sym = true;

    // plan changes, locked from a few clocks before the marker until o_plan_done
    const Record &last = bench.records().back();
    if (locked && (last.plan_done || last.flush)) {
      locked = false;
      ++plan_changes;
    }
    if (!locked && t < beats - 200 && rng() % 1200 == 0) {
      locked = true;
      plan.thresh = ctx.thresh >= 0 ? ctx.thresh : 7000 + rng() % 3000;
      marker_at = t + 3 + rng() % 8;
    }
    d.thresh = plan.thresh;
    d.lock = d.inflight = locked;
    if (locked && t == marker_at) d.beat.sym = d.beat.flip = true;

    if (with_flush) {
      if (t < beats && flush_until < t && rng() % 700 == 0) {
        flush_until = t + rng() % 4;
        ++flushes;
      }
      if (t <= flush_until) d.flush = true;
      if (flush_until >= 0 && t == flush_until + 1) flush_ends.push_back(t);
    }
  });

  // after a flush the output stays invalid until a latency after the first valid input beat
  bool ok = true;
  for (long long end : flush_ends) {
    long long first_in = -1;
    for (long long c = first + end; c < bench.now(); ++c)
      if (bench.records()[c].in.valid && !bench.records()[c].flush) {
        first_in = c;
        break;
      }
    if (first_in < 0) continue;
    for (long long c = first + end; c < std::min(first_in + bench.latency(), bench.now()); ++c)
      if (bench.records()[c].out.valid) {
        bench.fail("valid output " + std::to_string(c - first_in) + " clocks after the first beat after flush");
        ok = false;
        break;
      }
  }
  long long peaks = 0;
  for (long long c = first; c < bench.now(); ++c) peaks += bench.records()[c].peak_det;
  detail = std::to_string(peaks) + " peaks, " + std::to_string(plan_changes) + " plan changes" +
           (with_flush ? ", " + std::to_string(flushes) + " flushes," : ",");
  return finish(bench, detail, ok && peaks > 0 && plan_changes > 0 && (!with_flush || flushes > 0));
}

// flush while a plan is in flight completes its flip
bool test_flush_inflight(Context &ctx, std::string &detail) {
  Bench bench(ctx.args, ctx.generators, ctx.stage, ctx.clip, ctx.judge_invariant);
  Plan plan;
  plan.thresh = 9000;
  plan.cfg.window = 8;
  const std::vector<uint32_t> other = marked_pulse(ctx.pulse, -40);
  load_banks(bench, plan, ctx.pulse, other);
  bool ok = true;
  int flips = 0;

  for (int delay : {1, 10, 33, 34, 50}) {
    const bool bank_before = bench.model().active_bank();
    Drive d = idle_drive(plan);
    d.lock = d.inflight = true;
    d.thresh = 8000;
    bench.clock(d);
    d.beat.valid = true;
    d.beat.sym = d.beat.flip = true;
    bench.clock(d);
    d.beat = Beat{};
    for (int c = 1; c < delay; ++c) bench.clock(d);
    d.flush = true;
    bench.clock(d);
    bench.clock(d);
    Drive after = idle_drive(plan);
    after.thresh = 8000;
    for (int c = 0; c < 40; ++c) bench.clock(after);
    if (bench.records().back().bank == bank_before) ok = false;
    else ++flips;

    // the new bank and threshold apply to the traffic after the flush
    Stimulus s(200);
    add_spike(s, 2 * 50 + 1, 12000.0, 0.4, false);
    plan.thresh = 8000;
    const std::vector<uint32_t> &played = (flips & 1) ? other : ctx.pulse;
    const long long first = play(bench, s, plan);
    int det = 0;
    for (long long c = first; c < bench.now(); ++c) det += bench.records()[c].peak_det;
    if (det != 1) ok = false;
    if (check_landing(bench, s, first, {expect_peak(s, 101, 8000, played)}, 0, 400)) ok = false;
    plan.thresh = 9000;
  }
  if (!ok) bench.fail("flush in flight: " + std::to_string(flips) + " of 5 flips completed");
  detail = std::to_string(flips) + " flips by flush,";
  return finish(bench, detail, ok);
}

// pulses that push samples near full scale over it
bool test_saturation(Context &ctx, std::string &detail) {
  Bench bench(ctx.args, ctx.generators, ctx.stage, ctx.clip, ctx.judge_invariant);
  bench.expect_clip();
  Plan plan;
  plan.thresh = 6000;
  plan.cfg.window = 16;
  load_banks(bench, plan, ctx.pulse, ctx.pulse);

  std::mt19937_64 rng(21);
  Stimulus s(3000);
  for (long long n = 40; n < 5900; n += 37 + rng() % 40) {
    const double phase = (rng() % 628) / 100.0;
    add_spike(s, n, 32000.0, phase, false);
    for (int d = 1; d <= 4; ++d) add_spike(s, n + d, (d & 1 ? -1 : 1) * 31000.0, phase, false);
  }
  const long long first = play(bench, s, plan);
  long long saturated = 0;
  for (long long c = first; c < bench.now(); ++c) saturated += bench.records()[c].sat;
  detail = std::to_string(saturated) + " saturated samples,";
  return finish(bench, detail, saturated > 0);
}

// steps that drive the interpolated midpoints past full scale, both signs, so the
// saturated midpoint is larger than the samples beside it and becomes the peak
bool test_interp_saturation(Context &ctx, std::string &detail) {
  Bench bench(ctx.args, ctx.generators, ctx.stage, ctx.clip, ctx.judge_invariant);
  Plan plan;
  plan.thresh = 6000;
  plan.cfg.window = 4;
  load_banks(bench, plan, ctx.pulse, ctx.pulse);

  Stimulus s(2000);
  for (long long n = 64, k = 0; n < 3800; n += 90, ++k) {
    const double sign = (k & 1) ? 1.0 : -1.0;
    const int offset = int(k % 4);
    for (int d = -3; d <= 4; ++d) {
      const double level = (d == 0 || d == 1) ? sign * 30000.0 : -sign * 26000.0;
      const double scale = (d < -1 || d > 2) ? 0.5 : 1.0;
      s.add(n + offset + d, level * scale, (k & 2) ? level * scale : 0.0);
    }
  }
  const long long first = play(bench, s, plan);
  long long peaks = 0;
  for (long long c = first; c < bench.now(); ++c) peaks += bench.records()[c].peak_det;
  detail = std::to_string(peaks) + " peaks,";
  return finish(bench, detail, peaks > 0);
}

// a stretch of the two-carrier OFDM stimulus at the operating point threshold
bool test_ofdm(Context &ctx, std::string &detail) {
  std::vector<int16_t> raw(4 * 40000);
  FILE *file = ctx.stimulus_path.empty() ? nullptr : std::fopen(ctx.stimulus_path.c_str(), "rb");
  const size_t got = file ? std::fread(raw.data(), sizeof(int16_t), raw.size(), file) : 0;
  if (file) std::fclose(file);
  if (got != raw.size()) {
    detail = "no OFDM stimulus at '" + ctx.stimulus_path + "'";
    return false;
  }

  Bench bench(ctx.args, ctx.generators, ctx.stage, ctx.clip, ctx.judge_invariant);
  Plan plan;
  plan.thresh = 13723;
  plan.cfg.window = 8;
  load_banks(bench, plan, ctx.pulse, ctx.pulse);
  Stimulus s(raw.size() / 4);
  for (size_t n = 0; n < s.samples.size(); ++n) {
    s.samples[n].i = raw[2 * n];
    s.samples[n].q = raw[2 * n + 1];
  }
  const long long first = play(bench, s, plan);
  long long peaks = 0;
  for (long long c = first; c < bench.now(); ++c) peaks += bench.records()[c].peak_det;
  detail = std::to_string(peaks) + " peaks,";
  return finish(bench, detail, peaks > 0);
}

// peaks of one carrier, wider than the main lobe of the two-carrier pulse, so their
// shoulders stay above threshold plus regrowth and only the input term of the bound holds
bool test_shoulder_peaks(Context &ctx, std::string &detail) {
  Bench bench(ctx.args, ctx.generators, ctx.stage, ctx.clip, ctx.judge_invariant);
  bench.expect_clip();
  Plan plan;
  plan.thresh = 8000;
  plan.cfg.window = 16;
  load_banks(bench, plan, ctx.pulse, ctx.pulse);

  const double step = 2.0 * M_PI * 50.01 / 737.28;
  const double sigma = 6.0;
  const int spacing = 80;
  const int episodes = 16;
  Stimulus s(40 + episodes * spacing);
  for (int e = 0; e < episodes; ++e) {
    const double centre = 2.0 * (40 + e * spacing) + 0.25 * (e % 4);
    const double amplitude = (e & 4) ? 12000.0 : 10000.0;
    const double sign = (e & 8) ? -1.0 : 1.0;
    for (long long n = llround(centre) - 40; n <= llround(centre) + 40; ++n) {
      const double envelope = amplitude * std::exp(-(n - centre) * (n - centre) / (2.0 * sigma * sigma));
      const double phase = sign * step * n + 0.7 * e;
      s.add(n, envelope * std::cos(phase), envelope * std::sin(phase));
    }
  }
  const long long first = play(bench, s, plan);
  long long peaks = 0, dropped = 0;
  for (long long c = first; c < bench.now(); ++c) {
    peaks += bench.records()[c].peak_det;
    dropped += bench.records()[c].peak_drop;
  }
  const bool ok = peaks >= episodes && dropped == 0 && bench.shoulders_over_threshold() > 0;
  if (!ok)
    bench.fail(std::to_string(peaks) + " peaks, " + std::to_string(dropped) + " dropped, " +
               std::to_string(bench.shoulders_over_threshold()) + " shoulder samples over threshold plus regrowth");
  detail = std::to_string(peaks) + " peaks, " + std::to_string(bench.shoulders_over_threshold()) +
           " shoulder samples over threshold plus regrowth,";
  return finish(bench, detail, ok);
}

// the accuracy of the excess reciprocal that the peak-point bound relies on, over every
// mantissa, with the seed table and Newton step of the excess table
bool test_rsqrt_accuracy(Context &, std::string &detail) {
  double above = 0.0, below = 0.0;
  for (uint64_t m16 = 16384; m16 < 65536; ++m16) {
    const uint64_t index = m16 >> 8;
    const uint64_t y0 = uint64_t(std::floor(32768.0 / std::sqrt((index + 0.5) / 64.0) + 0.5));
    const uint64_t u = (y0 * y0) >> 15;
    const int64_t difference = (int64_t(3) << 29) - int64_t(m16 * u);
    const uint64_t w16 = difference < 0 ? 0 : uint64_t(difference) >> 15;
    const double y1 = double((y0 * w16) >> 15);
    // every M that truncates to this m16
    const double low = std::ldexp(1.0, 30) / std::sqrt(std::ldexp(double(m16 + 1), 16));
    const double high = std::ldexp(1.0, 30) / std::sqrt(std::ldexp(double(m16), 16));
    above = std::max(above, y1 / low - 1.0);
    below = std::max(below, 1.0 - y1 / high);
  }
  char text[128];
  std::snprintf(text, sizeof text, "y1 from %.2e below to %.2e above 2^30/sqrt(M)", below, above);
  detail = text;
  return above < std::ldexp(1.0, -13);
}

// reset in mid-traffic, then an access in the first clock after it
bool test_reset_mid_traffic(Context &ctx, std::string &detail) {
  Bench bench(ctx.args, ctx.generators, ctx.stage, ctx.clip, ctx.judge_invariant);
  Plan plan;
  plan.thresh = 8000;
  plan.cfg.window = 6;
  const std::vector<uint32_t> shadow = marked_pulse(ctx.pulse, 23);
  load_banks(bench, plan, ctx.pulse, shadow);
  bool ok = true;

  std::mt19937_64 rng(11);
  Stimulus s(400);
  add_noise(s, rng, 2000.0);
  for (int p = 0; p < 10; ++p) add_spike(s, 60 * p + 17, 15000.0, p, false);
  play(bench, s, plan);

  // reset while peaks are in flight
  for (long long t = 0; t < 100; ++t) {
    Drive d = idle_drive(plan);
    d.beat = s.beat(t);
    bench.clock(d);
  }
  bench.reset_midway(3);

  // bank 1 is the shadow again and still holds the pulse written before the reset
  Drive read = idle_drive(plan);
  read.req.valid = true;
  read.req.addr = 3;
  const long long read_clock = bench.now();
  bench.clock(read);
  const long long first = play(bench, s, plan);
  const Record &answer = bench.records()[read_clock + MEM_RSP_LATENCY];
  if (!answer.rsp.valid || answer.rsp.err || answer.rsp.rdata != ctx.pulse[3]) {
    bench.fail("read in the first clock after reset");
    ok = false;
  }

  // with the reset threshold of 0xFFFF there is no peak and the output is the input delayed
  int peaks = 0;
  long long compared = 0;
  for (long long c = first; c < bench.now(); ++c) {
    const Record &r = bench.records()[c];
    peaks += r.peak_det;
    if (r.bank) ok = false;
    const long long t = c - first - bench.latency();
    if (t < 0 || t >= (long long)s.valid.size()) continue;
    const Beat want = s.beat(t);
    if (r.out.valid != want.valid || r.out.sample[0] != want.sample[0] || r.out.sample[1] != want.sample[1]) ok = false;
    ++compared;
  }
  if (peaks || compared == 0) ok = false;
  if (!ok) bench.fail("after reset: " + std::to_string(peaks) + " peaks, bank or samples differ");
  detail = std::to_string(compared) + " beats passed unchanged after reset,";
  return finish(bench, detail, ok);
}

// output clip

int64_t power_of(const Iq &v) { return int64_t(v.i) * v.i + int64_t(v.q) * v.q; }

// the record of the clock in which input beat t of a stimulus played from clock first leaves
const Record &output_of(Bench &bench, long long first, long long t) {
  return bench.records()[first + t + bench.latency()];
}

void set_run(Stimulus &s, long long from, long long length, const Iq &value) {
  for (long long n = std::max(0LL, from); n < from + length && n < (long long)s.samples.size(); ++n)
    s.samples[n] = value;
}

// a clipped sample lies under its threshold and within this distance of it, unclipped ones are unchanged
constexpr double kClipShortfall = 10.0;

bool clipped_right(const Iq &y, uint16_t thresh) {
  const double magnitude = std::sqrt(double(power_of(y)));
  const bool under = thresh == 0 ? y == Iq{} : power_of(y) < int64_t(thresh) * thresh;
  return under && magnitude >= thresh - kClipShortfall;
}

// threshold 0 clips every sample to zero, 46341 and above lets even full scale through
bool test_clip_threshold_edges(Context &ctx, std::string &detail) {
  Bench bench(ctx.args, ctx.generators, ctx.stage, ctx.clip, ctx.judge_invariant);
  bench.expect_clip();
  Plan plan;
  plan.thresh = 0;
  plan.cfg.window = 16;
  load_banks(bench, plan, ctx.pulse, ctx.pulse);

  std::mt19937_64 rng(61);
  const long long beats = 700;
  Stimulus s(beats);
  add_noise(s, rng, 2000.0);
  for (int p = 0; p < 8; ++p) add_spike(s, 140 * p + 60, 9000.0 + 2000.0 * p, p, p & 1);
  const Iq corners[] = {{-32768, -32768}, {-32768, 0}, {0, -32768}, {32767, -32768}, {-32768, 32767}, {32767, 32767}};
  for (int k = 0; k < 6; ++k) set_run(s, 1200 + 30 * k, 3, corners[k]);

  long long nonzero = 0, zeroed = 0;
  long long first = play(bench, s, plan);
  for (long long t = 0; t < beats; ++t) {
    const Record &r = output_of(bench, first, t);
    for (int lane = 0; lane < 2 && r.out.valid; ++lane) nonzero += r.out.sample[lane] != Iq{};
    zeroed += r.clip;
  }

  long long changed = 0, clipped_high = 0, peaks_high = 0;
  for (uint16_t thresh : {uint16_t(46341), uint16_t(65535)}) {
    plan.thresh = thresh;
    flip_plan(bench, plan);
    first = play(bench, s, plan);
    for (long long t = 0; t < beats; ++t) {
      const Record &r = output_of(bench, first, t);
      const Beat want = s.beat(t);
      changed += !r.out.valid || r.out.sample[0] != want.sample[0] || r.out.sample[1] != want.sample[1];
    }
    for (long long c = first; c < bench.now(); ++c) {
      clipped_high += bench.records()[c].clip;
      peaks_high += bench.records()[c].peak_det;
    }
  }
  const bool ok = nonzero == 0 && zeroed > 0 && changed == 0 && clipped_high == 0 && peaks_high == 0;
  if (!ok)
    bench.fail("threshold 0: " + std::to_string(nonzero) + " nonzero samples, threshold 46341 and 65535: " +
               std::to_string(changed) + " beats changed, " + std::to_string(clipped_high) + " clipped, " +
               std::to_string(peaks_high) + " peaks");
  detail = std::to_string(zeroed) + " samples clipped to zero at threshold 0, " + std::to_string(2 * beats) +
           " beats unchanged at 46341 and 65535,";
  return finish(bench, detail, ok);
}

// full-scale samples, and pulses that saturate samples before the clip
bool test_clip_full_scale(Context &ctx, std::string &detail) {
  Bench bench(ctx.args, ctx.generators, ctx.stage, ctx.clip, ctx.judge_invariant);
  bench.expect_clip();
  Plan plan;
  plan.thresh = 6000;
  plan.cfg.window = 16;
  load_banks(bench, plan, ctx.pulse, ctx.pulse);

  Stimulus s(2600);
  const Iq corners[] = {{-32768, -32768}, {-32768, 0}, {0, -32768}, {32767, -32768}, {-32768, 32767}, {32767, 32767}};
  std::vector<long long> corner_at;
  for (int k = 0; k < 6; ++k) {
    corner_at.push_back(2 * (40 + 80 * k));
    set_run(s, corner_at.back(), 4, corners[k]);
  }
  std::mt19937_64 rng(67);
  for (long long n = 1200; n < 5000; n += 37 + rng() % 40) {
    const double phase = (rng() % 628) / 100.0;
    add_spike(s, n, 32000.0, phase, false);
    for (int d = 1; d <= 4; ++d) add_spike(s, n + d, (d & 1 ? -1 : 1) * 31000.0, phase, false);
  }
  const long long first = play(bench, s, plan);

  // a saturated sample has a full-scale part, far above the threshold, so it is clipped as well
  long long saturated = 0, clipped = 0, both = 0, short_beats = 0, corner_wrong = 0;
  for (long long c = first; c < bench.now(); ++c) {
    const Record &r = bench.records()[c];
    saturated += r.sat;
    clipped += r.clip;
    both += r.sat && r.clip;
    short_beats += r.clip < r.sat;
  }
  for (long long n : corner_at)
    for (long long k = 0; k < 4; ++k) {
      const Record &r = output_of(bench, first, (n + k) / 2);
      corner_wrong += !r.out.valid || !clipped_right(r.out.sample[(n + k) & 1], plan.thresh);
    }
  const bool ok = saturated > 0 && both > 0 && short_beats == 0 && corner_wrong == 0;
  if (!ok)
    bench.fail(std::to_string(short_beats) + " beats with fewer clipped than saturated samples, " +
               std::to_string(corner_wrong) + " full-scale samples not clipped to the threshold");
  detail = std::to_string(saturated) + " saturated samples, " + std::to_string(clipped) + " clipped, " +
           std::to_string(both) + " beats with both,";
  return finish(bench, detail, ok);
}

// runs of one value at a power of exactly T^2 and T^2 + 1, judged away from the peaks at their edges
bool test_clip_power_edges(Context &ctx, std::string &detail) {
  Bench bench(ctx.args, ctx.generators, ctx.stage, ctx.clip, ctx.judge_invariant);
  bench.expect_clip();
  Plan plan;
  plan.thresh = 20000;
  plan.cfg.window = 16;
  load_banks(bench, plan, ctx.pulse, ctx.pulse);

  struct Case {
    uint16_t thresh;
    Iq value;
  };
  const std::vector<Case> cases = {{20000, {20000, 0}},  {20000, {20000, 1}},   {20000, {-12000, 16000}},
                                   {20000, {1, -20000}}, {20000, {0, -20000}},  {20000, {-16000, -12001}},
                                   {1, {1, 0}},          {1, {1, 1}},           {1, {0, -1}},
                                   {1, {-1, 1}}};
  const long long length = 300, gap = 100, edge = 80;
  long long kept = 0, clipped = 0, wrong = 0, count_wrong = 0;
  for (uint16_t thresh : {uint16_t(20000), uint16_t(1)}) {
    plan.thresh = thresh;
    flip_plan(bench, plan);
    std::vector<std::pair<long long, Iq>> runs;
    for (const Case &c : cases)
      if (c.thresh == thresh) runs.emplace_back(gap + (long long)runs.size() * (length + gap), c.value);
    Stimulus s((runs.size() * (length + gap) + gap) / 2 + 1);
    for (const auto &run : runs) set_run(s, run.first, length, run.second);
    const long long first = play(bench, s, plan);

    const int64_t limit = int64_t(thresh) * thresh;
    for (const auto &run : runs) {
      const bool over = power_of(run.second) > limit;
      for (long long n = run.first + edge; n < run.first + length - edge; ++n) {
        const Record &r = output_of(bench, first, n / 2);
        const Iq y = r.out.sample[n & 1];
        if (over) {
          ++clipped;
          wrong += y == run.second || !clipped_right(y, thresh);
        } else {
          ++kept;
          wrong += y != run.second;
        }
        if ((n & 1) && n - 1 >= run.first + edge) count_wrong += r.clip != (over ? 2 : 0);
      }
    }
  }
  const bool ok = wrong == 0 && count_wrong == 0 && kept > 0 && clipped > 0;
  if (!ok)
    bench.fail(std::to_string(wrong) + " samples and " + std::to_string(count_wrong) +
               " o_clip counts wrong at powers T^2 and T^2 + 1");
  detail = std::to_string(kept) + " samples at T^2 unchanged, " + std::to_string(clipped) + " at T^2 + 1 clipped,";
  return finish(bench, detail, ok);
}

// a beat with bypass set leaves unchanged and unclipped, however far above the threshold
bool test_clip_bypass(Context &ctx, std::string &detail) {
  Bench bench(ctx.args, ctx.generators, ctx.stage, ctx.clip, ctx.judge_invariant);
  bench.expect_clip();
  Plan plan;
  plan.thresh = 8000;
  plan.cfg.window = 8;
  load_banks(bench, plan, ctx.pulse, ctx.pulse);

  std::mt19937_64 rng(71);
  const long long beats = 1600;
  Stimulus s(beats);
  add_noise(s, rng, 2500.0);
  for (long long n = 50; n < 2 * beats; n += 120) add_spike(s, n, 15000.0, n * 0.01, n & 2);
  for (long long n = 200; n < 2 * beats; n += 400) set_run(s, n, 40, Iq{-7200, 9600});
  auto bypassed = [](long long t) {
    return (t >= 300 && t < 420) || (t >= 800 && t < 803) || t % 97 == 0 || (t >= 1200 && t < 1260);
  };
  const long long first = play(bench, s, plan, [&](long long t, Drive &d) { d.cfg.bypass = bypassed(t); });

  long long changed = 0, clipped_bypassed = 0, above = 0, bypassed_beats = 0;
  for (long long t = 0; t < beats; ++t) {
    if (!bypassed(t)) continue;
    ++bypassed_beats;
    const Record &r = output_of(bench, first, t);
    const Beat want = s.beat(t);
    changed += !r.out.valid || r.out.sample[0] != want.sample[0] || r.out.sample[1] != want.sample[1];
    clipped_bypassed += r.clip;
    for (int lane = 0; lane < 2; ++lane) above += power_of(want.sample[lane]) > int64_t(plan.thresh) * plan.thresh;
  }
  const bool ok = changed == 0 && clipped_bypassed == 0 && above > 0;
  if (!ok)
    bench.fail(std::to_string(changed) + " bypassed beats changed, " + std::to_string(clipped_bypassed) +
               " bypassed samples clipped");
  detail = std::to_string(bypassed_beats) + " bypassed beats with " + std::to_string(above) +
           " samples above the threshold passed unchanged,";
  return finish(bench, detail, ok);
}

// a plan marker inside runs above the threshold, each sample clipped against the threshold of its own beat
bool test_clip_plan_marker(Context &ctx, std::string &detail) {
  Bench bench(ctx.args, ctx.generators, ctx.stage, ctx.clip, ctx.judge_invariant);
  bench.expect_clip();
  Plan plan;
  plan.thresh = 12000;
  plan.cfg.window = 8;
  load_banks(bench, plan, ctx.pulse, ctx.pulse);

  // magnitudes 10500 and 13000, between and above the two thresholds of each change
  const Iq middle{8400, 6300}, high{-7800, 10400};
  struct Run {
    long long from, length;
    Iq value;
  };
  const std::vector<Run> runs = {{100, 360, middle}, {540, 860, high}, {1500, 400, middle}};
  const long long marker = 400, edge = 80;
  long long kept = 0, clipped_before = 0, clipped_after = 0, wrong = 0, thresh_wrong = 0;

  for (const auto &change : {std::make_pair(uint16_t(12000), uint16_t(9000)), std::make_pair(uint16_t(9000), uint16_t(11000))}) {
    plan.thresh = change.first;
    const uint16_t new_thresh = change.second;
    Stimulus s(1000);
    for (const Run &run : runs) set_run(s, run.from, run.length, run.value);

    bool locked = false, done = false;
    const long long first = play(bench, s, plan, [&](long long t, Drive &d) {
      if (t > 0 && bench.records().back().plan_done) {
        locked = false;
        done = true;
      }
      if (t == marker - 10) locked = true;
      d.lock = d.inflight = locked;
      if (locked || done) d.thresh = new_thresh;
      if (t == marker) d.beat.sym = d.beat.flip = true;
    });
    if (!done) bench.fail("no o_plan_done for the marker");

    for (const Run &run : runs)
      for (long long n = run.from + edge; n < run.from + run.length - edge; ++n) {
        const long long t = n / 2;
        const uint16_t thresh = t >= marker ? new_thresh : change.first;
        const Record &r = output_of(bench, first, t);
        const Iq y = r.out.sample[n & 1];
        thresh_wrong += r.thresh != thresh;
        if (power_of(run.value) <= int64_t(thresh) * thresh) {
          ++kept;
          wrong += y != run.value;
        } else {
          ++(t >= marker ? clipped_after : clipped_before);
          wrong += !clipped_right(y, thresh);
        }
      }
    plan.thresh = new_thresh;
    for (int c = 0; c < 10; ++c) bench.clock(idle_drive(plan));
  }
  const bool ok = wrong == 0 && thresh_wrong == 0 && kept > 0 && clipped_before > 0 && clipped_after > 0;
  if (!ok)
    bench.fail(std::to_string(wrong) + " samples not clipped against their own beat's threshold, " +
               std::to_string(thresh_wrong) + " beats with another threshold in the model");
  detail = std::to_string(clipped_before) + " samples clipped before the marker, " + std::to_string(clipped_after) +
           " after it, " + std::to_string(kept) + " unchanged,";
  return finish(bench, detail, ok);
}

// plan markers closer together than the stage latency over one run between the thresholds, each beat
// clipped against the threshold of the last marker at or before it
bool clip_markers(Context &ctx, std::string &detail, const std::vector<uint16_t> &thresholds,
                  const std::vector<long long> &markers, bool lock_each) {
  Bench bench(ctx.args, ctx.generators, ctx.stage, ctx.clip, ctx.judge_invariant);
  bench.expect_clip();
  Plan plan;
  plan.thresh = thresholds[0];
  plan.cfg.window = 8;
  load_banks(bench, plan, ctx.pulse, ctx.pulse);

  // magnitude 10500
  const Iq value{8400, 6300};
  const long long from = 2 * markers.front() - 200, length = 2 * (markers.back() - markers.front()) + 400, edge = 80;
  Stimulus s(markers.back() + 300);
  set_run(s, from, length, value);

  // locked from the clock before each marker until its o_plan_done, as the chain's plan lock does,
  // or from before the first marker until the last o_plan_done
  size_t next = 0;
  int done = 0;
  bool locked = false;
  uint16_t shadow = thresholds[0];
  const long long first = play(bench, s, plan, [&](long long t, Drive &d) {
    if (t > 0 && bench.records().back().plan_done) {
      ++done;
      if (lock_each) locked = false;
    }
    if (next < markers.size() && t == markers[next] - 1) {
      shadow = thresholds[next + 1];
      locked = true;
    }
    if (!lock_each) locked = t >= markers.front() - 1 && done < (int)markers.size();
    d.lock = d.inflight = locked;
    d.thresh = shadow;
    if (next < markers.size() && t == markers[next]) {
      d.beat.sym = d.beat.flip = true;
      ++next;
    }
  });
  if (done != (int)markers.size())
    bench.fail(std::to_string(done) + " o_plan_done pulses for " + std::to_string(markers.size()) + " markers");

  long long kept = 0, clipped = 0, wrong = 0, thresh_wrong = 0;
  for (long long n = from + edge; n < from + length - edge; ++n) {
    const long long t = n / 2;
    size_t k = 0;
    while (k < markers.size() && t >= markers[k]) ++k;
    const uint16_t thresh = thresholds[k];
    const Record &r = output_of(bench, first, t);
    const Iq y = r.out.sample[n & 1];
    thresh_wrong += r.thresh != thresh;
    if (power_of(value) <= int64_t(thresh) * thresh) {
      ++kept;
      wrong += y != value;
    } else {
      ++clipped;
      wrong += !clipped_right(y, thresh);
    }
  }
  const bool ok = wrong == 0 && thresh_wrong == 0 && kept > 0 && clipped > 0;
  if (!ok)
    bench.fail(std::to_string(wrong) + " samples not clipped against their own beat's threshold, " +
               std::to_string(thresh_wrong) + " beats with another threshold in the model");
  detail = std::to_string(markers.size()) + " markers, " + std::to_string(kept) + " samples unchanged, " +
           std::to_string(clipped) + " clipped,";
  return finish(bench, detail, ok);
}

// flushes in clipped traffic: nothing leaves until the first new beat does, and clipping goes on after it
bool test_clip_flush(Context &ctx, std::string &detail) {
  Bench bench(ctx.args, ctx.generators, ctx.stage, ctx.clip, ctx.judge_invariant);
  bench.expect_clip();
  Plan plan;
  plan.thresh = 8000;
  plan.cfg.window = 8;
  load_banks(bench, plan, ctx.pulse, ctx.pulse);

  std::mt19937_64 rng(73);
  const long long beats = 2000;
  Stimulus s(beats);
  add_noise(s, rng, 3000.0);
  for (long long n = 100; n < 2 * beats; n += 300) set_run(s, n, 60, Iq{6000, -8000});
  const std::vector<std::pair<long long, long long>> flushes = {{600, 602}, {1300, 1300}, {1450, 1451}};
  auto flushed = [&](long long t) {
    for (const auto &f : flushes)
      if (t >= f.first && t <= f.second) return true;
    return false;
  };
  const long long first = play(bench, s, plan, [&](long long t, Drive &d) { d.flush = flushed(t); });

  const long long latency = bench.latency();
  long long wrong = 0, before = 0, after = 0;
  for (const auto &f : flushes) {
    // beats that arrived before the flush's reach still leave, the next ones are gone
    for (long long c = f.first - 12; c <= f.first; ++c) wrong += !bench.records()[first + c].out.valid;
    for (long long c = f.first + 1; c < f.second + 1 + latency; ++c) {
      const Record &r = bench.records()[first + c];
      wrong += r.out.valid || r.clip != 0 || r.out.sample[0] != Iq{} || r.out.sample[1] != Iq{};
    }
    if (!bench.records()[first + f.second + 1 + latency].out.valid) ++wrong;
  }
  for (long long c = 0; c < flushes.front().first; ++c) before += bench.records()[first + c].clip;
  for (long long c = flushes.back().second + 1 + latency; c < beats + latency; ++c) after += bench.records()[first + c].clip;
  const bool ok = wrong == 0 && before > 0 && after > 0;
  if (!ok) bench.fail(std::to_string(wrong) + " clocks wrong around the flushes");
  detail = std::to_string(before) + " samples clipped before the first flush, " + std::to_string(after) +
           " after the last,";
  return finish(bench, detail, ok);
}

// clusters denser than the generators: every drop counted and logged, and the output still under the threshold
bool test_clip_dense_drops(Context &ctx, std::string &detail) {
  Bench bench(ctx.args, ctx.generators, ctx.stage, ctx.clip, ctx.judge_invariant);
  bench.expect_clip();
  Plan plan;
  plan.thresh = 8000;
  plan.cfg.window = 2;
  load_banks(bench, plan, ctx.pulse, marked_pulse(ctx.pulse, 20));

  // peaks three clocks apart, a cluster of midpoint peaks among them
  std::mt19937_64 rng(79);
  const int clusters = 4, per_cluster = 40;
  const long long spacing = 250;
  Stimulus s(40 + clusters * spacing + 100);
  std::vector<long long> centres;
  std::vector<double> magnitudes;
  for (int k = 0; k < clusters; ++k)
    for (int p = 0; p < per_cluster; ++p) {
      const long long n = 2 * (40 + k * spacing + 3 * p) + (p & 1);
      const bool midpoint = k == 2;
      add_spike(s, n, 12000.0 + rng() % 8000, (rng() % 628) / 100.0, midpoint);
      centres.push_back(n);
    }
  for (long long n : centres) {
    const long long j = 2 * n + (s.samples[n + 1] == s.samples[n] ? 1 : 0);
    magnitudes.push_back(std::hypot(point_value(s, j, false), point_value(s, j, true)));
  }

  std::vector<long long> free_from(ctx.generators, -1000);
  std::vector<size_t> expected_drops;
  for (size_t p = 0; p < centres.size(); ++p) {
    const long long n = centres[p];
    bool found = false;
    for (auto &f : free_from)
      if (f <= n / 2) {
        f = n / 2 + 64 + (n & 1);
        found = true;
        break;
      }
    if (!found) expected_drops.push_back(p);
  }

  const long long first = play(bench, s, plan);
  long long valid_before = 0;
  for (long long c = 0; c < first; ++c)
    if (bench.records()[c].in.valid && !bench.records()[c].flush) valid_before += 2;

  std::vector<DropRecord> logged;
  long long det = 0, drop = 0;
  for (long long c = first; c < bench.now(); ++c) {
    const Record &r = bench.records()[c];
    det += r.peak_det;
    drop += r.peak_drop;
    if (r.drop_valid) logged.push_back(r.drop);
  }
  bool ok = det == (long long)centres.size() && drop == (long long)expected_drops.size() &&
            logged.size() == expected_drops.size();
  for (size_t d = 0; ok && d < logged.size(); ++d) {
    const size_t p = expected_drops[d];
    if (logged[d].index != uint32_t(valid_before + centres[p]) || logged[d].stage != ctx.stage ||
        std::fabs(logged[d].magnitude - magnitudes[p]) > 3.0)
      ok = false;
  }

  // samples beside the drops that the clip brought under the threshold
  std::set<long long> beside_drops;
  for (size_t p : expected_drops)
    for (long long n = std::max(0LL, centres[p] - kDropReach); n <= centres[p] + kDropReach; ++n) {
      const Record &r = output_of(bench, first, n / 2);
      if (power_of(r.unclipped[n & 1]) > int64_t(plan.thresh) * plan.thresh) beside_drops.insert(n);
    }
  const long long beside = beside_drops.size();
  if (!ok)
    bench.fail("peaks " + std::to_string(det) + " dropped " + std::to_string(drop) + " logged " +
               std::to_string(logged.size()) + ", expected " + std::to_string(centres.size()) + "/" +
               std::to_string(expected_drops.size()));
  if (!bench.over().empty()) {
    bench.fail(std::to_string(bench.over().size()) + " samples over the threshold, the clip allows none");
    ok = false;
  }
  detail = std::to_string(drop) + " drops logged, " + std::to_string(beside) +
           " samples beside them above the threshold before the clip,";
  return finish(bench, detail, ok && drop > 0 && beside > 0);
}

struct Entry {
  const char *name;
  Test run;
};

std::set<std::string> known_issues(const std::string &path) {
  std::set<std::string> names;
  std::ifstream file(path);
  std::string line;
  while (std::getline(file, line)) {
    if (line.rfind("test|cfr-unit:", 0) != 0) continue;
    const size_t bar = line.find('|', 14);
    names.insert(line.substr(14, bar == std::string::npos ? std::string::npos : bar - 14));
  }
  return names;
}

}  // namespace

int main(int argc, char **argv) {
  std::vector<std::string> args(argv, argv + argc);

  std::string pulse_path, stimulus_path, result_file, known_path, only, suffix;
  int generators = 8;
  int stage = 0;
  bool clip = false, judge_invariant = false;
  int thresh_override = -1, window_override = -1;
  for (int a = 1; a + 1 < argc; ++a) {
    if (!std::strcmp(argv[a], "--pulse")) pulse_path = argv[++a];
    else if (!std::strcmp(argv[a], "--stimulus")) stimulus_path = argv[++a];
    else if (!std::strcmp(argv[a], "--result-file")) result_file = argv[++a];
    else if (!std::strcmp(argv[a], "--known-issues")) known_path = argv[++a];
    else if (!std::strcmp(argv[a], "--only")) only = argv[++a];
    else if (!std::strcmp(argv[a], "--generators")) generators = std::atoi(argv[++a]);
    else if (!std::strcmp(argv[a], "--stage")) stage = std::atoi(argv[++a]);
    else if (!std::strcmp(argv[a], "--clip")) clip = std::atoi(argv[++a]) != 0;
    else if (!std::strcmp(argv[a], "--judge-invariant")) judge_invariant = std::atoi(argv[++a]) != 0;
    else if (!std::strcmp(argv[a], "--thresh")) thresh_override = std::atoi(argv[++a]);
    else if (!std::strcmp(argv[a], "--window")) window_override = std::atoi(argv[++a]);
    else if (!std::strcmp(argv[a], "--suffix")) suffix = argv[++a];
  }

  Context ctx{args, generators, stage, clip, judge_invariant, stimulus_path, pulse_path, {}, thresh_override,
              window_override};
  try {
    ctx.pulse = load_pulse(pulse_path);
  } catch (const std::exception &e) {
    std::printf("FAIL setup: %s\n0 passed, 1 failed\n", e.what());
    if (!result_file.empty()) std::ofstream(result_file) << "0 passed, 1 failed\n";
    return 1;
  }

  std::vector<Entry> tests = {
      {"isolated_peaks", test_isolated_peaks},
      {"window_tie", test_window_tie},
      {"zero_threshold", test_zero_threshold},
      {"cluster_drops", test_cluster_drops},
      {"plan_change_mid_symbol", test_plan_change},
      {"shadow_read_in_cluster", test_shadow_read},
      {"flush_in_flight_plan", test_flush_inflight},
      {"reset_mid_traffic", test_reset_mid_traffic},
      {"saturation", test_saturation},
      {"interp_saturation", test_interp_saturation},
      {"ofdm_stretch", test_ofdm},
      {"random_seed_1", [](Context &c, std::string &d) { return random_traffic(c, d, 1, false); }},
      {"random_seed_2", [](Context &c, std::string &d) { return random_traffic(c, d, 2, false); }},
      {"random_seed_3", [](Context &c, std::string &d) { return random_traffic(c, d, 3, false); }},
      {"flush_mid_traffic_seed_4", [](Context &c, std::string &d) { return random_traffic(c, d, 4, true); }},
      {"flush_mid_traffic_seed_5", [](Context &c, std::string &d) { return random_traffic(c, d, 5, true); }},
      {"shoulder_peaks", test_shoulder_peaks},
      {"rsqrt_accuracy", test_rsqrt_accuracy},
  };
  const std::vector<Entry> clip_tests = {
      {"clip_threshold_edges", test_clip_threshold_edges},
      {"clip_full_scale", test_clip_full_scale},
      {"clip_power_edges", test_clip_power_edges},
      {"clip_bypass", test_clip_bypass},
      {"clip_plan_marker", test_clip_plan_marker},
      {"clip_close_markers",
       [](Context &c, std::string &d) { return clip_markers(c, d, {11000, 12000, 9000}, {300, 340}, true); }},
      // four markers 20 clocks apart under one lock, closer than the plan lock lets them come
      {"clip_marker_burst", [](Context &c, std::string &d) {
         return clip_markers(c, d, {11000, 12000, 9000, 11500, 9500}, {300, 320, 340, 360}, false);
       }},
      // four markers as close as the plan lock allows, the lock low for one clock after each o_plan_done
      {"clip_markers_lock_spacing", [](Context &c, std::string &d) {
         return clip_markers(c, d, {11000, 12000, 9000, 11500, 9500}, {300, 337, 374, 411}, true);
       }},
      {"clip_flush", test_clip_flush},
      {"clip_dense_drops", test_clip_dense_drops},
  };
  if (clip || judge_invariant) tests.insert(tests.end(), clip_tests.begin(), clip_tests.end());
  else std::printf("clip tests not run: the stage is built without the output clip\n");

  const std::set<std::string> known = known_path.empty() ? std::set<std::string>{} : known_issues(known_path);
  int passed = 0, failed = 0;
  std::vector<std::string> known_failed;
  // every test starts from its own random state
  int seed = 0;
  for (const Entry &test : tests) {
    ++seed;
    if (!only.empty() && only != test.name) continue;
    ctx.args = args;
    ctx.args.push_back("+verilator+seed+" + std::to_string(seed));
    std::string detail;
    bool ok = false;
    try {
      ok = test.run(ctx, detail);
    } catch (const std::exception &e) {
      detail += std::string(" exception: ") + e.what();
    }
    const std::string name = test.name + suffix;
    const bool is_known = known.count(name) > 0;
    std::printf("%s %s: %s\n", ok ? "PASS" : (is_known ? "KNOWN" : "FAIL"), name.c_str(), detail.c_str());
    std::fflush(stdout);
    if (ok) ++passed;
    else if (is_known) known_failed.push_back(name);
    else ++failed;
  }

  for (const auto &name : known_failed) std::printf("known issue, not counted: %s\n", name.c_str());
  char line[64];
  std::snprintf(line, sizeof line, "%d passed, %d failed", passed, failed);
  std::printf("%s\n", line);
  if (!result_file.empty()) std::ofstream(result_file) << line << "\n";
  return failed ? 1 : 0;
}
