#include <algorithm>
#include <cmath>
#include <cstdio>
#include <memory>
#include <vector>

#include "crb_dfe_regs.h"
#include "tb_env.h"

#include "crb_model_adapt.h"

namespace tb {

namespace {

using crb::SeqState;

constexpr uint16_t COEF_RE0 = uint16_t(CRB_EXT_ADAPT_COEF_BASE + CRB_ADAPT_COEF_RE(0));
constexpr uint16_t COEF_IM0 = uint16_t(CRB_EXT_ADAPT_COEF_BASE + CRB_ADAPT_COEF_IM(0));

constexpr uint64_t SYMBOL = 1200;

uint32_t lut_addr(int c, int b, int entry) { return CRB_MEM_LUT_BRANCH(c, b) + 4u * uint32_t(entry); }
uint32_t pulse_addr(int c, int s, int tap) { return CRB_MEM_PULSE_STAGE(c, s) + 4u * uint32_t(tap); }
uint32_t start_word(int c) { return CRB_ADAPT_START_START | uint32_t(c) << CRB_ADAPT_START_CHAIN_SHIFT; }

uint32_t chain_status(Env &env, int c) {
  uint32_t value = 0;
  env.model().regs().peek(chain_reg(c, CRB_CH_STATUS), &value);
  return value;
}

std::vector<uint32_t> random_words(Env &env, int count) {
  std::vector<uint32_t> words(size_t(count), 0);
  for (auto &word : words) word = uint32_t(env.rng().next());
  return words;
}

std::shared_ptr<AxiBurst> queue_axi(Env &env, bool write, uint32_t addr, int beats, const std::vector<uint32_t> &data = {}) {
  auto burst = std::make_shared<AxiBurst>();
  burst->write = write;
  burst->addr = addr;
  burst->beats = beats;
  burst->data = data;
  env.axi_queue(burst);
  return burst;
}

int beats_answered(const AxiBurst &burst) {
  int answered = 0;
  for (int resp : burst.resp) answered += resp >= 0;
  return answered;
}

bool all_okay(const AxiBurst &burst) {
  if (burst.write) return burst.bresp == crb::AXI_OKAY;
  for (int resp : burst.resp)
    if (resp != crb::AXI_OKAY) return false;
  return true;
}

// port levels of every clock from attach on; the monitor sees the clock before its edge
struct Sample {
  bool rst_n = false;
  bool car_tvalid[TB_CHAINS][TB_CARRIERS] = {};
  bool car_tready[TB_CHAINS][TB_CARRIERS] = {};
  bool dac_tvalid[TB_CHAINS] = {};
  bool obs_tvalid = false, obs_tready = false;
  int obs_sel = 0;
  bool irq = false;
  bool arvalid = false, ar = false, awvalid = false, aw = false, w = false, r = false;
  bool rvalid = false, bvalid = false;
  bool pslverr = false;
  uint32_t prdata = 0;
};

class Trace {
public:
  static std::shared_ptr<Trace> attach(Env &env) {
    auto trace = std::make_shared<Trace>();
    trace->first_ = env.cycle();
    Env *host = &env;
    env.monitors.push_back([trace, host] { trace->record(*host); });
    return trace;
  }

  const Sample &at(uint64_t clock) const {
    if (clock < first_ || clock - first_ >= samples_.size())
      throw TestFailure(format("clock %llu outside the port trace", (unsigned long long)clock));
    return samples_[size_t(clock - first_)];
  }

  // clocks of W handshakes from a clock on
  std::vector<uint64_t> w_clocks(uint64_t from) const {
    std::vector<uint64_t> clocks;
    for (uint64_t t = std::max(from, first_); t < first_ + samples_.size(); t++)
      if (at(t).w) clocks.push_back(t);
    return clocks;
  }

  int count(uint64_t from, uint64_t to, bool Sample::*field) const {
    int n = 0;
    for (uint64_t t = from; t <= to; t++) n += at(t).*field;
    return n;
  }

private:
  void record(Env &env) {
    const auto &top = env.top();
    Sample s;
    s.rst_n = top.i_rst_n;
    for (int c = 0; c < CHAINS; c++) {
      for (int k = 0; k < CARRIERS; k++) {
        s.car_tvalid[c][k] = top.i_car_tvalid[c][k];
        s.car_tready[c][k] = top.o_car_tready[c][k];
      }
      s.dac_tvalid[c] = top.o_dac_tvalid[c];
    }
    s.obs_tvalid = top.i_obs_tvalid;
    s.obs_tready = top.o_obs_tready;
    s.obs_sel = top.o_obs_chain_sel;
    s.irq = top.o_irq;
    s.arvalid = top.i_arvalid;
    s.ar = top.i_arvalid && top.o_arready;
    s.awvalid = top.i_awvalid;
    s.aw = top.i_awvalid && top.o_awready;
    s.w = top.i_wvalid && top.o_wready;
    s.r = top.o_rvalid && top.i_rready;
    s.rvalid = top.o_rvalid;
    s.bvalid = top.o_bvalid;
    s.pslverr = top.o_pslverr;
    s.prdata = top.o_prdata;
    samples_.push_back(s);
  }

