#include <verilated.h>

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vcrb_oc_unit_top.h"
#include "crb_format.h"
#include "crb_model_dac.h"
#include "crb_model_oc.h"

using namespace crb;

namespace {

constexpr uint64_t WATCHDOG_CLOCKS = 3000000;
constexpr int LATENCY = OutCondModel::LATENCY;

struct TestFailure {
  std::string message;
};

OcConfig identity_config() {
  OcConfig config;
  config.gain = 16384;
  config.iq_ii = 16384;
  config.iq_qq = 16384;
  return config;
}

class Bench {
public:
  explicit Bench(uint64_t seed) : rng(seed) {
    context = std::make_unique<VerilatedContext>();
    const std::string seed_arg = format("+verilator+seed+%u", unsigned(seed % 1000000 + 1));
    const char *argv[] = {"oc_unit_tb", "+verilator+rand+reset+2", seed_arg.c_str()};
    context->commandArgs(3, argv);
    top = std::make_unique<Vcrb_oc_unit_top>(context.get());
    top->i_clk = 0;
    top->i_rst_n = 0;
    top->eval();
    config = identity_config();
  }

  ~Bench() { top->final(); }

  // inputs for the coming clock
  Beat in;
  bool rst_n = true;
  bool flush = false;
  bool trip = false;
  bool tready = true;
  OcConfig config;

  // outputs seen in the last clock
  Beat out;
  Beat expected;
  bool gate_open = false;
  int sat = 0;
  uint64_t tdata = 0;
  bool tvalid = false;
  int drop = 0;

  std::mt19937_64 rng;
  OutCondModel model;
  DacPortModel dac;
  uint64_t cycle = 0;

  // per-clock record for the bench's own checks, indexed by clock
  std::vector<Beat> inputs;
  std::vector<bool> trips;
  std::vector<int> ramp_codes;
  std::vector<bool> flushes;
  std::vector<bool> resets;

  uint64_t samples_compared = 0;
  uint64_t zero_checked = 0;
  uint64_t identity_checked = 0;
  int sat_events = 0;
  int drops = 0;
  int gate_open_clocks = 0;

