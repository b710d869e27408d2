#include <cmath>
#include <cstdio>
#include <iterator>
#include <map>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "crb_dfe_regs.h"
#include "tb_env.h"

namespace tb {

namespace {

using crb::SeqState;

constexpr uint32_t MODE_CONTINUOUS = CRB_ADAPT_MODE_CONTINUOUS;
constexpr uint32_t MODE_SINGLE = CRB_ADAPT_MODE_SINGLE;
constexpr uint32_t MODE_CAPTURE = CRB_ADAPT_MODE_CAPTURE;
constexpr uint32_t ALL_IRQ = CRB_ADAPT_IRQ_DONE | CRB_ADAPT_IRQ_REJECT | CRB_ADAPT_IRQ_ILL | CRB_ADAPT_IRQ_CAPTURED;

constexpr uint64_t SYMBOL = 1200;
constexpr uint64_t SOLUTION_CLOCKS = 4933;

uint16_t done_counter(int c) { return engine_reg(CRB_ADAPT_CNT_DONE(c)); }
uint16_t reject_counter(int c, uint32_t reason) { return engine_reg(CRB_ADAPT_CNT_REJECT(c, reason)); }
uint32_t start_word(int c) { return CRB_ADAPT_START_START | uint32_t(c) << CRB_ADAPT_START_CHAIN_SHIFT; }
uint32_t rejection(int c, uint32_t reason) {
  return uint32_t(c) | CRB_ADAPT_RESULT_REJECTED | reason << CRB_ADAPT_RESULT_REASON_SHIFT;
}

SeqState engine_state(Env &env) { return env.model().engine().state(); }
uint64_t ended(Env &env) { return env.model().engine().iterations_ended(); }

const char *state_name(SeqState s) {
  static const char *const names[] = {"IDLE",       "SETTLE", "LEAD_IN", "CAPTURE", "ALIGN", "ACCUM", "SOLVE",
                                      "SYNTH_WAIT", "SYNTH",  "SWAP",    "HOLD",    "CHECK", "END",   "DRAIN"};
  return names[int(s)];
}

void wait_state(Env &env, SeqState s, uint64_t timeout, const std::string &what) {
  env.wait_until([&] { return engine_state(env) == s; }, timeout, what);
}

void wait_ended(Env &env, uint64_t before, uint64_t timeout, const std::string &what) {
  env.wait_until([&] { return ended(env) > before; }, timeout, what);
}

uint32_t status_state(uint32_t status) { return status & CRB_ADAPT_STATUS_STATE_MASK; }

// sequencer state of every clock from attach on, kept as the clocks where it changes
class StateLog {
public:
  void attach(Env &env) {
    changes_.clear();
    changes_[env.cycle()] = engine_state(env);
    env.monitors.push_back([this, &env] {
      // the model has stepped this clock, so its state is that of the next one
      const SeqState now = engine_state(env);
      if (changes_.rbegin()->second != now) changes_[env.cycle() + 1] = now;
    });
  }

  SeqState at(uint64_t clock) const {
    auto it = changes_.upper_bound(clock);
    return it == changes_.begin() ? SeqState::IDLE : std::prev(it)->second;
  }

  // first clock at or after from in state s, zero if none
  uint64_t first(SeqState s, uint64_t from) const {
    if (at(from) == s) return from;
    for (auto it = changes_.lower_bound(from); it != changes_.end(); ++it)
      if (it->second == s) return it->first;
    return 0;
  }

