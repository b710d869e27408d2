#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <memory>
#include <string>
#include <vector>

#include "Vcrb_cfr_target_top.h"
#include "crb_model_cfr.h"
#include "verilated.h"

using namespace crb;

namespace {

constexpr int kStages = 3;
constexpr int kGenerators = 8;
constexpr int kDropReach = 64;
constexpr int kViolationsListed = 10;

struct OverSample {
  long long index = 0;
  double over_lsb = 0.0;
  uint16_t thresh = 0;
};

struct Run {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vcrb_cfr_target_top> dut;
  std::vector<std::unique_ptr<CfrStageModel>> models;
  uint16_t thresh[kStages] = {};
  int window = 8;
  long long clock = 0;
  long long mismatches = 0;
  long long peaks[kStages] = {};
  long long drops[kStages] = {};
  long long saturations[kStages] = {};
  long long clips[kStages] = {};
  long long refused = 0;
  long long bound_checks = 0;
  long long peak_point_checks[kStages] = {};
  long long shoulders_over_threshold[kStages] = {};
  long long bound_violations[kStages] = {};
  double worst_margin[kStages] = {-1.0, -1.0, -1.0};

  // output invariant, on the rtl samples of the last stage
  long long out_samples = 0;
  long long judged = 0;
  double worst_over = -65536.0;
  std::vector<OverSample> over;
  std::vector<long long> drop_centres;

  void tick() {
    context->timeInc(1);
    dut->i_clk = 1;
    dut->eval();
    context->timeInc(1);
    dut->i_clk = 0;
    dut->eval();
  }

  // one clock on the rtl and on the three stage models
  Beat step(const Beat &in, bool inflight, bool lock, const MemReq &req) {
    dut->i_valid = in.valid;
    dut->i_sym = in.sym;
    dut->i_flip = in.flip;
    dut->i_sample0 = pack_iq(in.sample[0]);
    dut->i_sample1 = pack_iq(in.sample[1]);
    dut->i_window = window;
    for (int s = 0; s < kStages; ++s) {
      dut->i_thresh = (dut->i_thresh & ~(uint64_t(0xffff) << (16 * s))) | (uint64_t(thresh[s]) << (16 * s));
    }
    dut->i_plan_inflight = inflight;
    dut->i_plan_lock = lock;
    dut->i_req_valid = req.valid;
    dut->i_req_write = req.write;
    dut->i_req_addr = req.addr;
    dut->i_req_wdata = req.wdata;
    dut->eval();

    Beat beat = in;
    for (int s = 0; s < kStages; ++s) {
      CfrStageModel &model = *models[s];
      model.set_thresh(thresh[s]);
      model.set_config(CfrConfig{false, window});
      model.set_plan(inflight, lock);
      model.set_flush(false);
      MemReq stage_req = req;
      stage_req.valid = req.valid && ((req.addr >> 7) & 3) == uint32_t(s);
      stage_req.addr = req.addr & 127;
      model.mem_access(stage_req);
      beat = model.step(beat);

      // output bound of each stage before the clip, on the model, which the rtl matches bit for bit
      const CfrStageModel::Bound &bound = model.bound();
      for (int lane = 0; lane < 2; ++lane) {
        if (!beat.valid) continue;
        ++bound_checks;
        if (!bound.checked[lane]) {
          ++bound_violations[s];
          continue;
        }
        const Iq &unclipped = bound.unclipped[lane];
        const double magnitude = std::hypot(double(unclipped.i), double(unclipped.q)) / 32768.0;
        if (bound.peak_point[lane]) ++peak_point_checks[s];
        if (bound.shoulder[lane] && magnitude > bound.threshold_limit[lane] + 1e-12) ++shoulders_over_threshold[s];
        worst_margin[s] = std::max(worst_margin[s], magnitude - bound.limit[lane]);
        if (magnitude > bound.limit[lane] + 1e-12) ++bound_violations[s];
      }
      const int det = (dut->o_peak_det >> (2 * s)) & 3;
      const int drop = (dut->o_peak_drop >> (2 * s)) & 3;
      const int sat = (dut->o_sat >> (2 * s)) & 3;
      const int clip = (dut->o_clip >> (2 * s)) & 3;
      const CfrStageModel::Events &events = model.events();
      if (det != events.peak_det || drop != events.peak_drop || sat != events.sat || clip != events.clip)
        ++mismatches;
      peaks[s] += det;
      drops[s] += drop;
      saturations[s] += sat;
      clips[s] += clip;

      const bool drop_valid = (dut->o_drop_valid >> s) & 1;
      const uint32_t drop_index = dut->o_drop_index[s];
      if (drop_valid != events.drop_valid || (drop_valid && drop_index != events.drop.index)) ++mismatches;
      if (drop_valid) drop_centres.push_back(drop_index);
    }

    Beat out;
    out.valid = dut->o_valid;
    out.sample[0] = unpack_iq(dut->o_sample0);
    out.sample[1] = unpack_iq(dut->o_sample1);
    if (out.valid != beat.valid || out.sample[0] != beat.sample[0] || out.sample[1] != beat.sample[1]) {
      if (mismatches < 5)
        std::fprintf(stderr, "clock %lld: rtl %08x %08x, model %08x %08x\n", clock, pack_iq(out.sample[0]),
                     pack_iq(out.sample[1]), pack_iq(beat.sample[0]), pack_iq(beat.sample[1]));
      ++mismatches;
    }
    if (out.valid) judge(out, models[kStages - 1]->bound());
    if (dut->o_rsp_err) ++refused;
    tick();
    ++clock;
    return out;
  }