  void clock();
  void clocks(int count) {
    for (int k = 0; k < count; k++) clock();
  }
  void do_reset(int length) {
    rst_n = false;
    in = Beat{};
    clocks(length);
    rst_n = true;
  }
  int rand_int(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; }
  void fail(const std::string &message) { throw TestFailure{format("clock %" PRIu64 ": ", cycle) + message}; }

private:
  void drive();
  void sample();
  void compare();

  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vcrb_oc_unit_top> top;
  uint64_t last_tdata = 0;
  bool last_hold = false;
};

void Bench::drive() {
  top->i_rst_n = rst_n;
  top->i_flush = flush;
  top->i_stream[0] = pack_iq(in.sample[0]);
  top->i_stream[1] = pack_iq(in.sample[1]);
  top->i_stream[2] = uint32_t(in.valid) << 3 | uint32_t(in.sym) << 2 | uint32_t(in.flip) << 1 |
                     uint32_t(in.dl);
  top->i_int_delay = config.int_delay;
  top->i_frac_delay = config.frac_delay;
  top->i_gain = uint16_t(config.gain);
  top->i_iq_ii = uint16_t(config.iq_ii);
  top->i_iq_iq = uint16_t(config.iq_iq);
  top->i_iq_qi = uint16_t(config.iq_qi);
  top->i_iq_qq = uint16_t(config.iq_qq);
  top->i_dc_i = uint16_t(config.dc_i);
  top->i_dc_q = uint16_t(config.dc_q);
  top->i_ramp_log2 = config.ramp_log2;
  top->i_trip = trip;
  top->i_dac_tready = tready;
}

void Bench::sample() {
  out.sample[0] = unpack_iq(top->o_stream[0]);
  out.sample[1] = unpack_iq(top->o_stream[1]);
  const uint32_t flags = top->o_stream[2];
  out.valid = flags >> 3 & 1;
  out.sym = flags >> 2 & 1;
  out.flip = flags >> 1 & 1;
  out.dl = flags & 1;
  gate_open = top->o_gate_open;
  sat = top->o_sat;
  tdata = top->o_dac_tdata;
  tvalid = top->o_dac_tvalid;
  drop = top->o_dac_drop;
}

void Bench::clock() {
  if (cycle > WATCHDOG_CLOCKS) fail("cycle watchdog expired");

  inputs.push_back(in);
  trips.push_back(trip);
  ramp_codes.push_back(config.ramp_log2);
  flushes.push_back(flush);
  resets.push_back(!rst_n);

  // model side of the clock, the port takes the conditioner's output as in the chain
  if (!rst_n) {
    model.reset();
    dac.set_reset(true);
    dac.step(Beat{});
  } else {
    model.set_config(config);
    model.set_trip(trip);
    model.set_flush(flush);
    expected = model.step(in);
    dac.set_reset(false);
    dac.set_tready(tready);
    dac.step(expected);
  }

  drive();
  top->i_clk = 0;
  top->eval();
  sample();
  if (rst_n) compare();
  top->i_clk = 1;
  top->eval();
  context->timeInc(1);
  cycle++;
}

void Bench::compare() {
  if (out.valid != expected.valid || out.sym != expected.sym || out.flip != expected.flip ||
      out.dl != expected.dl)
    fail(format("markers seen v%d s%d f%d d%d expected v%d s%d f%d d%d", out.valid, out.sym, out.flip, out.dl,
                expected.valid, expected.sym, expected.flip, expected.dl));
  for (int lane = 0; lane < 2; lane++)
    if (out.sample[lane] != expected.sample[lane])
      fail(format("lane %d sample seen (%d, %d) expected (%d, %d), valid %d", lane, out.sample[lane].i,
                  out.sample[lane].q, expected.sample[lane].i, expected.sample[lane].q, expected.valid));
  if (expected.valid) samples_compared += 2;
  const auto &ev = model.events();
  if (sat != ev.sat) fail(format("o_sat %d expected %d", sat, ev.sat));
  if (gate_open != ev.gate_open) fail(format("o_gate_open %d expected %d", gate_open, ev.gate_open));
  sat_events += ev.sat;
  gate_open_clocks += ev.gate_open;

  const auto &port = dac.events();
  if (tvalid != port.tvalid) fail(format("DAC tvalid %d expected %d", tvalid, port.tvalid));
  if (tdata != port.tdata)
    fail(format("DAC tdata %016" PRIx64 " expected %016" PRIx64, tdata, port.tdata));
  if (drop != port.drop) fail(format("DAC drop %d expected %d", drop, port.drop));
  drops += port.drop;

  // own check: AXI4-Stream data stays stable while it waits for ready
  if (last_hold && tvalid && tdata != last_tdata) fail("DAC tdata changed while tready was low");
  last_hold = tvalid && !tready;
  last_tdata = tdata;
}

// own checks over the recorded run, from the gate rules alone: the output is
// exactly zero from 2^k samples after the gate target closes until it opens,
// and with unity gain, matrix and no offset a fully open gate passes the
// delay step alone
struct GateChecker {
  int closed_run = 0;
  int run_code = -1;
  bool run_valid = false;