  std::string trace(uint64_t from) const {
    std::string text;
    for (auto it = changes_.lower_bound(from); it != changes_.end(); ++it)
      text += format(" %s@%+lld", state_name(it->second), (long long)(int64_t(it->first) - int64_t(from)));
    return text;
  }

private:
  std::map<uint64_t, SeqState> changes_;
};

// a register access placed in a given apply clock; the port must be idle two clocks before it. An
// unchecked access leaves the comparison with the model's answer (op->expected) to the caller.
std::shared_ptr<ApbOp> access_at(Env &env, bool write, uint16_t addr, uint32_t data, uint64_t clock,
                                 const std::string &what, bool check = true) {
  env.wait_until([&] { return env.apb_idle(); }, 100, what + ": an idle register port");
  env.check(env.cycle() + 2 <= clock, format("%s: apply clock %llu already passed", what.c_str(), (unsigned long long)clock));
  while (env.cycle() + 2 < clock) env.tick();
  auto op = std::make_shared<ApbOp>();
  op->write = write;
  op->addr = addr;
  op->wdata = data;
  op->check = check;
  env.apb_queue(op);
  env.wait_until([&] { return op->done; }, 100, what);
  env.check(op->apply_clock == clock, format("%s: applied in %llu, not %llu", what.c_str(),
                                             (unsigned long long)op->apply_clock, (unsigned long long)clock));
  return op;
}

// apply clock of a write that must be accepted
uint64_t write_now(Env &env, uint16_t addr, uint32_t data, const std::string &what) {
  auto op = env.apb_queue(true, addr, data);
  env.wait_until([&] { return op->done; }, 1000, what);
  env.check(!op->slverr, what + ": refused");
  return op->apply_clock;
}

// every counter, the interrupt status and the last figures of the engine, read through the port
struct Record {
  std::vector<uint32_t> counters;  // per chain: DONE, then REJECT 0 to 9
  uint32_t irq = 0;
  uint32_t result = 0;
  uint32_t capture = 0;
  uint32_t tx_power = 0;
  uint32_t obs_power = 0;
  uint32_t obs_peak = 0;
  uint32_t align = 0;
  uint32_t clocks = 0;
};

constexpr int COUNTERS_PER_CHAIN = 1 + int(CRB_ADAPT_NUM_REASONS);

Record record(Env &env, bool figures = true) {
  Record r;
  for (int c = 0; c < CHAINS; c++) {
    r.counters.push_back(env.apb_read(done_counter(c)));
    for (uint32_t reason = 0; reason < CRB_ADAPT_NUM_REASONS; reason++)
      r.counters.push_back(env.apb_read(reject_counter(c, reason)));
  }
  r.irq = env.apb_read(ENGINE_IRQ_STATUS);
  r.result = env.apb_read(ENGINE_LAST_RESULT);
  if (!figures) return r;
  r.capture = env.apb_read(ENGINE_LAST_CAPTURE);
  r.tx_power = env.apb_read(engine_reg(CRB_ADAPT_LAST_TX_POWER));
  r.obs_power = env.apb_read(engine_reg(CRB_ADAPT_LAST_OBS_POWER));
  r.obs_peak = env.apb_read(engine_reg(CRB_ADAPT_LAST_OBS_PEAK));
  r.align = env.apb_read(ENGINE_LAST_ALIGN);
  r.clocks = env.apb_read(engine_reg(CRB_ADAPT_LAST_CLOCKS));
  return r;
}

std::string counter_name(size_t index) {
  const int c = int(index) / COUNTERS_PER_CHAIN, k = int(index) % COUNTERS_PER_CHAIN;
  return k == 0 ? format("DONE(%d)", c) : format("REJECT(%d, %d)", c, k - 1);
}

// every counter as before, except the one at index moved, which must be one higher; -1 for none
void expect_counters(Env &env, const Record &before, const Record &after, int moved, const std::string &what) {
  for (size_t k = 0; k < after.counters.size(); k++) {
    const uint32_t expected = before.counters[k] + (int(k) == moved ? 1u : 0u);
    env.check(after.counters[k] == expected, format("%s: %s is %u, expected %u", what.c_str(), counter_name(k).c_str(),
                                                    after.counters[k], expected));
  }
}

// a held capture of chain c since before: nothing counted, CAPTURED alone and LAST_RESULT c
void expect_held(Env &env, int c, const Record &before, const Record &after, const std::string &what) {
  expect_counters(env, before, after, -1, what);
  env.check(after.irq == CRB_ADAPT_IRQ_CAPTURED && after.result == uint32_t(c),
            format("%s: IRQ_STATUS %x, LAST_RESULT %08x", what.c_str(), after.irq, after.result));
}

int done_index(int c) { return c * COUNTERS_PER_CHAIN; }
int reject_index(int c, uint32_t reason) { return c * COUNTERS_PER_CHAIN + 1 + int(reason); }

// nothing recorded since before: no count, no interrupt, no new result or figure
void expect_nothing(Env &env, const Record &before, const Record &after, const std::string &what) {
  expect_counters(env, before, after, -1, what);
  env.check(after.irq == before.irq, format("%s: IRQ_STATUS %x, was %x", what.c_str(), after.irq, before.irq));
  env.check(after.result == before.result,
            format("%s: LAST_RESULT %08x, was %08x", what.c_str(), after.result, before.result));
  env.check(after.capture == before.capture && after.tx_power == before.tx_power && after.obs_power == before.obs_power &&
                after.obs_peak == before.obs_peak,
            format("%s: the capture figures changed", what.c_str()));
  env.check(after.align == before.align, format("%s: LAST_ALIGN changed", what.c_str()));
  env.check(after.clocks == before.clocks, format("%s: LAST_CLOCKS changed", what.c_str()));
}

// a read that the harness does not compare, next to the model's value of the same clock
uint32_t unchecked_read(Env &env, uint16_t addr, uint32_t *model) {
  *model = env.model().external_access(crb::ApbReq{true, false, addr, 0, 0xf}).rdata;
  auto op = std::make_shared<ApbOp>();
  op->addr = addr;
  op->check = false;
  env.apb_queue(op);
  env.wait_until([&] { return op->done; }, 100, format("read of %04x", addr));
  return op->rdata;
}

// the clock in which the sequencer first sees a chain reset, counted from the apply clock of CRB_CTRL
uint64_t flush_latency(Env &env, const StateLog &log, int c) {
  env.apb_write_ok(ENGINE_START, start_word(c));
  wait_state(env, SeqState::SETTLE, 10, "SETTLE");
  env.run(50);
  const uint64_t applied = write_now(env, CRB_CTRL, 1u << c, "chain reset");
  wait_state(env, SeqState::DRAIN, 20, "DRAIN after a chain reset in SETTLE");
  const uint64_t latency = log.first(SeqState::DRAIN, applied) - 1 - applied;
  env.apb_write_ok(CRB_CTRL, 0);
  wait_state(env, SeqState::IDLE, 10, "IDLE after the drain");
  std::printf("chain reset reaches the sequencer %llu clocks after its apply clock\n", (unsigned long long)latency);
  env.run(3 * SYMBOL);
  return latency;
}

// clears the interrupt status and checks that o_irq follows it down
void clear_irq(Env &env, const std::string &what) {
  env.apb_write_ok(ENGINE_IRQ_STATUS, ALL_IRQ);
  env.run(3);
  env.check(env.apb_read(ENGINE_IRQ_STATUS) == 0, what + ": IRQ_STATUS not cleared");
  env.check(!env.top().o_irq, what + ": o_irq high with IRQ_STATUS clear");
}

// noise-like carriers at -50 and +50 MHz on every chain, identity tables in both banks, observation
// on, every engine interrupt enabled up to o_irq
void traffic(Env &env) {
  TrafficSetup setup;
  setup.irq_enable = ALL_IRQ;
  adaptation_traffic(env, 0.25, 3 * SYMBOL, setup);
}

// capture-only mode with HOLDOFF 300, LEAD_IN 64 and the given settings, sequencer states logged
void capture_only(Env &env, StateLog &log, const std::vector<std::pair<uint16_t, uint32_t>> &settings = {}) {
  traffic(env);
  env.apb_write_ok(ENGINE_HOLDOFF, 300);
  env.apb_write_ok(ENGINE_LEAD_IN, 64);
  for (const auto &setting : settings) env.apb_write_ok(setting.first, setting.second);
  env.apb_write_ok(ENGINE_CTRL, MODE_CAPTURE);
  log.attach(env);
}

// single mode with the capture checks off on chain c and HOLDOFF 300, sequencer states logged
void single_check_off(Env &env, StateLog &log, int c) {
  traffic(env);
  env.apb_write_ok(ENGINE_HOLDOFF, 300);
  env.apb_write_ok(ENGINE_CTRL, MODE_SINGLE | CRB_ADAPT_CTRL_CHECK_OFF);
  env.apb_write_ok(ENGINE_ENABLE, CRB_ADAPT_ENABLE_CHAIN(c));
  env.run(3 * SYMBOL);
  log.attach(env);
}

// a write of START or RELEASE that the engine must refuse, in the state the caller expects
void expect_refused(Env &env, uint32_t word, SeqState during, const std::string &what) {
  env.check(engine_state(env) == during,
            format("%s: the engine is in %s, not %s", what.c_str(), state_name(engine_state(env)), state_name(during)));
  env.check(env.apb_write(ENGINE_START, word), what + ": accepted");
  env.check(engine_state(env) == during,
            format("%s: the engine left %s during the write", what.c_str(), state_name(during)));
}

}  // namespace

// Capture-only mode. START and RELEASE in every state that refuses them, and the START requests that
// are accepted but dropped; counters, interrupts and last figures read back after each.
TestRegistrar engine_start_refusals("engine_start_refusals", 600000, [](Env &env) {
  const int c = CHAINS - 1, other = (c + 1) % CHAINS;
  StateLog log;
  capture_only(env, log);
  Record before = record(env);

  // refused in IDLE and in the adaptation reset
  expect_refused(env, CRB_ADAPT_START_RELEASE, SeqState::IDLE, "RELEASE in IDLE");
  for (int chain = CHAINS; chain < 4; chain++)
    expect_refused(env, start_word(chain), SeqState::IDLE, format("START of chain %d", chain));
  env.apb_write_ok(ENGINE_CTRL, MODE_CONTINUOUS);
  expect_refused(env, start_word(c), SeqState::IDLE, "START in continuous mode");
  env.apb_write_ok(ENGINE_CTRL, MODE_CAPTURE | CRB_ADAPT_CTRL_RESET);
  env.run(3);
  expect_refused(env, start_word(c), SeqState::IDLE, "START in the adaptation reset");
  expect_refused(env, CRB_ADAPT_START_RELEASE, SeqState::IDLE, "RELEASE in the adaptation reset");
  env.apb_write_ok(ENGINE_CTRL, MODE_CAPTURE);
  env.run(20);
  expect_nothing(env, before, record(env), "refusals in IDLE");

  // accepted and dropped: capture-only START of a chain in chain reset, single-mode START of a chain
  // that is not enabled and of an enabled chain in chain reset
  auto dropped = [&](uint32_t ctrl, const std::string &what) {
    env.apb_write_ok(ENGINE_CTRL, ctrl);
    const uint64_t from = env.cycle();
    env.apb_write_ok(ENGINE_START, start_word(c));
    env.run(200);
    env.check(log.first(SeqState::SETTLE, from) == 0, what + ": the request was taken");
    env.check(status_state(env.apb_read(ENGINE_STATUS)) == CRB_ADAPT_STATE_IDLE, what + ": STATE is not IDLE");
  };
  env.apb_write_ok(CRB_CTRL, 1u << c);
  env.run(4);
  dropped(MODE_CAPTURE, "capture-only START in chain reset");
  env.apb_write_ok(ENGINE_ENABLE, CRB_ADAPT_ENABLE_CHAIN(c));
  dropped(MODE_SINGLE, "single-mode START of an enabled chain in chain reset");
  env.apb_write_ok(ENGINE_ENABLE, CRB_ADAPT_ENABLE_CHAIN(other));
  env.apb_write_ok(CRB_CTRL, 0);
  env.run(4);
  dropped(MODE_SINGLE, "single-mode START of a chain not enabled");
  env.apb_write_ok(ENGINE_ENABLE, 0);
  env.apb_write_ok(ENGINE_CTRL, MODE_CAPTURE);
  env.run(3 * SYMBOL);
  expect_nothing(env, before, record(env), "dropped requests");

  // refused in SETTLE, LEAD_IN, CAPTURE and HOLD; the span from START to END is kept for the next capture
  uint64_t go = write_now(env, ENGINE_START, start_word(c), "START");
  wait_state(env, SeqState::SETTLE, 10, "SETTLE");
  expect_refused(env, start_word(c), SeqState::SETTLE, "START of the same chain in SETTLE");
  expect_refused(env, start_word(other), SeqState::SETTLE, "START of another chain in SETTLE");
  expect_refused(env, CRB_ADAPT_START_RELEASE, SeqState::SETTLE, "RELEASE in SETTLE");
  hold_downlink_low(env);
  wait_state(env, SeqState::LEAD_IN, 1000, "LEAD_IN");
  expect_refused(env, start_word(c), SeqState::LEAD_IN, "START in LEAD_IN");
  expect_refused(env, CRB_ADAPT_START_RELEASE, SeqState::LEAD_IN, "RELEASE in LEAD_IN");
  env.run(500);
  env.check(engine_state(env) == SeqState::LEAD_IN, "LEAD_IN ended with dl low");
  env.timing.dl_always = true;
  wait_state(env, SeqState::CAPTURE, 1000, "CAPTURE");
  expect_refused(env, start_word(c), SeqState::CAPTURE, "START in CAPTURE");
  expect_refused(env, CRB_ADAPT_START_RELEASE, SeqState::CAPTURE, "RELEASE in CAPTURE");
  wait_state(env, SeqState::HOLD, 12000, "HOLD");
  expect_refused(env, start_word(c), SeqState::HOLD, "START in HOLD");
  expect_refused(env, start_word(other), SeqState::HOLD, "START of another chain in HOLD");
  Record held = record(env);
  expect_counters(env, before, held, -1, "held capture");
  env.check(held.irq == CRB_ADAPT_IRQ_CAPTURED, format("held capture: IRQ_STATUS %x, expected CAPTURED alone", held.irq));
  env.check(held.result == uint32_t(c), format("held capture: LAST_RESULT %08x, expected %08x", held.result, c));
  env.check(held.tx_power != before.tx_power, "held capture: LAST_TX_POWER unchanged");
  env.check(env.top().o_irq, "held capture: o_irq low");
  env.apb_write_ok(ENGINE_START, CRB_ADAPT_START_RELEASE);
  clear_irq(env, "held capture");

  // with dl high throughout the next capture keeps one timing, so its END clock is known
  go = write_now(env, ENGINE_START, start_word(c), "START");
  wait_state(env, SeqState::END, 20000, "END");
  const uint64_t span = env.cycle() - go;
  wait_state(env, SeqState::HOLD, 10, "HOLD");
  env.check(log.at(go + span - 1) != SeqState::END && log.at(go + span + 1) == SeqState::HOLD,
            "END is not one clock followed by HOLD");
  env.apb_write_ok(ENGINE_START, CRB_ADAPT_START_RELEASE);
  clear_irq(env, "second capture");
  before = record(env);

  // RELEASE in the END clock, START in HOLD, RELEASE in HOLD and START soon after it
  go = write_now(env, ENGINE_START, start_word(c), "START");
  auto release = access_at(env, true, ENGINE_START, CRB_ADAPT_START_RELEASE, go + span, "RELEASE in END");
  env.check(log.at(go + span) == SeqState::END, format("RELEASE applied in %s, not END", state_name(log.at(go + span))));
  env.check(release->slverr, "RELEASE in END accepted");
  auto early = access_at(env, true, ENGINE_START, start_word(c), go + span + 6, "START in HOLD");
  env.check(log.at(go + span + 6) == SeqState::HOLD && early->slverr, "START in HOLD accepted");
  env.check(engine_state(env) == SeqState::HOLD, "the capture is not held after a RELEASE in END");
  const uint64_t released = write_now(env, ENGINE_START, CRB_ADAPT_START_RELEASE, "RELEASE in HOLD");
  env.check(log.at(released) == SeqState::HOLD && log.at(released + 1) == SeqState::HOLD &&
                log.at(released + 2) == SeqState::IDLE,
            "HOLD does not last to the clock after the RELEASE apply clock");
  auto again = access_at(env, true, ENGINE_START, start_word(c), released + 6, "START after the RELEASE");
  env.check(!again->slverr, "START in IDLE after the RELEASE refused");
  wait_state(env, SeqState::HOLD, 20000, "HOLD of the capture started after the RELEASE");
  expect_held(env, c, before, record(env), "capture after the RELEASE");
  env.apb_write_ok(ENGINE_START, CRB_ADAPT_START_RELEASE);
  clear_irq(env, "capture after the RELEASE");

  // refused in DRAIN: a chain reset during the capture leaves the engine waiting for the capture unit
  before = record(env);
  env.apb_write_ok(ENGINE_START, start_word(c));
  wait_state(env, SeqState::CAPTURE, 5000, "CAPTURE before the chain reset");
  env.run(1000);
  env.apb_write_ok(CRB_CTRL, 1u << c);
  wait_state(env, SeqState::DRAIN, 20, "DRAIN");
  env.apb_write_ok(CRB_CTRL, 0);
  expect_refused(env, start_word(c), SeqState::DRAIN, "START in DRAIN");
  expect_refused(env, start_word(other), SeqState::DRAIN, "START of another chain in DRAIN");
  expect_refused(env, CRB_ADAPT_START_RELEASE, SeqState::DRAIN, "RELEASE in DRAIN");
  const uint32_t draining = env.apb_read(ENGINE_STATUS);
  env.check(status_state(draining) == CRB_ADAPT_STATE_DRAIN && !(draining & CRB_ADAPT_STATUS_BUFFERS),
            format("STATUS %08x in DRAIN of a capture-only capture, expected DRAIN without BUFFERS", draining));
  wait_state(env, SeqState::IDLE, 10000, "IDLE after the drain");
  env.run(10);
  expect_nothing(env, before, record(env), "aborted capture");
  env.monitors.clear();
});

// Holdoff and lead-in at 0 and at 0xFFFF, the lead-in time-out at 1, at LEAD_IN and one above it, and
// CHECK_OFF, all in capture-only mode. Every step boundary is compared with the Iteration steps table,
// and o_irq rises two clocks after END.
TestRegistrar engine_setting_limits("engine_setting_limits", 1200000, [](Env &env) {
  traffic(env);
  const int c = CHAINS - 1;
  env.apb_write_ok(ENGINE_CTRL, MODE_CAPTURE);
  StateLog log;
  log.attach(env);
  uint64_t raised = 0;
  bool irq = env.top().o_irq;
  env.monitors.push_back([&] {
    if (env.top().o_irq && !irq && !raised) raised = env.cycle();
    irq = env.top().o_irq;
  });

  const struct Case {
    uint32_t holdoff, lead_in, timeout;
    bool dl, check_off, captures;
  } cases[] = {
      {0, 0, 1, true, false, true},              {0, 0, 1, false, false, false},
      {0, 1, 1, true, false, false},             {0xffff, 0, 1, true, false, true},
      {0, 0xffff, 0x10000, true, false, true},   {0, 0xffff, 0xffff, true, false, false},
      {0xffff, 0xffff, 1, false, true, true},
  };
  for (const Case &k : cases) {
    const std::string what = format("HOLDOFF %u, LEAD_IN %u, T %u, dl %s%s", k.holdoff, k.lead_in, k.timeout,
                                    k.dl ? "high" : "low", k.check_off ? ", CHECK_OFF" : "");
    env.apb_write_ok(ENGINE_HOLDOFF, k.holdoff);
    env.apb_write_ok(ENGINE_LEAD_IN, k.lead_in);
    env.apb_write_ok(ENGINE_TIMEOUT, k.timeout);
    env.apb_write_ok(ENGINE_CTRL, MODE_CAPTURE | (k.check_off ? CRB_ADAPT_CTRL_CHECK_OFF : 0u));
    if (k.dl)
      env.timing.dl_always = true;
    else
      hold_downlink_low(env);
    env.run(k.dl ? 0 : 3 * SYMBOL);
    const Record before = record(env);

    raised = 0;
    const uint64_t go = write_now(env, ENGINE_START, start_word(c), what + ": START");
    const uint64_t t1 = go + 3 + k.holdoff;
    const uint64_t s = k.check_off ? t1 + 1 : t1 + k.lead_in + 1;

    // a read in the last clock of the wait when the port can reach it
    std::shared_ptr<ApbOp> last_wait;
    const uint64_t last = k.captures ? s - 1 : t1 + k.timeout - 1;
    if (last >= go + 6) last_wait = access_at(env, false, ENGINE_STATUS, 0, last, what + ": STATUS in the last wait clock");
    env.wait_until([&] { return raised != 0; }, uint64_t(k.holdoff) + k.lead_in + k.timeout + 30000, what + ": o_irq");
    const uint64_t end = log.first(SeqState::END, go);
    std::printf("%s:%s\n", what.c_str(), log.trace(go).c_str());

    env.check(log.at(go + 1) == SeqState::IDLE && log.first(SeqState::SETTLE, go) == go + 2,
              what + ": SETTLE does not start two clocks after the START apply clock");
    env.check(log.first(SeqState::LEAD_IN, go) == t1, what + ": SETTLE does not last HOLDOFF + 1 clocks");
    env.check(end != 0 && raised == end + 2, what + ": o_irq does not rise two clocks after END");
    if (last_wait)
      env.check(status_state(last_wait->rdata) == CRB_ADAPT_STATE_LEAD_IN,
                format("%s: STATE %u in the last clock of the wait", what.c_str(), status_state(last_wait->rdata)));
    env.run(4);
    const Record after = record(env);
    if (k.captures) {
      env.check(log.first(SeqState::CAPTURE, go) == s && log.at(s - 1) == SeqState::LEAD_IN,
                what + ": the capture does not start in the clock after the lead-in");
      env.check(engine_state(env) == SeqState::HOLD, what + ": the capture is not held");
      expect_counters(env, before, after, -1, what);
      env.check(after.result == uint32_t(c) && after.irq == CRB_ADAPT_IRQ_CAPTURED,
                format("%s: LAST_RESULT %08x, IRQ_STATUS %x after a held capture", what.c_str(), after.result, after.irq));
      env.check(after.tx_power != before.tx_power || after.obs_power != before.obs_power,
                what + ": no new capture figures");
      for (uint32_t base : {uint32_t(CRB_MEM_TX_CAPTURE_BASE), uint32_t(CRB_MEM_OBS_CAPTURE_BASE)})
        env.axi_read(base, 64);
      env.apb_write_ok(ENGINE_START, CRB_ADAPT_START_RELEASE);
    } else {
      env.check(log.first(SeqState::CAPTURE, go) == 0 && end == t1 + k.timeout && log.at(end - 1) == SeqState::LEAD_IN,
                what + ": the lead-in does not time out in t1 + T - 1");
      expect_counters(env, before, after, reject_index(c, CRB_ADAPT_REASON_UPLINK), what);
      env.check(after.result == rejection(c, CRB_ADAPT_REASON_UPLINK) && after.irq == CRB_ADAPT_IRQ_REJECT,
                format("%s: LAST_RESULT %08x, IRQ_STATUS %x after a time-out", what.c_str(), after.result, after.irq));
      env.check(after.capture == before.capture && after.tx_power == before.tx_power,
                what + ": capture figures changed with no capture");
      env.check(engine_state(env) == SeqState::IDLE, what + ": not IDLE after a time-out");
    }
    clear_irq(env, what);
  }
  env.timing.dl_always = true;
  env.monitors.clear();
});

// Single mode, captures that fail several checks at once. The first reason in the table is counted,
// except that a capture check comes before every alignment check. Every counter and interrupt bit is
// read after each.
TestRegistrar engine_reject_order("engine_reject_order", 1000000, [](Env &env) {
  traffic(env);
  const int c = CHAINS - 1;
  env.apb_write_ok(ENGINE_CTRL, MODE_SINGLE);
  env.apb_write_ok(ENGINE_ENABLE, CRB_ADAPT_ENABLE_CHAIN(c));
  env.run(10);

  struct Case {
    const char *name;
    uint32_t reason;
    uint32_t flags;  // LAST_CAPTURE flags that must be set
    bool uplink, gap, switch_moved, clip, low_tx, low_obs, gate, low_peak, poor_align;
  };
  const Case cases[] = {
      {"uplink, gap and low TX power", CRB_ADAPT_REASON_UPLINK, CRB_ADAPT_CAPTURE_UPLINK | CRB_ADAPT_CAPTURE_GAP, true,
       true, false, false, true, false, false, false, false},
      {"switch moved, gap and clipping", CRB_ADAPT_REASON_SWITCH, CRB_ADAPT_CAPTURE_SWITCH | CRB_ADAPT_CAPTURE_GAP,
       false, true, true, true, false, false, false, false, false},
      {"gap, clipping and low observation power", CRB_ADAPT_REASON_GAP, CRB_ADAPT_CAPTURE_GAP, false, true, false,
       true, false, true, false, false, false},
      {"clipping, low TX power and low peak", CRB_ADAPT_REASON_CLIP, 0, false, false, false, true, true, false, false,
       true, false},
      {"low observation power and gate closed", CRB_ADAPT_REASON_LOW_POWER, CRB_ADAPT_CAPTURE_GATE, false, false,
       false, false, false, true, true, false, false},
      {"gate closed and low peak", CRB_ADAPT_REASON_GATE, CRB_ADAPT_CAPTURE_GATE, false, false, false, false, false,
       false, true, true, false},
      {"low peak and poor alignment", CRB_ADAPT_REASON_LOW_PEAK, 0, false, false, false, false, false, false, false,
       true, true},
  };

  for (const Case &k : cases) {
    const std::string what = k.name;
    env.apb_write_ok(ENGINE_CLIP, k.clip ? 0u : CRB_ADAPT_CLIP_LEVEL_MASK);
    env.apb_write_ok(ENGINE_TX_POWER_MIN, k.low_tx ? 0xffffffffu : 1u);
    env.apb_write_ok(ENGINE_OBS_POWER_MIN, k.low_obs ? 0xffffffffu : 1u);
    env.apb_write_ok(ENGINE_PEAK_MIN, k.low_peak ? 0xffffu : 0x1000u);
    env.apb_write_ok(ENGINE_RHO, k.poor_align ? 0xffffu : 0xe666u);
    env.apb_write_ok(CRB_OBS_CTRL, k.switch_moved ? uint32_t((c + 1) % CHAINS) : uint32_t(c));
    const Record before = record(env);
    const uint64_t from = ended(env);

    // the gate is opened by a 1024-sample ramp as dl rises, which the capture meets with no lead-in
    if (k.gate) {
      env.apb_write_ok(chain_reg(c, CRB_CH_OC_RAMP), 10);
      env.apb_write_ok(ENGINE_LEAD_IN, 0);
      hold_downlink_low(env);
      env.run(3000);
      env.apb_write_ok(ENGINE_START, start_word(c));
      env.run(1700);
      env.timing.dl_always = true;
    } else {
      env.apb_write_ok(ENGINE_START, start_word(c));
    }
    wait_state(env, SeqState::CAPTURE, 5000, what + ": CAPTURE");
    env.run(2000);
    if (k.gap) {
      env.obs_gap_from = env.since_reset() + 100;
      env.obs_gap_to = env.obs_gap_from + 1;
    }
    if (k.switch_moved) {
      env.apb_write_ok(ENGINE_CTRL, MODE_SINGLE | CRB_ADAPT_CTRL_OBS_OVERRIDE);
      env.run(100);
      env.apb_write_ok(ENGINE_CTRL, MODE_SINGLE);
    }
    if (k.uplink) {
      hold_downlink_low(env);
      env.run(600);
      env.timing.dl_always = true;
    }
    wait_ended(env, from, 100000, what + ": the end");
    env.run(4);
    env.check(env.top().o_irq, what + ": o_irq low after a rejection");
    const Record after = record(env);
    std::printf("%s: LAST_RESULT %08x, LAST_CAPTURE %08x, LAST_ALIGN %08x\n", k.name, after.result, after.capture,
                after.align);

    env.check(after.result == rejection(c, k.reason),
              format("%s: LAST_RESULT %08x, expected %08x", k.name, after.result, rejection(c, k.reason)));
    expect_counters(env, before, after, reject_index(c, k.reason), what);
    env.check(after.irq == CRB_ADAPT_IRQ_REJECT, format("%s: IRQ_STATUS %x, expected REJECT alone", k.name, after.irq));
    env.check((after.capture & k.flags) == k.flags,
              format("%s: LAST_CAPTURE %08x lacks the flags %08x", k.name, after.capture, k.flags));
    if (k.clip)
      env.check((after.capture & CRB_ADAPT_CAPTURE_CLIP_MASK) == 16384,
                format("%s: clip count %u at clip level 0", k.name, after.capture & CRB_ADAPT_CAPTURE_CLIP_MASK));
    if (k.reason != CRB_ADAPT_REASON_LOW_PEAK)
      env.check(after.align == before.align, what + ": LAST_ALIGN changed by a capture rejection");
    if (k.poor_align)
      env.check(after.align & CRB_ADAPT_ALIGN_QUALITY_LOW,
                format("%s: LAST_ALIGN %08x without QUALITY_LOW", k.name, after.align));

    if (k.gate) {
      env.apb_write_ok(chain_reg(c, CRB_CH_OC_RAMP), 0);
      env.apb_write_ok(ENGINE_LEAD_IN, 0x100);
    }
    env.obs_gap_from = env.obs_gap_to = 0;
    clear_irq(env, what);
    env.run(SYMBOL);
  }
});

// Continuous mode over both chains with PEAK_MIN at its top, so every iteration ends after the
// alignment. The enable mask changes in SETTLE, LEAD_IN, CAPTURE, ALIGN and ACCUM: a chain added, the
// other chain removed, the selected chain removed and every chain removed.
TestRegistrar engine_enable_steps("engine_enable_steps", 2000000, [](Env &env) {
  traffic(env);
  env.apb_write_ok(ENGINE_LEAD_IN, 64);
  env.apb_write_ok(ENGINE_PEAK_MIN, 0xffff);
  env.apb_write_ok(ENGINE_CTRL, MODE_CONTINUOUS);
  StateLog log;
  log.attach(env);
  const int last = CHAINS - 1;
  auto all = (1u << CHAINS) - 1u;

  auto status_chain = [&](uint32_t status) { return int(status >> CRB_ADAPT_STATUS_CHAIN_SHIFT & CRB_ADAPT_STATUS_CHAIN_MASK); };
  auto selected = [&](int c, const std::string &what) {
    wait_state(env, SeqState::SETTLE, 5000, what);
    env.check(env.model().engine().chain() == c,
              format("%s: chain %d selected, expected %d", what.c_str(), env.model().engine().chain(), c));
    const uint32_t status = env.apb_read(ENGINE_STATUS);
    env.check(status_chain(status) == c, format("%s: STATUS %08x", what.c_str(), status));
  };

  // an abort of chain c in the given step: DRAIN, nothing recorded
  auto abort_in = [&](SeqState step, int c, uint32_t mask, const std::string &what) {
    if (step == SeqState::LEAD_IN) hold_downlink_low(env);
    wait_state(env, step, 120000, what + ": the step");
    env.check(env.model().engine().chain() == c, what + ": another chain in the step");
    env.run(20);
    const Record before = record(env);
    env.check(engine_state(env) == step, what + ": the step ended before the enable write");
    const uint64_t applied = write_now(env, ENGINE_ENABLE, mask, what + ": ENABLE");
    env.check(log.at(applied) == step && log.at(applied + 1) == step && log.at(applied + 2) == SeqState::DRAIN,
              format("%s: %s, %s, %s from the ENABLE apply clock, expected the abort in the clock after it", what.c_str(),
                     state_name(log.at(applied)), state_name(log.at(applied + 1)), state_name(log.at(applied + 2))));
    const uint32_t status = env.apb_read(ENGINE_STATUS);
    std::printf("%s: STATUS %08x after the enable write\n", what.c_str(), status);
    if (step == SeqState::CAPTURE || step == SeqState::ALIGN || step == SeqState::ACCUM) {
      // the capture unit is busy through DRAIN after CAPTURE, idle after ALIGN and ACCUM
      const bool owned = step != SeqState::CAPTURE;
      env.check(status_state(status) == CRB_ADAPT_STATE_DRAIN && bool(status & CRB_ADAPT_STATUS_BUFFERS) == owned,
                format("%s: STATUS %08x, expected DRAIN %s BUFFERS", what.c_str(), status, owned ? "with" : "without"));
    }
    env.timing.dl_always = true;

    // the next selection can follow in the IDLE clock after DRAIN, so the log is watched, not the state
    env.wait_until([&] { return log.first(SeqState::IDLE, applied + 2) != 0; }, 60000, what + ": the drain");
    expect_nothing(env, before, record(env), what);
    std::printf("%s:%s\n", what.c_str(), log.trace(applied).c_str());
  };

  auto completes = [&](int c, const std::string &what) {
    const uint64_t since = env.cycle();
    const Record before = record(env);
    const uint64_t from = ended(env);
    wait_ended(env, from, 60000, what + ": the end");
    env.check(log.first(SeqState::DRAIN, since) == 0, what + ": the iteration was aborted");
    env.run(4);
    const Record after = record(env);
    env.check(after.result == rejection(c, CRB_ADAPT_REASON_LOW_PEAK),
              format("%s: LAST_RESULT %08x, expected a low peak on chain %d", what.c_str(), after.result, c));
    expect_counters(env, before, after, reject_index(c, CRB_ADAPT_REASON_LOW_PEAK), what);
    clear_irq(env, what);
  };

  // chain added during SETTLE: the iteration goes on, the new chain is next
  env.apb_write_ok(ENGINE_ENABLE, CRB_ADAPT_ENABLE_CHAIN(last));
  selected(last, "first selection");
  env.apb_write_ok(ENGINE_ENABLE, all);
  env.check(engine_state(env) == SeqState::SETTLE, "chain added: SETTLE ended before the write");
  completes(last, "chain added in SETTLE");
  selected(0, "selection after the added chain");

  // selected chain removed in SETTLE, then in LEAD_IN with the other one added back
  abort_in(SeqState::SETTLE, 0, all & ~1u, "chain 0 removed in SETTLE");
  selected(last, "selection after the abort in SETTLE");
  abort_in(SeqState::LEAD_IN, last, CRB_ADAPT_ENABLE_CHAIN(0), "last chain removed in LEAD_IN");
  selected(0, "selection after the abort in LEAD_IN");

  // another chain removed during the capture: the iteration goes on and that chain returns to software
  wait_state(env, SeqState::CAPTURE, 5000, "CAPTURE on chain 0");
  env.apb_write_ok(ENGINE_ENABLE, all);
  env.run(200);
  env.apb_write_ok(ENGINE_ENABLE, CRB_ADAPT_ENABLE_CHAIN(0));
  env.run(10);
  const uint32_t owned = env.apb_read(ENGINE_STATUS);
  env.check((owned & CRB_ADAPT_STATUS_SW_OWN(last)) && !(owned & CRB_ADAPT_STATUS_SW_OWN(0)) &&
                status_state(owned) == CRB_ADAPT_STATE_CAPTURE,
            format("STATUS %08x with the other chain removed during the capture", owned));

  // every chain removed during the alignment: DRAIN owns the buffers and waits for the unit
  abort_in(SeqState::ALIGN, 0, 0, "every chain removed in ALIGN");
  env.run(2000);
  env.check(engine_state(env) == SeqState::IDLE, "a selection with no chain enabled");

  // selected chain removed while the capture unit runs: DRAIN without the buffers until it ends
  env.apb_write_ok(ENGINE_ENABLE, all);
  selected(last, "selection after the abort in ALIGN");
  abort_in(SeqState::CAPTURE, last, CRB_ADAPT_ENABLE_CHAIN(0), "last chain removed in CAPTURE");

  // selected chain removed during the accumulation, with the peak check passing
  env.apb_write_ok(ENGINE_PEAK_MIN, 0x1000);
  env.apb_write_ok(ENGINE_ENABLE, all);
  abort_in(SeqState::ACCUM, 0, CRB_ADAPT_ENABLE_CHAIN(last), "chain 0 removed in ACCUM");
  env.apb_write_ok(ENGINE_ENABLE, 0);
  wait_state(env, SeqState::IDLE, 200000, "IDLE at the end");
  env.monitors.clear();
});

// MODE written while an iteration runs; the sequencer reads it only while idle
TestRegistrar engine_mode_switch("engine_mode_switch", 1000000, [](Env &env) {
  traffic(env);
  const int c = CHAINS - 1;
  env.apb_write_ok(ENGINE_LEAD_IN, 64);
  env.apb_write_ok(ENGINE_PEAK_MIN, 0xffff);
  StateLog log;
  log.attach(env);

  // capture-only to single during the capture: the capture is still held and nothing is counted
  env.apb_write_ok(ENGINE_CTRL, MODE_CAPTURE);
  Record before = record(env);
  env.apb_write_ok(ENGINE_START, start_word(c));
  wait_state(env, SeqState::CAPTURE, 5000, "capture-only: CAPTURE");
  env.apb_write_ok(ENGINE_CTRL, MODE_SINGLE);
  wait_state(env, SeqState::HOLD, 20000, "capture-only to single: HOLD");
  Record after = record(env);
  expect_held(env, c, before, after, "capture-only to single");
  env.apb_write_ok(ENGINE_START, CRB_ADAPT_START_RELEASE);
  env.run(4);
  env.check(engine_state(env) == SeqState::IDLE, "RELEASE under single mode not taken");
  clear_irq(env, "capture-only to single");

  // single to capture-only during the capture: the iteration goes on to the alignment and is counted
  env.apb_write_ok(ENGINE_ENABLE, CRB_ADAPT_ENABLE_CHAIN(c));
  env.run(10);
  before = record(env);
  uint64_t from = ended(env);
  uint64_t started = env.cycle();
  env.apb_write_ok(ENGINE_START, start_word(c));
  wait_state(env, SeqState::CAPTURE, 5000, "single: CAPTURE");
  env.apb_write_ok(ENGINE_CTRL, MODE_CAPTURE);
  wait_ended(env, from, 60000, "single to capture-only: the end");
  env.check(log.first(SeqState::ALIGN, started) != 0 && log.first(SeqState::HOLD, started) == 0,
            "single to capture-only: no alignment, or a held capture");
  env.run(4);
  after = record(env);
  expect_counters(env, before, after, reject_index(c, CRB_ADAPT_REASON_LOW_PEAK), "single to capture-only");
  env.check(after.irq == CRB_ADAPT_IRQ_REJECT, format("single to capture-only: IRQ_STATUS %x", after.irq));
  clear_irq(env, "single to capture-only");

  // single to continuous during the lead-in: the next selection follows END at once, on the next chain
  env.apb_write_ok(ENGINE_CTRL, MODE_SINGLE);
  env.apb_write_ok(ENGINE_ENABLE, (1u << CHAINS) - 1u);
  from = ended(env);
  started = env.cycle();
  env.apb_write_ok(ENGINE_START, start_word(c));
  hold_downlink_low(env);
  wait_state(env, SeqState::LEAD_IN, 5000, "single: LEAD_IN");
  env.apb_write_ok(ENGINE_CTRL, MODE_CONTINUOUS);
  env.run(100);
  env.timing.dl_always = true;
  wait_ended(env, from, 60000, "single to continuous: the end");
  const uint64_t first_end = log.first(SeqState::END, started);
  wait_state(env, SeqState::SETTLE, 10, "single to continuous: the next selection");
  env.check(first_end != 0 && env.cycle() == first_end + 2 && env.model().engine().chain() == (c + 1) % CHAINS,
            format("single to continuous: chain %d selected %llu clocks after END", env.model().engine().chain(),
                   (unsigned long long)(env.cycle() - first_end)));

  // continuous to single during the capture: this iteration ends and no other starts
  wait_state(env, SeqState::CAPTURE, 5000, "continuous: CAPTURE");
  env.apb_write_ok(ENGINE_CTRL, MODE_SINGLE);
  from = ended(env);
  wait_ended(env, from, 60000, "continuous to single: the end");
  env.run(3000);
  env.check(engine_state(env) == SeqState::IDLE && ended(env) == from + 1,
            "continuous to single: another iteration started");
  env.apb_read(ENGINE_STATUS);
  env.apb_read(ENGINE_LAST_RESULT);

  // capture-only to continuous during SETTLE: the capture is held, continuous starts after RELEASE
  env.apb_write_ok(ENGINE_CTRL, MODE_CAPTURE);
  env.apb_write_ok(ENGINE_START, start_word(c));
  wait_state(env, SeqState::SETTLE, 10, "capture-only: SETTLE");
  env.apb_write_ok(ENGINE_CTRL, MODE_CONTINUOUS);
  wait_state(env, SeqState::HOLD, 20000, "capture-only to continuous: HOLD");
  env.run(500);
  env.check(engine_state(env) == SeqState::HOLD, "capture-only to continuous: HOLD left without RELEASE");
  const uint64_t released = write_now(env, ENGINE_START, CRB_ADAPT_START_RELEASE, "RELEASE");
  wait_state(env, SeqState::SETTLE, 10, "capture-only to continuous: the first selection");
  std::printf("capture-only to continuous:%s\n", log.trace(released).c_str());
  env.apb_write_ok(ENGINE_ENABLE, 0);
  wait_state(env, SeqState::IDLE, 10000, "IDLE at the end");
  env.monitors.clear();
});

// Capture-only mode. A chain reset first seen by the engine in the last clock of LEAD_IN, the first
// and the last two clocks of CAPTURE, END and the first HOLD clock; a full reset in the first clock
// of CAPTURE and in END. The check clock between CAPTURE and END is left to engine_check_abort.
TestRegistrar engine_flush_edges("engine_flush_edges", 600000, [](Env &env) {
  const int c = CHAINS - 1;
  StateLog log;
  capture_only(env, log);
  const uint64_t latency = flush_latency(env, log, c);

  // the schedule of an undisturbed capture
  uint64_t go = write_now(env, ENGINE_START, start_word(c), "START");
  wait_state(env, SeqState::HOLD, 20000, "HOLD");
  const uint64_t s = log.first(SeqState::CAPTURE, go) - go;
  const uint64_t end = log.first(SeqState::END, go) - go;
  std::printf("undisturbed capture:%s\n", log.trace(go).c_str());
  env.check(s == 4 + 300 + 64, "the capture does not start in t1 + LEAD_IN + 1");
  env.check(end > s + 8192 && log.at(go + end - 2) == SeqState::CAPTURE && log.at(go + end - 1) == SeqState::CHECK,
            "the capture does not end with CAPTURE, CHECK and END");
  env.apb_write_ok(ENGINE_START, CRB_ADAPT_START_RELEASE);
  clear_irq(env, "undisturbed capture");

  // held with CAPTURED set for a first flush clock from END on, aborted before it
  const struct {
    const char *name;
    int64_t offset;  // from the START apply clock
    bool base_end;   // offset counted from END instead
  } edges[] = {
      {"last LEAD_IN clock", int64_t(s) - 1, false}, {"first CAPTURE clock", int64_t(s), false},
      {"clock before the last CAPTURE clock", -3, true}, {"last CAPTURE clock", -2, true},
      {"END clock", 0, true},                             {"first HOLD clock", 1, true},
  };
  for (const auto &edge : edges) {
    const std::string what = format("chain reset from the %s", edge.name);
    const Record before = record(env);
    env.run(3 * SYMBOL);
    go = write_now(env, ENGINE_START, start_word(c), what + ": START");
    const uint64_t flush = go + uint64_t(int64_t(edge.base_end ? end : 0) + edge.offset);
    access_at(env, true, CRB_CTRL, 1u << c, flush - latency, what + ": CRB_CTRL");
    env.run(20);
    env.apb_write_ok(CRB_CTRL, 0);
    const SeqState seen = log.at(flush);
    const bool aborted = seen != SeqState::END && seen != SeqState::HOLD;
    env.wait_until([&] { return engine_state(env) == SeqState::IDLE || engine_state(env) == SeqState::HOLD; }, 20000,
                   what + ": IDLE or HOLD");
    env.run(4);
    std::printf("%s (%s):%s\n", what.c_str(), state_name(seen), log.trace(go).c_str());
    const Record after = record(env);
    if (aborted) {
      env.check(log.first(SeqState::DRAIN, go) == flush + 1, what + ": DRAIN does not follow the first flush clock");
      env.check(engine_state(env) == SeqState::IDLE, what + ": the aborted capture is held");
      expect_nothing(env, before, after, what);
      // a capture unit never started leaves DRAIN at once, a started one holds it to its end
      const uint64_t drain = log.first(SeqState::IDLE, flush + 1) - (flush + 1);
      if (seen == SeqState::LEAD_IN)
        env.check(drain == 1, format("%s: DRAIN of %llu clocks with no capture started", what.c_str(),
                                     (unsigned long long)drain));
      if (edge.offset == int64_t(s) && !edge.base_end)
        env.check(drain > 8192, format("%s: DRAIN of %llu clocks with the capture running", what.c_str(),
                                       (unsigned long long)drain));
    } else {
      env.check(engine_state(env) == SeqState::HOLD && log.first(SeqState::DRAIN, go) == 0,
                what + ": the capture is not held");
      expect_held(env, c, before, after, what);
      env.apb_write_ok(ENGINE_START, CRB_ADAPT_START_RELEASE);
      clear_irq(env, what);
    }
  }
  env.monitors.clear();

  // full reset in the first CAPTURE clock and in END: counters, interrupts, figures and CTRL at reset
  for (const bool in_end : {false, true}) {
    const std::string what = in_end ? "full reset in END" : "full reset in the first CAPTURE clock";
    if (in_end) {
      traffic(env);
      env.apb_write_ok(ENGINE_HOLDOFF, 300);
      env.apb_write_ok(ENGINE_LEAD_IN, 64);
    }
    env.apb_write_ok(ENGINE_CTRL, MODE_CAPTURE);
    env.run(3 * SYMBOL);
    go = write_now(env, ENGINE_START, start_word(c), what + ": START");
    const uint64_t target = go + (in_end ? end : s);
    while (env.cycle() < target) env.tick();
    env.check(engine_state(env) == (in_end ? SeqState::END : SeqState::CAPTURE),
              format("%s: the engine is in %s", what.c_str(), state_name(engine_state(env))));
    env.reset(1);
    env.run(4);
    const Record after = record(env);
    for (size_t k = 0; k < after.counters.size(); k++)
      env.check(after.counters[k] == 0, format("%s: %s not zero", what.c_str(), counter_name(k).c_str()));
    env.check(after.irq == 0 && after.result == 0 && after.capture == 0 && after.tx_power == 0,
              what + ": figures or interrupts survived the reset");
    const uint32_t status = env.apb_read(ENGINE_STATUS);
    env.check(status_state(status) == CRB_ADAPT_STATE_IDLE && env.apb_read(ENGINE_CTRL) == 0,
              format("%s: STATUS %08x", what.c_str(), status));
  }
});

// An abort that falls in a check clock: a chain reset in the check clock of a capture-only capture,
// and in single mode the enable cleared so that the abort falls in the check clock after the capture
// and in the one after the alignment. Nothing may be counted and LAST_RESULT must stay. The figures of
// that check clock are compared between the RTL and the model with reads that the harness does not
// compare, so that every case runs before the comparison.
TestRegistrar engine_check_abort("engine_check_abort", 600000, [](Env &env) {
  const int c = CHAINS - 1;
  StateLog log;
  capture_only(env, log, {{ENGINE_PEAK_MIN, 0xffff}});
  const uint64_t latency = flush_latency(env, log, c);

  // check clocks of an undisturbed capture-only capture and of a single-mode iteration ended by PEAK_MIN
  uint64_t go = write_now(env, ENGINE_START, start_word(c), "START");
  wait_state(env, SeqState::HOLD, 20000, "HOLD");
  const uint64_t capture_only_check = log.first(SeqState::CHECK, go) - go;
  env.apb_write_ok(ENGINE_START, CRB_ADAPT_START_RELEASE);
  env.apb_write_ok(ENGINE_CTRL, MODE_SINGLE);
  env.apb_write_ok(ENGINE_ENABLE, CRB_ADAPT_ENABLE_CHAIN(c));
  env.run(3 * SYMBOL);
  uint64_t from = ended(env);
  go = write_now(env, ENGINE_START, start_word(c), "START");
  wait_ended(env, from, 60000, "the calibration iteration");
  const uint64_t capture_check = log.first(SeqState::CHECK, go) - go;
  const uint64_t align_check = log.first(SeqState::CHECK, log.first(SeqState::ALIGN, go)) - go;
  std::printf("calibration:%s\n", log.trace(go).c_str());
  env.check(log.at(go + align_check + 1) == SeqState::END, "the calibration iteration did not end at the alignment check");
  env.run(4);
  clear_irq(env, "calibration");

  const uint16_t figures[] = {ENGINE_LAST_CAPTURE,
                              engine_reg(CRB_ADAPT_LAST_TX_POWER),
                              engine_reg(CRB_ADAPT_LAST_OBS_POWER),
                              engine_reg(CRB_ADAPT_LAST_OBS_PEAK),
                              ENGINE_LAST_ALIGN,
                              engine_reg(CRB_ADAPT_LAST_GAIN_I),
                              engine_reg(CRB_ADAPT_LAST_GAIN_Q),
                              engine_reg(CRB_ADAPT_LAST_V_PEAK)};
  int disagree = 0;
  for (int round = 0; round < 3; round++) {
    const bool flush = round == 0;
    const char *what = round == 0 ? "chain reset in the capture-only check clock"
                                  : round == 1 ? "enable cleared for the capture check clock"
                                               : "enable cleared for the alignment check clock";
    const uint64_t check = round == 0 ? capture_only_check : round == 1 ? capture_check : align_check;
    env.apb_write_ok(ENGINE_CTRL, flush ? MODE_CAPTURE : MODE_SINGLE);
    env.apb_write_ok(ENGINE_ENABLE, flush ? 0u : CRB_ADAPT_ENABLE_CHAIN(c));
    env.run(3 * SYMBOL);
    // after a disagreement the harness would stop at the next compared read of a figure
    std::vector<uint32_t> earlier;
    for (uint16_t addr : figures) {
      uint32_t model = 0;
      earlier.push_back(unchecked_read(env, addr, &model));
    }
    const Record before = record(env, false);

    go = write_now(env, ENGINE_START, start_word(c), format("%s: START", what));
    if (flush)
      access_at(env, true, CRB_CTRL, 1u << c, go + check - latency, format("%s: CRB_CTRL", what));
    else
      access_at(env, true, ENGINE_ENABLE, 0, go + check - 1, format("%s: ENABLE", what));
    env.wait_until([&] { return log.first(SeqState::IDLE, go + check) != 0; }, 60000, format("%s: IDLE", what));
    std::printf("%s:%s\n", what, log.trace(go).c_str());
    env.check(log.at(go + check) == SeqState::CHECK && log.at(go + check + 1) == SeqState::DRAIN,
              format("%s: the abort is not in the check clock", what));
    if (flush) env.apb_write_ok(CRB_CTRL, 0);
    env.run(4);
    const Record after = record(env, false);
    expect_counters(env, before, after, -1, what);
    env.check(after.irq == before.irq && after.result == before.result,
              format("%s: IRQ_STATUS %x, LAST_RESULT %08x after an abort", what, after.irq, after.result));

    for (size_t k = 0; k < sizeof figures / sizeof figures[0]; k++) {
      uint32_t model = 0;
      const uint32_t rtl = unchecked_read(env, figures[k], &model);
      if (rtl != model || rtl != earlier[k])
        std::printf("%s: %04x reads %08x, model %08x, before the iteration %08x\n", what, figures[k], rtl, model,
                    earlier[k]);
      disagree += rtl != model;
    }
  }
  env.check(disagree == 0, format("%d figure registers differ between the RTL and the model after an abort in a "
                                  "check clock", disagree));
  env.monitors.clear();
});

// Single mode, the basis table with every entry unused and with all 24 entries used (three branches,
// powers 0 to 7), the latter with every solver setting at a limit. The outcome of each iteration is
// read back in LAST_RESULT, LAST_ILL, every counter and every interrupt bit, which must agree.
TestRegistrar engine_fit_limits("engine_fit_limits", 1200000, [](Env &env) {
  traffic(env);
  const int c = CHAINS - 1;
  env.check(BRANCHES >= 3, "the full basis needs three branches");
  env.apb_write_ok(ENGINE_CTRL, MODE_SINGLE);
  env.apb_write_ok(ENGINE_ENABLE, CRB_ADAPT_ENABLE_CHAIN(c));
  env.apb_write_ok(engine_reg(CRB_ADAPT_SAT_LIMIT), CRB_ADAPT_SAT_LIMIT_MASK);
  env.run(10);

  const uint16_t solver_regs[] = {engine_reg(CRB_ADAPT_LAMBDA), engine_reg(CRB_ADAPT_DAMP_FLOOR),
                                  engine_reg(CRB_ADAPT_DIAG_FLOOR), engine_reg(CRB_ADAPT_CROSS_FLOOR),
                                  engine_reg(CRB_ADAPT_EPSILON)};
  const uint32_t solver_reset[] = {0x39000000u, 0x33800000u, 0x37800000u, 0x37800000u, 0x35800000u};
  constexpr uint32_t LARGEST = 0x7f7fffffu;
  enum Setting { LAMBDA, DAMP_FLOOR, DIAG_FLOOR, CROSS_FLOOR, EPSILON, NONE };

  const struct Case {
    const char *name;
    bool used;
    Setting large;          // setting at the largest binary32 value
    bool undamped;          // every setting zero
    uint32_t ill;           // LAST_ILL bits that must be set, 0 when any outcome is allowed
  } cases[] = {
      {"every entry unused", false, NONE, false,
       CRB_ADAPT_ILL_NO_SIGNAL | CRB_ADAPT_ILL_NO_CROSS | CRB_ADAPT_ILL_ZERO},
      {"every entry used", true, NONE, false, 0},
      {"every entry used, DIAG_FLOOR largest", true, DIAG_FLOOR, false, CRB_ADAPT_ILL_NO_SIGNAL | CRB_ADAPT_ILL_ZERO},
      {"every entry used, CROSS_FLOOR largest", true, CROSS_FLOOR, false, CRB_ADAPT_ILL_NO_CROSS | CRB_ADAPT_ILL_ZERO},
      {"every entry used, EPSILON largest", true, EPSILON, false, CRB_ADAPT_ILL_PIVOT | CRB_ADAPT_ILL_ZERO},
      {"every entry used, LAMBDA largest", true, LAMBDA, false, 0},
      {"every entry used, every setting zero", true, NONE, true, 0},
  };
  for (const Case &k : cases) {
    const std::string what = k.name;
    for (int j = 0; j < int(CRB_ADAPT_BASIS_ENTRIES); j++)
      env.apb_write_ok(uint16_t(CRB_EXT_ADAPT_COEF_BASE + CRB_ADAPT_BASIS(j)),
                       k.used ? 0x100u | uint32_t(j % 8) << 4 | uint32_t(j / 8) : 0u);
    for (int n = 0; n < 5; n++)
      env.apb_write_ok(solver_regs[n], k.undamped ? 0u : n == int(k.large) ? LARGEST : solver_reset[n]);
    for (int n = 0; n < 5; n++) env.apb_read(solver_regs[n]);
    const uint32_t bank = env.apb_read(chain_reg(c, CRB_CH_STATUS)) & CRB_CH_STATUS_LUT_BANK;
    const Record before = record(env);

    const uint64_t from = ended(env);
    env.apb_write_ok(ENGINE_START, start_word(c));
    wait_ended(env, from, 200000, what + ": the end");
    env.run(4);
    const Record after = record(env);
    const uint32_t ill = env.apb_read(engine_reg(CRB_ADAPT_LAST_ILL));
    int nonzero = 0;
    for (int j = 0; j < int(CRB_ADAPT_BASIS_ENTRIES); j++)
      nonzero += env.apb_read(uint16_t(CRB_EXT_ADAPT_COEF_BASE + CRB_ADAPT_COEF_RE(j))) != 0 ||
                 env.apb_read(uint16_t(CRB_EXT_ADAPT_COEF_BASE + CRB_ADAPT_COEF_IM(j))) != 0;
    std::printf("%s: LAST_RESULT %08x, LAST_ILL %x, %d nonzero coefficients, LAST_CLOCKS %u\n", k.name, after.result,
                ill, nonzero, after.clocks);

    const bool swapped = after.result & CRB_ADAPT_RESULT_SWAPPED;
    const uint32_t reason = after.result >> CRB_ADAPT_RESULT_REASON_SHIFT & CRB_ADAPT_RESULT_REASON_MASK;
    env.check(int(after.result & CRB_ADAPT_RESULT_CHAIN_MASK) == c, what + ": LAST_RESULT names another chain");
    if (swapped) {
      env.check(!(after.result & CRB_ADAPT_RESULT_REJECTED) && reason == 0, what + ": swapped and rejected");
      expect_counters(env, before, after, done_index(c), what);
      env.check(after.irq == CRB_ADAPT_IRQ_DONE, format("%s: IRQ_STATUS %x after a swap", k.name, after.irq));
      env.check(after.clocks != before.clocks && after.clocks <= 150000,
                format("%s: LAST_CLOCKS %u, the iteration must end within 150,000 clocks", k.name, after.clocks));
      env.check(ill == 0 && nonzero > 0, what + ": swapped with a solver flag or with no coefficient");
      env.run(2 * SYMBOL);
      env.check((env.apb_read(chain_reg(c, CRB_CH_STATUS)) & CRB_CH_STATUS_LUT_BANK) != bank,
                what + ": LAST_RESULT shows a swap the bank did not make");
    } else {
      env.check(reason >= CRB_ADAPT_REASON_ILL, format("%s: rejected for reason %u before the solver", k.name, reason));
      expect_counters(env, before, after, reject_index(c, reason), what);
      const uint32_t irq = CRB_ADAPT_IRQ_REJECT | (reason == CRB_ADAPT_REASON_ILL ? CRB_ADAPT_IRQ_ILL : 0u);
      env.check(after.irq == irq, format("%s: IRQ_STATUS %x, expected %x", k.name, after.irq, irq));
      env.check(after.clocks == before.clocks, what + ": LAST_CLOCKS written without a swap");
      if (reason == CRB_ADAPT_REASON_ILL)
        env.check((ill & CRB_ADAPT_ILL_ZERO) && nonzero == 0,
                  format("%s: LAST_ILL %x with %d nonzero coefficients", k.name, ill, nonzero));
      env.run(2 * SYMBOL);
      env.check((env.apb_read(chain_reg(c, CRB_CH_STATUS)) & CRB_CH_STATUS_LUT_BANK) == bank,
                what + ": the bank swapped after a rejection");
    }
    if (k.ill)
      env.check(!swapped && reason == CRB_ADAPT_REASON_ILL && (ill & k.ill) == k.ill,
                format("%s: LAST_RESULT %08x, LAST_ILL %x, expected reason 8 with the flags %x", k.name, after.result,
                       ill, k.ill));
    clear_irq(env, what);
  }
});

// Single mode. A chain reset first seen in the first and in the last clock of ALIGN, ACCUM, SOLVE,
// SYNTH and SWAP. Every START keeps the phase of the symbol strobe of a calibration iteration, so the
// swap marker falls in the same clock. A swap done in the abort clock completes the iteration.
TestRegistrar engine_flush_units("engine_flush_units", 1500000, [](Env &env) {
  const int c = CHAINS - 1;
  StateLog log;
  capture_only(env, log, {{engine_reg(CRB_ADAPT_SAT_LIMIT), CRB_ADAPT_SAT_LIMIT_MASK}});
  const uint64_t latency = flush_latency(env, log, c);
  env.apb_write_ok(ENGINE_CTRL, MODE_SINGLE);
  env.apb_write_ok(ENGINE_ENABLE, CRB_ADAPT_ENABLE_CHAIN(c));
  env.run(10);

  // a START apply clock at least 20 clocks ahead with the strobe phase of the calibration
  const uint64_t offset = env.cycle() - env.since_reset();
  auto phase = [&](uint64_t clock) { return (clock - offset - env.timing.first) % SYMBOL; };
  auto start_at = [&](uint64_t wanted, const std::string &what) {
    uint64_t go = env.cycle() + 20;
    go += (wanted + SYMBOL - phase(go)) % SYMBOL;
    return access_at(env, true, ENGINE_START, start_word(c), go, what)->apply_clock;
  };

  uint64_t from = ended(env);
  const uint64_t calibration = write_now(env, ENGINE_START, start_word(c), "calibration START");
  const uint64_t wanted = phase(calibration);
  wait_ended(env, from, 200000, "the calibration iteration");
  env.run(4);
  env.check(env.apb_read(ENGINE_LAST_RESULT) == (uint32_t(c) | CRB_ADAPT_RESULT_SWAPPED),
            "the calibration iteration did not swap");
  std::printf("calibration:%s\n", log.trace(calibration).c_str());
  clear_irq(env, "calibration");

  // first clock of a step and of the state after it, from the START apply clock
  auto first_of = [&](SeqState step) { return log.first(step, calibration) - calibration; };
  auto after_of = [&](SeqState step) {
    const uint64_t begin = log.first(step, calibration);
    uint64_t clock = begin;
    while (log.at(clock) == step) clock++;
    return clock - calibration;
  };
  const SeqState steps[] = {SeqState::ALIGN, SeqState::ACCUM, SeqState::SOLVE, SeqState::SYNTH, SeqState::SWAP};
  for (SeqState step : steps)
    env.check(log.first(step, calibration) != 0, format("the calibration iteration has no %s", state_name(step)));

  for (SeqState step : steps) {
    for (const bool last : {false, true}) {
      const std::string what = format("chain reset from the %s clock of %s", last ? "last" : "first", state_name(step));
      const uint64_t target = last ? after_of(step) - 1 : first_of(step);
      env.run(3 * SYMBOL);
      const Record before = record(env);
      from = ended(env);
      const uint64_t go = start_at(wanted, what + ": START");
      const uint64_t flush = go + target;
      access_at(env, true, CRB_CTRL, 1u << c, flush - latency, what + ": CRB_CTRL");
      env.run(20);
      env.apb_write_ok(CRB_CTRL, 0);
      env.wait_until([&] { return log.first(SeqState::IDLE, go + 2) != 0; }, 100000, what + ": IDLE");
      env.run(4);
      std::printf("%s:%s\n", what.c_str(), log.trace(go).c_str());
      env.check(log.at(flush) == step && (log.at(flush - 1) == step) == last,
                format("%s: the flush met %s after %s", what.c_str(), state_name(log.at(flush)),
                       state_name(log.at(flush - 1))));
      const Record after = record(env);

      // the swap done of the marker lands in the last SWAP clock and completes the iteration
      if (step == SeqState::SWAP && last) {
        env.check(log.at(flush + 1) == SeqState::END && log.first(SeqState::DRAIN, go) == 0,
                  what + ": the iteration did not end with the swap");
        expect_counters(env, before, after, done_index(c), what);
        env.check(after.result == (uint32_t(c) | CRB_ADAPT_RESULT_SWAPPED) && after.irq == CRB_ADAPT_IRQ_DONE,
                  format("%s: LAST_RESULT %08x, IRQ_STATUS %x", what.c_str(), after.result, after.irq));
        clear_irq(env, what);
      } else {
        env.check(log.at(flush + 1) == SeqState::DRAIN, what + ": no DRAIN after the flush clock");
        env.check(ended(env) == from, what + ": the model ended the iteration");

        // the figures of the check clocks passed before the abort are written, so only the outcome is kept
        expect_counters(env, before, after, -1, what);
        env.check(after.irq == before.irq && after.result == before.result && after.clocks == before.clocks,
                  format("%s: IRQ_STATUS %x, LAST_RESULT %08x, LAST_CLOCKS %u after an abort", what.c_str(), after.irq,
                         after.result, after.clocks));
      }
    }
  }
  env.monitors.clear();
});

// Single mode with the capture checks off. COEF_RE(0) read in the clock before the solver's done pulse,
// in the done clock and five clocks after each, and after an enable clear in the middle of a solution.
// The store must read zero before the done clock and the solution from it on, and the solver, which
// has no abort, completes in DRAIN and leaves its solution in the store. The reads are compared with
// the model by the test, so that every case runs before the verdict.
TestRegistrar engine_coef_store("engine_coef_store", 1000000, [](Env &env) {
  const int c = CHAINS - 1;
  StateLog log;
  single_check_off(env, log, c);

  const uint16_t coef = uint16_t(CRB_EXT_ADAPT_COEF_BASE + CRB_ADAPT_COEF_RE(0));
  std::vector<std::string> problems;
  auto judge = [&](const ApbOp &op, const std::string &what) {
    std::printf("%s: COEF_RE(0) reads %08x, model %08x\n", what.c_str(), op.rdata, op.expected.rdata);
    if (op.slverr || op.rdata != op.expected.rdata) problems.push_back(what + ": RTL and model differ");
  };

  for (const int64_t offset : {int64_t(-1), int64_t(0)}) {
    const std::string what = format("read at the done clock %+lld", (long long)offset);
    const uint64_t from = ended(env);
    const uint64_t go = write_now(env, ENGINE_START, start_word(c), what + ": START");
    wait_state(env, SeqState::SOLVE, 120000, what + ": SOLVE");
    const uint64_t done = log.first(SeqState::SOLVE, go) + SOLUTION_CLOCKS;
    auto first = access_at(env, false, coef, 0, uint64_t(int64_t(done) + offset), what, false);
    auto second = access_at(env, false, coef, 0, uint64_t(int64_t(done) + offset + 5), what + " and 5 later", false);
    wait_ended(env, from, 60000, what + ": the end of the iteration");
    std::printf("%s:%s\n", what.c_str(), log.trace(go).c_str());
    env.check(log.at(done) == SeqState::SOLVE && log.at(done + 1) == SeqState::CHECK,
              what + ": the model's solution does not end at the done clock");
    judge(*first, what);
    judge(*second, what + " and 5 later");
    if (second->rdata == 0) problems.push_back(what + ": no solution in the store after the done clock");
    if (offset < 0 && first->rdata != 0) problems.push_back(what + ": the store is not zero before the done clock");
    if (offset == 0 && first->rdata != second->rdata)
      problems.push_back(what + ": the store changed after the done clock");
    env.run(3 * SYMBOL);
  }

  const std::string what = "enable cleared during SOLVE";
  const uint64_t go = write_now(env, ENGINE_START, start_word(c), what + ": START");
  wait_state(env, SeqState::SOLVE, 120000, what + ": SOLVE");
  const uint64_t start = log.first(SeqState::SOLVE, go);
  access_at(env, true, ENGINE_ENABLE, 0, start + 200, what + ": ENABLE");
  env.wait_until([&] { return log.first(SeqState::IDLE, start) != 0; }, 2 * SOLUTION_CLOCKS, what + ": IDLE");
  std::printf("%s:%s\n", what.c_str(), log.trace(go).c_str());
  env.check(log.at(start + 201) == SeqState::SOLVE && log.at(start + 202) == SeqState::DRAIN,
            what + ": the abort is not in the clock after the apply clock");
  env.check(log.first(SeqState::IDLE, start) == start + SOLUTION_CLOCKS + 1,
            what + ": DRAIN does not end with the solution");
  env.run(4);
  auto after = access_at(env, false, coef, 0, env.cycle() + 4, what + ": read after DRAIN", false);
  judge(*after, what + ": read after DRAIN");
  if (after->rdata == 0) problems.push_back(what + ": no solution in the store after the drain");
  env.apb_write_ok(ENGINE_ENABLE, CRB_ADAPT_ENABLE_CHAIN(c));

  std::string text;
  for (const std::string &problem : problems) text += "\n  " + problem;
  env.check(problems.empty(), format("%d findings on the coefficient store:%s", int(problems.size()), text.c_str()));
  env.monitors.clear();
});

// Single mode with the capture checks off. The enable cleared so that the abort falls in the check clock
// after the solution, with a diagonal floor that flags the solution, and in the check clock after the
// synthesis, with a loop gain of 0.04 that saturates the table. LAST_ILL and LAST_SAT of that check
// clock must be written as in any other check clock, and nothing may be counted.
TestRegistrar engine_fit_check_abort("engine_fit_check_abort", 1000000, [](Env &env) {
  const int c = CHAINS - 1;
  const uint16_t diag_floor = engine_reg(CRB_ADAPT_DIAG_FLOOR);
  StateLog log;
  single_check_off(env, log, c);

  const uint64_t from = ended(env);
  const uint64_t calibration = write_now(env, ENGINE_START, start_word(c), "calibration START");
  wait_ended(env, from, 200000, "the calibration iteration");
  env.run(4);
  std::printf("calibration:%s\n", log.trace(calibration).c_str());
  env.check(log.first(SeqState::SOLVE, calibration) != 0 && log.first(SeqState::SYNTH, calibration) != 0,
            "the calibration iteration did not reach the synthesis");
  const uint64_t checks[] = {log.first(SeqState::CHECK, log.first(SeqState::SOLVE, calibration)) - calibration,
                             log.first(SeqState::CHECK, log.first(SeqState::SYNTH, calibration)) - calibration};
  const uint32_t ill_before = env.apb_read(ENGINE_LAST_ILL);
  const uint32_t sat_before = env.apb_read(ENGINE_LAST_SAT);
  env.check(ill_before == 0 && sat_before == 0,
            format("the calibration left LAST_ILL %x and LAST_SAT %u, so the aborted check clocks would not show",
                   ill_before, sat_before));
  clear_irq(env, "calibration");

  const crb::ObsConfig loop = env.obs.config();
  std::vector<std::string> problems;
  for (int round = 0; round < 2; round++) {
    const bool solve = round == 0;
    const std::string what = solve ? "enable cleared for the solution check clock"
                                   : "enable cleared for the synthesis check clock";
    const uint64_t check = checks[round];
    if (solve) {
      env.apb_write_ok(diag_floor, 0x7f000000u);
    } else {
      crb::ObsConfig weak = loop;
      weak.loop_gain[c] = std::polar(0.04, 0.5);
      env.obs.configure(weak);
    }
    env.apb_write_ok(ENGINE_ENABLE, CRB_ADAPT_ENABLE_CHAIN(c));
    env.run(3 * SYMBOL);
    const Record before = record(env, false);

    const uint64_t go = write_now(env, ENGINE_START, start_word(c), what + ": START");
    access_at(env, true, ENGINE_ENABLE, 0, go + check - 1, what + ": ENABLE");
    env.wait_until([&] { return log.first(SeqState::IDLE, go + check) != 0; }, 20000, what + ": IDLE");
    std::printf("%s:%s\n", what.c_str(), log.trace(go).c_str());
    env.check(log.at(go + check) == SeqState::CHECK && log.at(go + check + 1) == SeqState::DRAIN,
              what + ": the abort is not in the check clock");
    env.run(4);
    const Record after = record(env, false);
    expect_counters(env, before, after, -1, what);
    env.check(after.irq == before.irq && after.result == before.result,
              format("%s: IRQ_STATUS %x, LAST_RESULT %08x after an abort", what.c_str(), after.irq, after.result));

    uint32_t model = 0;
    const uint32_t rtl = unchecked_read(env, solve ? ENGINE_LAST_ILL : ENGINE_LAST_SAT, &model);
    std::printf("%s: %s reads %x, model %x\n", what.c_str(), solve ? "LAST_ILL" : "LAST_SAT", rtl, model);
    if (rtl != model) problems.push_back(what + ": RTL and model differ");
    const uint32_t flagged = CRB_ADAPT_ILL_NO_SIGNAL | CRB_ADAPT_ILL_ZERO;
    if (solve && (rtl & flagged) != flagged) problems.push_back(what + ": LAST_ILL not written in the check clock");
    if (!solve && rtl == 0) problems.push_back(what + ": LAST_SAT not written in the check clock");

    if (solve) env.apb_write_ok(diag_floor, 0x37800000u);
    else env.obs.configure(loop);
  }

  std::string text;
  for (const std::string &problem : problems) text += "\n  " + problem;
  env.check(problems.empty(), format("%d findings on the figures of an aborted check clock:%s",
                                     int(problems.size()), text.c_str()));
  env.monitors.clear();
});

}  // namespace tb