  void judge(const Beat &out, const CfrStageModel::Bound &bound) {
    for (int lane = 0; lane < 2; ++lane) {
      const long long index = out_samples++;
      if (!bound.judged[lane]) continue;
      ++judged;
      const int64_t i = out.sample[lane].i, q = out.sample[lane].q, limit = int64_t(bound.thresh) + 1;
      const double over_lsb = std::hypot(double(i), double(q)) - bound.thresh;
      worst_over = std::max(worst_over, over_lsb);
      if (i * i + q * q > limit * limit) over.push_back(OverSample{index, over_lsb, bound.thresh});
    }
  }

  // a sample over the tolerance needs a dropped peak of any stage centred near it
  long long excused(std::vector<OverSample> &violations) {
    std::sort(drop_centres.begin(), drop_centres.end());
    long long count = 0;
    for (const OverSample &sample : over) {
      const auto near = std::lower_bound(drop_centres.begin(), drop_centres.end(), sample.index - kDropReach);
      if (near != drop_centres.end() && *near <= sample.index + kDropReach) ++count;
      else violations.push_back(sample);
    }
    return count;
  }

  void idle(int clocks, bool inflight = false, bool lock = false) {
    for (int c = 0; c < clocks; ++c) step(Beat{}, inflight, lock, MemReq{});
  }

  void write_pulse(const std::vector<uint32_t> &pulse) {
    for (int s = 0; s < kStages; ++s)
      for (int k = 0; k < 128; ++k) {
        MemReq req;
        req.valid = req.write = true;
        req.addr = (s << 7) | k;
        req.wdata = pulse[k];
        step(Beat{}, false, false, req);
      }
    idle(8);
  }

  void flip() {
    idle(1, true, true);
    Beat marker;
    marker.valid = marker.sym = marker.flip = true;
    step(marker, true, true, MemReq{});
    idle(kStages * 80, true, true);
    idle(4);
  }
};

std::vector<uint32_t> load_pulse(const char *path) {
  std::ifstream file(path);
  std::vector<uint32_t> words;
  std::string line;
  while (std::getline(file, line))
    if (!line.empty() && line[0] != '#') words.push_back(uint32_t(std::stoul(line, nullptr, 16)));
  return words;
}

}  // namespace