  void check(Bench &bench, bool identity, int int_delay, int frac_delay) {
    const uint64_t c = bench.cycle - 1;
    if (c < uint64_t(LATENCY)) return;
    const uint64_t t = c - LATENCY;
    const uint64_t gate_clock = t + OutCondModel::GATE_STAGE;
    const Beat &entered = bench.inputs[t];

    // a reset or flush up to 11 clocks after entry removes the beat and closes the gate
    bool interrupted = false;
    for (uint64_t k = t; k < c; k++)
      if (bench.resets[k] || bench.flushes[k]) interrupted = true;
    if (interrupted) {
      closed_run = 1 << 20;
      run_valid = true;
      run_code = -1;
      return;
    }

    const bool closed = !(entered.valid && entered.dl) || bench.trips[gate_clock];
    const int code = std::min(bench.ramp_codes[gate_clock], 10);
    for (int lane = 0; lane < 2; lane++) {
      if (!closed) {
        closed_run = 0;
        run_valid = false;
        continue;
      }
      if (closed_run == 0) {
        run_valid = true;
        run_code = code;
      }
      if (code != run_code) run_valid = false;
      if (run_valid && closed_run >= (1 << code)) {
        if (bench.out.sample[lane] != Iq{})
          bench.fail(format("output (%d, %d) not zero %d samples into a closed gate, ramp code %d",
                            bench.out.sample[lane].i, bench.out.sample[lane].q, closed_run, code));
        bench.zero_checked++;
      }
      closed_run++;
    }

    if (identity && bench.gate_open && bench.out.valid) {
      for (int lane = 0; lane < 2; lane++) {
        int64_t sum_i = 0;
        int64_t sum_q = 0;
        bool clean = true;
        for (int j = 0; j < 4; j++) {
          const int64_t n = int64_t(2 * t) + lane - int_delay - j;
          if (n < 0) continue;
          const uint64_t beat = uint64_t(n / 2);
          for (uint64_t k = beat; k <= t; k++)
            if (bench.resets[k] || bench.flushes[k]) clean = false;
          if (!bench.inputs[beat].valid) continue;
          const Iq x = bench.inputs[beat].sample[n % 2];
          sum_i += int64_t(OutCondModel::farrow_weight(frac_delay, j)) * x.i;
          sum_q += int64_t(OutCondModel::farrow_weight(frac_delay, j)) * x.q;
        }
        if (!clean) continue;
        const Iq expected{int16_t(std::clamp<int64_t>((sum_i + 8192) >> 14, -32768, 32767)),
                          int16_t(std::clamp<int64_t>((sum_q + 8192) >> 14, -32768, 32767))};
        if (bench.out.sample[lane] != expected)
          bench.fail(format("open gate output (%d, %d), delay %d + %d/64 gives (%d, %d)", bench.out.sample[lane].i,
                            bench.out.sample[lane].q, int_delay, frac_delay, expected.i, expected.q));
        bench.identity_checked++;
      }
    }
  }
};

Iq random_sample(Bench &bench, double full_scale_chance) {
  Iq s;
  if (bench.chance(full_scale_chance)) {
    static const int16_t edges[] = {-32768, -32767, 32767, 0, 16384, -16384};
    s.i = edges[bench.rand_int(0, 5)];
    s.q = edges[bench.rand_int(0, 5)];
    return s;
  }
  const double magnitude = std::uniform_real_distribution<double>(0, 0.7)(bench.rng);
  const double phase = std::uniform_real_distribution<double>(0, 6.283185307179586)(bench.rng);
  s.i = int16_t(std::lround(magnitude * 32767 * std::cos(phase)));
  s.q = int16_t(std::lround(magnitude * 32767 * std::sin(phase)));
  return s;
}

struct Source {
  int dl_min = 50;
  int dl_max = 400;
  int ul_min = 50;
  int ul_max = 400;
  double gap_chance = 0.0;
  double full_scale_chance = 0.02;
  int until_toggle = 100;
  bool dl = true;
  int transitions = 0;

