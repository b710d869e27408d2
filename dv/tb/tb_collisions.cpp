#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <memory>
#include <vector>

#include "crb_dfe_regs.h"
#include "tb_env.h"

namespace tb {

namespace {

constexpr uint64_t SYMBOL_CLOCKS = 1200;

unsigned long long ull(uint64_t value) { return (unsigned long long)value; }

uint32_t lut_addr(int c, int b, int entry) { return CRB_MEM_LUT_BRANCH(c, b) + 4u * uint32_t(entry); }
uint32_t pulse_addr(int c, int s, int tap) { return CRB_MEM_PULSE_STAGE(c, s) + 4u * uint32_t(tap); }

uint32_t peek(Env &env, uint16_t addr) {
  uint32_t value = 0;
  env.model().regs().peek(addr, &value);
  return value;
}

uint32_t car_ctrl(bool enable, uint16_t gain) {
  return (uint32_t(gain) << CRB_CAR_CTRL_GAIN_SHIFT) | (enable ? CRB_CAR_CTRL_ENABLE : 0u);
}

uint32_t tap_word(int mem, int lag) {
  return uint32_t(mem) << CRB_DPD_TAP_MEM_SHIFT | (uint32_t(lag) & CRB_DPD_TAP_LAG_MASK) << CRB_DPD_TAP_LAG_SHIFT;
}

std::vector<uint32_t> random_words(Env &env, int count) {
  std::vector<uint32_t> words(static_cast<size_t>(count));
  for (auto &word : words) word = uint32_t(env.rng().next());
  return words;
}

std::vector<uint32_t> pulse_shape(double scale) {
  std::vector<uint32_t> taps(128);
  for (int k = 0; k < 128; k++) {
    const double x = (k - 64) / 6.0;
    const double sinc = x == 0.0 ? 1.0 : std::sin(M_PI * x) / (M_PI * x);
    const double window = 0.5 - 0.5 * std::cos(2.0 * M_PI * k / 128.0);
    taps[size_t(k)] = uint32_t(uint16_t(int(std::lround(std::min(32767.0, 32767.0 * scale * sinc * window)))));
  }
  return taps;
}

// per-clock record of the model state and of a few ports

struct ClockRecord {
  bool lock_next[TB_CHAINS] = {};
  bool flush_next[TB_CHAINS] = {};
  bool taken[TB_CHAINS] = {};
  bool plan_done[TB_CHAINS] = {};
  bool swap_pending[TB_CHAINS] = {};
  bool swap_done[TB_CHAINS] = {};
  bool pulse_bank[TB_CHAINS] = {};
  bool underflow[TB_CHAINS] = {};
  int drop_stage[TB_CHAINS] = {};
  int drop_stages[TB_CHAINS] = {};
  uint32_t drop_index[TB_CHAINS] = {};
  bool strobe = false;
  bool irq = false;
  bool w_handshake = false;
  bool strobe_err = false;
  crb::SeqState engine_next = crb::SeqState::IDLE;
  int obs_sel = 0;
};

class Trace {
public:
  explicit Trace(Env &env) : env_(env) {
    env.monitors.push_back([this] { record(); });
  }
  ~Trace() { env_.monitors.clear(); }

  const ClockRecord &at(uint64_t t) const {
    if (t >= clocks_.size()) env_.fail(format("trace has no clock %llu yet", ull(t)));
    return clocks_[t];
  }
  uint64_t end() const { return clocks_.size(); }

  // the model registers these, so the value after clock t - 1 is the one in clock t
  bool locked(int c, uint64_t t) const { return at(t - 1).lock_next[c]; }
  bool flushed(int c, uint64_t t) const { return at(t - 1).flush_next[c]; }
  crb::SeqState engine(uint64_t t) const { return at(t - 1).engine_next; }

  // first clock in [from, end) that matches, or 0
  template <typename Match>
  uint64_t find(uint64_t from, Match match) const {
    for (uint64_t t = std::max<uint64_t>(from, 1); t < end(); t++)
      if (match(t)) return t;
    return 0;
  }

  // last clock of a lock that is held at from and released since
  uint64_t last_locked(int c, uint64_t from) const {
    return find(from, [&](uint64_t t) { return locked(c, t) && !locked(c, t + 1); });
  }

  uint64_t wait_for(const std::string &what, uint64_t from, uint64_t timeout,
                    const std::function<bool(const ClockRecord &)> &match) {
    uint64_t found = 0;
    env_.wait_until(
        [&] {
          found = find(from, [&](uint64_t t) { return match(at(t)); });
          return found != 0;
        },
        timeout, what);
    return found;
  }

private:
  void record() {
    const uint64_t t = env_.cycle();
    if (clocks_.size() <= t) clocks_.resize(t + 1);
    ClockRecord &r = clocks_[t];
    const crb::DfeModel &model = env_.model();
    for (int c = 0; c < CHAINS; c++) {
      const crb::ChainControl &control = model.regs().control(c);
      const crb::ChainStatus &status = model.chain(c).status();
      r.lock_next[c] = control.plan_lock;
      r.flush_next[c] = control.flush;
      r.taken[c] = status.plan_taken;
      r.plan_done[c] = status.plan_done;
      r.swap_pending[c] = status.swap_pending;
      r.swap_done[c] = status.swap_done;
      r.pulse_bank[c] = status.pulse_bank;
      r.underflow[c] = status.underflow[CARRIERS - 1];
      r.drop_stage[c] = -1;
      r.drop_stages[c] = 0;
      for (int s = 0; s < STAGES; s++) {
        if (!status.drop_valid[s]) continue;
        if (r.drop_stages[c]++ == 0) {
          r.drop_stage[c] = s;
          r.drop_index[c] = status.drop[s].index;
        }
      }
    }
    r.strobe = env_.top().i_symbol_strobe;
    r.strobe_err = model.timing().strobe_err;
    r.irq = env_.top().o_irq;
    r.w_handshake = env_.top().i_wvalid && env_.top().o_wready;
    r.engine_next = model.engine().state();
    r.obs_sel = env_.top().o_obs_chain_sel;
  }