int main(int argc, char **argv) {
  const char *stimulus_path = nullptr, *pulse_path = nullptr, *out_path = nullptr;
  Run run;
  for (int a = 1; a + 1 < argc; ++a) {
    if (!std::strcmp(argv[a], "--stimulus")) stimulus_path = argv[++a];
    else if (!std::strcmp(argv[a], "--pulse")) pulse_path = argv[++a];
    else if (!std::strcmp(argv[a], "--out")) out_path = argv[++a];
    else if (!std::strcmp(argv[a], "--window")) run.window = std::atoi(argv[++a]);
    else if (!std::strcmp(argv[a], "--thresh")) {
      if (std::sscanf(argv[++a], "%hu,%hu,%hu", &run.thresh[0], &run.thresh[1], &run.thresh[2]) != 3) {
        std::fprintf(stderr, "cfr target: --thresh needs three values\n");
        return 2;
      }
    }
  }
  if (!stimulus_path || !pulse_path || !out_path) {
    std::fprintf(stderr, "usage: --stimulus FILE --pulse FILE --out FILE --thresh A,B,C --window W\n");
    return 2;
  }
  const std::vector<uint32_t> pulse = load_pulse(pulse_path);
  if (pulse.size() != 128) {
    std::fprintf(stderr, "cfr target: %s does not hold 128 taps\n", pulse_path);
    return 2;
  }
  std::vector<int16_t> raw;
  {
    FILE *file = std::fopen(stimulus_path, "rb");
    if (!file) {
      std::perror(stimulus_path);
      return 2;
    }
    int16_t word[1024];
    size_t got;
    while ((got = std::fread(word, sizeof(int16_t), 1024, file)) > 0) raw.insert(raw.end(), word, word + got);
    std::fclose(file);
  }
  const long long beats = raw.size() / 4;

  run.context.reset(new VerilatedContext);
  run.context->commandArgs(argc, argv);
  run.context->fatalOnError(false);
  run.dut.reset(new Vcrb_cfr_target_top(run.context.get()));
  for (int s = 0; s < kStages; ++s) run.models.emplace_back(new CfrStageModel(s, kGenerators, s == kStages - 1));
  run.dut->i_rst_n = 0;
  for (int c = 0; c < 4; ++c) run.tick();
  run.dut->i_rst_n = 1;

  // both banks hold the plan pulse, and the plan thresholds are active
  const auto started = std::chrono::steady_clock::now();
  run.write_pulse(pulse);
  run.flip();
  run.write_pulse(pulse);
  run.flip();
  const long long setup_refused = run.refused;

  std::vector<int16_t> output;
  output.reserve(raw.size());
  int latency = 0;
  for (const auto &model : run.models) latency += model->latency();
  for (long long t = 0; t < beats + latency; ++t) {
    Beat in;
    if (t < beats) {
      in.valid = true;
      for (int lane = 0; lane < 2; ++lane) {
        in.sample[lane].i = raw[4 * t + 2 * lane];
        in.sample[lane].q = raw[4 * t + 2 * lane + 1];
      }
    }
    const Beat out = run.step(in, false, false, MemReq{});
    if (t >= latency) {
      if (!out.valid) ++run.mismatches;
      for (int lane = 0; lane < 2; ++lane) {
        output.push_back(out.sample[lane].i);
        output.push_back(out.sample[lane].q);
      }
    }
  }
  const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
  run.dut->final();

  FILE *file = std::fopen(out_path, "wb");
  if (!file) {
    std::perror(out_path);
    return 2;
  }
  std::fwrite(output.data(), sizeof(int16_t), output.size(), file);
  std::fclose(file);

  std::vector<OverSample> violations;
  const long long excused = run.excused(violations);

  std::printf("{\"clocks\": %lld, \"seconds\": %.1f, \"model_mismatches\": %lld, \"setup_refused\": %lld, "
              "\"assertion_errors\": %d, \"invariant_checks\": %lld, \"stages\": [",
              run.clock, seconds, run.mismatches, setup_refused, run.context->gotError() ? 1 : 0, run.bound_checks);
  for (int s = 0; s < kStages; ++s)
    std::printf("%s{\"thresh\": %u, \"peaks\": %lld, \"dropped\": %lld, \"saturated\": %lld, \"clipped\": %lld, "
                "\"peak_point_checks\": %lld, \"shoulders_over_threshold\": %lld, \"worst_margin_lsb\": %.2f, "
                "\"invariant_violations\": %lld}",
                s ? ", " : "", run.thresh[s], run.peaks[s], run.drops[s], run.saturations[s], run.clips[s],
                run.peak_point_checks[s], run.shoulders_over_threshold[s], run.worst_margin[s] * 32768.0,
                run.bound_violations[s]);
  std::printf("], \"invariant\": {\"samples\": %lld, \"judged\": %lld, \"over\": %zu, \"excused\": %lld, "
              "\"violations\": %zu, \"worst_over_lsb\": %.2f, \"first_violations\": [",
              run.out_samples, run.judged, run.over.size(), excused, violations.size(), run.worst_over);
  for (size_t v = 0; v < violations.size() && v < kViolationsListed; ++v)
    std::printf("%s{\"index\": %lld, \"over_lsb\": %.2f, \"thresh\": %u}", v ? ", " : "", violations[v].index,
                violations[v].over_lsb, violations[v].thresh);
  std::printf("]}}\n");
  long long bound_violations = 0;
  for (int s = 0; s < kStages; ++s) bound_violations += run.bound_violations[s];
  const bool failed = run.mismatches || setup_refused || bound_violations || !violations.empty() ||
                      run.judged == 0 || run.context->gotError();
  return failed ? 1 : 0;
}