  Beat next(Bench &bench) {
    Beat b;
    if (--until_toggle <= 0) {
      dl = !dl;
      transitions++;
      until_toggle = dl ? bench.rand_int(dl_min, dl_max) : bench.rand_int(ul_min, ul_max);
    }
    if (gap_chance > 0 && bench.chance(gap_chance)) return b;
    b.valid = true;
    b.dl = dl;
    b.sym = bench.chance(0.01);
    b.flip = b.sym && bench.chance(0.3);
    b.sample[0] = random_sample(bench, full_scale_chance);
    b.sample[1] = random_sample(bench, full_scale_chance);
    return b;
  }
};

void start(Bench &bench) {
  bench.do_reset(4);
  bench.in = Beat{};
  bench.clocks(2);
}

// tests

void test_ramps(Bench &bench) {
  start(bench);
  GateChecker gate;
  Source source;
  for (int code = 0; code <= 15; code++) {
    bench.config = identity_config();
    bench.config.ramp_log2 = code;
    bench.config.int_delay = bench.rand_int(0, 31);
    bench.config.frac_delay = code % 2 ? bench.rand_int(1, 63) : 0;
    const int length = 1 << std::min(code, 10);
    source.dl_min = length + 2;
    source.dl_max = 3 * length + 20;
    source.ul_min = length / 2 + 10;
    source.ul_max = 2 * length + 20;
    // the new delay reaches the output after the latency
    for (int k = 0; k < 40; k++) {
      bench.in = source.next(bench);
      bench.clock();
      gate.check(bench, false, 0, 0);
    }
    const int start_transitions = source.transitions;
    while (source.transitions - start_transitions < 12) {
      bench.in = source.next(bench);
      bench.clock();
      gate.check(bench, true, bench.config.int_delay, bench.config.frac_delay);
    }
  }
  if (bench.zero_checked < 5000) bench.fail(format("only %" PRIu64 " zero samples checked", bench.zero_checked));
  if (bench.identity_checked < 20000)
    bench.fail(format("only %" PRIu64 " open samples checked", bench.identity_checked));
}

void test_ramp_turns(Bench &bench) {
  // dl toggles faster than the ramp, and the ramp code changes mid-ramp
  start(bench);
  GateChecker gate;
  Source source;
  for (int k = 0; k < 150000; k++) {
    if (k % 5000 == 0) {
      const int length = 1 << bench.rand_int(0, 10);
      source.dl_min = 1;
      source.dl_max = std::max(2, length);
      source.ul_min = 1;
      source.ul_max = std::max(2, length + length / 2);
    }
    if (bench.chance(0.001)) bench.config.ramp_log2 = bench.rand_int(0, 15);
    bench.in = source.next(bench);
    bench.clock();
    gate.check(bench, false, 0, 0);
  }
  if (bench.zero_checked < 1000) bench.fail(format("only %" PRIu64 " zero samples checked", bench.zero_checked));
}

OcConfig random_config(Bench &bench) {
  OcConfig config;
  config.int_delay = bench.rand_int(0, 31);
  config.frac_delay = bench.rand_int(0, 63);
  config.gain = int16_t(bench.chance(0.7) ? bench.rand_int(8000, 24000) : bench.rand_int(-32768, 32767));
  const int spread = bench.chance(0.7) ? 2000 : 32767;
  config.iq_ii = int16_t(std::clamp(16384 + bench.rand_int(-spread, spread), -32768, 32767));
  config.iq_qq = int16_t(std::clamp(16384 + bench.rand_int(-spread, spread), -32768, 32767));
  config.iq_iq = int16_t(bench.rand_int(-spread, spread));
  config.iq_qi = int16_t(bench.rand_int(-spread, spread));
  config.dc_i = int16_t(bench.chance(0.7) ? bench.rand_int(-500, 500) : bench.rand_int(-32768, 32767));
  config.dc_q = int16_t(bench.chance(0.7) ? bench.rand_int(-500, 500) : bench.rand_int(-32768, 32767));
  config.ramp_log2 = bench.rand_int(0, 15);
  return config;
}

void test_settings(Bench &bench) {
  start(bench);
  GateChecker gate;
  Source source;
  source.full_scale_chance = 0.1;
  source.dl_min = 500;
  source.dl_max = 3000;
  bench.config = random_config(bench);
  std::vector<bool> int_seen(32), frac_seen(64);
  for (int k = 0; k < 200000; k++) {
    // every field changes on its own clock, so each meets its stage at any point
    if (bench.chance(0.003)) {
      const OcConfig next = random_config(bench);
      switch (bench.rand_int(0, 6)) {
        case 0: bench.config.int_delay = next.int_delay; break;
        case 1: bench.config.frac_delay = next.frac_delay; break;
        case 2: bench.config.gain = next.gain; break;
        case 3:
          bench.config.iq_ii = next.iq_ii;
          bench.config.iq_iq = next.iq_iq;
          break;
        case 4:
          bench.config.iq_qi = next.iq_qi;
          bench.config.iq_qq = next.iq_qq;
          break;
        case 5:
          bench.config.dc_i = next.dc_i;
          bench.config.dc_q = next.dc_q;
          break;
        default: bench.config.ramp_log2 = next.ramp_log2; break;
      }
    }
    if (bench.chance(0.0005)) bench.config = random_config(bench);
    int_seen[bench.config.int_delay] = true;
    frac_seen[bench.config.frac_delay] = true;
    bench.in = source.next(bench);
    bench.clock();
    gate.check(bench, false, 0, 0);
  }

  // sweep the delay fields once each, so every value is used
  for (int value = 0; value < 64; value++) {
    bench.config.int_delay = value & 31;
    bench.config.frac_delay = value;
    int_seen[value & 31] = true;
    frac_seen[value] = true;
    for (int k = 0; k < 60; k++) {
      bench.in = source.next(bench);
      bench.clock();
    }
  }
  if (std::count(int_seen.begin(), int_seen.end(), true) != 32) bench.fail("not every integer delay used");
  if (std::count(frac_seen.begin(), frac_seen.end(), true) != 64) bench.fail("not every fractional delay used");
  if (bench.sat_events < 1000) bench.fail(format("only %d saturations", bench.sat_events));
  if (bench.gate_open_clocks < 10000) bench.fail("gate hardly open");
}

void test_trip(Bench &bench) {
  start(bench);
  GateChecker gate;
  Source source;
  source.dl_min = 2000;
  source.dl_max = 6000;
  source.ul_min = 100;
  source.ul_max = 500;
  int trip_left = 0;
  for (int k = 0; k < 100000; k++) {
    if (k % 10000 == 0) bench.config.ramp_log2 = bench.rand_int(0, 10);
    if (trip_left > 0) {
      trip_left--;
    } else if (bench.chance(0.002)) {
      trip_left = bench.rand_int(1, 3000);
    }
    bench.trip = trip_left > 0;
    bench.in = source.next(bench);
    bench.clock();
    gate.check(bench, true, bench.config.int_delay, bench.config.frac_delay);
  }
  if (bench.zero_checked < 5000) bench.fail(format("only %" PRIu64 " zero samples checked", bench.zero_checked));
}

void test_flush(Bench &bench) {
  start(bench);
  GateChecker gate;
  Source source;
  source.gap_chance = 0.02;
  bench.config = random_config(bench);
  bench.config.ramp_log2 = 4;
  int flush_left = 0;
  int flushes = 0;
  for (int k = 0; k < 100000; k++) {
    if (flush_left > 0) {
      flush_left--;
    } else if (bench.chance(0.003)) {
      flush_left = bench.rand_int(1, 30);
      flushes++;
    }
    bench.flush = flush_left > 0;
    if (bench.chance(0.001)) bench.config = random_config(bench);
    bench.in = source.next(bench);
    bench.clock();
    gate.check(bench, false, 0, 0);
  }
  if (flushes < 100) bench.fail("too few flushes");
}

void test_reset(Bench &bench) {
  start(bench);
  GateChecker gate;
  Source source;
  bench.config = random_config(bench);
  for (int round = 0; round < 40; round++) {
    const int run = bench.rand_int(20, 3000);
    for (int k = 0; k < run; k++) {
      bench.tready = !bench.chance(0.02);
      bench.in = source.next(bench);
      bench.clock();
      gate.check(bench, false, 0, 0);
    }
    bench.do_reset(bench.rand_int(1, 3));
    // first clock after the reset: the port is still invalid, the stream runs on
    bench.in = source.next(bench);
    bench.clock();
    if (bench.tvalid) bench.fail("DAC tvalid high in the clock after a reset clock");
    gate.check(bench, false, 0, 0);
  }
}

void test_dac_ready(Bench &bench) {
  start(bench);
  Source source;
  source.gap_chance = 0.05;
  int low_left = 0;
  for (int k = 0; k < 100000; k++) {
    if (low_left > 0) {
      low_left--;
    } else if (bench.chance(0.01)) {
      low_left = bench.rand_int(1, 20);
    }
    bench.tready = low_left == 0;
    bench.in = source.next(bench);
    bench.clock();
  }
  if (bench.drops < 1000) bench.fail(format("only %d dropped samples", bench.drops));
}

// model-only: the fixed-point conditioner against its double-precision twin,
// away from saturation, which the twin does not have
void test_float_twin(Bench &bench) {
  OutCondModel fixed;
  OutCondFloatModel twin;
  int worst = 0;
  for (int round = 0; round < 20; round++) {
    OcConfig config = random_config(bench);
    config.gain = int16_t(bench.rand_int(8000, 20000));
    config.iq_ii = int16_t(bench.rand_int(14000, 18000));
    config.iq_qq = int16_t(bench.rand_int(14000, 18000));
    config.iq_iq = int16_t(bench.rand_int(-1500, 1500));
    config.iq_qi = int16_t(bench.rand_int(-1500, 1500));
    config.dc_i = int16_t(bench.rand_int(-300, 300));
    config.dc_q = int16_t(bench.rand_int(-300, 300));
    fixed.reset();
    twin.clear();
    fixed.set_config(config);
    twin.set_config(config);
    Source source;
    source.full_scale_chance = 0;
    std::vector<Beat> sent;
    for (int k = 0; k < 4000; k++) {
      const Beat in = source.next(bench);
      sent.push_back(in);
      const Beat out = fixed.step(in);
      if (k < LATENCY) continue;
      const Beat &origin = sent[size_t(k - LATENCY)];
      const bool saturated = fixed.events().sat > 0;
      // the twin has no pipeline, so it is stepped with the beat that leaves now
      for (int lane = 0; lane < 2; lane++) {
        const Iq x = origin.sample[lane];
        const auto y = twin.step({x.i / 32768.0, x.q / 32768.0}, origin.valid && origin.dl);
        const int error = int(std::max(std::fabs(y.real() * 32768 - out.sample[lane].i),
                                       std::fabs(y.imag() * 32768 - out.sample[lane].q)));
        if (k > LATENCY + 40 && !saturated) {
          worst = std::max(worst, error);
          bench.samples_compared++;
        }
      }
    }
  }
  if (bench.samples_compared < 100000) bench.fail("too few samples compared with the twin");
  if (worst > 8) bench.fail(format("fixed point differs from the twin by %d LSB", worst));
}

struct Test {
  const char *name;
  void (*run)(Bench &);
};

const Test TESTS[] = {
    {"ramps", test_ramps},     {"ramp_turns", test_ramp_turns}, {"settings", test_settings},
    {"trip", test_trip},       {"flush", test_flush},           {"reset", test_reset},
    {"dac_ready", test_dac_ready}, {"float_twin", test_float_twin},
};

}  // namespace