  uint64_t first_ = 0;
  std::vector<Sample> samples_;
};

// two noise-like carriers per chain, identity tables in both banks, observation on, and the engine's
// interrupts routed to o_irq
void busy_block(Env &env) {
  TrafficSetup setup;
  setup.symbol = SYMBOL;
  setup.swap_wait = CRB_CH_STATUS_SWAP_PENDING | CRB_CH_STATUS_PLAN_LOCK;
  setup.irq_enable = CRB_ADAPT_IRQ_DONE | CRB_ADAPT_IRQ_REJECT | CRB_ADAPT_IRQ_ILL | CRB_ADAPT_IRQ_CAPTURED;
  adaptation_traffic(env, 0.25, 4 * SYMBOL, setup);
}

// a held capture-only capture of chain c, released again: both buffers known, CAPTURED pending
void capture_once(Env &env, int c) {
  env.apb_write_ok(ENGINE_CTRL, CRB_ADAPT_MODE_CAPTURE);
  env.apb_write_ok(ENGINE_START, start_word(c));
  env.wait_until([&] { return env.model().engine().state() == SeqState::HOLD; }, 30000, "the held capture");
  env.apb_write_ok(ENGINE_START, CRB_ADAPT_START_RELEASE);
  env.wait_until([&] { return env.model().engine().state() == SeqState::IDLE; }, 100, "the release");
  env.run(4);
  env.check(env.top().o_irq, "o_irq low with CAPTURED pending");
  for (int n = 0; n < 64; n++)
    env.check(env.model().engine().sample_known(false, n) && env.model().engine().sample_known(true, n),
              format("capture sample %d unknown after the capture", n));
}

}  // namespace

// chain reset of chain 0 with the memory port idle and in mid-burst: the carrier port is closed exactly
// over the flush and the clock after, the memory port and o_irq carry on, and a burst whose valid rises
// in the last flush clock or in the first clock after the flush is taken in the next clock

TestRegistrar chain_reset_ports("chain_reset_ports", 300000, [](Env &env) {
  busy_block(env);
  auto trace = Trace::attach(env);
  const int c = 0;
  const int branch = 1 % BRANCHES, spare = 2 % BRANCHES;

  // PLAN_DONE and SWAP_DONE from the setup drive o_irq
  const uint32_t done = CRB_CH_IRQ_PLAN_DONE | CRB_CH_IRQ_SWAP_DONE;
  env.check((env.apb_read(chain_reg(c, CRB_CH_IRQ_STATUS)) & done) == done, "PLAN_DONE or SWAP_DONE not set");
  env.apb_write_ok(chain_reg(c, CRB_CH_IRQ_ENABLE), done);
  env.apb_write_ok(CRB_IRQ_ENABLE, CRB_IRQ_CHAIN(c));
  env.run(4);
  env.check(env.top().o_irq, "o_irq low with PLAN_DONE enabled");

  // shadow words of the chain, all written before they are read
  std::vector<uint32_t> table = random_words(env, 256);
  env.check(env.axi_write(lut_addr(c, branch, 0), table)->bresp == crb::AXI_OKAY, "LUT shadow write refused");
  std::vector<uint32_t> spare_table = random_words(env, 256);
  env.check(env.axi_write(lut_addr(c, spare, 0), spare_table)->bresp == crb::AXI_OKAY, "LUT shadow write refused");
  const std::vector<uint32_t> pulses = random_words(env, 128);
  env.check(env.axi_write(pulse_addr(c, 0, 0), pulses)->bresp == crb::AXI_OKAY, "pulse shadow write refused");

  int spanned_w = 0, spanned_r = 0;
  for (int round = 0; round < 8; round++) {
    const bool busy = round >= 4;
    const bool write = round & 1;
    const bool after = round & 2;
    const uint64_t round_start = env.cycle();

    // long throttled bursts in flight across the set and the clear
    std::vector<std::shared_ptr<AxiBurst>> traffic;
    std::vector<uint32_t> next_table;
    if (busy) {
      env.axi_valid_prob = 0.3;
      env.axi_ready_prob = 0.3;
      // bursts are served one at a time, so a round leads with either a write or reads
      if (write) {
        next_table = random_words(env, 256);
        traffic.push_back(queue_axi(env, true, lut_addr(c, branch, 0), 256, next_table));
      } else {
        traffic.push_back(queue_axi(env, false, pulse_addr(c, 0, 0), 128));
        traffic.push_back(queue_axi(env, false, lut_addr(c, spare, 0), 256));
      }
      env.run(uint64_t(env.rng().range(60, 120)));
    }

    auto set = env.apb_queue(true, CRB_CTRL, CRB_CTRL_CHAIN_RESET(c));
    env.wait_until([&] { return set->done; }, 100, "the chain reset write");
    const uint64_t a = set->apply_clock;
    const uint32_t in_reset = env.apb_read(chain_reg(c, CRB_CH_STATUS));
    env.check(in_reset & CRB_CH_STATUS_IN_RESET, format("round %d: IN_RESET clear during the chain reset", round));
    env.run(uint64_t(env.rng().range(busy ? 150 : 20, busy ? 300 : 200)));

    auto clear = env.apb_queue(true, CRB_CTRL, 0);
    auto status = env.apb_queue(false, chain_reg(c, CRB_CH_STATUS));
    env.wait_until([&] { return clear->apply_clock != 0; }, 2000, "the clearing write");
    const uint64_t b = clear->apply_clock;

    // the flush is high in a + 2 to b + 1; aim a burst at b + 1 or at b + 2
    std::shared_ptr<AxiBurst> timed;
    uint64_t rise = 0;
    if (!busy) {
      if (after) env.tick();
      rise = env.cycle();
      timed = write ? queue_axi(env, true, lut_addr(c, spare, 32 * round), 8, random_words(env, 8))
                    : queue_axi(env, false, lut_addr(c, branch, 32 * round), 8);
    }
    env.wait_until([&] { return env.axi_idle() && status->done; }, 20000, "the memory port after the chain reset");
    env.axi_valid_prob = 1.0;
    env.axi_ready_prob = 1.0;

    // carrier port: closed from a + 2 to b + 2, open with a beat on offer in b + 3
    for (int k = 0; k < CARRIERS; k++) {
      for (uint64_t t = a + 2; t <= b + 2; t++)
        env.check(!trace->at(t).car_tready[c][k],
                  format("round %d: o_car_tready[%d][%d] high %lld clocks after the set", round, c, k,
                         (long long)(t - a)));
      if (k < 2)
        env.check(trace->at(b + 3).car_tready[c][k] && trace->at(b + 3).car_tvalid[c][k],
                  format("round %d: carrier %d beat not taken in b + 3", round, k));
    }

    // DAC valid and o_irq held through the flush
    for (uint64_t t = a; t <= b + 6; t++) {
      env.check(trace->at(t).dac_tvalid[c], format("round %d: o_dac_tvalid[%d] low in a + %llu", round, c,
                                                   (unsigned long long)(t - a)));
      env.check(trace->at(t).irq, format("round %d: o_irq low in a + %llu", round, (unsigned long long)(t - a)));
    }
    env.check(!(status->rdata & CRB_CH_STATUS_IN_RESET) && status->apply_clock >= b + 2,
              format("round %d: IN_RESET still set after the flush", round));

    if (busy) {
      for (const auto &burst : traffic)
        env.check(all_okay(*burst), format("round %d: a burst across the chain reset was refused", round));
      bool Sample::*beat = write ? &Sample::w : &Sample::r;
      const int early = trace->count(round_start, a + 1, beat), inside = trace->count(a + 2, b + 1, beat);
      const int late = trace->count(b + 2, env.cycle() - 1, beat);
      std::printf("round %d: %s beats %d before, %d in and %d after the flush\n", round, write ? "W" : "R", early,
                  inside, late);
      (write ? spanned_w : spanned_r) += early > 0 && inside > 0 && late > 0;
      if (write) {
        table = next_table;
      } else {
        for (int n = 0; n < 128; n++)
          env.check(traffic[0]->rdata[size_t(n)] == pulses[size_t(n)],
                    format("round %d: pulse word %d reads %08x, written %08x", round, n, traffic[0]->rdata[size_t(n)],
                           pulses[size_t(n)]));
        for (int n = 0; n < 256; n++)
          env.check(traffic[1]->rdata[size_t(n)] == spare_table[size_t(n)],
                    format("round %d: LUT word %d reads %08x, written %08x", round, n, traffic[1]->rdata[size_t(n)],
                           spare_table[size_t(n)]));
      }
    } else {
      env.check(trace->at(rise).arvalid == !write && trace->at(rise).awvalid == write,
                format("round %d: valid did not rise in the aimed clock", round));
      const bool early = write ? trace->at(rise).aw : trace->at(rise).ar;
      const bool taken = write ? trace->at(rise + 1).aw : trace->at(rise + 1).ar;
      env.check(!early && taken, format("round %d: burst with valid from b + %llu not taken in the next clock",
                                        round, (unsigned long long)(rise - b)));
      env.check(all_okay(*timed), format("round %d: burst next to the flush edge refused", round));
      if (write) {
        for (int n = 0; n < 8; n++) spare_table[size_t(32 * round + n)] = timed->data[size_t(n)];
      } else {
        for (int n = 0; n < 8; n++)
          env.check(timed->rdata[size_t(n)] == table[size_t(32 * round + n)],
                    format("round %d: LUT word %d reads %08x", round, 32 * round + n, timed->rdata[size_t(n)]));
      }
    }
  }

  // shadow words written across the resets read back
  auto lut = env.axi_read(lut_addr(c, branch, 0), 256);
  auto spare_read = env.axi_read(lut_addr(c, spare, 0), 256);
  for (int n = 0; n < 256; n++) {
    env.check(lut->rdata[size_t(n)] == table[size_t(n)], format("LUT word %d reads %08x, written %08x", n,
                                                                  lut->rdata[size_t(n)], table[size_t(n)]));
    env.check(spare_read->rdata[size_t(n)] == spare_table[size_t(n)],
              format("LUT word %d of branch %d reads %08x, written %08x", n, spare, spare_read->rdata[size_t(n)],
                     spare_table[size_t(n)]));
  }
  env.check(spanned_w == 2 && spanned_r == 2,
            format("only %d write and %d read bursts spanned a flush", spanned_w, spanned_r));
});

// adaptation reset with chain 0 held by the engine, idle and under a stream of LUT writes: the
// observation port closes from a + 2 to b + 1, LUT beats that reach the chain from a + 3 to b + 1 are
// written and the others refused, and the interrupt, the capture buffers and the chain registers stay

TestRegistrar adapt_reset_ports("adapt_reset_ports", 300000, [](Env &env) {
  busy_block(env);
  auto trace = Trace::attach(env);
  const int c = 0, captured = CHAINS - 1;
  env.apb_write_ok(ENGINE_HOLDOFF, 300);
  env.apb_write_ok(ENGINE_LEAD_IN, 64);
  env.apb_write_ok(ENGINE_CTRL, CRB_ADAPT_MODE_SINGLE);
  env.apb_write_ok(ENGINE_ENABLE, CRB_ADAPT_ENABLE_CHAIN(c));
  env.wait_until([&] { return !(chain_status(env, c) & CRB_CH_STATUS_LUT_SW_OWN); }, 20, "the engine to own chain 0");

  // one iteration fills the solver's store, which the reset must clear
  const uint64_t ended = env.model().engine().iterations_ended();
  env.apb_write_ok(ENGINE_START, start_word(c));
  env.wait_until([&] { return env.model().engine().iterations_ended() > ended; }, 400000, "the iteration");
  env.check((env.apb_read(COEF_RE0) | env.apb_read(COEF_IM0)) != 0, "the iteration left coefficient 0 at zero");

  capture_once(env, captured);
  env.apb_write_ok(ENGINE_CTRL, CRB_ADAPT_MODE_SINGLE);
  const uint32_t irq_before = env.apb_read(ENGINE_IRQ_STATUS);
  env.check(irq_before & CRB_ADAPT_IRQ_CAPTURED, format("IRQ_STATUS %x after the capture", irq_before));
  const uint32_t status_before = env.apb_read(ENGINE_STATUS);
  env.check(((status_before >> CRB_ADAPT_STATUS_CHAIN_SHIFT) & CRB_ADAPT_STATUS_CHAIN_MASK) == uint32_t(captured),
            "STATUS.CHAIN does not show the captured chain");
  auto tx_before = env.axi_read(CRB_MEM_TX_CAPTURE_BASE, 32);
  env.check(all_okay(*tx_before), "capture read refused before the adaptation reset");

  int written_total = 0, refused_before = 0, refused_after = 0;
  for (int round = 0; round < 4; round++) {
    const bool busy = round & 1;
    const uint64_t round_start = env.cycle();
    std::vector<std::shared_ptr<AxiBurst>> writes;
    if (busy) {
      env.axi_valid_prob = 0.6;
      for (int n = 0; n < 160; n++)
        writes.push_back(queue_axi(env, true, lut_addr(c, n % BRANCHES, n % 256), 1, random_words(env, 1)));
      env.run(uint64_t(env.rng().range(40, 80)));
    }

    auto set = env.apb_queue(true, ENGINE_CTRL, CRB_ADAPT_MODE_SINGLE | CRB_ADAPT_CTRL_RESET);
    env.wait_until([&] { return set->done; }, 100, "the setting write");
    const uint64_t a = set->apply_clock;
    const uint32_t status = env.apb_read(ENGINE_STATUS);
    env.check((status & CRB_ADAPT_STATUS_IN_RESET) &&
                  (status & CRB_ADAPT_STATUS_STATE_MASK) == CRB_ADAPT_STATE_IDLE &&
                  ((status >> CRB_ADAPT_STATUS_CHAIN_SHIFT) & CRB_ADAPT_STATUS_CHAIN_MASK) == 0,
              format("round %d: STATUS %08x in the adaptation reset", round, status));
    env.check(env.apb_read(chain_reg(c, CRB_CH_STATUS)) & CRB_CH_STATUS_LUT_SW_OWN,
              format("round %d: LUT_SW_OWN clear in the adaptation reset", round));
    env.check(env.apb_read(ENGINE_IRQ_STATUS) == irq_before, format("round %d: IRQ_STATUS changed", round));
    env.check(env.apb_read(COEF_RE0) == 0 && env.apb_read(COEF_IM0) == 0, format("round %d: COEF not zero", round));
    env.check(env.apb_read(ENGINE_ENABLE) == CRB_ADAPT_ENABLE_CHAIN(c), format("round %d: ENABLE changed", round));
    env.run(uint64_t(env.rng().range(busy ? 120 : 10, busy ? 250 : 100)));

    auto clear = env.apb_queue(true, ENGINE_CTRL, CRB_ADAPT_MODE_SINGLE);
    env.wait_until([&] { return clear->apply_clock != 0; }, 2000, "the clearing write");
    const uint64_t b = clear->apply_clock;

    // the engine runs again from b + 1, so a capture read with valid in b + 1 is taken in b + 2
    std::shared_ptr<AxiBurst> timed;
    if (!busy) timed = queue_axi(env, false, CRB_MEM_TX_CAPTURE_BASE, 32);
    const uint64_t rise = env.cycle();
    env.wait_until([&] { return env.axi_idle() && env.apb_idle(); }, 20000, "the ports after the adaptation reset");
    env.axi_valid_prob = 1.0;
    env.run(10);

    // observation port and o_irq
    for (uint64_t t = a - 3; t <= b + 6; t++) {
      const bool closed = t >= a + 2 && t <= b + 1;
      env.check(trace->at(t).obs_tready == !closed,
                format("round %d: o_obs_tready %d in clock a %+lld (b = a + %llu)", round, trace->at(t).obs_tready,
                       (long long)(int64_t(t) - int64_t(a)), (unsigned long long)(b - a)));
      env.check(trace->at(t).irq, format("round %d: o_irq low in clock a %+lld", round, (long long)(int64_t(t) - int64_t(a))));
    }
    env.check(trace->at(b + 2).obs_tvalid, format("round %d: no observation beat offered in b + 2", round));

    if (busy) {
      // a beat accepted at the edge ending clock h reaches the chain in h + 1
      const std::vector<uint64_t> w = trace->w_clocks(round_start);
      env.check(w.size() == writes.size(), format("round %d: %zu W beats for %zu writes", round, w.size(), writes.size()));
      int written = 0;
      for (size_t n = 0; n < writes.size(); n++) {
        const uint64_t reach = w[n] + 1;
        const bool free = reach >= a + 3 && reach <= b + 1;
        const int expected = free ? crb::AXI_OKAY : crb::AXI_SLVERR;
        env.check(writes[n]->bresp == expected,
                  format("round %d: LUT write reaching the chain in a %+lld (b = a + %llu) answered %d, expected %d",
                         round, (long long)(int64_t(reach) - int64_t(a)), (unsigned long long)(b - a),
                         writes[n]->bresp, expected));
        written += free;
        refused_before += !free && reach < a + 3;
        refused_after += !free && reach > b + 1;
      }
      written_total += written;
      std::printf("round %d: %d of %zu LUT writes reached the chain while the engine was in reset\n", round, written,
                  writes.size());
    } else {
      env.check(trace->at(rise).arvalid && !trace->at(rise).ar && trace->at(rise + 1).ar && rise == b + 1,
                format("round %d: capture read with valid from b + %llu not taken in the next clock", round,
                       (unsigned long long)(rise - b)));
      env.check(all_okay(*timed), format("round %d: capture read after the adaptation reset refused", round));
      for (int n = 0; n < 32; n++)
        env.check(timed->rdata[size_t(n)] == tx_before->rdata[size_t(n)],
                  format("round %d: capture word %d reads %08x, before the reset %08x", round, n,
                         timed->rdata[size_t(n)], tx_before->rdata[size_t(n)]));
    }

    const uint32_t status_after = env.apb_read(ENGINE_STATUS);
    env.check(!(status_after & CRB_ADAPT_STATUS_IN_RESET), format("round %d: IN_RESET still set", round));
    env.check(!(env.apb_read(chain_reg(c, CRB_CH_STATUS)) & CRB_CH_STATUS_LUT_SW_OWN),
              format("round %d: the engine did not take chain 0 again", round));
  }
  env.check(written_total >= 20 && refused_before >= 2 && refused_after >= 2,
            format("LUT writes: %d written, %d refused before and %d after the reset", written_total, refused_before,
                   refused_after));
});

// full reset across a capture read and observation traffic: o_irq, the switch select and the response
// outputs drop, no response follows, and a capture read and a register read in the first clock after
// it find the buffers kept and the interrupts cleared

TestRegistrar reset_capture_ports("reset_capture_ports", 400000, [](Env &env) {
  busy_block(env);
  auto trace = Trace::attach(env);
  const int last = CHAINS - 1;
  capture_once(env, last);
  auto tx_before = env.axi_read(CRB_MEM_TX_CAPTURE_BASE, 64);
  env.check(all_okay(*tx_before), "capture read refused before the reset");

  int partial = 0;
  for (int at = 0; at < 14; at++) {
    // a pending interrupt and a software switch select ahead of the reset
    env.apb_write_ok(CRB_OBS_CTRL, uint32_t(last));
    env.apb_write_ok(CRB_IRQ_ENABLE, CRB_IRQ_STROBE_ERR | CRB_IRQ_BLOCK(0));
    env.wait_until([&] { return env.since_reset() > env.timing.first + 3; }, 2000, "the first strobe");
    const uint64_t off_grid = env.since_reset() + 4 - (env.since_reset() + 4 - env.timing.first) % 3 + 1;
    env.timing.extra = {off_grid};
    env.wait_until([&] { return env.since_reset() > off_grid + 8; }, 100, "the strobe off the grid");
    env.check(env.top().o_irq, format("reset %d: o_irq low before the reset", at));
    env.check(env.top().o_obs_chain_sel == last, format("reset %d: switch select not at chain %d", at, last));

    auto burst = queue_axi(env, false, CRB_MEM_OBS_CAPTURE_BASE, 64);
    env.apb_queue(false, ENGINE_IRQ_STATUS);
    env.run(uint64_t(at + 2));
    const uint64_t reset_from = env.cycle();
    env.set_reset(true);
    env.run(3);
    env.set_reset(false);
    const uint64_t t0 = env.cycle();
    env.check(burst->done, format("reset %d: capture read neither finished nor aborted", at));
    const int answered = beats_answered(*burst);
    partial += answered > 0 && answered < 64;

    // one register read and one capture read with valid in the first clock after the reset
    auto irq = env.apb_queue(false, CRB_IRQ_STATUS);
    auto again = queue_axi(env, false, CRB_MEM_TX_CAPTURE_BASE, 16);
    env.tick();
    env.wait_until([&] { return irq->done && again->done; }, 200, "the accesses after the reset");
    env.run(4);

    for (uint64_t t = reset_from + 1; t < t0; t++) {
      const Sample &s = trace->at(t);
      env.check(!s.irq && s.obs_sel == 0 && !s.pslverr && s.prdata == 0 && !s.rvalid && !s.bvalid,
                format("reset %d: reset clock %llu: irq %d, select %d, pslverr %d, prdata %08x, rvalid %d, bvalid %d",
                       at, (unsigned long long)(t - reset_from), s.irq, s.obs_sel, s.pslverr, s.prdata, s.rvalid,
                       s.bvalid));
    }
    for (uint64_t t = t0; t <= t0 + 2; t++)
      env.check(!trace->at(t).rvalid, format("reset %d: read response in clock %llu after the reset", at,
                                             (unsigned long long)(t - t0)));
    for (uint64_t t = t0; t <= t0 + 4; t++)
      env.check(!trace->at(t).irq && trace->at(t).obs_sel == 0,
                format("reset %d: o_irq or the select not cleared in clock %llu after the reset", at,
                       (unsigned long long)(t - t0)));
    env.check(!trace->at(t0).obs_tready && trace->at(t0 + 1).obs_tready && trace->at(t0 + 1).obs_tvalid,
              format("reset %d: no observation beat taken in the second clock after the reset", at));
    env.check(trace->at(t0).arvalid && !trace->at(t0).ar && trace->at(t0 + 1).ar,
              format("reset %d: capture read with valid in the first clock not taken in the second", at));
    env.check(!irq->aborted && irq->rdata == 0, format("reset %d: CRB_IRQ_STATUS %08x after the reset", at, irq->rdata));
    env.check(!again->aborted && all_okay(*again), format("reset %d: capture read after the reset refused", at));
    for (int n = 0; n < 16; n++)
      env.check(again->rdata[size_t(n)] == tx_before->rdata[size_t(n)],
                format("reset %d: capture word %d reads %08x, before the reset %08x", at, n, again->rdata[size_t(n)],
                       tx_before->rdata[size_t(n)]));
  }
  std::printf("capture reads cut by the reset after some beats: %d of 14\n", partial);
  env.check(partial >= 3, format("only %d resets fell inside the read beats", partial));
});

// full reset in each engine step of a single-mode iteration: the synthesizer writes up to the reset stay
// in the shadow bank, a pending engine swap is dropped, and the first accesses after the reset find the
// engine idle and the bank back with software

TestRegistrar reset_engine_steps("reset_engine_steps", 900000, [](Env &env) {
  const int c = CHAINS - 1;
  const SeqState steps[] = {SeqState::ALIGN, SeqState::ACCUM, SeqState::SOLVE, SeqState::SYNTH, SeqState::SWAP};
  const char *names[] = {"ALIGN", "ACCUM", "SOLVE", "SYNTH", "SWAP"};
  int synth_partial = 0;
  for (int n = 0; n < 5; n++) {
    busy_block(env);
    auto trace = Trace::attach(env);
    env.apb_write_ok(ENGINE_HOLDOFF, 300);
    env.apb_write_ok(ENGINE_LEAD_IN, 64);
    env.apb_write_ok(ENGINE_SAT_LIMIT, CRB_ADAPT_SAT_LIMIT_MASK);
    env.apb_write_ok(ENGINE_CTRL, CRB_ADAPT_MODE_SINGLE);
    env.apb_write_ok(ENGINE_ENABLE, CRB_ADAPT_ENABLE_CHAIN(c));
    env.wait_until([&] { return !(chain_status(env, c) & CRB_CH_STATUS_LUT_SW_OWN); }, 20, "the engine to own the chain");
    const uint32_t bank = chain_status(env, c) & CRB_CH_STATUS_LUT_BANK;

    env.apb_write_ok(ENGINE_START, start_word(c));
    env.wait_until([&] { return env.model().engine().state() == steps[n]; }, 400000, names[n]);

    // the synthesizer writes its first entries about 53 clocks after its start, and SWAP_PENDING
    // follows the swap request of the first SWAP clock one clock later
    uint64_t delay = env.rng().range(1, 8);
    if (steps[n] == SeqState::SYNTH) delay = env.rng().range(120, 400);
    if (steps[n] == SeqState::SWAP) delay = env.rng().range(2, 8);
    env.run(delay);
    env.check(env.model().engine().state() == steps[n], format("%s ended before the reset", names[n]));
    const bool swap_pending = chain_status(env, c) & CRB_CH_STATUS_SWAP_PENDING;
    env.set_reset(true);
    env.run(3);
    env.set_reset(false);
    const uint64_t t0 = env.cycle();

    auto status = env.apb_queue(false, ENGINE_STATUS);
    auto shadow = queue_axi(env, false, lut_addr(c, 0, 0), 256);
    env.tick();
    env.axi_wait(shadow);
    env.wait_until([&] { return status->done; }, 100, "the status read");
    env.check(trace->at(t0).arvalid && !trace->at(t0).ar && trace->at(t0 + 1).ar,
              format("reset in %s: LUT read with valid in the first clock not taken in the second", names[n]));
    env.check(!trace->at(t0).obs_tready && trace->at(t0 + 1).obs_tready,
              format("reset in %s: o_obs_tready not back in the second clock", names[n]));
    env.check((status->rdata & CRB_ADAPT_STATUS_STATE_MASK) == CRB_ADAPT_STATE_IDLE &&
                  !(status->rdata & CRB_ADAPT_STATUS_IN_RESET) && (status->rdata & CRB_ADAPT_STATUS_SW_OWN(c)),
              format("reset in %s: STATUS %08x", names[n], status->rdata));
    env.check(all_okay(*shadow), format("reset in %s: shadow read refused", names[n]));

    // the shadow bank as the reset left it, every word compared with the model
    int changed = 0;
    for (int b = 0; b < BRANCHES; b++) {
      auto words = b == 0 ? shadow : env.axi_read(lut_addr(c, b, 0), 256);
      for (int k = 0; k < 256; k++) changed += words->rdata[size_t(k)] != (b == 0 ? 0x4000u : 0u);
    }
    const uint32_t after = env.apb_read(chain_reg(c, CRB_CH_STATUS));
    env.check(!(after & CRB_CH_STATUS_SWAP_PENDING) && !(after & CRB_CH_STATUS_LUT_BANK) &&
                  (after & CRB_CH_STATUS_LUT_SW_OWN),
              format("reset in %s: CRB_CH_STATUS %03x", names[n], after));
    auto write = env.axi_write(lut_addr(c, 1 % BRANCHES, 0), {0x1234u});
    env.check(write->bresp == crb::AXI_OKAY, format("reset in %s: LUT write refused after the reset", names[n]));
    std::printf("reset in %s: %d shadow words differ from the identity table, swap pending %d, bank %d\n", names[n],
                changed, swap_pending, bank != 0);
    if (steps[n] == SeqState::SYNTH) synth_partial = changed > 0 && changed < 256 * BRANCHES;
    if (steps[n] == SeqState::SWAP)
      env.check(swap_pending, "reset in SWAP: no engine swap pending at the reset");
    env.monitors.clear();
  }
  env.check(synth_partial, "the reset in SYNTH did not fall between the synthesizer's writes");
});

// symbol strobe held high in the last clocks of a full reset: it is not a strobe after the reset, so
// the schedule starts only at the first strobe with i_rst_n high

TestRegistrar reset_strobe_held("reset_strobe_held", 100000, [](Env &env) {
  env.reset();
  const int clocks = 4;

  // the harness holds the strobe low in reset, so the monitor raises it ahead of the edge
  struct Hold {
    int quiet = 0;
    int seen = 0;
    int forced = 0;
  };
  auto hold = std::make_shared<Hold>();
  Env *host = &env;
  env.monitors.push_back([host, hold] {
    auto &top = host->top();
    if (top.i_rst_n) {
      hold->seen = 0;
      return;
    }
    if (hold->seen++ >= hold->quiet) {
      top.i_symbol_strobe = 1;
      hold->forced++;
    }
  });

  for (int round = 0; round < clocks; round++) {
    const int high = round + 1;
    hold->quiet = clocks - high;
    const int before = hold->forced;
    env.timing.strobe_on = false;
    env.timing.extra.clear();
    env.reset(clocks);
    env.check(hold->forced - before == high, format("round %d: strobe raised in %d reset clocks", round,
                                                    hold->forced - before));
    env.run(200);
    env.check(!(env.apb_read(CRB_STATUS) & CRB_STATUS_STARTED),
              format("a strobe high in the last %d reset clocks started the schedule", high));

    const uint64_t strobe = env.since_reset() + 5;
    env.timing.extra = {strobe, strobe + 301};
    env.wait_until([&] { return env.since_reset() > strobe + 10; }, 50, "the strobe");
    env.check(env.apb_read(CRB_STATUS) & CRB_STATUS_STARTED, format("round %d: the strobe did not start the schedule", round));
    env.wait_until([&] { return env.since_reset() > strobe + 310; }, 400, "the strobe off the grid");
    env.check(env.apb_read(CRB_IRQ_STATUS) & CRB_IRQ_STROBE_ERR,
              format("round %d: the grid does not start at the first strobe after the reset", round));
  }
});

// adaptation reset in SETTLE, LEAD_IN, CAPTURE and HOLD of capture-only captures: every register of the
// engine but CTRL and STATUS reads as before the reset, the held buffers are given up, and the next capture runs

TestRegistrar adapt_reset_steps("adapt_reset_steps", 300000, [](Env &env) {
  busy_block(env);
  const int c = CHAINS - 1;
  env.apb_write_ok(ENGINE_HOLDOFF, 300);
  env.apb_write_ok(ENGINE_LEAD_IN, 64);
  env.apb_write_ok(ENGINE_CTRL, CRB_ADAPT_MODE_CAPTURE);
  const auto registers = env.model().engine().register_list();
  auto snapshot = [&] {
    std::vector<uint32_t> values;
    for (const auto &reg : registers) {
      const bool skip = reg.first == ENGINE_STATUS || reg.first == ENGINE_CTRL;
      values.push_back(skip ? 0u : env.apb_read(reg.first));
    }
    return values;
  };

  const SeqState steps[] = {SeqState::SETTLE, SeqState::LEAD_IN, SeqState::CAPTURE, SeqState::HOLD};
  const char *names[] = {"SETTLE", "LEAD_IN", "CAPTURE", "HOLD"};
  for (int n = 0; n < 4; n++) {
    // a held capture has its figures, CAPTURED and LAST_RESULT written, so HOLD is compared from inside it
    const bool hold = steps[n] == SeqState::HOLD;
    std::vector<uint32_t> before = hold ? std::vector<uint32_t>() : snapshot();
    env.apb_write_ok(ENGINE_START, start_word(c));
    env.wait_until([&] { return env.model().engine().state() == steps[n]; }, 30000, names[n]);
    if (hold) before = snapshot();
    else env.run(uint64_t(env.rng().range(1, 8)));
    env.check(env.model().engine().state() == steps[n], format("%s ended before the reset", names[n]));
    const uint64_t ended = env.model().engine().iterations_ended();

    env.apb_write_ok(ENGINE_CTRL, CRB_ADAPT_MODE_CAPTURE | CRB_ADAPT_CTRL_RESET);
    const uint32_t status = env.apb_read(ENGINE_STATUS);
    env.check((status & CRB_ADAPT_STATUS_IN_RESET) && !(status & CRB_ADAPT_STATUS_BUFFERS) &&
                  (status & CRB_ADAPT_STATUS_STATE_MASK) == CRB_ADAPT_STATE_IDLE,
              format("reset in %s: STATUS %08x", names[n], status));
    const std::vector<uint32_t> inside = snapshot();
    env.run(uint64_t(env.rng().range(10, 200)));
    env.apb_write_ok(ENGINE_CTRL, CRB_ADAPT_MODE_CAPTURE);
    env.run(20);
    const std::vector<uint32_t> after = snapshot();
    for (size_t k = 0; k < registers.size(); k++)
      env.check(after[k] == inside[k] && inside[k] == before[k],
                format("reset in %s: %s reads %08x before, %08x in and %08x after the reset", names[n],
                       registers[k].second.c_str(), before[k], inside[k], after[k]));
    env.check(env.model().engine().iterations_ended() == ended, format("reset in %s: an iteration ended", names[n]));
    const uint32_t idle = env.apb_read(ENGINE_STATUS);
    env.check((idle & CRB_ADAPT_STATUS_STATE_MASK) == CRB_ADAPT_STATE_IDLE && !(idle & CRB_ADAPT_STATUS_IN_RESET),
              format("reset in %s: STATUS %08x after the reset", names[n], idle));
    env.check(env.apb_write(ENGINE_START, CRB_ADAPT_START_RELEASE),
              format("reset in %s: RELEASE accepted after the reset", names[n]));
  }

  // the engine runs again after the last reset
  env.apb_write_ok(ENGINE_IRQ_STATUS, 0xf);
  capture_once(env, c);
  env.check(env.apb_read(ENGINE_IRQ_STATUS) == CRB_ADAPT_IRQ_CAPTURED, "no CAPTURED after the resets");
});

}  // namespace tb