  Env &env_;
  std::vector<ClockRecord> clocks_;
};

// register port placement

// an access queued in clock t has its apply clock in t + 2 on an idle port
std::shared_ptr<ApbOp> place(Env &env, uint64_t clock, bool write, uint16_t addr, uint32_t data = 0) {
  while (!env.apb_idle() && env.cycle() + 2 < clock) env.tick();
  env.check(env.apb_idle() && env.cycle() + 2 <= clock,
            format("no room for an access to %04x with apply clock %llu", addr, ull(clock)));
  while (env.cycle() + 2 < clock) env.tick();
  return env.apb_queue(write, addr, data);
}

void finish_placed(Env &env, const std::shared_ptr<ApbOp> &op, uint64_t clock) {
  env.wait_until([&] { return op->done; }, 100, format("the access to %04x", op->addr));
  env.check(op->apply_clock == clock,
            format("access to %04x applied in %llu, placed for %llu", op->addr, ull(op->apply_clock), ull(clock)));
}

// stimulus

void tone(Env &env, int c, int k, double freq, double amplitude) {
  CarrierSource &src = env.source[c][k];
  src.pattern = CarrierSource::Pattern::TONE;
  src.freq = freq;
  src.amplitude = amplitude;
  src.phase = 0.3 * (c + 1) + 0.7 * k;
  src.valid_prob = 1.0;
}

void write_plan(Env &env, int c, uint16_t gain) {
  for (int k = 0; k < CARRIERS; k++) {
    const uint32_t freq = 0x0a000000u * uint32_t(k + 1) + 0x01300000u * uint32_t(c);
    env.apb_write_ok(chain_reg(c, CRB_CH_CAR_FREQ(k)), freq);
    env.apb_write_ok(chain_reg(c, CRB_CH_CAR_PHASE(k)), uint32_t(env.rng().next()));
    env.apb_write_ok(chain_reg(c, CRB_CH_CAR_CTRL(k)), car_ctrl(true, gain));
  }
}

bool plan_free(Env &env, int c) {
  return !(peek(env, chain_reg(c, CRB_CH_STATUS)) & (CRB_CH_STATUS_PLAN_LOCK | CRB_CH_STATUS_PULSE_DRAIN));
}

void wait_plan_free(Env &env, int c) {
  env.wait_until([&] { return plan_free(env, c); }, 4 * SYMBOL_CLOCKS, format("plan of chain %d to complete", c));
}

void start(Env &env, uint16_t gain, double amplitude) {
  env.reset();
  env.timing.strobe_on = true;
  env.timing.first = env.since_reset() + 30;
  env.timing.period = SYMBOL_CLOCKS;
  for (int c = 0; c < CHAINS; c++)
    for (int k = 0; k < CARRIERS; k++) tone(env, c, k, 0.013 * (k + 1) - 0.02 * c, amplitude);
  for (int c = 0; c < CHAINS; c++) {
    write_plan(env, c, gain);
    env.apb_write_ok(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
  }
  for (int c = 0; c < CHAINS; c++) wait_plan_free(env, c);
}

// low thresholds in every stage of chain c and a loud signal, so that the generators are busy and
// every stage drops peaks
void steady_drops(Env &env, int c) {
  start(env, 0x3800, 0.7);
  for (int s = 0; s < STAGES; s++) {
    env.apb_write_ok(chain_reg(c, CRB_CH_CFR_CTRL(s)), uint32_t(4 + 4 * s));
    env.apb_write_ok(chain_reg(c, CRB_CH_CFR_THRESH(s)), 0x1000u);
  }
  for (int bank = 0; bank < 2; bank++) {
    wait_plan_free(env, c);
    for (int s = 0; s < STAGES; s++) {
      auto w = env.axi_write(pulse_addr(c, s, 0), pulse_shape(0.5), 1, uint8_t(s));
      env.check(w->bresp == crb::AXI_OKAY, "pulse write refused");
    }
    env.apb_write_ok(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
  }
  wait_plan_free(env, c);
  env.run(200);
}

// clock of the take of a plan armed now
uint64_t arm_and_take(Env &env, Trace &trace, int c) {
  const uint64_t from = env.cycle();
  env.apb_write_ok(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
  return trace.wait_for("the plan to be taken", from, 2 * SYMBOL_CLOCKS + 100,
                        [c](const ClockRecord &r) { return r.taken[c]; });
}

uint64_t next_strobe(Env &env, Trace &trace) {
  return trace.wait_for("a symbol strobe", env.cycle(), 2 * SYMBOL_CLOCKS,
                        [](const ClockRecord &r) { return r.strobe; });
}

uint64_t wait_swap_done(Trace &trace, int c, uint64_t from) {
  return trace.wait_for("the LUT swap", from, 3 * SYMBOL_CLOCKS, [c](const ClockRecord &r) { return r.swap_done[c]; });
}

// last clock with SWAP_PENDING before the swap done in clock done
uint64_t last_pending(const Trace &trace, int c, uint64_t done) {
  uint64_t t = done;
  while (t > 0 && !trace.at(t).swap_pending[c]) t--;
  return t;
}

// downlink off everywhere, so that every lead-in wait of the engine times out after T clocks
void lead_in_timeouts(Env &env, uint32_t mode, uint32_t holdoff, uint32_t timeout) {
  start(env, 0x3000, 0.5);
  env.timing.dl_always = false;
  env.timing.dl_period = uint64_t(1) << 40;
  env.timing.dl_high = 0;
  env.run(3 * SYMBOL_CLOCKS);
  env.apb_write_ok(engine_reg(CRB_ADAPT_CTRL), mode);
  env.apb_write_ok(engine_reg(CRB_ADAPT_HOLDOFF), holdoff);
  env.apb_write_ok(engine_reg(CRB_ADAPT_LEAD_IN), 4);
  env.apb_write_ok(engine_reg(CRB_ADAPT_LEAD_IN_TIMEOUT), timeout);
}

uint64_t end_after(Trace &trace, uint64_t from, uint64_t timeout) {
  const auto in_end = [](const ClockRecord &r) { return r.engine_next == crb::SeqState::END; };
  return trace.wait_for("END", from, timeout, in_end) + 1;
}

void wait_engine_idle(Env &env, uint64_t timeout = 2000) {
  env.wait_until([&] { return env.model().engine().state() == crb::SeqState::IDLE; }, timeout,
                 "the engine to be idle");
}

// noise-like carriers at -50 and +50 MHz, identity tables in both banks, predistorter on, observation on
void adapt_traffic(Env &env) {
  TrafficSetup setup;
  setup.symbol = SYMBOL_CLOCKS;
  setup.holdoff = 300;
  setup.lead_in = 64;
  setup.sat_limit = CRB_ADAPT_SAT_LIMIT_MASK;
  adaptation_traffic(env, 0.25, 3 * SYMBOL_CLOCKS, setup);
}

struct Setting {
  uint16_t addr;
  uint32_t value;
  std::function<bool(bool)> outcome;
};

// single-mode iterations on the last chain with each setting written so that its apply clock is two clocks
// before, one clock before or in the first clock of the step whose unit takes it; only the first reaches
// the iteration
void settings_at_unit_start(Env &env, crb::SeqState step, const std::vector<Setting> &settings) {
  adapt_traffic(env);
  Trace trace(env);
  const int c = CHAINS - 1;
  const uint32_t start_word = CRB_ADAPT_START_START | uint32_t(c) << CRB_ADAPT_START_CHAIN_SHIFT;
  std::vector<uint32_t> reset_values;
  for (const Setting &setting : settings) reset_values.push_back(env.apb_read(setting.addr));
  env.apb_write_ok(engine_reg(CRB_ADAPT_CTRL), CRB_ADAPT_MODE_SINGLE);
  env.apb_write_ok(engine_reg(CRB_ADAPT_ENABLE), CRB_ADAPT_ENABLE_CHAIN(c));
  env.run(10);

  auto iteration = [&](const Setting *setting, int offset, uint64_t latency) {
    const uint64_t before = env.model().engine().iterations_ended();
    auto go = env.apb_queue(true, engine_reg(CRB_ADAPT_START), start_word);
    env.wait_until([&] { return go->done; }, 100, "START");
    env.check(!go->slverr, "START refused");
    if (setting) {
      const uint64_t apply = go->apply_clock + latency + uint64_t(offset);
      auto op = place(env, apply, true, setting->addr, setting->value);
      finish_placed(env, op, apply);
      env.check(!op->slverr, format("write of %04x refused", setting->addr));
    }
    env.wait_until([&] { return env.model().engine().iterations_ended() > before; }, 300000, "the iteration");
    wait_engine_idle(env);
    env.run(4);
    return go->apply_clock;
  };
  auto first_in = [&](uint64_t from) {
    return trace.find(from, [&](uint64_t t) { return trace.engine(t) == step; });
  };

  const uint64_t calibration = iteration(nullptr, 0, 0);
  const uint64_t p0 = first_in(calibration);
  env.check(p0 != 0, "the calibration iteration did not reach the step");
  for (const Setting &setting : settings)
    env.check(!setting.outcome(false), format("the calibration iteration already shows %04x", setting.addr));
  const uint64_t latency = p0 - calibration;
  std::printf("start pulse %llu clocks after the START apply clock\n", ull(latency));

  for (size_t n = 0; n < settings.size(); n++) {
    const Setting &setting = settings[n];
    for (int offset = -2; offset <= 0; offset++) {
      env.run(200);
      const uint64_t go = iteration(&setting, offset, latency);
      const uint64_t p = go + latency;
      env.check(trace.engine(p - 1) == crb::SeqState::CHECK && trace.engine(p) == step && first_in(go) == p,
                format("%04x, offset %d: the start pulse is not in clock %llu", setting.addr, offset, ull(p)));
      const bool taken = setting.outcome(offset == -2);
      env.check(taken == (offset == -2),
                format("%04x written with apply clock %d from the start pulse: %s by the iteration", setting.addr,
                       offset, taken ? "taken" : "not taken"));
      env.apb_write_ok(setting.addr, reset_values[n]);
    }
  }
}

void setting_at_unit_start(Env &env, crb::SeqState step, uint16_t addr, uint32_t value,
                           const std::function<bool(bool)> &outcome) {
  settings_at_unit_start(env, step, {{addr, value, outcome}});
}

uint32_t result_word(int c, int reason) {
  return uint32_t(c) | CRB_ADAPT_RESULT_REJECTED | uint32_t(reason) << CRB_ADAPT_RESULT_REASON_SHIFT;
}

// outcome of a solver setting that sets one solver flag and rejects the iteration when it is taken
std::function<bool(bool)> solver_flag(Env &env, uint32_t flag, const char *name) {
  const int c = CHAINS - 1;
  return [&env, c, flag, name](bool reached) {
    const uint32_t ill = env.apb_read(engine_reg(CRB_ADAPT_LAST_ILL));
    const uint32_t result = env.apb_read(engine_reg(CRB_ADAPT_LAST_RESULT));
    const uint32_t expected = reached ? result_word(c, CRB_ADAPT_REASON_ILL) : uint32_t(c) | CRB_ADAPT_RESULT_SWAPPED;
    env.check(result == expected,
              format("%s: LAST_ILL %x, LAST_RESULT %08x, expected %08x", name, ill, result, expected));
    return bool(ill & flag);
  };
}

}  // namespace

// plan shadow and PLAN_ARM writes with apply clocks from two before to two after the last locked clock
TestRegistrar plan_release_write("plan_release_write", 200000, [](Env &env) {
  start(env, 0x3000, 0.5);
  Trace trace(env);
  const int c = 0;

  // take to release
  const uint64_t first = arm_and_take(env, trace, c);
  wait_plan_free(env, c);
  const uint64_t first_release = trace.last_locked(c, first);
  env.check(first_release > first, "no release of the lock after the take");
  const uint64_t latency = first_release - first;
  std::printf("last locked clock %llu clocks after the take\n", ull(latency));

  uint32_t freq = peek(env, chain_reg(c, CRB_CH_CAR_FREQ(0)));
  for (int arm = 0; arm < 2; arm++) {
    for (int offset = -2; offset <= 2; offset++) {
      wait_plan_free(env, c);
      const uint16_t addr = chain_reg(c, arm ? CRB_CH_PLAN_ARM : CRB_CH_CAR_FREQ(0));
      const uint32_t value = arm ? CRB_CH_PLAN_ARM_ARM : uint32_t(env.rng().next());
      const uint64_t taken = arm_and_take(env, trace, c);
      const uint64_t apply = taken + latency + uint64_t(offset);
      auto op = place(env, apply, true, addr, value);
      finish_placed(env, op, apply);
      env.run(2);

      const char *what = arm ? "PLAN_ARM" : "CRB_CH_CAR_FREQ(0)";
      env.check(trace.last_locked(c, taken) == taken + latency,
                format("%s offset %d: lock released after %llu clocks, not %llu", what, offset,
                       ull(trace.last_locked(c, taken) - taken), ull(latency)));
      env.check(trace.locked(c, apply) == (offset <= 0),
                format("%s offset %d: PLAN_LOCK %d in the apply clock", what, offset, trace.locked(c, apply)));
      env.check(op->slverr == (offset <= 0),
                format("%s with apply clock %d from the last locked clock: pslverr %d", what, offset, op->slverr));

      if (arm) {
        if (!op->slverr)
          env.check(env.apb_read(chain_reg(c, CRB_CH_STATUS)) & CRB_CH_STATUS_PLAN_ARMED,
                    "arm accepted after the release left no armed plan");
        wait_plan_free(env, c);
      } else {
        if (!op->slverr) freq = value;
        const uint32_t seen = env.apb_read(chain_reg(c, CRB_CH_CAR_FREQ(0)));
        env.check(seen == freq, format("CRB_CH_CAR_FREQ(0) reads %08x, expected %08x", seen, freq));
      }
    }
  }
  require_signal(env, 5000);
});

// CRB_CH_DPD_TAP and CRB_CH_SWAP writes with apply clocks from two before to two after the last pending clock
TestRegistrar swap_done_write("swap_done_write", 300000, [](Env &env) {
  start(env, 0x3000, 0.5);
  Trace trace(env);
  const int c = 0;

  // a request 400 clocks after a strobe is performed by the marker of the next strobe
  const uint64_t strobe = next_strobe(env, trace);
  auto request = place(env, strobe + 400, true, chain_reg(c, CRB_CH_SWAP), CRB_CH_SWAP_REQUEST);
  finish_placed(env, request, strobe + 400);
  env.check(!request->slverr, "swap request refused");
  const uint64_t first = last_pending(trace, c, wait_swap_done(trace, c, strobe + 400));
  const uint64_t latency = first - strobe;
  std::printf("last pending clock %llu clocks after the strobe before the request\n", ull(latency));

  uint32_t tap_active = 0;
  for (int swap = 0; swap < 2; swap++) {
    for (int offset = -2; offset <= 2; offset++) {
      const uint32_t shadow = tap_word((offset + 3 + swap) % 4, offset);
      env.apb_write_ok(chain_reg(c, CRB_CH_DPD_TAP(0)), shadow);
      const uint32_t bank = peek(env, chain_reg(c, CRB_CH_STATUS)) & CRB_CH_STATUS_LUT_BANK;

      const uint64_t u = next_strobe(env, trace);
      auto req = place(env, u + 400, true, chain_reg(c, CRB_CH_SWAP), CRB_CH_SWAP_REQUEST);
      finish_placed(env, req, u + 400);
      env.check(!req->slverr, "swap request refused");

      const uint64_t apply = u + latency + uint64_t(offset);
      const uint32_t value = swap ? CRB_CH_SWAP_REQUEST : tap_word((offset + 5) % 4, -offset / 2);
      auto op = place(env, apply, true, chain_reg(c, swap ? CRB_CH_SWAP : CRB_CH_DPD_TAP(0)), value);
      finish_placed(env, op, apply);
      const uint64_t done = wait_swap_done(trace, c, u + 400);

      const char *what = swap ? "CRB_CH_SWAP" : "CRB_CH_DPD_TAP(0)";
      env.check(last_pending(trace, c, done) == u + latency,
                format("%s offset %d: last pending clock moved by %lld", what, offset,
                       (long long)(last_pending(trace, c, done) - (u + latency))));
      env.check(trace.at(apply).swap_pending[c] == (offset <= 0),
                format("%s offset %d: SWAP_PENDING %d in the apply clock", what, offset,
                       trace.at(apply).swap_pending[c]));
      env.check(op->slverr == (offset <= 0),
                format("%s with apply clock %d from the last pending clock: pslverr %d", what, offset, op->slverr));
      tap_active = shadow;

      if (swap && !op->slverr) {
        env.check(env.apb_read(chain_reg(c, CRB_CH_STATUS)) & CRB_CH_STATUS_SWAP_PENDING,
                  "swap request after the completion left no swap pending");
        wait_swap_done(trace, c, done + 1);
        env.run(4);
      } else {
        env.run(4);
        const uint32_t status = env.apb_read(chain_reg(c, CRB_CH_STATUS));
        env.check((status & CRB_CH_STATUS_LUT_BANK) != bank, "LUT_BANK did not toggle with the swap");
      }
      const uint32_t seen_shadow = env.apb_read(chain_reg(c, CRB_CH_DPD_TAP(0)));
      const uint32_t seen_active = env.apb_read(chain_reg(c, CRB_CH_DPD_TAP_ACTIVE(0)));
      const uint32_t expected_shadow = (!swap && !op->slverr) ? value : shadow;
      env.check(seen_shadow == expected_shadow,
                format("%s offset %d: CRB_CH_DPD_TAP(0) %08x, expected %08x", what, offset, seen_shadow,
                       expected_shadow));
      if (!swap)
        env.check(seen_active == tap_active, format("%s offset %d: CRB_CH_DPD_TAP_ACTIVE(0) %08x, expected %08x",
                                                    what, offset, seen_active, tap_active));
    }
  }
  require_signal(env, 5000);
});

// a chain reset whose first flush clock falls from three before to two after the plan done of the last
// stage; then a plan arm and a swap request during a chain reset
TestRegistrar flush_plan_events("flush_plan_events", 300000, [](Env &env) {
  start(env, 0x3000, 0.5);
  Trace trace(env);
  const int c = 0;

  const uint64_t first = arm_and_take(env, trace, c);
  const uint64_t first_done =
      trace.wait_for("the plan done", first, 2000, [c](const ClockRecord &r) { return r.plan_done[c]; });
  wait_plan_free(env, c);
  env.check(trace.last_locked(c, first) == first_done, "the lock did not end in the clock of the plan done");
  const uint64_t latency = first_done - first;
  uint64_t first_strobe = first;
  while (first_strobe > 0 && !trace.at(first_strobe).strobe) first_strobe--;
  const uint64_t strobe_to_take = first - first_strobe;

  for (int offset = -3; offset <= 2; offset++) {
    env.apb_write_ok(chain_reg(c, CRB_CH_IRQ_STATUS), CRB_CH_IRQ_PLAN_DONE);
    const uint64_t taken = arm_and_take(env, trace, c);
    const uint64_t flush = taken + latency + uint64_t(offset);
    auto reset = place(env, flush - 2, true, CRB_CTRL, CRB_CTRL_CHAIN_RESET(c));
    finish_placed(env, reset, flush - 2);
    env.run(4);

    env.check(trace.flushed(c, flush) && !trace.flushed(c, flush - 1),
              format("offset %d: the flush did not start two clocks after the apply clock", offset));
    const uint64_t release = trace.last_locked(c, taken);
    const uint64_t expected = std::min(flush, taken + latency);
    env.check(release == expected, format("flush offset %d from the plan done: last locked clock %lld from the take, "
                                          "expected %lld",
                                          offset, (long long)(release - taken), (long long)(expected - taken)));
    const uint64_t relock = trace.find(release + 1, [&](uint64_t t) { return trace.locked(c, t); });
    env.check(relock == 0, format("offset %d: the lock rose again in clock %llu", offset, ull(relock)));
    env.check(env.apb_read(chain_reg(c, CRB_CH_IRQ_STATUS)) & CRB_CH_IRQ_PLAN_DONE,
              format("offset %d: PLAN_DONE not set", offset));

    env.apb_write_ok(CRB_CTRL, 0);
    env.wait_until([&] { return !env.model().regs().control(c).flush; }, 100, "the chain reset to end");
    env.run(20);
  }

  // arm and swap request inside a chain reset that spans a strobe
  env.apb_write_ok(chain_reg(c, CRB_CH_IRQ_STATUS), CRB_CH_IRQ_PLAN_DONE | CRB_CH_IRQ_SWAP_DONE);
  const uint32_t bank = peek(env, chain_reg(c, CRB_CH_STATUS)) & CRB_CH_STATUS_LUT_BANK;
  env.apb_write_ok(CRB_CTRL, CRB_CTRL_CHAIN_RESET(c));
  env.wait_until([&] { return env.model().regs().control(c).flush; }, 100, "the chain reset");
  const uint64_t flush_from = env.cycle() + 1;
  env.apb_write_ok(chain_reg(c, CRB_CH_CAR_FREQ(0)), 0x05000000u);
  env.check(!env.apb_write(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM), "plan arm refused in chain reset");
  env.check(!env.apb_write(chain_reg(c, CRB_CH_SWAP), CRB_CH_SWAP_REQUEST), "swap request refused in chain reset");
  const uint32_t status = env.apb_read(chain_reg(c, CRB_CH_STATUS));
  env.check((status & CRB_CH_STATUS_PLAN_ARMED) && (status & CRB_CH_STATUS_SWAP_PENDING),
            format("status %03x after the arm and the request in chain reset", status));
  env.run(SYMBOL_CLOCKS + 300);
  env.apb_write_ok(CRB_CTRL, 0);
  env.wait_until([&] { return !env.model().regs().control(c).flush; }, 100, "the chain reset to end");
  const uint64_t flush_end = env.cycle();

  const uint64_t strobe_in_reset =
      trace.find(flush_from, [&](uint64_t t) { return t < flush_end && trace.at(t).strobe; });
  env.check(strobe_in_reset != 0, "no strobe during the chain reset");
  for (uint64_t t = flush_from; t < flush_end; t++)
    env.check(!trace.at(t).taken[c] && !trace.at(t).swap_done[c],
              format("plan taken or swap done in flush clock %llu", ull(t)));

  const uint64_t taken =
      trace.wait_for("the plan armed in chain reset", flush_end, 2 * SYMBOL_CLOCKS,
                     [c](const ClockRecord &r) { return r.taken[c]; });
  // a strobe in the last flush clock already has its slot after the flush
  const uint64_t strobe_after = trace.find(flush_end - 2, [&](uint64_t t) { return trace.at(t).strobe; });
  env.check(taken == strobe_after + strobe_to_take,
            format("plan taken %lld clocks after the first strobe after the chain reset, expected %llu",
                   (long long)(taken - strobe_after), ull(strobe_to_take)));
  const uint64_t done = wait_swap_done(trace, c, flush_end);
  env.check(done > flush_end, "swap done inside the chain reset");
  wait_plan_free(env, c);
  env.run(4);
  const uint32_t flags = env.apb_read(chain_reg(c, CRB_CH_IRQ_STATUS));
  env.check((flags & CRB_CH_IRQ_PLAN_DONE) && (flags & CRB_CH_IRQ_SWAP_DONE),
            format("CRB_CH_IRQ_STATUS %03x after the plan and the swap", flags));
  env.check((env.apb_read(chain_reg(c, CRB_CH_STATUS)) & CRB_CH_STATUS_LUT_BANK) != bank, "LUT_BANK did not toggle");
  require_signal(env, 2000);
});

// a chain reset whose last flush clock falls from one before to three after a strobe on the grid that finds
// the plan armed; the strobe's slot clock is two clocks after it
TestRegistrar flush_strobe_edge("flush_strobe_edge", 200000, [](Env &env) {
  start(env, 0x3000, 0.5);
  Trace trace(env);
  const int c = 0;

  const uint64_t first = arm_and_take(env, trace, c);
  uint64_t first_strobe = first;
  while (first_strobe > 0 && !trace.at(first_strobe).strobe) first_strobe--;
  const uint64_t strobe_to_take = first - first_strobe;
  wait_plan_free(env, c);

  for (int offset = -1; offset <= 3; offset++) {
    const uint64_t before = next_strobe(env, trace);
    const uint64_t u = before + SYMBOL_CLOCKS;
    const uint64_t last = u + uint64_t(offset);
    auto reset = place(env, before + 50, true, CRB_CTRL, CRB_CTRL_CHAIN_RESET(c));
    finish_placed(env, reset, before + 50);
    auto arm = place(env, before + 60, true, chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
    finish_placed(env, arm, before + 60);
    env.check(!arm->slverr, format("offset %d: plan arm refused in chain reset", offset));

    // the flush is released from the second clock after the clearing write's apply clock
    auto release = place(env, last - 1, true, CRB_CTRL, 0);
    finish_placed(env, release, last - 1);
    const uint64_t taken = trace.wait_for("the plan armed in chain reset", before + 60, 2 * SYMBOL_CLOCKS + 100,
                                          [c](const ClockRecord &r) { return r.taken[c]; });
    wait_plan_free(env, c);
    env.run(4);

    env.check(trace.at(u).strobe && !trace.at(u - 1).strobe && !trace.at(u + 1).strobe,
              format("offset %d: no single strobe in clock %llu", offset, ull(u)));
    env.check(trace.flushed(c, last) && !trace.flushed(c, last + 1),
              format("offset %d: the last flush clock is not %llu", offset, ull(last)));
    env.check(trace.flushed(c, before + 60), format("offset %d: the arm was not applied in the flush", offset));
    const bool slot_valid = last < u + 2;
    const uint64_t expected = (slot_valid ? u : u + SYMBOL_CLOCKS) + strobe_to_take;
    env.check(taken == expected,
              format("last flush clock %+d from the strobe: plan taken %lld clocks after it, expected %lld", offset,
                     (long long)(taken - u), (long long)(expected - u)));
    const uint64_t again = trace.find(taken + 1, [&](uint64_t t) { return trace.at(t).taken[c]; });
    env.check(again == 0, format("offset %d: a second take in clock %llu", offset, ull(again)));
  }
  require_signal(env, 2000);
});

// W1C of UNDERFLOW, clear of its counter and counter reads at every phase of an underflow in every slot
TestRegistrar underflow_clear_race("underflow_clear_race", 100000, [](Env &env) {
  start(env, 0x3000, 0.5);
  Trace trace(env);
  const int c = 0, k = CARRIERS - 1;
  env.source[c][k].valid_prob = 0.0;
  env.apb_write_ok(chain_reg(c, CRB_CH_IRQ_ENABLE), CRB_CH_IRQ_UNDERFLOW(k));
  env.apb_write_ok(CRB_IRQ_ENABLE, CRB_IRQ_CHAIN(c));
  env.run(100);
  const uint64_t grid = trace.find(env.cycle() - 20, [&](uint64_t t) { return trace.at(t).underflow[c]; });
  env.check(grid != 0, "no underflow with the carrier source stopped");

  int met[3] = {}, missed[3] = {};
  for (int round = 0; round < 12; round++) {
    const int phase = round % 3;
    uint64_t a = grid + 1 + uint64_t(phase);
    while (a < env.cycle() + 4) a += 3;

    // the bit is set again from an event in a - 1, which reaches the flag at the clearing edge
    auto w1c = place(env, a, true, chain_reg(c, CRB_CH_IRQ_STATUS), CRB_CH_IRQ_UNDERFLOW(k));
    finish_placed(env, w1c, a);
    env.run(2);
    const bool meet = trace.at(a - 1).underflow[c];
    env.check(trace.at(a + 1).irq, format("W1C at %llu: o_irq low before the clear took effect", ull(a)));
    env.check(trace.at(a + 2).irq == meet,
              format("W1C with an underflow %s the clearing edge: o_irq %d two clocks later", meet ? "at" : "away from",
                     trace.at(a + 2).irq));
    (meet ? met : missed)[0]++;

    const uint64_t b = a + 7 + uint64_t((round / 3) % 3);
    auto clear = place(env, b, true, chain_reg(c, CRB_CH_CNT_UNDERFLOW(k)), 0);
    finish_placed(env, clear, b);
    (trace.at(b - 1).underflow[c] ? met : missed)[1]++;

    const uint64_t r = b + 5 + uint64_t(phase);
    auto read = place(env, r, false, chain_reg(c, CRB_CH_CNT_UNDERFLOW(k)));
    finish_placed(env, read, r);
    uint32_t expected = 0;
    for (uint64_t t = b - 1; t + 2 <= r; t++) expected += trace.at(t).underflow[c];
    (trace.at(r - 1).underflow[c] ? met : missed)[2]++;
    env.check(read->rdata == expected,
              format("counter cleared at %llu and read at %llu: %u, expected %u", ull(b), ull(r), read->rdata,
                     expected));
  }
  const char *names[3] = {"W1C", "counter clear", "counter read"};
  for (int n = 0; n < 3; n++)
    env.check(met[n] >= 2 && missed[n] >= 2,
              format("%s: %d met an underflow at its edge and %d did not, expected at least 2 of each", names[n],
                     met[n], missed[n]));
  std::printf("W1C %d/%d, clear %d/%d, read %d/%d met an event\n", met[0], met[0] + missed[0], met[1],
              met[1] + missed[1], met[2], met[2] + missed[2]);
});

// drop log clears back to back under steady peak drops until several meet a record at the clearing edge
TestRegistrar droplog_clear_race("droplog_clear_race", 200000, [](Env &env) {
  const int c = 0;
  steady_drops(env, c);
  Trace trace(env);

  int meetings = 0, attempts = 0;
  while (meetings < 4 && attempts < 2000) {
    attempts++;
    const uint64_t a = env.cycle() + 2;
    auto clear = place(env, a, true, chain_reg(c, CRB_CH_DROPLOG_STATUS), 0);
    finish_placed(env, clear, a);
    const ClockRecord &edge = trace.at(a - 1);
    if (edge.drop_stage[c] < 0) continue;
    meetings++;
    const uint32_t index = env.apb_read(chain_reg(c, CRB_CH_DROPLOG_INDEX(0)));
    const uint32_t info = env.apb_read(chain_reg(c, CRB_CH_DROPLOG_INFO(0)));
    const int stage = int((info >> CRB_DROPLOG_INFO_STAGE_SHIFT) & CRB_DROPLOG_INFO_STAGE_MASK);
    env.check(index == edge.drop_index[c] && stage == edge.drop_stage[c],
              format("clear at %llu: entry 0 is index %u stage %d, the record at the edge was index %u stage %d",
                     ull(a), index, stage, edge.drop_index[c], edge.drop_stage[c]));
    env.check(env.apb_read(chain_reg(c, CRB_CH_DROPLOG_STATUS)) & CRB_DROPLOG_COUNT_MASK, "COUNT 0 after a record");
  }
  std::printf("%d of %d clears met a record\n", meetings, attempts);
  env.check(meetings >= 2, format("only %d of %d clears met a record at the clearing edge", meetings, attempts));
});

// drop log clears that meet drops from two stages at the clearing edge; the status is read at the first
// apply clock the port allows and judged against the records the model's stages reported
TestRegistrar droplog_clear_two_stages("droplog_clear_two_stages", 600000, [](Env &env) {
  const int c = 0;
  steady_drops(env, c);
  Trace trace(env);
  const uint16_t status = chain_reg(c, CRB_CH_DROPLOG_STATUS);

  int meetings = 0, crowded = 0, attempts = 0;
  while (meetings < 3 && attempts < 6000) {
    attempts++;
    const uint64_t a = env.cycle() + 2;
    auto clear = place(env, a, true, status, 0);
    finish_placed(env, clear, a);
    const ClockRecord &edge = trace.at(a - 1);
    if (edge.drop_stages[c] < 2) continue;

    const uint64_t r = std::max<uint64_t>(a + 5, env.cycle() + 2);
    auto read = place(env, r, false, status);
    finish_placed(env, read, r);

    // records of clock t are in the log from t + 2, the edge's own included
    uint32_t count = 0;
    bool overflow = false, other_double = false;
    uint64_t second = 0;
    for (uint64_t t = a - 1; t + 2 <= r; t++) {
      const int stages = trace.at(t).drop_stages[c];
      if (stages == 0) continue;
      if (count == 1 && second == 0) second = t;
      if (count < 16) count++;
      else overflow = true;
      if (stages > 1) overflow = true;
      if (stages > 1 && t != a - 1) other_double = true;
    }
    const uint32_t expected = count | (overflow ? CRB_DROPLOG_OVERFLOW : 0u);
    env.check(read->rdata == expected,
              format("clear at %llu meeting drops of %d stages: status %03x at %llu, expected %03x", ull(a),
                     edge.drop_stages[c], read->rdata, ull(r), expected));

    const uint32_t info = env.apb_read(chain_reg(c, CRB_CH_DROPLOG_INFO(0)));
    const uint32_t index = env.apb_read(chain_reg(c, CRB_CH_DROPLOG_INDEX(0)));
    const int stage = int((info >> CRB_DROPLOG_INFO_STAGE_SHIFT) & CRB_DROPLOG_INFO_STAGE_MASK);
    env.check(index == edge.drop_index[c] && stage == edge.drop_stage[c],
              format("clear at %llu: entry 0 is index %u stage %d, the lowest stage at the edge was index %u stage %d",
                     ull(a), index, stage, edge.drop_index[c], edge.drop_stage[c]));

    // the other stages of the edge are discarded, so entry 1 is the next clock's record
    if (second != 0) {
      const uint32_t info1 = env.apb_read(chain_reg(c, CRB_CH_DROPLOG_INFO(1)));
      const uint32_t index1 = env.apb_read(chain_reg(c, CRB_CH_DROPLOG_INDEX(1)));
      const int stage1 = int((info1 >> CRB_DROPLOG_INFO_STAGE_SHIFT) & CRB_DROPLOG_INFO_STAGE_MASK);
      const ClockRecord &next = trace.at(second);
      env.check(index1 == next.drop_index[c] && stage1 == next.drop_stage[c],
                format("clear at %llu: entry 1 is index %u stage %d, expected the record of clock %llu, index %u "
                       "stage %d",
                       ull(a), index1, stage1, ull(second), next.drop_index[c], next.drop_stage[c]));
    }
    (other_double ? crowded : meetings)++;
  }
  std::printf("%d clears met drops of two or more stages with no other such clock before the read, %d with one, in "
              "%d clears\n",
              meetings, crowded, attempts);
  env.check(meetings >= 2, format("only %d of %d clears met drops of two stages at the clearing edge alone", meetings,
                                  attempts));
});

// LUT shadow reads streaming across a swap done, one beat per clock
TestRegistrar lut_read_swap_edge("lut_read_swap_edge", 200000, [](Env &env) {
  start(env, 0x3000, 0.5);
  Trace trace(env);
  const int c = 0, words = 64;

  std::vector<uint32_t> active = random_words(env, words);
  auto w = env.axi_write(lut_addr(c, 0, 0), active);
  env.check(w->bresp == crb::AXI_OKAY, "LUT write refused");
  uint64_t strobe = next_strobe(env, trace);
  auto req = place(env, strobe + 400, true, chain_reg(c, CRB_CH_SWAP), CRB_CH_SWAP_REQUEST);
  finish_placed(env, req, strobe + 400);
  const uint64_t latency = wait_swap_done(trace, c, strobe + 400) - strobe;

  for (int round = 0; round < 3; round++) {
    std::vector<uint32_t> shadow = random_words(env, words);
    w = env.axi_write(lut_addr(c, 0, 0), shadow);
    env.check(w->bresp == crb::AXI_OKAY, "LUT write refused");
    strobe = next_strobe(env, trace);
    req = place(env, strobe + 400, true, chain_reg(c, CRB_CH_SWAP), CRB_CH_SWAP_REQUEST);
    finish_placed(env, req, strobe + 400);
    const uint64_t predicted = strobe + latency;
    env.run(predicted - 30 - int(round * 8) - env.cycle());
    auto read = env.axi_read(lut_addr(c, 0, 0), words);
    const uint64_t done = wait_swap_done(trace, c, strobe + 400);
    env.check(done == predicted, format("swap done moved by %lld clocks", (long long)(done - predicted)));
    const uint64_t first = read->ar_clock + 2;
    env.check(first + 2 <= done && first + words > done, "the read does not span the swap done");

    // a read in the clock before the swap done already gets the bank that becomes shadow
    for (int k = 0; k < words; k++) {
      const uint64_t t = first + uint64_t(k);
      const uint32_t expected = t + 2 <= done ? shadow[size_t(k)] : active[size_t(k)];
      env.check(read->resp[size_t(k)] == crb::AXI_OKAY, format("read beat %d refused during the swap", k));
      env.check(read->rdata[size_t(k)] == expected,
                format("beat %d at %lld from the swap done: %08x, expected %08x from the %s bank", k,
                       (long long)(t - done), read->rdata[size_t(k)], expected,
                       t + 2 <= done ? "old shadow" : "old active"));
    }
    active = shadow;
  }
});

// pulse shadow reads streaming across the bank flip of stage 0
TestRegistrar pulse_read_flip_edge("pulse_read_flip_edge", 200000, [](Env &env) {
  start(env, 0x3000, 0.5);
  Trace trace(env);
  const int c = 0;

  std::vector<uint32_t> active;
  uint64_t latency = 0;
  for (int round = 0; round < 4; round++) {
    wait_plan_free(env, c);
    const std::vector<uint32_t> shadow = random_words(env, 128);
    auto w = env.axi_write(pulse_addr(c, 0, 0), shadow);
    env.check(w->bresp == crb::AXI_OKAY, "pulse write refused");
    const bool bank = trace.at(env.cycle() - 1).pulse_bank[c];
    const uint64_t taken = arm_and_take(env, trace, c);
    std::shared_ptr<AxiBurst> read;
    if (round > 0) read = env.axi_read(pulse_addr(c, 0, 0), 128);
    const uint64_t flip = trace.wait_for("the pulse bank flip", taken, 1000,
                                         [&](const ClockRecord &r) { return r.pulse_bank[c] != bank; });
    if (round == 0) {
      latency = flip - taken;
      std::printf("stage 0 shows the new pulse bank %llu clocks after the take\n", ull(latency));
    } else {
      env.axi_wait(read);
      env.check(flip == taken + latency, format("bank flip moved by %lld clocks", (long long)(flip - taken - latency)));
      const uint64_t first = read->ar_clock + 2;
      env.check(first + 1 <= flip && first + 128 > flip, "the read does not span the bank flip");

      // a request in the last clock of the old bank still reads the old shadow
      for (int k = 0; k < 128; k++) {
        const uint64_t t = first + uint64_t(k);
        const uint32_t expected = t < flip ? shadow[size_t(k)] : active[size_t(k)];
        env.check(read->resp[size_t(k)] == crb::AXI_OKAY, format("pulse read beat %d refused", k));
        env.check(read->rdata[size_t(k)] == expected,
                  format("beat %d at %lld from the flip: %08x, expected %08x", k, (long long)(t - flip),
                         read->rdata[size_t(k)], expected));
      }
    }
    active = shadow;
  }
});

// LUT reads and a write burst of the memory port streaming across the engine taking and returning the bank
TestRegistrar lut_own_edge("lut_own_edge", 100000, [](Env &env) {
  start(env, 0x3000, 0.5);
  Trace trace(env);
  const int c = 0, words = 64, lead = 20;
  env.apb_write_ok(engine_reg(CRB_ADAPT_CTRL), CRB_ADAPT_MODE_SINGLE);
  std::vector<uint32_t> stored = random_words(env, words);
  auto w = env.axi_write(lut_addr(c, 0, 0), stored);
  env.check(w->bresp == crb::AXI_OKAY, "LUT write refused");

  // ENABLE set in a: owned from a + 2; cleared in a: software again from a + 3
  for (int enable = 1; enable >= 0; enable--) {
    auto read = std::make_shared<AxiBurst>();
    read->addr = lut_addr(c, 0, 0);
    read->beats = words;
    env.axi_queue(read);
    env.wait_until([&] { return read->ar_clock != 0; }, 100, "the read address handshake");
    const uint64_t first = read->ar_clock + 2;
    const uint64_t apply = first + lead;
    auto op = place(env, apply, true, engine_reg(CRB_ADAPT_ENABLE), enable ? CRB_ADAPT_ENABLE_CHAIN(c) : 0u);
    finish_placed(env, op, apply);
    env.axi_wait(read);
    env.check(!op->slverr, "ENABLE write refused");
    const uint64_t edge = apply + (enable ? 2 : 3);
    for (int k = 0; k < words; k++) {
      const uint64_t t = first + uint64_t(k);
      const bool owned = enable ? t >= edge : t < edge;
      env.check(read->resp[size_t(k)] == (owned ? crb::AXI_SLVERR : crb::AXI_OKAY),
                format("ENABLE %d: read beat at %lld from the apply clock answered %d", enable,
                       (long long)(t - apply), read->resp[size_t(k)]));
      if (!owned) env.check(read->rdata[size_t(k)] == stored[size_t(k)], format("read beat %d data", k));
    }
  }

  // write beats reach the predistorter in the clock after their W handshake
  const std::vector<uint32_t> data = random_words(env, words);
  auto write = std::make_shared<AxiBurst>();
  write->write = true;
  write->addr = lut_addr(c, 0, 0);
  write->beats = words;
  write->data = data;
  write->strb.assign(size_t(words), 0xf);
  const uint64_t from = env.cycle();
  env.axi_queue(write);
  const uint64_t first_w =
      trace.wait_for("the first W beat", from, 100, [](const ClockRecord &r) { return r.w_handshake; });
  const uint64_t apply = first_w + 1 + lead;
  auto op = place(env, apply, true, engine_reg(CRB_ADAPT_ENABLE), CRB_ADAPT_ENABLE_CHAIN(c));
  finish_placed(env, op, apply);
  env.axi_wait(write);
  std::vector<uint64_t> arrival;
  for (uint64_t t = first_w; t < trace.end() && int(arrival.size()) < words; t++)
    if (trace.at(t).w_handshake) arrival.push_back(t + 1);
  env.check(int(arrival.size()) == words, "not every W beat was seen");
  int written = 0;
  for (int k = 0; k < words; k++)
    if (arrival[size_t(k)] < apply + 2) {
      stored[size_t(k)] = data[size_t(k)];
      written++;
    }
  env.check(written > 0 && written < words,
            format("%d of %d beats reached the bank before the take-over", written, words));
  env.check(write->bresp == crb::AXI_SLVERR, format("write burst across the take-over answered %d", write->bresp));

  env.apb_write_ok(engine_reg(CRB_ADAPT_ENABLE), 0);
  env.run(4);
  auto back = env.axi_read(lut_addr(c, 0, 0), words);
  for (int k = 0; k < words; k++)
    env.check(back->resp[size_t(k)] == crb::AXI_OKAY && back->rdata[size_t(k)] == stored[size_t(k)],
              format("word %d after the take-over: %08x, expected %08x", k, back->rdata[size_t(k)], stored[size_t(k)]));
});

// START with apply clocks in the last LEAD_IN clock, in END and in the first IDLE clock after a lead-in
// time-out of a capture-only capture
TestRegistrar start_state_edge("start_state_edge", 100000, [](Env &env) {
  lead_in_timeouts(env, CRB_ADAPT_MODE_CAPTURE, 16, 40);
  Trace trace(env);
  const int c = 0;
  const uint32_t start_word = CRB_ADAPT_START_START | uint32_t(c) << CRB_ADAPT_START_CHAIN_SHIFT;
  const uint16_t rejects = engine_reg(CRB_ADAPT_CNT_REJECT(c, 0));
  auto first = env.apb_queue(true, engine_reg(CRB_ADAPT_START), start_word);
  env.wait_until([&] { return first->done; }, 100, "the first START");
  env.check(!first->slverr, "START refused in IDLE");
  const uint64_t latency = end_after(trace, first->apply_clock, 2000) - first->apply_clock;
  std::printf("END %llu clocks after the START apply clock\n", ull(latency));

  for (int round = 0; round < 6; round++) {
    const int offset = round % 3 - 1;
    wait_engine_idle(env);
    env.run(10);
    const uint32_t count = env.apb_read(rejects);
    auto go = env.apb_queue(true, engine_reg(CRB_ADAPT_START), start_word);
    env.wait_until([&] { return go->done; }, 100, "START");
    env.check(!go->slverr, "START refused in IDLE");
    const uint64_t end = go->apply_clock + latency;
    auto op = place(env, end + uint64_t(offset), true, engine_reg(CRB_ADAPT_START), start_word);
    finish_placed(env, op, end + uint64_t(offset));
    env.run(2);

    env.check(trace.engine(end) == crb::SeqState::END && trace.engine(end + 1) == crb::SeqState::IDLE &&
                  trace.engine(end - 1) == crb::SeqState::LEAD_IN,
              format("round %d: END not in the predicted clock", round));
    env.check(op->slverr == (offset <= 0),
              format("START with apply clock %d from END: pslverr %d", offset, op->slverr));
    if (!op->slverr) end_after(trace, op->apply_clock, 2000);
    wait_engine_idle(env);
    env.run(4);
    const uint32_t now = env.apb_read(rejects);
    const uint32_t expected = count + (op->slverr ? 1u : 2u);
    env.check(now == expected, format("uplink rejections %u, expected %u", now, expected));
  }
});

// CRB_OBS_CTRL written while the engine drives the switch, and the switch handed over both ways
TestRegistrar obs_select_handover("obs_select_handover", 50000, [](Env &env) {
  start(env, 0x3000, 0.5);
  Trace trace(env);
  const uint16_t enable = engine_reg(CRB_ADAPT_ENABLE);
  const uint16_t ctrl = engine_reg(CRB_ADAPT_CTRL);
  const int other = CHAINS - 1;
  env.apb_write_ok(ctrl, CRB_ADAPT_MODE_SINGLE);
  env.apb_write_ok(CRB_OBS_CTRL, uint32_t(other));

  // a write placed now whose effect on the port shows from the clock after its apply clock
  auto handover = [&](uint16_t addr, uint32_t value, int before, int after, const char *what) {
    const uint64_t a = env.cycle() + 4;
    auto op = place(env, a, true, addr, value);
    finish_placed(env, op, a);
    env.check(!op->slverr, format("%s: write refused", what));
    env.run(2);
    env.check(trace.at(a).obs_sel == before && trace.at(a + 1).obs_sel == after,
              format("%s: select %d in the apply clock and %d after it, expected %d and %d", what, trace.at(a).obs_sel,
                     trace.at(a + 1).obs_sel, before, after));
    env.run(10);
  };

  for (int round = 0; round < 2; round++) {
    // the engine drives chain 0, the chain of the last iteration after reset
    handover(enable, CRB_ADAPT_ENABLE_CHAIN(0), other, 0, "ENABLE set");

    const uint64_t from = env.cycle();
    for (int value : {0, other}) {
      env.apb_write_ok(CRB_OBS_CTRL, uint32_t(value));
      env.check(env.apb_read(CRB_OBS_CTRL) == uint32_t(value), "CRB_OBS_CTRL not stored while the engine drives");
    }
    env.run(10);
    for (uint64_t t = from; t < env.cycle(); t++)
      env.check(trace.at(t).obs_sel == 0, format("select moved to %d while the engine drives it", trace.at(t).obs_sel));

    if (round == 0) {
      handover(enable, 0, 0, other, "ENABLE cleared");
    } else {
      handover(ctrl, CRB_ADAPT_MODE_SINGLE | CRB_ADAPT_CTRL_OBS_OVERRIDE, 0, other, "OBS_OVERRIDE set");
      handover(ctrl, CRB_ADAPT_MODE_SINGLE, other, 0, "OBS_OVERRIDE cleared");
      handover(enable, 0, 0, other, "ENABLE cleared");
    }
  }
});

// a counter clear, a W1C of REJECT and a counter read with apply clocks around the END of a lead-in
// time-out
TestRegistrar engine_end_races("engine_end_races", 100000, [](Env &env) {
  lead_in_timeouts(env, CRB_ADAPT_MODE_CAPTURE, 16, 40);
  Trace trace(env);
  const int c = 0;
  const uint32_t start_word = CRB_ADAPT_START_START | uint32_t(c) << CRB_ADAPT_START_CHAIN_SHIFT;
  const uint16_t counter = engine_reg(CRB_ADAPT_CNT_REJECT(c, 0));
  const uint16_t flags = engine_reg(CRB_ADAPT_IRQ_STATUS);
  env.apb_write_ok(engine_reg(CRB_ADAPT_IRQ_ENABLE), CRB_ADAPT_IRQ_REJECT);
  env.apb_write_ok(CRB_IRQ_ENABLE, CRB_IRQ_BLOCK(0));

  auto first = env.apb_queue(true, engine_reg(CRB_ADAPT_START), start_word);
  env.wait_until([&] { return first->done; }, 100, "the first START");
  const uint64_t latency = end_after(trace, first->apply_clock, 2000) - first->apply_clock;
  wait_engine_idle(env);

  const char *names[3] = {"counter clear", "REJECT W1C", "counter read"};
  for (int kind = 0; kind < 3; kind++) {
    for (int offset = -1; offset <= 1; offset++) {
      env.apb_write_ok(counter, 0);
      env.apb_write_ok(counter, 0);
      if (kind == 2) {
        auto go = env.apb_queue(true, engine_reg(CRB_ADAPT_START), start_word);
        env.wait_until([&] { return go->done; }, 100, "START");
        end_after(trace, go->apply_clock, 2000);
        wait_engine_idle(env);
      }
      env.apb_write_ok(flags, CRB_ADAPT_IRQ_REJECT);
      const uint32_t before = env.apb_read(counter);

      auto go = env.apb_queue(true, engine_reg(CRB_ADAPT_START), start_word);
      env.wait_until([&] { return go->done; }, 100, "START");
      env.check(!go->slverr, "START refused in IDLE");
      const uint64_t end = go->apply_clock + latency;
      const uint16_t addr = kind == 1 ? flags : counter;
      auto op = place(env, end + uint64_t(offset), kind < 2, addr, kind == 1 ? CRB_ADAPT_IRQ_REJECT : 0u);
      finish_placed(env, op, end + uint64_t(offset));
      wait_engine_idle(env);
      env.run(4);
      env.check(trace.engine(end) == crb::SeqState::END, format("%s: END not in the predicted clock", names[kind]));

      const std::string what = format("%s with apply clock %d from END", names[kind], offset);
      if (kind == 0) {
        const uint32_t seen = env.apb_read(counter);
        const uint32_t expected = offset <= 0 ? 1u : 0u;
        env.check(seen == expected, format("%s: counter %u, expected %u", what.c_str(), seen, expected));
      } else if (kind == 1) {
        const bool set = env.apb_read(flags) & CRB_ADAPT_IRQ_REJECT;
        env.check(set == (offset <= 0), format("%s: REJECT %d", what.c_str(), set));
        env.check(bool(env.top().o_irq) == set, format("%s: o_irq %d", what.c_str(), env.top().o_irq));
      } else {
        const uint32_t expected = before + (offset <= 0 ? 0u : 1u);
        env.check(op->rdata == expected, format("%s: %u, expected %u", what.c_str(), op->rdata, expected));
      }
    }
  }
});

// continuous mode on one chain, each visit a lead-in time-out: LEAD_IN_TIMEOUT and HOLDOFF written with
// apply clock t0 - 1 and t0 of a selection
TestRegistrar setting_selection_edge("setting_selection_edge", 100000, [](Env &env) {
  const uint32_t holdoff = 16, timeout = 40;
  lead_in_timeouts(env, CRB_ADAPT_MODE_CONTINUOUS, holdoff, timeout);
  Trace trace(env);
  env.apb_write_ok(engine_reg(CRB_ADAPT_ENABLE), CRB_ADAPT_ENABLE_CHAIN(0));

  for (int setting = 0; setting < 2; setting++) {
    for (int offset = -1; offset <= 0; offset++) {
      const uint16_t addr = engine_reg(setting ? CRB_ADAPT_HOLDOFF : CRB_ADAPT_LEAD_IN_TIMEOUT);
      const uint32_t old_value = setting ? holdoff : timeout;
      const uint32_t new_value = old_value + 30;
      const uint64_t end = end_after(trace, env.cycle(), 2000);

      // the visit after the next one is selected in t0 = its END + 1
      const uint64_t t0 = end + holdoff + timeout + 3 + 1;
      auto op = place(env, t0 + uint64_t(offset), true, addr, new_value);
      finish_placed(env, op, t0 + uint64_t(offset));
      const uint64_t this_end = end_after(trace, t0, 2000);
      const uint64_t next_end = end_after(trace, this_end + 1, 2000);
      env.check(trace.engine(t0) == crb::SeqState::IDLE && trace.engine(t0 + 1) == crb::SeqState::SETTLE &&
                    trace.engine(t0 - 1) == crb::SeqState::END,
                format("selection not in the predicted clock %llu", ull(t0)));

      const uint32_t used = offset < 0 ? new_value : old_value;
      const uint64_t expected = t0 + 2 + (setting ? used : holdoff) + (setting ? timeout : used);
      env.check(this_end == expected,
                format("%s written with apply clock t0 %+d: END %lld clocks after t0, expected %lld",
                       setting ? "HOLDOFF" : "LEAD_IN_TIMEOUT", offset, (long long)(this_end - t0),
                       (long long)(expected - t0)));
      const uint64_t next_t0 = this_end + 1;
      const uint64_t next_expected = next_t0 + 2 + (setting ? new_value : holdoff) + (setting ? timeout : new_value);
      env.check(next_end == next_expected,
                format("%s: the following visit ends %lld clocks after its t0, expected %lld",
                       setting ? "HOLDOFF" : "LEAD_IN_TIMEOUT", (long long)(next_end - next_t0),
                       (long long)(next_expected - next_t0)));
      env.apb_write_ok(addr, old_value);
      end_after(trace, env.cycle(), 2000);
    }
  }
  env.apb_write_ok(engine_reg(CRB_ADAPT_ENABLE), 0);
});

namespace {

enum class Withdrawal { ENABLE, RESET, CHAIN_RESET };

struct SwapRace {
  Withdrawal cause;
  int offset;
  bool counted;
  bool stands;
  const char *name;
};

// single mode with START at the strobe phase of a calibration iteration, so that the engine's swap done
// keeps its clock ts; each case applies its withdrawal cause in ts + offset
void swap_done_races(Env &env, const std::vector<SwapRace> &cases) {
  adapt_traffic(env);
  Trace trace(env);
  const int c = CHAINS - 1;
  const uint16_t enable = engine_reg(CRB_ADAPT_ENABLE);
  const uint16_t ctrl = engine_reg(CRB_ADAPT_CTRL);
  const uint16_t done_counter = engine_reg(CRB_ADAPT_CNT_DONE(c));
  const uint16_t result = engine_reg(CRB_ADAPT_LAST_RESULT);
  const uint16_t irq = engine_reg(CRB_ADAPT_IRQ_STATUS);
  const uint32_t start_word = CRB_ADAPT_START_START | uint32_t(c) << CRB_ADAPT_START_CHAIN_SHIFT;
  env.apb_write_ok(ctrl, CRB_ADAPT_MODE_SINGLE);
  env.apb_write_ok(enable, CRB_ADAPT_ENABLE_CHAIN(c));
  env.run(10);

  // START apply clocks keep the strobe phase of the calibration, so the swap marker keeps its clock
  const uint64_t base = env.cycle() - env.since_reset() + env.timing.first;
  auto phase = [&](uint64_t clock) { return (clock - base) % SYMBOL_CLOCKS; };
  auto calibration = env.apb_queue(true, engine_reg(CRB_ADAPT_START), start_word);
  env.wait_until([&] { return calibration->done; }, 100, "the calibration START");
  const uint64_t go0 = calibration->apply_clock;
  const uint64_t ts0 =
      trace.wait_for("the calibration swap", go0, 400000, [c](const ClockRecord &r) { return r.swap_done[c]; });
  wait_engine_idle(env);
  env.run(4);
  env.check(env.apb_read(result) == (uint32_t(c) | CRB_ADAPT_RESULT_SWAPPED), "the calibration iteration did not swap");
  env.check(trace.engine(ts0) == crb::SeqState::SWAP && trace.engine(ts0 + 1) == crb::SeqState::END,
            "the calibration swap done is not the last SWAP clock");
  const uint64_t latency = ts0 - go0;
  std::printf("swap done %llu clocks after the START apply clock\n", ull(latency));

  for (const SwapRace &k : cases) {
    env.apb_write_ok(irq, 0xf);
    const uint32_t done_before = env.apb_read(done_counter);
    const uint32_t result_before = env.apb_read(result);
    const uint32_t bank = env.apb_read(chain_reg(c, CRB_CH_STATUS)) & CRB_CH_STATUS_LUT_BANK;

    uint64_t go = env.cycle() + 20;
    go += (phase(go0) + SYMBOL_CLOCKS - phase(go)) % SYMBOL_CLOCKS;
    auto start_op = place(env, go, true, engine_reg(CRB_ADAPT_START), start_word);
    finish_placed(env, start_op, go);
    env.check(!start_op->slverr, format("%s: START refused", k.name));
    const uint64_t ts = go + latency;
    const uint64_t apply = ts + uint64_t(k.offset);

    // the abort clock is a + 1 after a register write and the first flush clock a + 2 after a chain reset
    uint16_t addr = enable;
    uint32_t value = 0, restore = CRB_ADAPT_ENABLE_CHAIN(c);
    uint64_t abort = apply + 1;
    if (k.cause == Withdrawal::RESET) {
      addr = ctrl;
      value = CRB_ADAPT_MODE_SINGLE | CRB_ADAPT_CTRL_RESET;
      restore = CRB_ADAPT_MODE_SINGLE;
    } else if (k.cause == Withdrawal::CHAIN_RESET) {
      addr = CRB_CTRL;
      restore = peek(env, CRB_CTRL) & ~CRB_CTRL_CHAIN_RESET(c);
      value = restore | CRB_CTRL_CHAIN_RESET(c);
      abort = apply + 2;
    }
    auto op = place(env, apply, true, addr, value);
    finish_placed(env, op, apply);
    env.check(!op->slverr, format("%s: write refused", k.name));
    env.run(20);
    env.check(trace.engine(std::min(abort, ts)) == crb::SeqState::SWAP,
              format("%s: the engine is not in SWAP in clock %lld from the swap done", k.name,
                     (long long)(std::min(abort, ts) - ts)));
    if (k.cause == Withdrawal::CHAIN_RESET)
      env.check(trace.flushed(c, abort) && !trace.flushed(c, abort - 1),
                format("%s: the flush does not start in clock %lld from the swap done", k.name,
                       (long long)(abort - ts)));
    const uint64_t done_clock = trace.find(go, [&](uint64_t t) { return trace.at(t).swap_done[c]; });
    if (k.stands)
      env.check(done_clock == ts, format("%s: swap done %lld clocks from its clock, state %d there", k.name,
                                         (long long)(done_clock - ts), int(trace.engine(ts))));
    else
      env.check(done_clock == 0, format("%s: swap done %lld clocks from its clock after the withdrawal", k.name,
                                        (long long)(done_clock - ts)));

    if (k.cause != Withdrawal::ENABLE) env.apb_write_ok(addr, restore);
    wait_engine_idle(env);
    env.run(4);
    const uint32_t done_after = env.apb_read(done_counter);
    const uint32_t result_after = env.apb_read(result);
    const uint32_t irq_after = env.apb_read(irq);
    const uint32_t bank_after = env.apb_read(chain_reg(c, CRB_CH_STATUS)) & CRB_CH_STATUS_LUT_BANK;
    env.check((bank_after != bank) == k.stands,
              format("%s: LUT_BANK %s", k.name, bank_after != bank ? "toggled" : "kept"));
    if (k.counted) {
      env.check(done_after == done_before + 1 && result_after == (uint32_t(c) | CRB_ADAPT_RESULT_SWAPPED) &&
                    irq_after == CRB_ADAPT_IRQ_DONE,
                format("%s: DONE %u (was %u), LAST_RESULT %08x, IRQ_STATUS %x, expected a counted swap", k.name,
                       done_after, done_before, result_after, irq_after));
      env.check(trace.engine(ts + 1) == crb::SeqState::END, format("%s: no END after the swap done", k.name));
    } else {
      env.check(done_after == done_before && result_after == result_before && irq_after == 0,
                format("%s: DONE %u (was %u), LAST_RESULT %08x (was %08x), IRQ_STATUS %x, expected nothing counted",
                       k.name, done_after, done_before, result_after, result_before, irq_after));
    }
    if (k.cause == Withdrawal::ENABLE) env.apb_write_ok(enable, restore);
    env.run(2 * SYMBOL_CLOCKS);
  }
}

}  // namespace

// ENABLE cleared and RESET set so that the abort, the withdrawal or the reset meets the engine's swap done
// or comes one or two clocks before it
TestRegistrar engine_swap_done_races("engine_swap_done_races", 1500000, [](Env &env) {
  swap_done_races(env, {
                           {Withdrawal::ENABLE, -4, false, false, "ENABLE cleared, withdrawal two clocks before the swap done"},
                           {Withdrawal::ENABLE, -3, false, true, "ENABLE cleared, withdrawal in the clock before the swap done"},
                           {Withdrawal::ENABLE, -2, false, true, "ENABLE cleared, withdrawal in the swap done clock"},
                           {Withdrawal::ENABLE, -1, true, true, "ENABLE cleared, abort in the swap done clock"},
                           {Withdrawal::ENABLE, 0, true, true, "ENABLE cleared in the swap done clock"},
                           {Withdrawal::RESET, -1, false, true, "RESET set, swap done in a + 1"},
                           {Withdrawal::RESET, 0, false, true, "RESET set in the swap done clock, END in a + 1"},
                       });
});

// RESET set so that the withdrawal (a + 2) comes two clocks before, one clock before or in the swap done
TestRegistrar adapt_reset_swap_done_races("adapt_reset_swap_done_races", 800000, [](Env &env) {
  swap_done_races(env, {
                           {Withdrawal::RESET, -4, false, false, "RESET set, withdrawal two clocks before the swap done"},
                           {Withdrawal::RESET, -3, false, true, "RESET set, withdrawal in the clock before the swap done"},
                           {Withdrawal::RESET, -2, false, true, "RESET set, withdrawal in the swap done clock"},
                       });
});

// chain reset of the adapted chain with its first flush clock f from one clock after to three clocks before
// the swap done; the flush itself stops the actuator deciding a swap from f on, so a swap due in f + 2 (the
// clock after the withdrawal) is not made
TestRegistrar chain_reset_swap_done_races("chain_reset_swap_done_races", 1000000, [](Env &env) {
  swap_done_races(env, {
                           {Withdrawal::CHAIN_RESET, -1, true, true, "chain reset, swap done in f - 1"},
                           {Withdrawal::CHAIN_RESET, -2, true, true, "chain reset, swap done in the abort clock f"},
                           {Withdrawal::CHAIN_RESET, -3, false, true, "chain reset, swap done with the withdrawal in f + 1"},
                           {Withdrawal::CHAIN_RESET, -4, false, false, "chain reset, swap due in f + 2"},
                           {Withdrawal::CHAIN_RESET, -5, false, false, "chain reset, swap due in f + 3"},
                       });
});

// single mode with CHECK_OFF, so that t2 = t1: BASIS and TAP writes with apply clock t2 - 1 and t2
TestRegistrar basis_capture_edge("basis_capture_edge", 800000, [](Env &env) {
  adapt_traffic(env);
  Trace trace(env);
  const int c = CHAINS - 1;
  const uint32_t holdoff = 20;
  const uint32_t start_word = CRB_ADAPT_START_START | uint32_t(c) << CRB_ADAPT_START_CHAIN_SHIFT;
  env.apb_write_ok(engine_reg(CRB_ADAPT_HOLDOFF), holdoff);
  env.apb_write_ok(engine_reg(CRB_ADAPT_CTRL), CRB_ADAPT_MODE_SINGLE | CRB_ADAPT_CTRL_CHECK_OFF);
  env.apb_write_ok(engine_reg(CRB_ADAPT_ENABLE), CRB_ADAPT_ENABLE_CHAIN(c));
  env.run(10);

  auto coefficient = [&](int j) {
    return env.apb_read(uint16_t(CRB_EXT_ADAPT_COEF_BASE + CRB_ADAPT_COEF_RE(j))) != 0 ||
           env.apb_read(uint16_t(CRB_EXT_ADAPT_COEF_BASE + CRB_ADAPT_COEF_IM(j))) != 0;
  };
  auto tap_active = [&](int b) { return env.apb_read(chain_reg(c, CRB_CH_DPD_TAP_ACTIVE(b))); };

  // write, apply clock from t2
  const auto block1 = [](uint32_t offset) { return uint16_t(CRB_EXT_ADAPT_COEF_BASE + offset); };
  const struct Step {
    uint16_t addr;
    uint32_t value;
    int offset;
  } steps[] = {
      {block1(CRB_ADAPT_BASIS(8)), CRB_ADAPT_BASIS_USED | 3u << CRB_ADAPT_BASIS_POWER_SHIFT, -1},
      {block1(CRB_ADAPT_BASIS(9)), CRB_ADAPT_BASIS_USED | 4u << CRB_ADAPT_BASIS_POWER_SHIFT, 0},
      {block1(CRB_ADAPT_TAP(1)), tap_word(3, 1), -1},
      {block1(CRB_ADAPT_TAP(2)), tap_word(0, -1), 0},
  };
  uint32_t tap2_before = 0;
  for (int n = 0; n < 4; n++) {
    const Step &step = steps[n];
    if (n == 3) tap2_before = tap_active(2);
    const uint64_t before = env.model().engine().iterations_ended();
    auto go = env.apb_queue(true, engine_reg(CRB_ADAPT_START), start_word);
    env.wait_until([&] { return go->done; }, 100, "START");
    env.check(!go->slverr, "START refused");
    const uint64_t t2 = go->apply_clock + 3 + holdoff;
    auto op = place(env, t2 + uint64_t(step.offset), true, step.addr, step.value);
    finish_placed(env, op, t2 + uint64_t(step.offset));
    env.check(!op->slverr, format("write of %04x refused", step.addr));
    env.wait_until([&] { return env.model().engine().iterations_ended() > before; }, 300000, "the iteration");
    wait_engine_idle(env);
    env.run(4);
    env.check(trace.engine(t2) == crb::SeqState::LEAD_IN && trace.engine(t2 + 1) == crb::SeqState::CAPTURE,
              format("step %d: t2 is not the last LEAD_IN clock", n));
    const uint32_t result = env.apb_read(engine_reg(CRB_ADAPT_LAST_RESULT));
    env.check(result == (uint32_t(c) | CRB_ADAPT_RESULT_SWAPPED), format("step %d: LAST_RESULT %08x", n, result));

    if (n == 0) env.check(coefficient(8), "BASIS(8) written in t2 - 1 got no coefficient in its iteration");
    if (n == 1) env.check(!coefficient(9) && coefficient(8), "BASIS(9) written in t2 was used in its iteration");
    if (n == 2) {
      env.check(coefficient(9), "BASIS(9) written in t2 got no coefficient in the next iteration");
      env.check(tap_active(1) == tap_word(3, 1), "TAP(1) written in t2 - 1 is not active after its swap");
    }
    if (n == 3) {
      env.check(tap_active(2) == tap2_before && tap2_before != tap_word(0, -1),
                "TAP(2) written in t2 is active after the swap of its iteration");
      env.check(tap_active(1) == tap_word(3, 1), "TAP(1) changed");
    }
  }
});

// single mode: TX_POWER_MIN raised to its top with apply clock one before and in the check clock after
// the capture
TestRegistrar check_threshold_edge("check_threshold_edge", 400000, [](Env &env) {
  adapt_traffic(env);
  Trace trace(env);
  const int c = CHAINS - 1;
  const uint32_t start_word = CRB_ADAPT_START_START | uint32_t(c) << CRB_ADAPT_START_CHAIN_SHIFT;
  const uint16_t threshold = engine_reg(CRB_ADAPT_TX_POWER_MIN);
  const uint16_t low_power = engine_reg(CRB_ADAPT_CNT_REJECT(c, 4));
  const uint16_t enable = engine_reg(CRB_ADAPT_ENABLE);
  env.apb_write_ok(engine_reg(CRB_ADAPT_CTRL), CRB_ADAPT_MODE_SINGLE);
  env.apb_write_ok(enable, CRB_ADAPT_ENABLE_CHAIN(c));
  env.run(10);

  // the check clock of a capture rejected for low power
  env.apb_write_ok(threshold, 0xffffffffu);
  auto first = env.apb_queue(true, engine_reg(CRB_ADAPT_START), start_word);
  env.wait_until([&] { return first->done; }, 100, "the first START");
  const uint64_t check =
      trace.wait_for("the check clock", first->apply_clock, 100000,
                     [](const ClockRecord &r) { return r.engine_next == crb::SeqState::CHECK; }) + 1;
  wait_engine_idle(env);
  const uint64_t latency = check - first->apply_clock;
  env.apb_write_ok(threshold, 1);
  env.run(10);

  for (int offset = -1; offset <= 0; offset++) {
    const uint32_t count = env.apb_read(low_power);
    auto go = env.apb_queue(true, engine_reg(CRB_ADAPT_START), start_word);
    env.wait_until([&] { return go->done; }, 100, "START");
    env.check(!go->slverr, "START refused");
    const uint64_t at = go->apply_clock + latency;
    auto op = place(env, at + uint64_t(offset), true, threshold, 0xffffffffu);
    finish_placed(env, op, at + uint64_t(offset));
    env.run(4);
    env.check(trace.engine(at) == crb::SeqState::CHECK && trace.engine(at - 1) == crb::SeqState::CAPTURE,
              format("offset %d: the check clock moved", offset));

    const bool rejected = trace.engine(at + 1) == crb::SeqState::END;
    env.check(rejected == (offset < 0),
              format("TX_POWER_MIN at its top with apply clock %d from the check clock: %s", offset,
                     rejected ? "rejected" : "accepted"));
    if (!rejected) {
      env.check(trace.engine(at + 1) == crb::SeqState::ALIGN, "no alignment after an accepted capture");
      env.apb_write_ok(enable, 0);
    }
    wait_engine_idle(env, 100000);
    env.run(4);
    const uint32_t now = env.apb_read(low_power);
    env.check(now == count + (rejected ? 1u : 0u), format("offset %d: low power count %u, was %u", offset, now, count));
    env.apb_write_ok(threshold, 1);
    if (!rejected) env.apb_write_ok(enable, CRB_ADAPT_ENABLE_CHAIN(c));
    env.run(10);
  }
});

// W1C of STROBE_ERR with apply clocks around strobe errors from single strobes off the slot grid
TestRegistrar strobe_err_clear_race("strobe_err_clear_race", 100000, [](Env &env) {
  start(env, 0x3000, 0.5);
  Trace trace(env);
  env.apb_write_ok(CRB_IRQ_ENABLE, CRB_IRQ_STROBE_ERR);
  env.timing.strobe_on = false;

  // one strobe a clock off the grid, given in clocks after reset
  auto strobe_off_grid = [&](uint64_t ahead) {
    uint64_t at = env.since_reset() + ahead;
    while ((at - env.timing.first) % 3 != 1) at++;
    env.timing.extra.insert(at);
    return env.cycle() + (at - env.since_reset());
  };
  const uint64_t first = strobe_off_grid(20);
  const uint64_t first_err =
      trace.wait_for("a strobe error", first, 100, [](const ClockRecord &r) { return r.strobe_err; });
  const uint64_t latency = first_err - first;
  env.run(10);

  int met = 0, missed = 0;
  for (int round = 0; round < 9; round++) {
    const int phase = round % 3 - 1;
    const uint64_t err = strobe_off_grid(30) + latency;
    const uint64_t a = err + 1 + uint64_t(phase);
    auto w1c = place(env, a, true, CRB_IRQ_STATUS, CRB_IRQ_STROBE_ERR);
    finish_placed(env, w1c, a);
    env.run(4);
    env.check(trace.at(err).strobe_err, format("round %d: no strobe error in the predicted clock", round));
    const bool meet = trace.at(a - 1).strobe_err;
    env.check(meet == (phase == 0), format("round %d: the clear met %s strobe error", round, meet ? "a" : "no"));
    env.check(trace.at(a + 2).irq == meet, format("W1C with a strobe error %s the clearing edge: o_irq %d",
                                                  meet ? "at" : "away from", trace.at(a + 2).irq));
    (meet ? met : missed)++;
    env.apb_write_ok(CRB_IRQ_STATUS, CRB_IRQ_STROBE_ERR);
    env.run(10);
  }
  env.check(met == 3 && missed == 6, format("%d clears met a strobe error and %d did not", met, missed));
});

// single mode: capture buffer reads streaming across the end of the capture, where the buffers are free
// for one clock before the engine owns them, and across the start of SOLVE, where the engine returns them
TestRegistrar capture_own_edge("capture_own_edge", 600000, [](Env &env) {
  adapt_traffic(env);
  Trace trace(env);
  const int c = CHAINS - 1, beats = 32;
  const uint32_t start_word = CRB_ADAPT_START_START | uint32_t(c) << CRB_ADAPT_START_CHAIN_SHIFT;
  env.apb_write_ok(engine_reg(CRB_ADAPT_CTRL), CRB_ADAPT_MODE_SINGLE);
  env.apb_write_ok(engine_reg(CRB_ADAPT_ENABLE), CRB_ADAPT_ENABLE_CHAIN(c));
  env.run(10);

  auto first_in = [&](crb::SeqState state, uint64_t from) {
    return trace.find(from, [&](uint64_t t) { return trace.engine(t) == state; });
  };
  uint64_t free_offset = 0, solve_offset = 0;
  for (int round = 0; round < 3; round++) {
    const uint64_t before = env.model().engine().iterations_ended();
    auto go = env.apb_queue(true, engine_reg(CRB_ADAPT_START), start_word);
    env.wait_until([&] { return go->done; }, 100, "START");
    env.check(!go->slverr, "START refused");
    const uint64_t a = go->apply_clock;

    // tf is the last CAPTURE clock and SOLVE follows the check clock after the accumulation
    std::shared_ptr<AxiBurst> read;
    if (round > 0) {
      const bool solve = round == 2;
      const uint64_t edge = a + (solve ? solve_offset : free_offset);
      env.run(edge - 12 - env.cycle());
      read = std::make_shared<AxiBurst>();
      read->addr = (solve ? CRB_MEM_OBS_CAPTURE_BASE : CRB_MEM_TX_CAPTURE_BASE) + 4u * uint32_t(round);
      read->beats = beats;
      env.axi_queue(read);
      env.axi_wait(read);
      const uint64_t first = read->ar_clock + 2;
      env.check(first + 2 <= edge && first + beats > edge + 2, "the read does not span the edge");
      for (int k = 0; k < beats; k++) {
        const uint64_t t = first + uint64_t(k);
        const bool accepted = solve ? t >= edge : t == edge;
        env.check(read->resp[size_t(k)] == (accepted ? crb::AXI_OKAY : crb::AXI_SLVERR),
                  format("%s: beat at %lld from the edge answered %d", solve ? "SOLVE" : "capture end",
                         (long long)(t - edge), read->resp[size_t(k)]));
      }
    }
    env.wait_until([&] { return env.model().engine().iterations_ended() > before; }, 300000, "the iteration");
    wait_engine_idle(env);

    const uint64_t check = first_in(crb::SeqState::CHECK, a);
    const uint64_t solve = first_in(crb::SeqState::SOLVE, a);
    env.check(check != 0 && solve != 0 && trace.engine(check - 1) == crb::SeqState::CAPTURE,
              "no capture check or no SOLVE in the iteration");
    if (round == 0) {
      free_offset = check - 1 - a;
      solve_offset = solve - a;
    } else {
      env.check(check - 1 - a == free_offset && solve - a == solve_offset, "the steps moved");
    }
    env.run(2 * SYMBOL_CLOCKS);
  }
});

// capture-only mode with CHECK_OFF: the clip level dropped to 0 with apply clock t2 - 1 and t2, the
// clock before the capture start pulse and the pulse clock itself
TestRegistrar capture_setting_edge("capture_setting_edge", 200000, [](Env &env) {
  adapt_traffic(env);
  Trace trace(env);
  const int c = CHAINS - 1;
  const uint32_t holdoff = 20;
  const uint32_t start_word = CRB_ADAPT_START_START | uint32_t(c) << CRB_ADAPT_START_CHAIN_SHIFT;
  const uint16_t clip = engine_reg(CRB_ADAPT_CLIP);
  env.apb_write_ok(engine_reg(CRB_ADAPT_HOLDOFF), holdoff);
  env.apb_write_ok(engine_reg(CRB_ADAPT_CTRL), CRB_ADAPT_MODE_CAPTURE | CRB_ADAPT_CTRL_CHECK_OFF);
  const uint32_t clip_reset = env.apb_read(clip);

  uint32_t counts[2] = {};
  for (int offset = -1; offset <= 0; offset++) {
    auto go = env.apb_queue(true, engine_reg(CRB_ADAPT_START), start_word);
    env.wait_until([&] { return go->done; }, 100, "START");
    env.check(!go->slverr, "START refused");
    const uint64_t t2 = go->apply_clock + 3 + holdoff;
    auto op = place(env, t2 + uint64_t(offset), true, clip, clip_reset & ~CRB_ADAPT_CLIP_LEVEL_MASK);
    finish_placed(env, op, t2 + uint64_t(offset));
    env.wait_until([&] { return env.model().engine().state() == crb::SeqState::HOLD; }, 100000, "the held capture");
    env.check(trace.engine(t2) == crb::SeqState::LEAD_IN && trace.engine(t2 + 1) == crb::SeqState::CAPTURE,
              format("offset %d: t2 is not the last LEAD_IN clock", offset));
    counts[offset + 1] = env.apb_read(engine_reg(CRB_ADAPT_LAST_CAPTURE)) & CRB_ADAPT_CAPTURE_CLIP_MASK;
    env.apb_write_ok(engine_reg(CRB_ADAPT_START), CRB_ADAPT_START_RELEASE);
    wait_engine_idle(env);
    env.apb_write_ok(clip, clip_reset);
    env.run(10);
  }
  std::printf("clip counts %u with level 0 from t2 - 1, %u from t2\n", counts[0], counts[1]);
  env.check(counts[0] > 1000 && counts[1] < 100,
            format("clip level 0 written in t2 - 1 and in t2: clip counts %u and %u, expected the first only to "
                   "count every sample",
                   counts[0], counts[1]));
});

// rho at its top with apply clock two before, one before and in the alignment start pulse
TestRegistrar rho_start_edge("rho_start_edge", 1200000, [](Env &env) {
  const int c = CHAINS - 1;
  setting_at_unit_start(env, crb::SeqState::ALIGN, engine_reg(CRB_ADAPT_RHO), 0xffffu, [&env, c](bool reached) {
    const uint32_t align = env.apb_read(engine_reg(CRB_ADAPT_LAST_ALIGN));
    const uint32_t result = env.apb_read(engine_reg(CRB_ADAPT_LAST_RESULT));
    const bool low = align & CRB_ADAPT_ALIGN_QUALITY_LOW;
    const uint32_t expected = reached ? result_word(c, CRB_ADAPT_REASON_ALIGN) : uint32_t(c) | CRB_ADAPT_RESULT_SWAPPED;
    env.check(result == expected, format("LAST_ALIGN %08x, LAST_RESULT %08x, expected %08x", align, result, expected));
    return low;
  });
});

// CROSS_FLOOR at the largest binary32 value with apply clock two before, one before and in the solver start
// pulse
TestRegistrar solver_start_edge("solver_start_edge", 1200000, [](Env &env) {
  const int c = CHAINS - 1;
  setting_at_unit_start(env, crb::SeqState::SOLVE, engine_reg(CRB_ADAPT_CROSS_FLOOR), 0x7f7fffffu,
                        [&env, c](bool reached) {
                          const uint32_t ill = env.apb_read(engine_reg(CRB_ADAPT_LAST_ILL));
                          const uint32_t result = env.apb_read(engine_reg(CRB_ADAPT_LAST_RESULT));
                          const uint32_t expected =
                              reached ? result_word(c, CRB_ADAPT_REASON_ILL) : uint32_t(c) | CRB_ADAPT_RESULT_SWAPPED;
                          env.check(result == expected, format("LAST_ILL %x, LAST_RESULT %08x, expected %08x", ill,
                                                               result, expected));
                          return bool(ill & CRB_ADAPT_ILL_NO_CROSS);
                        });
});

// LAMBDA at the largest binary32 value, so that the damping product overflows, and DAMP_FLOOR at its
// negative, so that the pivots are negative; apply clock two before, one before and in the solver start pulse
TestRegistrar solver_damping_start_edge("solver_damping_start_edge", 1200000, [](Env &env) {
  settings_at_unit_start(env, crb::SeqState::SOLVE,
                         {
                             {engine_reg(CRB_ADAPT_LAMBDA), 0x7f7fffffu, solver_flag(env, CRB_ADAPT_ILL_PIVOT, "LAMBDA")},
                             {engine_reg(CRB_ADAPT_DAMP_FLOOR), 0xff7fffffu,
                              solver_flag(env, CRB_ADAPT_ILL_PIVOT, "DAMP_FLOOR")},
                         });
});

// DIAG_FLOOR at the largest binary32 value (NO_SIGNAL) and EPSILON at 2, which puts every pivot under the
// threshold; apply clock two before, one before and in the solver start pulse
TestRegistrar solver_threshold_start_edge("solver_threshold_start_edge", 1200000, [](Env &env) {
  settings_at_unit_start(env, crb::SeqState::SOLVE,
                         {
                             {engine_reg(CRB_ADAPT_DIAG_FLOOR), 0x7f7fffffu,
                              solver_flag(env, CRB_ADAPT_ILL_NO_SIGNAL, "DIAG_FLOOR")},
                             {engine_reg(CRB_ADAPT_EPSILON), 0x40000000u, solver_flag(env, CRB_ADAPT_ILL_PIVOT, "EPSILON")},
                         });
});

// capture-only mode with CHECK_OFF: OBS_DELAY moved from 0 to 512 with apply clock p - 2, p - 1 and p, where
// p = t2 + 1 is the capture start pulse; one observation beat missing between the ends of the two
// observation windows sets GAP only with the new delay, and the capture also lasts 512 clocks longer
TestRegistrar obs_delay_start_edge("obs_delay_start_edge", 200000, [](Env &env) {
  adapt_traffic(env);
  Trace trace(env);
  const int c = CHAINS - 1;
  const uint32_t holdoff = 20, delay = 512;
  const uint32_t start_word = CRB_ADAPT_START_START | uint32_t(c) << CRB_ADAPT_START_CHAIN_SHIFT;
  const uint16_t obs_delay = engine_reg(CRB_ADAPT_OBS_DELAY);
  env.apb_write_ok(engine_reg(CRB_ADAPT_HOLDOFF), holdoff);
  env.apb_write_ok(engine_reg(CRB_ADAPT_CTRL), CRB_ADAPT_MODE_CAPTURE | CRB_ADAPT_CTRL_CHECK_OFF);
  env.check(env.apb_read(obs_delay) == 0, "OBS_DELAY is not 0");

  struct Capture {
    bool gap;
    uint64_t length;
  };
  auto capture = [&](bool placed, int offset) {
    auto go = env.apb_queue(true, engine_reg(CRB_ADAPT_START), start_word);
    env.wait_until([&] { return go->done; }, 100, "START");
    env.check(!go->slverr, "START refused");
    const uint64_t p = go->apply_clock + 4 + holdoff;

    // the TX window starts in p + 2, so the observation windows end in p + 8193 and p + 8193 + delay
    const uint64_t gap = p + 8193 + delay / 2;
    env.obs_gap_from = env.since_reset() + (gap - env.cycle());
    env.obs_gap_to = env.obs_gap_from + 1;
    if (placed) {
      auto op = place(env, p + uint64_t(offset), true, obs_delay, delay);
      finish_placed(env, op, p + uint64_t(offset));
      env.check(!op->slverr, "OBS_DELAY write refused");
    }
    env.wait_until([&] { return env.model().engine().state() == crb::SeqState::HOLD; }, 100000, "the held capture");
    env.run(4);
    env.check(trace.engine(p - 1) == crb::SeqState::LEAD_IN && trace.engine(p) == crb::SeqState::CAPTURE,
              format("offset %d: the capture start pulse is not in clock %llu", offset, ull(p)));
    const uint64_t hold = trace.find(p, [&](uint64_t t) { return trace.engine(t) == crb::SeqState::HOLD; });
    env.check(hold != 0, "no HOLD clock in the trace");
    const Capture result{bool(env.apb_read(engine_reg(CRB_ADAPT_LAST_CAPTURE)) & CRB_ADAPT_CAPTURE_GAP), hold - p};
    env.apb_write_ok(engine_reg(CRB_ADAPT_START), CRB_ADAPT_START_RELEASE);
    wait_engine_idle(env);
    env.obs_gap_from = env.obs_gap_to = 0;
    env.apb_write_ok(obs_delay, 0);
    env.run(10);
    return result;
  };

  // both delays set well ahead
  const Capture before = capture(false, 0);
  env.apb_write_ok(obs_delay, delay);
  env.run(10);
  const Capture after = capture(false, 0);
  std::printf("capture to HOLD %llu clocks with OBS_DELAY 0 and %llu with %u\n", ull(before.length),
              ull(after.length), delay);
  env.check(!before.gap && after.gap && after.length == before.length + delay,
            format("OBS_DELAY 0 and %u set ahead: GAP %d and %d, %llu and %llu clocks to HOLD", delay, before.gap,
                   after.gap, ull(before.length), ull(after.length)));

  for (int offset = -2; offset <= 0; offset++) {
    const Capture seen = capture(true, offset);
    const Capture &expected = offset == -2 ? after : before;
    env.check(seen.gap == expected.gap && seen.length == expected.length,
              format("OBS_DELAY written with apply clock p %+d: GAP %d and %llu clocks to HOLD, expected %d and %llu",
                     offset, seen.gap, ull(seen.length), expected.gap, ull(expected.length)));
  }
});

}  // namespace tb