int main(int argc, char **argv) {
  const char *only = nullptr;
  uint64_t seed = 1;
  for (int k = 1; k < argc; k++) {
    if (!strcmp(argv[k], "--test") && k + 1 < argc) {
      only = argv[++k];
    } else if (!strcmp(argv[k], "--seed") && k + 1 < argc) {
      seed = strtoull(argv[++k], nullptr, 0);
    } else if (!strcmp(argv[k], "--list")) {
      for (const Test &test : TESTS) printf("oc.%s\n", test.name);
      return 0;
    }
  }

  int passed = 0;
  int failed = 0;
  for (const Test &test : TESTS) {
    if (only && strcmp(only, test.name)) continue;
    const std::string name = format("oc.%s", test.name);
    uint64_t test_seed = seed * 7919;
    for (const char *c = test.name; *c; c++) test_seed = test_seed * 31 + uint8_t(*c);
    try {
      Bench bench(test_seed);
      test.run(bench);
      printf("PASS %s (%" PRIu64 " clocks, %" PRIu64 " samples compared, %" PRIu64 " zero and %" PRIu64
             " open samples checked, %d saturations, %d drops)\n",
             name.c_str(), bench.cycle, bench.samples_compared, bench.zero_checked, bench.identity_checked,
             bench.sat_events, bench.drops);
      passed++;
    } catch (const TestFailure &failure) {
      printf("FAIL %s: %s\n", name.c_str(), failure.message.c_str());
      failed++;
    }
    fflush(stdout);
  }
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
