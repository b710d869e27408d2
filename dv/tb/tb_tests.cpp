#include <algorithm>
#include <cmath>
#include <cstdio>

#include "crb_dfe_regs.h"
#include "tb_env.h"

namespace tb {

namespace {

constexpr uint64_t SYMBOL_CLOCKS = 1200;


uint32_t freq_word(double mhz) {
  const double cycles = mhz / 737.28;
  return uint32_t(int64_t(std::llround(cycles * 4294967296.0)));
}

uint32_t car_ctrl(bool enable, uint16_t gain) {
  return (uint32_t(gain) << CRB_CAR_CTRL_GAIN_SHIFT) | (enable ? CRB_CAR_CTRL_ENABLE : 0u);
}

void start_timing(Env &env, uint64_t period = SYMBOL_CLOCKS) {
  env.timing.strobe_on = true;
  env.timing.first = env.since_reset() + 30;
  env.timing.period = period;
}

// a clock after reset at least ahead clocks away whose distance from the slot grid is offset (1 or 2)
uint64_t off_grid(Env &env, uint64_t ahead, int offset) {
  uint64_t t = env.since_reset() + ahead;
  while ((t - env.timing.first) % 3 != uint64_t(offset)) t++;
  return t;
}

void tone(Env &env, int c, int k, double freq, double amplitude) {
  CarrierSource &src = env.source[c][k];
  src.pattern = CarrierSource::Pattern::TONE;
  src.freq = freq;
  src.amplitude = amplitude;
  src.phase = 0.3 * (c + 1) + 0.7 * k;
}

// write a plan and arm it; it is taken at the next strobe
void arm_plan(Env &env, int c, const std::vector<std::pair<double, uint16_t>> &carriers) {
  for (int k = 0; k < CARRIERS; k++) {
    const bool enable = k < int(carriers.size());
    const double mhz = enable ? carriers[size_t(k)].first : 0.0;
    const uint16_t gain = enable ? carriers[size_t(k)].second : 0x4000;
    env.apb_write_ok(chain_reg(c, CRB_CH_CAR_FREQ(k)), freq_word(mhz));
    env.apb_write_ok(chain_reg(c, CRB_CH_CAR_PHASE(k)), uint32_t(env.rng().next()));
    env.apb_write_ok(chain_reg(c, CRB_CH_CAR_CTRL(k)), car_ctrl(enable, gain));
  }
  env.apb_write_ok(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
}

void wait_plan_idle(Env &env, int c, uint64_t timeout) {
  env.wait_until(
      [&] {
        uint32_t status = 0;
        env.model().regs().peek(chain_reg(c, CRB_CH_STATUS), &status);
        return (status & CRB_CH_STATUS_PLAN_LOCK) == 0;
      },
      timeout, format("plan of chain %d to complete", c));
}

std::vector<uint32_t> random_words(Env &env, int count) {
  std::vector<uint32_t> words(static_cast<size_t>(count));
  for (auto &w : words) w = uint32_t(env.rng().next());
  return words;
}

// every address the map leaves out, plus a few in each hole
std::vector<uint16_t> unmapped_addresses(Env &env) {
  std::vector<uint16_t> list = {0x000c, 0x001c, 0x0028, 0x0ffc, 0x5000, 0x7ffc, 0xfffc,
                                0x8018, 0x801c, 0x8048, 0x804c, 0x8064, 0x807c, 0x80b0, 0x80fc, 0x8ffc,
                                0x9060, 0x907c, 0x90c0, 0x90fc, 0x91c0, 0x9ffc};
  for (int c = CHAINS; c < 4; c++) list.push_back(uint16_t(0x8100 + 0x40 * c));
  for (int c = 0; c < CHAINS; c++) list.push_back(uint16_t(0x8100 + 0x40 * c + 4 * 11));
  for (int b = BRANCHES; b < 12; b++) list.push_back(uint16_t(0x9080 + 4 * b));
  for (int c = 0; c < 4; c++) {
    const uint16_t base = uint16_t(0x1000 + 0x1000 * c);
    if (c >= CHAINS) {
      list.push_back(base);
      list.push_back(uint16_t(base + 0x040));
      continue;
    }
    for (uint16_t off : {0x018, 0x03c, 0x04c, 0x08c, 0x0fc, 0x158, 0x1fc, 0x204, 0x23c, 0x2c0, 0xffc})
      list.push_back(uint16_t(base + off));
    for (int k = CARRIERS; k < 4; k++) list.push_back(uint16_t(base + CRB_CH_CAR_CTRL(k)));
    for (int k = CARRIERS; k < 4; k++) list.push_back(uint16_t(base + CRB_CH_CNT_UNDERFLOW(k)));
    for (int s = STAGES; s < 3; s++) list.push_back(uint16_t(base + CRB_CH_CFR_THRESH(s)));
    for (int s = STAGES; s < 3; s++) list.push_back(uint16_t(base + CRB_CH_CNT_PEAK_DROP(s)));
    for (int s = STAGES; s < 4; s++) list.push_back(uint16_t(base + CRB_CH_CNT_CFR_CLIP(s)));
    for (int b = BRANCHES; b < 12; b++) list.push_back(uint16_t(base + CRB_CH_DPD_TAP(b)));
    for (int b = BRANCHES; b < 12; b++) list.push_back(uint16_t(base + CRB_CH_DPD_TAP_ACTIVE(b)));
  }
  for (uint16_t block : {0xa000, 0xb000, 0xe000, 0xf000})
    for (int n = 0; n < 8; n++) list.push_back(uint16_t(block + (env.rng().next() & 0xffc)));
  return list;
}

// the register file's registers and the adaptation engine's
std::vector<crb::RegModel::RegInfo> all_registers(Env &env) {
  auto list = env.model().regs().register_list();
  for (const auto &reg : env.model().engine().register_list()) list.push_back({reg.first, 0, 0, reg.second});
  return list;
}

void prime_banks(Env &env, const std::vector<std::pair<double, uint16_t>> &plan);
void cfr_on(Env &env, uint16_t threshold);
void read_cfr_counters(Env &env);
void datapath(Env &env, const std::vector<std::vector<std::pair<double, uint16_t>>> &plans, uint64_t clocks,
              double amplitude);

// registers

TestRegistrar reg_reset_values("reg_reset_values", 200000, [](Env &env) {
  env.reset();
  env.run(4);
  const auto regs = all_registers(env);
  for (const auto &reg : regs) env.apb_read(reg.addr);

  int refused = 0;
  for (uint16_t addr : unmapped_addresses(env)) {
    bool slverr = false;
    env.apb_read(addr, &slverr);
    refused += slverr;
    env.check(slverr, format("read of unmapped %04x answered without pslverr", addr));
    env.check(env.apb_write(addr, 0xffffffffu), format("write to unmapped %04x answered without pslverr", addr));
  }
  for (uint16_t addr : {0x0001, 0x0006, 0x1003, 0x1042}) {
    bool slverr = false;
    env.apb_read(addr, &slverr);
    env.check(slverr, format("misaligned read %04x answered without pslverr", addr));
  }

  // a second look after the writes shows nothing moved
  for (const auto &reg : regs) env.apb_read(reg.addr);
  env.check(regs.size() > 40 && refused > 20, "register list too short to mean anything");

  // the clip counter of every built stage is mapped, reads 0 and is in the list the register tests sweep
  for (int c = 0; c < CHAINS; c++)
    for (int s = 0; s < STAGES; s++) {
      const uint16_t addr = chain_reg(c, CRB_CH_CNT_CFR_CLIP(s));
      bool slverr = false;
      const uint32_t value = env.apb_read(addr, &slverr);
      env.check(!slverr && value == 0, format("CRB_CH_CNT_CFR_CLIP(%d) of chain %d reads %08x (error %d) after reset",
                                              s, c, value, slverr));
      const bool listed = std::any_of(regs.begin(), regs.end(), [&](const crb::RegModel::RegInfo &reg) {
        return reg.addr == addr;
      });
      env.check(listed, format("CRB_CH_CNT_CFR_CLIP(%d) of chain %d missing from the register list", s, c));
    }

  const uint32_t timeout = env.apb_read(CRB_EXT_ADAPT_BASE + CRB_ADAPT_LEAD_IN_TIMEOUT);
  env.check(timeout == CRB_ADAPT_LEAD_IN_TIMEOUT_RESET,
            format("CRB_ADAPT_LEAD_IN_TIMEOUT reads %08x after reset, expected %08x", timeout,
                   CRB_ADAPT_LEAD_IN_TIMEOUT_RESET));
});

TestRegistrar reg_access("reg_access", 400000, [](Env &env) {
  env.reset();
  env.apb_gap_max = 2;
  const auto regs = all_registers(env);

  // random values and strobes on every register, then read back
  for (int pass = 0; pass < 3; pass++) {
    for (const auto &reg : regs) {
      if (reg.name.find("PLAN_ARM") != std::string::npos || reg.name.find("SWAP") != std::string::npos) continue;
      if (reg.name == "CTRL" || reg.name == "ADAPT_CTRL" || reg.name == "ADAPT_ENABLE" || reg.name == "ADAPT_START")
        continue;
      env.apb_write(reg.addr, uint32_t(env.rng().next()), uint8_t(env.rng().range(0, 15)));
      env.apb_read(reg.addr);
    }
  }

  // out of range values are refused
  for (int c = 0; c < CHAINS; c++) {
    for (uint32_t window : {0u, 1u, 17u, 31u})
      env.check(env.apb_write(chain_reg(c, CRB_CH_CFR_CTRL(0)), window), "CFR window out of range accepted");
    for (uint32_t lag : {3u, 4u, 5u})
      env.check(env.apb_write(chain_reg(c, CRB_CH_DPD_TAP(0)), lag << CRB_DPD_TAP_LAG_SHIFT),
                "DPD lag out of range accepted");
    for (uint32_t ramp : {11u, 15u})
      env.check(env.apb_write(chain_reg(c, CRB_CH_OC_RAMP), ramp), "ramp code out of range accepted");
  }
  for (uint32_t sel = CHAINS; sel < 4; sel++)
    env.check(env.apb_write(CRB_OBS_CTRL, sel), "chain select beyond the build accepted");

  // a lead-in time-out of zero is refused on the merged field, bits above 23 are dropped
  const uint16_t timeout = CRB_EXT_ADAPT_BASE + CRB_ADAPT_LEAD_IN_TIMEOUT;
  env.apb_write_ok(timeout, 0xff400000u);
  env.check(env.apb_read(timeout) == 0x00400000u, "CRB_ADAPT_LEAD_IN_TIMEOUT: bits 31:24 not dropped");
  env.apb_write_ok(timeout, 0x00010000u);
  env.check(env.apb_write(timeout, 0, 0x4), "lead-in time-out cleared through byte 2 accepted");
  env.check(env.apb_write(timeout, 0xff000000u), "lead-in time-out of zero accepted");
  env.check(!env.apb_write(timeout, 0, 0x3), "lead-in time-out write of bytes 0 and 1 refused");
  env.apb_write_ok(timeout, 0x00000001u);
  env.apb_read(timeout);
  env.apb_write_ok(timeout, 0x00ffffffu);
  env.check(env.apb_read(timeout) == 0x00ffffffu, "CRB_ADAPT_LEAD_IN_TIMEOUT does not hold 2^24 - 1");
  env.apb_write_ok(CRB_OBS_CTRL, CHAINS - 1);

  // lock refusals: an armed plan with no strobe stays locked
  for (int c = 0; c < CHAINS; c++) {
    env.apb_write_ok(chain_reg(c, CRB_CH_PLAN_ARM), 0);
    env.apb_write_ok(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
    env.apb_read(chain_reg(c, CRB_CH_STATUS));
    env.check(env.apb_write(chain_reg(c, CRB_CH_CAR_FREQ(0)), 123), "plan write accepted while locked");
    env.check(env.apb_write(chain_reg(c, CRB_CH_CFR_THRESH(0)), 123), "threshold write accepted while locked");
    env.check(env.apb_write(chain_reg(c, CRB_CH_PLAN_ARM), 0), "arm register write accepted while locked");
    env.check(!env.apb_write(chain_reg(c, CRB_CH_CFR_CTRL(0)), 0x108), "CFR control refused while locked");
  }

  // swap refusals: no strobe, so a requested swap stays pending
  for (int c = 0; c < CHAINS; c++) {
    env.apb_write_ok(chain_reg(c, CRB_CH_SWAP), 0);
    env.apb_write_ok(chain_reg(c, CRB_CH_SWAP), CRB_CH_SWAP_REQUEST);
    env.run(4);
    env.apb_read(chain_reg(c, CRB_CH_STATUS));
    env.check(env.apb_write(chain_reg(c, CRB_CH_SWAP), CRB_CH_SWAP_REQUEST), "second swap request accepted");
    env.check(env.apb_write(chain_reg(c, CRB_CH_DPD_TAP(0)), 0x11), "tap write accepted while swap pending");
  }

  // chain reset bits, set and cleared
  env.apb_write_ok(CRB_CTRL, 0xf);
  env.apb_read(CRB_CTRL);
  for (int c = 0; c < CHAINS; c++) env.apb_read(chain_reg(c, CRB_CH_STATUS));
  env.apb_write_ok(CRB_CTRL, 0);
  env.apb_read(CRB_CTRL);
});

TestRegistrar reg_random("reg_random", 600000, [](Env &env) {
  env.reset();
  env.apb_gap_max = 3;
  const auto regs = all_registers(env);
  const auto holes = unmapped_addresses(env);
  for (int n = 0; n < 3000; n++) {
    const int pick = env.rng().range(0, 99);
    uint16_t addr = pick < 90 ? regs[size_t(env.rng().range(0, int(regs.size()) - 1))].addr
                              : holes[size_t(env.rng().range(0, int(holes.size()) - 1))];
    if (pick == 99) addr |= uint16_t(env.rng().range(1, 3));
    auto op = std::make_shared<ApbOp>();
    op->write = env.rng().chance(0.5);
    op->addr = addr;
    op->wdata = uint32_t(env.rng().next());
    if (env.rng().chance(0.5)) op->wdata &= 0x0000ffffu;
    op->strb = uint8_t(env.rng().chance(0.7) ? 0xf : env.rng().range(0, 15));
    env.apb_queue(op);
    if (env.rng().chance(0.1)) env.wait_until([&] { return env.apb_idle(); }, 100000, "APB queue");
  }
  env.wait_until([&] { return env.apb_idle(); }, 200000, "APB queue");
});

// interrupts from underflow and the strobe error, with enables and W1C
TestRegistrar reg_irq("reg_irq", 200000, [](Env &env) {
  env.reset();
  start_timing(env, 600);
  env.apb_write_ok(CRB_IRQ_ENABLE, 0x1ffu);
  for (int c = 0; c < CHAINS; c++) env.apb_write_ok(chain_reg(c, CRB_CH_IRQ_ENABLE), 0xfffu);

  // an enabled carrier with no input underflows at every slot
  env.source[0][0].valid_prob = 0.0;
  arm_plan(env, 0, {{10.0, 0x4000}});
  env.run(2000);
  env.check(env.top().o_irq, "no interrupt after carrier underflow");
  env.apb_read(CRB_IRQ_STATUS);
  env.apb_read(chain_reg(0, CRB_CH_IRQ_STATUS));
  env.apb_read(chain_reg(0, CRB_CH_CNT_UNDERFLOW(0)));

  // stop the underflow, clear the counter and the flags
  tone(env, 0, 0, 0.01, 0.3);
  env.source[0][0].valid_prob = 1.0;
  env.run(100);
  env.apb_write_ok(chain_reg(0, CRB_CH_CNT_UNDERFLOW(0)), 0);
  env.apb_write_ok(chain_reg(0, CRB_CH_IRQ_STATUS), 0xfffu);
  env.run(10);
  env.apb_read(chain_reg(0, CRB_CH_IRQ_STATUS));
  env.apb_read(CRB_IRQ_STATUS);

  // a strobe off the slot grid
  env.timing.extra.insert(off_grid(env, 300, 1));
  env.run(400);
  env.check(env.apb_read(CRB_IRQ_STATUS) & CRB_IRQ_STROBE_ERR, "no strobe error after a strobe off the grid");
  env.check(env.top().o_irq, "no interrupt after a strobe off the grid");
  env.apb_write_ok(CRB_IRQ_STATUS, CRB_IRQ_STROBE_ERR);
  env.apb_write_ok(CRB_IRQ_ENABLE, 0);
  env.run(10);
  env.check(!env.top().o_irq, "interrupt stays high with every enable clear");
});

// clears and W1C writes landing on every phase of a steady event stream: an underflow every slot,
// peaks and drops in every stage
TestRegistrar clear_race("clear_race", 600000, [](Env &env) {
  const std::vector<std::pair<double, uint16_t>> plan = {{-30.0, 0x3800}, {25.0, 0x3800}};
  datapath(env, {plan}, 100, 0.7);
  prime_banks(env, plan);
  cfr_on(env, 0x1800);
  for (int c = 0; c < CHAINS; c++) arm_plan(env, c, plan);
  for (int c = 0; c < CHAINS; c++) wait_plan_idle(env, c, 4 * SYMBOL_CLOCKS);
  env.source[0][CARRIERS - 1].valid_prob = 0.0;
  env.apb_write_ok(chain_reg(0, CRB_CH_IRQ_ENABLE), 0xfffu);
  env.apb_write_ok(CRB_IRQ_ENABLE, 1);
  const uint16_t clip = chain_reg(0, CRB_CH_CNT_CFR_CLIP(STAGES - 1));
  uint32_t clipped = 0;
  int clears = 0, clears_met = 0;
  std::vector<int> clip_events;
  env.monitors.push_back([&] {
    clip_events.resize(env.cycle() + 1);
    clip_events[env.cycle()] = env.model().chain(0).status().cfr_clip[STAGES - 1];
  });
  for (int n = 0; n < 150; n++) {
    env.run(uint64_t(env.rng().range(0, 5)));
    switch (n % 5) {
      case 0: env.apb_write_ok(chain_reg(0, CRB_CH_CNT_UNDERFLOW(CARRIERS - 1)), 0); break;
      case 1: env.apb_write_ok(chain_reg(0, CRB_CH_IRQ_STATUS), uint32_t(env.rng().next())); break;
      case 2: env.apb_write_ok(chain_reg(0, CRB_CH_DROPLOG_STATUS), 0); break;
      case 3: env.apb_write_ok(chain_reg(0, CRB_CH_CNT_PEAK_DET(env.rng().range(0, STAGES - 1))), 0); break;
      default: {
        // the cleared counter holds the clipped samples from the clock before the clearing edge on, at
        // most two a clock
        auto clear = env.apb_queue(true, clip, 0);
        auto read = env.apb_queue(false, clip);
        env.wait_until([&] { return read->done; }, 100, "a clip counter clear and its read");
        const uint64_t b = clear->apply_clock, r = read->apply_clock;
        uint32_t expected = 0;
        for (uint64_t t = b - 1; t + 2 <= r; t++) expected += uint32_t(clip_events[t]);
        clears++;
        clears_met += clip_events[b - 1] != 0;
        env.check(!clear->slverr && read->rdata == expected && read->rdata <= 2 * (r - b),
                  format("clip counter cleared in clock %llu reads %u in clock %llu, the last stage clipped %u from "
                         "the clock before the clearing edge",
                         (unsigned long long)b, read->rdata, (unsigned long long)r, expected));
        break;
      }
    }
    env.apb_read(chain_reg(0, CRB_CH_CNT_UNDERFLOW(CARRIERS - 1)));
    env.apb_read(chain_reg(0, CRB_CH_IRQ_STATUS));
    env.apb_read(chain_reg(0, CRB_CH_DROPLOG_STATUS));
    env.apb_read(chain_reg(0, CRB_CH_DROPLOG_INDEX(0)));
    env.apb_read(chain_reg(0, CRB_CH_CNT_PEAK_DET(n % STAGES)));
    clipped = std::max(clipped, env.apb_read(clip));
  }
  env.monitors.clear();
  std::printf("%d of %d clip counter clears met a clipped sample at the clearing edge\n", clears_met, clears);
  read_cfr_counters(env);
  uint32_t drops = 0;
  env.model().regs().peek(chain_reg(0, CRB_CH_CNT_PEAK_DROP(0)), &drops);
  env.check(drops > 0, "no peak was dropped, the drop log saw no traffic");
  env.check(clipped > 0, "the last stage clipped nothing, so the clip counter clears met no events");
});

// memory port

uint32_t lut_addr(int c, int b, int entry) { return CRB_MEM_LUT_BRANCH(c, b) + 4u * uint32_t(entry); }
uint32_t pulse_addr(int c, int s, int tap) { return CRB_MEM_PULSE_STAGE(c, s) + 4u * uint32_t(tap); }

// the memories start random in the RTL and zero in the model, so every shadow word is written first
void fill_shadow(Env &env) {
  for (int c = 0; c < CHAINS; c++) {
    for (int b = 0; b < BRANCHES; b++) axi_write_ok(env, lut_addr(c, b, 0), random_words(env, 256), uint8_t(b));
    for (int s = 0; s < STAGES; s++) axi_write_ok(env, pulse_addr(c, s, 0), random_words(env, 128), uint8_t(s));
  }
}

TestRegistrar axi_bursts("axi_bursts", 2000000, [](Env &env) {
  env.reset();

  // fill every shadow bank word, then read it back in bursts of every type
  fill_shadow(env);
  for (int c = 0; c < CHAINS; c++) {
    for (int b = 0; b < BRANCHES; b++) env.axi_read(lut_addr(c, b, 0), 256, 1, uint8_t(c));
    for (int s = 0; s < STAGES; s++) env.axi_read(pulse_addr(c, s, 0), 128, 1, uint8_t(s));
  }

  // every INCR length, back to back with throttling
  env.axi_valid_prob = 0.7;
  env.axi_ready_prob = 0.7;
  for (int len = 1; len <= 256; len++) {
    const int c = len % CHAINS;
    const int b = len % BRANCHES;
    const int start = len == 256 ? 0 : env.rng().range(0, 256 - len);
    auto w = std::make_shared<AxiBurst>();
    w->write = true;
    w->addr = lut_addr(c, b, start);
    w->beats = len;
    w->id = uint8_t(env.rng().range(0, 15));
    w->data = random_words(env, len);
    env.axi_queue(w);
    auto r = std::make_shared<AxiBurst>();
    r->addr = w->addr;
    r->beats = len;
    r->id = uint8_t(env.rng().range(0, 15));
    env.axi_queue(r);
    if (len % 16 == 0) env.wait_until([&] { return env.axi_idle(); }, 100000, "AXI queue");
  }
  env.wait_until([&] { return env.axi_idle(); }, 100000, "AXI queue");

  // WRAP of 2, 4, 8 and 16 from every start inside the wrap, FIXED of several lengths
  for (int len : {2, 4, 8, 16}) {
    for (int start = 0; start < len; start++) {
      const int c = start % CHAINS;
      const uint32_t base = pulse_addr(c, start % STAGES, 32) + 4u * uint32_t(start);
      auto w = std::make_shared<AxiBurst>();
      w->write = true;
      w->burst = 2;
      w->addr = base;
      w->beats = len;
      w->data = random_words(env, len);
      env.axi_queue(w);
      auto r = std::make_shared<AxiBurst>();
      r->burst = 2;
      r->addr = base;
      r->beats = len;
      env.axi_queue(r);
    }
  }
  for (int len : {1, 2, 7, 64, 256}) {
    auto w = std::make_shared<AxiBurst>();
    w->write = true;
    w->burst = 0;
    w->addr = lut_addr(0, 0, len % 256);
    w->beats = len;
    w->data = random_words(env, len);
    env.axi_queue(w);
    auto r = std::make_shared<AxiBurst>();
    r->burst = 0;
    r->addr = w->addr;
    r->beats = len;
    env.axi_queue(r);
  }
  env.wait_until([&] { return env.axi_idle(); }, 200000, "AXI queue");
});

TestRegistrar axi_errors("axi_errors", 1000000, [](Env &env) {
  env.reset();
  fill_shadow(env);
  auto expect_write = [&](uint32_t addr, int beats, int burst_type, int size, uint8_t strb, int resp) {
    auto b = std::make_shared<AxiBurst>();
    b->write = true;
    b->addr = addr;
    b->beats = beats;
    b->burst = burst_type;
    b->size = size;
    b->data = random_words(env, beats);
    b->strb.assign(size_t(beats), strb);
    env.axi_queue(b);
    env.axi_wait(b);
    env.check(b->bresp == resp, format("write %05x: bresp %d, expected %d", addr, b->bresp, resp));
  };
  auto expect_read = [&](uint32_t addr, int beats, int burst_type, int size, int resp) {
    auto b = std::make_shared<AxiBurst>();
    b->addr = addr;
    b->beats = beats;
    b->burst = burst_type;
    b->size = size;
    env.axi_queue(b);
    env.axi_wait(b);
    for (int r : b->resp) env.check(r == resp, format("read %05x: rresp %d, expected %d", addr, r, resp));
  };

  // decode errors
  std::vector<uint32_t> decerr = {0x12000, 0x1fffc, 0x40000, 0x4fffc, 0x80000, 0xffffc};
  for (int c = 0; c < 4; c++) {
    if (c >= CHAINS) {
      decerr.push_back(lut_addr(c, 0, 0));
      decerr.push_back(pulse_addr(c, 0, 0));
      continue;
    }
    for (int b = BRANCHES; b < 16; b++) decerr.push_back(lut_addr(c, b, 5));
    for (int s = STAGES; s < 4; s++) decerr.push_back(pulse_addr(c, s, 7));
  }
  // a burst never crosses a 4 KiB boundary
  for (uint32_t addr : decerr) {
    expect_write(addr, 1, 1, 2, 0xf, crb::AXI_DECERR);
    expect_read(addr, (addr & 0xfffu) > 0xff8u ? 1 : 2, 1, 2, crb::AXI_DECERR);
  }

  // the capture regions refuse writes and serve reads while the engine is idle
  for (uint32_t addr : {0x20000u, 0x2fff8u, 0x30000u, 0x3fff0u}) {
    expect_write(addr, 2, 1, 2, 0xf, crb::AXI_SLVERR);
    expect_read(addr, 2, 1, 2, crb::AXI_OKAY);
  }

  // burst-level slave errors on a mapped address
  const uint32_t good = lut_addr(0, 0, 16);
  expect_write(good, 4, 1, 1, 0xf, crb::AXI_SLVERR);
  expect_read(good, 4, 1, 0, crb::AXI_SLVERR);
  expect_write(good, 4, 3, 2, 0xf, crb::AXI_SLVERR);
  expect_read(good, 4, 3, 2, crb::AXI_SLVERR);
  expect_write(good, 3, 2, 2, 0xf, crb::AXI_SLVERR);
  expect_read(good, 32, 2, 2, crb::AXI_SLVERR);
  expect_write(good + 2, 2, 1, 2, 0xf, crb::AXI_SLVERR);
  expect_read(good + 1, 2, 1, 2, crb::AXI_SLVERR);
  for (uint8_t strb : {0x0, 0x1, 0x7, 0xe}) expect_write(good, 2, 1, 2, strb, crb::AXI_SLVERR);
  env.axi_read(good, 4);

  // a burst running from a mapped branch into a missing one answers per beat
  if (BRANCHES < 16) {
    auto r = env.axi_read(lut_addr(0, BRANCHES - 1, 250), 12);
    env.check(r->resp.front() == crb::AXI_OKAY && r->resp.back() == crb::AXI_DECERR,
              "burst across the last branch did not answer per beat");
    auto w = env.axi_write(lut_addr(0, BRANCHES - 1, 252), random_words(env, 8));
    env.check(w->bresp == crb::AXI_DECERR, "write across the last branch did not answer DECERR");
  }

  // refused banks: a pending swap and a locked plan, both held with no strobe
  for (int c = 0; c < CHAINS; c++) {
    env.apb_write_ok(chain_reg(c, CRB_CH_SWAP), CRB_CH_SWAP_REQUEST);
    env.run(4);
    expect_write(lut_addr(c, 0, 0), 4, 1, 2, 0xf, crb::AXI_SLVERR);
    env.axi_read(lut_addr(c, 0, 0), 4);
    env.apb_write_ok(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
    env.run(4);
    expect_write(pulse_addr(c, 0, 0), 4, 1, 2, 0xf, crb::AXI_SLVERR);
    env.axi_read(pulse_addr(c, 0, 0), 4);
    env.axi_write(lut_addr(c, 1 % BRANCHES, 0), random_words(env, 4));
  }
});

// datapath

void datapath(Env &env, const std::vector<std::vector<std::pair<double, uint16_t>>> &plans, uint64_t clocks,
              double amplitude) {
  env.reset();
  start_timing(env);
  for (int c = 0; c < CHAINS; c++) {
    const auto &plan = plans[size_t(c) % plans.size()];
    for (int k = 0; k < CARRIERS; k++) tone(env, c, k, 0.013 * (k + 1) - 0.02 * c, amplitude);
    arm_plan(env, c, std::vector<std::pair<double, uint16_t>>(
                         plan.begin(), plan.begin() + std::min<size_t>(plan.size(), size_t(CARRIERS))));
  }
  env.run(clocks);
  for (int c = 0; c < CHAINS; c++) {
    env.apb_read(chain_reg(c, CRB_CH_STATUS));
    for (int k = 0; k < CARRIERS; k++) env.apb_read(chain_reg(c, CRB_CH_CNT_UNDERFLOW(k)));
    env.apb_read(chain_reg(c, CRB_CH_CNT_COMB_SAT));
  }
}

TestRegistrar datapath_single("datapath_single", 200000, [](Env &env) {
  datapath(env, {{{20.0, 0x4000}}, {{-35.5, 0x2000}}, {{0.0, 0x6000}}, {{71.3, 0x3000}}}, 20000, 0.7);
  require_signal(env, 10000);
});

TestRegistrar datapath_multi("datapath_multi", 200000, [](Env &env) {
  datapath(env,
           {{{-60.0, 0x3000}, {-20.0, 0x2800}, {20.0, 0x2000}, {60.0, 0x1800}},
            {{-90.0, 0x4000}, {45.0, 0x1000}, {5.0, 0x3800}, {80.0, 0x2000}}},
           20000, 0.5);
  require_signal(env, 10000);
});

TestRegistrar datapath_saturate("datapath_saturate", 200000, [](Env &env) {
  datapath(env, {{{10.0, 0x7fff}, {-10.0, 0x7fff}, {30.0, 0x7fff}, {-30.0, 0x7fff}}}, 12000, 0.99);
  require_signal(env, 5000);
});

TestRegistrar smoke("smoke", 100000, [](Env &env) {
  datapath(env, {{{-40.0, 0x3000}, {25.0, 0x2000}, {60.0, 0x2800}, {-80.0, 0x1800}}}, 6000, 0.5);
  if (CHAINS == 4 && CARRIERS == 4 && STAGES == 3 && GENERATORS == 8 && BRANCHES == 12)
    env.check(env.apb_read(CRB_CONFIG) == 0x000C8344u, "CRB_CONFIG of the shipped build is not 0x000C8344");
  require_signal(env, 2000);
});

// reset under traffic


TestRegistrar reset_midtraffic("reset_midtraffic", 400000, [](Env &env) {
  datapath(env, {{{15.0, 0x4000}, {-45.0, 0x3000}}}, 2000, 0.6);
  prime_banks(env, {{15.0, 0x4000}, {-45.0, 0x3000}});

  // traffic on every port, then the full reset in the middle of it
  env.axi_valid_prob = 0.8;
  for (int n = 0; n < 4; n++) {
    auto w = std::make_shared<AxiBurst>();
    w->write = true;
    w->addr = lut_addr(0, 0, 0);
    w->beats = 64;
    w->data = random_words(env, 64);
    env.axi_queue(w);
    auto r = std::make_shared<AxiBurst>();
    r->addr = pulse_addr(0, 0, 0);
    r->beats = 64;
    env.axi_queue(r);
  }
  for (int n = 0; n < 20; n++) {
    auto op = std::make_shared<ApbOp>();
    op->addr = chain_reg(0, CRB_CH_STATUS);
    env.apb_queue(op);
  }
  env.run(uint64_t(env.rng().range(1, 300)));
  env.set_reset(true);
  env.run(uint64_t(env.rng().range(1, 10)));
  env.set_reset(false);
  env.check(env.apb_idle() && env.axi_idle(), "transfers left over after the reset");

  // an APB and an AXI access in the first clock after the reset
  env.axi_valid_prob = 1.0;
  auto op = std::make_shared<ApbOp>();
  op->addr = CRB_ID;
  env.apb_queue(op);
  auto r = std::make_shared<AxiBurst>();
  r->addr = lut_addr(0, 0, 0);
  r->beats = 4;
  env.axi_queue(r);
  auto w = std::make_shared<AxiBurst>();
  w->write = true;
  w->addr = pulse_addr(0, 0, 4);
  w->beats = 4;
  w->data = random_words(env, 4);
  env.axi_queue(w);
  env.tick();
  env.check(env.top().i_psel && env.top().i_arvalid && env.top().i_awvalid && env.top().i_wvalid,
            "the accesses did not start in the first clock after the reset");
  env.wait_until([&] { return op->done && r->done && w->done; }, 2000, "accesses after reset");
  env.check(op->rdata == CRB_ID_VALUE, "CRB_ID wrong after reset");
  env.check(!r->aborted && !w->aborted, "burst lost after reset");

  // the chains start again from the reset state
  for (int c = 0; c < CHAINS; c++) env.apb_read(chain_reg(c, CRB_CH_STATUS));
  const uint64_t before = env.compared_nonzero;
  start_timing(env);
  for (int c = 0; c < CHAINS; c++) arm_plan(env, c, {{-25.0, 0x3000}});
  env.run(8000);
  env.check(env.compared_nonzero > before + 3000, "no signal after the reset");
});

TestRegistrar chain_reset("chain_reset", 600000, [](Env &env) {
  datapath(env, {{{15.0, 0x4000}, {-45.0, 0x3000}}, {{30.0, 0x3000}}}, 4000, 0.6);
  for (int c = 0; c < CHAINS; c++) {
    // reset one chain for a while in mid-symbol, the others run on and are compared throughout
    env.run(uint64_t(env.rng().range(100, 900)));
    env.apb_write_ok(CRB_CTRL, CRB_CTRL_CHAIN_RESET(c));
    env.apb_read(chain_reg(c, CRB_CH_STATUS));
    env.run(uint64_t(env.rng().range(50, 2000)));
    env.apb_write_ok(CRB_CTRL, 0);
    env.run(3000);
    env.apb_read(chain_reg(c, CRB_CH_STATUS));
  }
  for (int c = 0; c < CHAINS; c++)
    env.check(env.dac_beats[c] == env.beat_clocks,
              format("chain %d moved %llu beats in %llu clocks", c, (unsigned long long)env.dac_beats[c],
                     (unsigned long long)env.beat_clocks));
  require_signal(env, 10000);
});

// carrier plan

TestRegistrar plan_midsymbol("plan_midsymbol", 600000, [](Env &env) {
  datapath(env, {{{15.0, 0x4000}}}, 3000, 0.6);
  for (int round = 0; round < 6; round++) {
    for (int c = 0; c < CHAINS; c++) {
      wait_plan_idle(env, c, 4 * SYMBOL_CLOCKS);
      env.run(uint64_t(env.rng().range(1, int(SYMBOL_CLOCKS) - 1)));
      const double mhz = -80.0 + 30.0 * round + 7.0 * c;
      arm_plan(env, c, {{mhz, uint16_t(0x2000 + 0x800 * round)}, {-mhz / 2, 0x1800}});
      env.apb_read(chain_reg(c, CRB_CH_STATUS));
    }
  }
  for (int c = 0; c < CHAINS; c++) wait_plan_idle(env, c, 4 * SYMBOL_CLOCKS);
  env.run(2000);
  require_signal(env, 10000);
});

TestRegistrar plan_lock("plan_lock", 600000, [](Env &env) {
  datapath(env, {{{15.0, 0x4000}}}, 2000, 0.6);
  int refused = 0;
  std::vector<std::shared_ptr<AxiBurst>> writes;
  for (int round = 0; round < 3; round++) {
    arm_plan(env, 0, {{-30.0 + 20 * round, 0x3000}});

    // writes every few clocks until the lock clears; the model decides each answer
    const uint64_t limit = env.cycle() + 3 * SYMBOL_CLOCKS;
    while (env.cycle() < limit) {
      const bool frequency = env.apb_write(chain_reg(0, CRB_CH_CAR_FREQ(0)), freq_word(-30.0 + 20 * round));
      const bool threshold = env.apb_write(chain_reg(0, CRB_CH_CFR_THRESH(0)), 0xffff);
      refused += frequency + threshold;
      auto w = std::make_shared<AxiBurst>();
      w->write = true;
      w->addr = pulse_addr(0, 0, env.rng().range(0, 127));
      w->beats = 1;
      w->data = random_words(env, 1);
      env.axi_queue(w);
      writes.push_back(w);
      uint32_t status = 0;
      env.model().regs().peek(chain_reg(0, CRB_CH_STATUS), &status);
      if (!(status & CRB_CH_STATUS_PLAN_LOCK)) break;
    }
    wait_plan_idle(env, 0, 4 * SYMBOL_CLOCKS);
    env.apb_write_ok(chain_reg(0, CRB_CH_CAR_FREQ(0)), freq_word(-30.0 + 20 * round));
  }
  env.wait_until([&] { return env.axi_idle(); }, 10000, "AXI queue");
  int axi_refused = 0;
  for (const auto &w : writes) axi_refused += w->bresp == crb::AXI_SLVERR;
  env.check(refused > 10 && axi_refused > 5,
            format("only %d APB and %d AXI writes refused during the lock", refused, axi_refused));
  require_signal(env, 5000);
});

// stream faults

TestRegistrar underflow("underflow", 300000, [](Env &env) {
  datapath(env, {{{15.0, 0x4000}, {-40.0, 0x3000}}}, 3000, 0.6);
  env.source[0][0].pause_every = 700;
  env.source[0][0].pause_length = 60;
  env.source[CHAINS - 1][CARRIERS - 1].valid_prob = 0.25;
  env.run(8000);
  env.source[0][0].pause_every = 0;
  env.source[CHAINS - 1][CARRIERS - 1].valid_prob = 1.0;
  env.run(500);
  for (int c = 0; c < CHAINS; c++)
    for (int k = 0; k < CARRIERS; k++) env.apb_read(chain_reg(c, CRB_CH_CNT_UNDERFLOW(k)));
  env.apb_read(chain_reg(0, CRB_CH_IRQ_STATUS));
  uint32_t count = 0;
  env.model().regs().peek(chain_reg(0, CRB_CH_CNT_UNDERFLOW(0)), &count);
  env.check(count > 0, "the pauses caused no underflow");
});

// Random gaps next to a pause lengthen it without bound, so the jitter runs alone first and the
// pauses then come with few gaps: a 12-clock pause and eight more silent clocks still fit the FIFO
TestRegistrar jitter_no_underflow("jitter_no_underflow", 300000, [](Env &env) {
  datapath(env, {{{15.0, 0x4000}, {-40.0, 0x3000}}}, 200, 0.6);
  for (int c = 0; c < CHAINS; c++)
    for (int k = 0; k < CARRIERS; k++) env.source[c][k].valid_prob = 0.6;
  env.run(6000);
  for (int c = 0; c < CHAINS; c++) {
    for (int k = 0; k < CARRIERS; k++) {
      env.source[c][k].valid_prob = 0.95;
      env.source[c][k].pause_every = 500 + 37 * k;
      env.source[c][k].pause_length = 12;
    }
  }
  env.run(6000);
  for (int c = 0; c < CHAINS; c++)
    for (int k = 0; k < CARRIERS; k++) {
      uint32_t count = 1;
      env.apb_read(chain_reg(c, CRB_CH_CNT_UNDERFLOW(k)));
      env.model().regs().peek(chain_reg(c, CRB_CH_CNT_UNDERFLOW(k)), &count);
      env.check(count == 0, format("carrier %d.%d underflowed with pauses inside the FIFO depth", c, k));
    }
  require_signal(env, 10000);
});

TestRegistrar strobe_off_grid("strobe_off_grid", 300000, [](Env &env) {
  datapath(env, {{{15.0, 0x4000}, {-40.0, 0x3000}}}, 2000, 0.6);
  env.apb_write_ok(CRB_IRQ_ENABLE, CRB_IRQ_STROBE_ERR);
  for (int offset = 1; offset <= 2; offset++) {
    env.timing.strobe_on = false;
    for (int c = 0; c < CHAINS; c++) arm_plan(env, c, {{-20.0 * offset, 0x3000}});
    env.timing.extra.insert(off_grid(env, 300, offset));
    env.run(1500);
    env.check(env.apb_read(CRB_IRQ_STATUS) & CRB_IRQ_STROBE_ERR, "no strobe error after a strobe off the grid");
    env.apb_read(CRB_STATUS);
    for (int c = 0; c < CHAINS; c++) env.apb_read(chain_reg(c, CRB_CH_STATUS));
    env.apb_write_ok(CRB_IRQ_STATUS, CRB_IRQ_STROBE_ERR);
    env.apb_read(CRB_IRQ_STATUS);
  }
  require_signal(env, 3000);
});

TestRegistrar dac_backpressure("dac_backpressure", 300000, [](Env &env) {
  datapath(env, {{{15.0, 0x4000}, {-40.0, 0x3000}}}, 2000, 0.6);
  env.sink[0].mode = DacSink::Ready::DROPS;
  env.sink[0].drop_prob = 0.05;
  if (CHAINS > 1) {
    env.sink[1].mode = DacSink::Ready::STRETCH;
    env.sink[1].stretch_every = 1500;
    env.sink[1].stretch_length = 300;
  }
  env.run(9000);

  // every clock with tready low discards one valid beat of two samples
  for (int c = 0; c < CHAINS; c++) {
    env.sink[c].mode = DacSink::Ready::ALWAYS;
    env.apb_write_ok(chain_reg(c, CRB_CH_CNT_DAC_DROP), 0);
    env.sink[c].low_clocks = 0;
  }
  if (CHAINS > 1) env.sink[1].mode = DacSink::Ready::STRETCH;
  env.sink[0].mode = DacSink::Ready::DROPS;
  env.run(6000);
  for (int c = 0; c < CHAINS; c++) env.sink[c].mode = DacSink::Ready::ALWAYS;
  env.run(10);
  for (int c = 0; c < CHAINS; c++) {
    const uint32_t drops = env.apb_read(chain_reg(c, CRB_CH_CNT_DAC_DROP));
    env.apb_read(chain_reg(c, CRB_CH_IRQ_STATUS));
    env.check(drops == 2 * env.sink[c].low_clocks,
              format("chain %d dropped %u samples in %llu clocks with tready low", c, drops,
                     (unsigned long long)env.sink[c].low_clocks));
  }
  require_signal(env, 5000);
});

// CFR, DPD and the TDD gate

// a table with a small compression and phase turn on branch 0 and light terms elsewhere
std::vector<uint32_t> lut_table(Env &env, int branch, double strength) {
  std::vector<uint32_t> words(256);
  const double phase = 0.2 * env.rng().range(-5, 5);
  for (int i = 0; i < 256; i++) {
    const double r = (i + 0.5) / 256.0;
    double gi = 0.0, gq = 0.0;
    if (branch == 0) {
      gi = 1.0 - strength * r * r * std::cos(phase);
      gq = -strength * r * r * std::sin(phase);
    } else {
      gi = 0.05 * strength * r * std::cos(phase + branch);
      gq = 0.05 * strength * r * std::sin(phase + branch);
    }
    const int qi = int(std::lround(std::max(-32768.0, std::min(32767.0, gi * 16384.0))));
    const int qq = int(std::lround(std::max(-32768.0, std::min(32767.0, gq * 16384.0))));
    words[size_t(i)] = (uint32_t(uint16_t(qq)) << 16) | uint16_t(qi);
  }
  return words;
}

void write_tables(Env &env, int c, double strength) {
  for (int b = 0; b < BRANCHES; b++) axi_write_ok(env, lut_addr(c, b, 0), lut_table(env, b, strength), uint8_t(b));
}

void swap_tables(Env &env, int c) {
  swap_luts(env, c);
  env.apb_read(chain_reg(c, CRB_CH_STATUS));
  env.apb_read(chain_reg(c, CRB_CH_IRQ_STATUS));
}

void random_taps(Env &env, int c) {
  for (int b = 0; b < BRANCHES; b++) {
    const uint32_t mem = uint32_t(env.rng().range(0, 3));
    const uint32_t lag = uint32_t(env.rng().range(-2, 2)) & CRB_DPD_TAP_LAG_MASK;
    env.apb_write_ok(chain_reg(c, CRB_CH_DPD_TAP(b)), mem | lag << CRB_DPD_TAP_LAG_SHIFT);
  }
}

// both banks get defined contents before the predistorter or the pulses are used
void prime_banks(Env &env, const std::vector<std::pair<double, uint16_t>> &plan) {
  for (int round = 0; round < 2; round++) {
    for (int c = 0; c < CHAINS; c++) {
      write_tables(env, c, 0.0);
      write_pulses(env, c, 0.5);
      swap_tables(env, c);
      arm_plan(env, c, plan);
    }
    for (int c = 0; c < CHAINS; c++) {
      wait_plan_idle(env, c, 4 * SYMBOL_CLOCKS);
      env.apb_read(chain_reg(c, CRB_CH_STATUS));
      if (round == 1)
        for (int s = 0; s < STAGES; s++) env.axi_read(pulse_addr(c, s, 0), 128);
    }
  }
}

void cfr_on(Env &env, uint16_t threshold) {
  for (int c = 0; c < CHAINS; c++)
    for (int s = 0; s < STAGES; s++) {
      env.apb_write_ok(chain_reg(c, CRB_CH_CFR_CTRL(s)), uint32_t(4 + 4 * s));
      env.apb_write_ok(chain_reg(c, CRB_CH_CFR_THRESH(s)), threshold);
    }
}

void read_cfr_counters(Env &env) {
  for (int c = 0; c < CHAINS; c++) {
    for (int s = 0; s < STAGES; s++) {
      env.apb_read(chain_reg(c, CRB_CH_CNT_CFR_SAT(s)));
      env.apb_read(chain_reg(c, CRB_CH_CNT_PEAK_DET(s)));
      env.apb_read(chain_reg(c, CRB_CH_CNT_PEAK_DROP(s)));
      const uint32_t clipped = env.apb_read(chain_reg(c, CRB_CH_CNT_CFR_CLIP(s)));
      env.check(s == STAGES - 1 || clipped == 0,
                format("chain %d: CRB_CH_CNT_CFR_CLIP(%d) of a stage without the clip reads %u", c, s, clipped));
    }
    env.apb_read(chain_reg(c, CRB_CH_DROPLOG_STATUS));
    for (int e = 0; e < 16; e++) {
      env.apb_read(chain_reg(c, CRB_CH_DROPLOG_INDEX(e)));
      env.apb_read(chain_reg(c, CRB_CH_DROPLOG_INFO(e)));
    }
  }
}

// pulse shadow ownership across plan flips, as seen on the memory port and in the status
TestRegistrar pulse_bank_flip("pulse_bank_flip", 600000, [](Env &env) {
  const std::vector<std::pair<double, uint16_t>> plan = {{-30.0, 0x3000}};
  datapath(env, {plan}, 100, 0.5);
  for (int round = 0; round < 4; round++) {
    for (int c = 0; c < CHAINS; c++) {
      wait_plan_idle(env, c, 4 * SYMBOL_CLOCKS);
      for (int s = 0; s < STAGES; s++) axi_write_ok(env, pulse_addr(c, s, 0), random_words(env, 128), uint8_t(s));
      for (int s = 0; s < STAGES; s++) env.axi_read(pulse_addr(c, s, 0), 128);
      arm_plan(env, c, plan);
    }
    for (int c = 0; c < CHAINS; c++) {
      wait_plan_idle(env, c, 4 * SYMBOL_CLOCKS);
      env.apb_read(chain_reg(c, CRB_CH_STATUS));
      if (round > 0)
        for (int s = 0; s < STAGES; s++) env.axi_read(pulse_addr(c, s, 0), 128);
    }
  }
});

TestRegistrar cfr_stage0("cfr_stage0", 1000000, [](Env &env) {
  const std::vector<std::pair<double, uint16_t>> plan = {{-30.0, 0x2800}, {25.0, 0x2800}};
  datapath(env, {plan}, 100, 0.5);
  prime_banks(env, plan);
  for (int c = 0; c < CHAINS; c++) {
    for (int s = 0; s < STAGES; s++) env.axi_read(pulse_addr(c, s, 0), 128);
    env.apb_write_ok(chain_reg(c, CRB_CH_CFR_CTRL(0)), 8);
    env.apb_write_ok(chain_reg(c, CRB_CH_CFR_THRESH(0)), 0x2000);
    arm_plan(env, c, plan);
  }
  env.run(20000);
  read_cfr_counters(env);
  uint32_t detected = 0;
  env.model().regs().peek(chain_reg(0, CRB_CH_CNT_PEAK_DET(0)), &detected);
  env.check(detected > 10, "the threshold caught no peaks");
  require_signal(env, 20000);
});

TestRegistrar cfr_active("cfr_active", 1000000, [](Env &env) {
  const std::vector<std::pair<double, uint16_t>> plan = {{-30.0, 0x3000}, {25.0, 0x3000}};
  datapath(env, {plan}, 100, 0.6);
  prime_banks(env, plan);

  // thresholds under the peaks: the plan carries them and flips the pulse bank
  for (int c = 0; c < CHAINS; c++) {
    for (int s = 0; s < STAGES; s++) {
      env.apb_write_ok(chain_reg(c, CRB_CH_CFR_CTRL(s)), uint32_t(4 + 4 * s));
      env.apb_write_ok(chain_reg(c, CRB_CH_CFR_THRESH(s)), uint16_t(0x3000 + 0x400 * s));
    }
    arm_plan(env, c, plan);
  }
  env.run(20000);
  read_cfr_counters(env);
  uint32_t detected = 0;
  env.model().regs().peek(chain_reg(0, CRB_CH_CNT_PEAK_DET(0)), &detected);
  env.check(detected > 10, "the thresholds caught no peaks");

  // clear the drop log and the counters, then let them fill again
  for (int c = 0; c < CHAINS; c++) {
    env.apb_write_ok(chain_reg(c, CRB_CH_DROPLOG_STATUS), 0);
    env.apb_write_ok(chain_reg(c, CRB_CH_CNT_PEAK_DROP(0)), 0);
  }
  env.run(5000);
  read_cfr_counters(env);
  require_signal(env, 20000);
});

TestRegistrar lut_swap("lut_swap", 1000000, [](Env &env) {
  const std::vector<std::pair<double, uint16_t>> plan = {{-30.0, 0x3000}, {25.0, 0x3000}};
  datapath(env, {plan}, 100, 0.7);
  prime_banks(env, plan);

  // identity first, then nonlinear tables with new delays, swapped under traffic
  for (int c = 0; c < CHAINS; c++) env.apb_write_ok(chain_reg(c, CRB_CH_CTRL), 0);
  for (int round = 0; round < 6; round++) {
    for (int c = 0; c < CHAINS; c++) {
      write_tables(env, c, 0.1 * round);
      if (round > 0) random_taps(env, c);
      env.run(uint64_t(env.rng().range(0, 700)));
      swap_tables(env, c);
      for (int b = 0; b < BRANCHES; b++) {
        env.apb_read(chain_reg(c, CRB_CH_DPD_TAP_ACTIVE(b)));
        env.axi_read(lut_addr(c, b, 0), 256);
      }
    }
    env.run(1500);
  }
  for (int c = 0; c < CHAINS; c++) env.apb_read(chain_reg(c, CRB_CH_CNT_DPD_SAT));
  require_signal(env, 15000);
});

// besides the model comparison, the gate must give an exactly zero output for most of every uplink
// period, because the down ramp of 2^k samples starts at the dl fall
TestRegistrar tdd_ramp("tdd_ramp", 1000000, [](Env &env) {
  datapath(env, {{{-20.0, 0x4000}, {35.0, 0x3000}}}, 100, 0.7);
  env.timing.dl_always = false;
  env.timing.dl_period = 4200;
  env.timing.dl_high = 3000;
  const uint64_t uplink = env.timing.dl_period - env.timing.dl_high;
  for (uint32_t ramp : {0u, 3u, 6u, 10u, 1u}) {
    for (int c = 0; c < CHAINS; c++) env.apb_write_ok(chain_reg(c, CRB_CH_OC_RAMP), ramp);
    env.run(4200);
    uint64_t run[TB_CHAINS] = {}, longest[TB_CHAINS] = {};
    for (int n = 0; n < 8400; n++) {
      env.tick();
      for (int c = 0; c < CHAINS; c++) {
        run[c] = env.top().o_dac_tdata[c] == 0 ? run[c] + 1 : 0;
        longest[c] = std::max(longest[c], run[c]);
      }
    }
    const uint64_t ramp_clocks = (1u << ramp) / 2;
    for (int c = 0; c < CHAINS; c++)
      env.check(longest[c] + ramp_clocks + 1 >= uplink && longest[c] <= uplink,
                format("chain %d: longest zero stretch %llu clocks with ramp code %u and %llu uplink clocks", c,
                       (unsigned long long)longest[c], ramp, (unsigned long long)uplink));
  }
  for (int c = 0; c < CHAINS; c++) env.apb_read(chain_reg(c, CRB_CH_CNT_OUT_SAT));
  require_signal(env, 20000);
});

TestRegistrar out_cond_settings("out_cond_settings", 600000, [](Env &env) {
  datapath(env, {{{-20.0, 0x4000}, {35.0, 0x3000}}}, 100, 0.7);
  for (int round = 0; round < 6; round++) {
    for (int c = 0; c < CHAINS; c++) {
      env.apb_write_ok(chain_reg(c, CRB_CH_OC_DELAY), uint32_t(env.rng().range(0, 31)) |
                                                          uint32_t(env.rng().range(0, 63)) << CRB_OC_DELAY_FRAC_SHIFT);
      env.apb_write_ok(chain_reg(c, CRB_CH_OC_GAIN), uint32_t(env.rng().range(0x2000, 0x6000)));
      env.apb_write_ok(chain_reg(c, CRB_CH_OC_IQ_I), uint32_t(env.rng().range(0x3c00, 0x4400)) |
                                                         uint32_t(uint16_t(env.rng().range(-300, 300))) << 16);
      env.apb_write_ok(chain_reg(c, CRB_CH_OC_IQ_Q), uint32_t(uint16_t(env.rng().range(-300, 300))) |
                                                         uint32_t(env.rng().range(0x3c00, 0x4400)) << 16);
      env.apb_write_ok(chain_reg(c, CRB_CH_OC_DC), uint32_t(uint16_t(env.rng().range(-500, 500))) |
                                                       uint32_t(uint16_t(env.rng().range(-500, 500))) << 16);
    }
    env.run(3000);
  }
  for (int c = 0; c < CHAINS; c++) env.apb_read(chain_reg(c, CRB_CH_CNT_OUT_SAT));
  require_signal(env, 15000);
});

// two samples per clock on every chain, with LUT swaps, plan changes and TDD transitions every few
// thousand clocks
void mixed_changes(Env &env, uint64_t target) {
  const std::vector<std::pair<double, uint16_t>> plan = {{-30.0, 0x3000}, {25.0, 0x3000}};
  datapath(env, {plan}, 100, 0.7);
  prime_banks(env, plan);
  for (int c = 0; c < CHAINS; c++) {
    env.apb_write_ok(chain_reg(c, CRB_CH_CTRL), 0);
    env.apb_write_ok(chain_reg(c, CRB_CH_OC_RAMP), 5);
  }
  cfr_on(env, 0x3400);
  env.timing.dl_always = false;
  env.timing.dl_period = 6000;
  env.timing.dl_high = 4500;
  env.timing.dl_offset = env.since_reset() % 6000;

  const uint64_t start = env.beat_clocks;
  uint64_t beats_before[TB_CHAINS];
  for (int c = 0; c < CHAINS; c++) beats_before[c] = env.dac_beats[c];
  int round = 0;
  while (env.beat_clocks - start < target) {
    if (round % 2 == 0) {
      // part of one table and new delays, then a swap on every chain
      for (int c = 0; c < CHAINS; c++) {
        const int b = round / 2 % BRANCHES;
        const int first = 64 * (round / 2 % 4);
        const auto table = lut_table(env, b, 0.05 * (round % 5));
        axi_write_ok(env, lut_addr(c, b, first),
                     std::vector<uint32_t>(table.begin() + first, table.begin() + first + 64), uint8_t(c));
        random_taps(env, c);
        env.apb_write_ok(chain_reg(c, CRB_CH_IRQ_STATUS), CRB_CH_IRQ_SWAP_DONE);
        env.apb_write_ok(chain_reg(c, CRB_CH_SWAP), CRB_CH_SWAP_REQUEST);
      }
      env.wait_until(
          [&] {
            for (int c = 0; c < CHAINS; c++) {
              uint32_t flags = 0;
              env.model().regs().peek(chain_reg(c, CRB_CH_IRQ_STATUS), &flags);
              if (!(flags & CRB_CH_IRQ_SWAP_DONE)) return false;
            }
            return true;
          },
          4 * SYMBOL_CLOCKS, "the LUT swaps of every chain");
    } else {
      // a new plan with a new pulse on one stage for every chain
      const double mhz = -60.0 + 11.0 * (round % 11);
      for (int c = 0; c < CHAINS; c++) {
        wait_plan_idle(env, c, 4 * SYMBOL_CLOCKS);
        env.wait_until(
            [&] {
              uint32_t status = 0;
              env.model().regs().peek(chain_reg(c, CRB_CH_STATUS), &status);
              return (status & CRB_CH_STATUS_PULSE_DRAIN) == 0;
            },
            SYMBOL_CLOCKS, "the pulse drain");
        const int stage = round / 2 % STAGES;
        axi_write_ok(env, pulse_addr(c, stage, 0), sinc_pulse_taps(0.3 + 0.05 * (round % 7)), uint8_t(stage));
        arm_plan(env, c, {{mhz + 3.0 * c, uint16_t(0x2800 + 0x100 * (round % 8))}, {mhz + 70.0, 0x2000}});
      }
    }
    env.run(uint64_t(env.rng().range(1000, 3000)));
    round++;
  }
  const uint64_t clocks = env.beat_clocks - start;
  for (int c = 0; c < CHAINS; c++)
    env.check(env.dac_beats[c] - beats_before[c] == clocks,
              format("chain %d moved %llu beats in %llu clocks", c,
                     (unsigned long long)(env.dac_beats[c] - beats_before[c]), (unsigned long long)clocks));
  read_cfr_counters(env);
  uint32_t detected = 0;
  for (int c = 0; c < CHAINS; c++) {
    uint32_t count = 0;
    env.model().regs().peek(chain_reg(c, CRB_CH_CNT_PEAK_DET(0)), &count);
    env.check(count > 0, format("no CFR peak detected on chain %d", c));
    detected += count;
  }
  std::printf("%llu clocks, %d rounds of changes, %llu DAC beats compared, %u peaks detected in stage 0\n",
              (unsigned long long)clocks, round, (unsigned long long)env.compared_beats, detected);
  require_signal(env, clocks / 2);
}

TestRegistrar throughput("throughput", 1100000, [](Env &env) { mixed_changes(env, 1000000); });

TestRegistrar smoke_changes("smoke_changes", 200000, [](Env &env) { mixed_changes(env, 40000); });

// two chains with one plan and one constant input give equal outputs; a chain reset of one of them
// keeps its NCO running, so the outputs are equal again once the filters have refilled
TestRegistrar chain_reset_phase("chain_reset_phase", 600000, [](Env &env) {
  env.check(CHAINS >= 2, "needs two chains");
  env.reset();
  start_timing(env);
  for (int c = 0; c < 2; c++) {
    CarrierSource &src = env.source[c][0];
    src.pattern = CarrierSource::Pattern::TONE;
    src.freq = 0.0;
    src.amplitude = 0.5;
    src.phase = 0.4;
    env.apb_write_ok(chain_reg(c, CRB_CH_CAR_FREQ(0)), freq_word(50.0));
    env.apb_write_ok(chain_reg(c, CRB_CH_CAR_PHASE(0)), 0x12345678u);
    env.apb_write_ok(chain_reg(c, CRB_CH_CAR_CTRL(0)), car_ctrl(true, 0x4000));
  }
  for (int c = 0; c < 2; c++) env.apb_write_ok(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);

  auto compare_chains = [&](uint64_t clocks) {
    uint64_t equal = 0;
    for (uint64_t n = 0; n < clocks; n++) {
      env.tick();
      const uint64_t a = env.top().o_dac_tdata[0];
      const uint64_t b = env.top().o_dac_tdata[1];
      env.check(a == b, format("chain outputs differ: %016llx and %016llx", (unsigned long long)a,
                               (unsigned long long)b));
      equal += a != 0;
    }
    env.check(equal > clocks / 2, "the chains carry no signal");
  };

  for (int c = 0; c < 2; c++) wait_plan_idle(env, c, 4 * SYMBOL_CLOCKS);
  env.run(500);
  compare_chains(2000);
  for (int round = 0; round < 3; round++) {
    env.apb_write_ok(CRB_CTRL, CRB_CTRL_CHAIN_RESET(1));
    env.run(uint64_t(env.rng().range(100, 700)));
    env.apb_write_ok(CRB_CTRL, 0);
    env.run(1000);
    compare_chains(3000);
  }
});

// random upconverter traffic: plans, strobes on and off the grid, short chain resets next to a plan
// being taken, and sources that pause
TestRegistrar duc_random("duc_random", 1500000, [](Env &env) {
  env.reset();
  start_timing(env, 1500);
  for (int c = 0; c < CHAINS; c++)
    for (int k = 0; k < CARRIERS; k++) {
      tone(env, c, k, 0.011 * (k + 1) + 0.003 * c, 0.4 + 0.1 * k);
      if (k % 2) env.source[c][k].pattern = CarrierSource::Pattern::RANDOM;
    }

  for (int round = 0; round < 60; round++) {
    const int c = env.rng().range(0, CHAINS - 1);
    wait_plan_idle(env, c, 4 * 1500);
    for (int k = 0; k < CARRIERS; k++) {
      env.apb_write_ok(chain_reg(c, CRB_CH_CAR_FREQ(k)), uint32_t(env.rng().next()) >> 2);
      env.apb_write_ok(chain_reg(c, CRB_CH_CAR_PHASE(k)), uint32_t(env.rng().next()));
      env.apb_write_ok(chain_reg(c, CRB_CH_CAR_CTRL(k)),
                       car_ctrl(env.rng().chance(0.8), uint16_t(env.rng().range(0, 0xffff))));
      env.source[c][k].valid_prob = env.rng().chance(0.7) ? 1.0 : 0.3 + 0.1 * env.rng().range(0, 5);
    }
    env.apb_write_ok(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
    if (env.rng().chance(0.3)) env.timing.extra.insert(off_grid(env, uint64_t(env.rng().range(20, 900)), 1));
    if (env.rng().chance(0.3)) env.timing.extra.insert(env.since_reset() + uint64_t(env.rng().range(20, 900)));

    // a chain reset shortly after the plan is taken, or at a random point
    if (env.rng().chance(0.5)) {
      env.wait_until(
          [&] {
            uint32_t status = 0;
            env.model().regs().peek(chain_reg(c, CRB_CH_STATUS), &status);
            return (status & CRB_CH_STATUS_PLAN_ARMED) == 0;
          },
          4 * 1500, "the plan to be taken");
      env.run(uint64_t(env.rng().range(0, 12)));
    } else {
      env.run(uint64_t(env.rng().range(0, 1500)));
    }
    if (env.rng().chance(0.6)) {
      env.apb_write_ok(CRB_CTRL, CRB_CTRL_CHAIN_RESET(c));
      env.run(uint64_t(env.rng().range(1, 60)));
      env.apb_write_ok(CRB_CTRL, 0);
    }
    env.run(uint64_t(env.rng().range(100, 1500)));
  }
  for (int c = 0; c < CHAINS; c++)
    for (int k = 0; k < CARRIERS; k++) env.apb_read(chain_reg(c, CRB_CH_CNT_UNDERFLOW(k)));
  env.apb_read(CRB_IRQ_STATUS);
  require_signal(env, 20000);
});

// AXI writes back to back around swap and plan edges: every answer is decided by the model at the clock
// the beat reaches its unit
std::shared_ptr<AxiBurst> single_write(Env &env, uint32_t addr) {
  auto w = std::make_shared<AxiBurst>();
  w->write = true;
  w->addr = addr;
  w->beats = 1;
  w->id = uint8_t(env.rng().range(0, 15));
  w->data = random_words(env, 1);
  env.axi_queue(w);
  return w;
}

TestRegistrar swap_race("swap_race", 1000000, [](Env &env) {
  const std::vector<std::pair<double, uint16_t>> plan = {{-30.0, 0x3000}, {25.0, 0x3000}};
  datapath(env, {plan}, 100, 0.7);
  prime_banks(env, plan);
  for (int c = 0; c < CHAINS; c++) env.apb_write_ok(chain_reg(c, CRB_CH_CTRL), 0);

  int refused = 0, accepted = 0;
  for (int round = 0; round < 8; round++) {
    const int c = round % CHAINS;
    write_tables(env, c, 0.05 * round);
    std::vector<std::shared_ptr<AxiBurst>> writes;
    auto request = std::make_shared<ApbOp>();
    request->write = true;
    request->addr = chain_reg(c, CRB_CH_SWAP);
    request->wdata = CRB_CH_SWAP_REQUEST;
    env.apb_queue(request);
    for (int n = 0; n < 40; n++) writes.push_back(single_write(env, lut_addr(c, n % BRANCHES, n)));
    env.wait_until([&] { return env.axi_idle() && request->done; }, 20000, "writes around the swap request");

    // keep writing until the swap is done, then a little longer
    uint32_t status = CRB_CH_STATUS_SWAP_PENDING;
    while (status & CRB_CH_STATUS_SWAP_PENDING) {
      writes.push_back(single_write(env, lut_addr(c, 0, env.rng().range(0, 255))));
      env.wait_until([&] { return env.axi_idle(); }, 2000, "a write during the swap");
      env.model().regs().peek(chain_reg(c, CRB_CH_STATUS), &status);
    }
    for (int n = 0; n < 20; n++) writes.push_back(single_write(env, lut_addr(c, 1 % BRANCHES, n)));
    env.wait_until([&] { return env.axi_idle(); }, 20000, "writes after the swap");
    for (const auto &w : writes) (w->bresp == crb::AXI_SLVERR ? refused : accepted)++;

    // rewrite the shadow so that the next swap brings in known tables
    write_tables(env, c, 0.05 * round);
    for (int b = 0; b < BRANCHES; b++) env.axi_read(lut_addr(c, b, 0), 256);
  }
  env.check(refused > 0 && accepted > 0, format("%d writes refused and %d accepted, expected both", refused, accepted));
  require_signal(env, 10000);
});

TestRegistrar pulse_race("pulse_race", 1000000, [](Env &env) {
  const std::vector<std::pair<double, uint16_t>> plan = {{-30.0, 0x3000}, {25.0, 0x3000}};
  datapath(env, {plan}, 100, 0.7);
  prime_banks(env, plan);

  int refused = 0, accepted = 0;
  for (int round = 0; round < 6; round++) {
    const int c = round % CHAINS;
    std::vector<std::shared_ptr<AxiBurst>> writes;
    env.run(uint64_t(env.rng().range(0, int(SYMBOL_CLOCKS))));
    auto arm = std::make_shared<ApbOp>();
    arm->write = true;
    arm->addr = chain_reg(c, CRB_CH_PLAN_ARM);
    arm->wdata = CRB_CH_PLAN_ARM_ARM;
    env.apb_queue(arm);
    uint32_t status = CRB_CH_STATUS_PLAN_LOCK;
    int after = 0;
    while (after < 30) {
      writes.push_back(single_write(env, pulse_addr(c, env.rng().range(0, STAGES - 1), env.rng().range(0, 127))));
      env.wait_until([&] { return env.axi_idle(); }, 2000, "a pulse write");
      env.model().regs().peek(chain_reg(c, CRB_CH_STATUS), &status);
      if (arm->done && !(status & (CRB_CH_STATUS_PLAN_LOCK | CRB_CH_STATUS_PULSE_DRAIN))) after++;
    }
    for (const auto &w : writes) (w->bresp == crb::AXI_SLVERR ? refused : accepted)++;
    write_pulses(env, c, 0.4);
    for (int s = 0; s < STAGES; s++) env.axi_read(pulse_addr(c, s, 0), 128);
  }
  env.check(refused > 0 && accepted > 0, format("%d writes refused and %d accepted, expected both", refused, accepted));
  require_signal(env, 10000);
});

// one memory write started from 8 clocks before to 23 clocks after the register write that requests a
// swap or arms a plan, so that the write reaches its unit in every clock around the request; the written
// word is read back
TestRegistrar edge_sweep("edge_sweep", 2000000, [](Env &env) {
  const std::vector<std::pair<double, uint16_t>> plan = {{-30.0, 0x3000}, {25.0, 0x3000}};
  datapath(env, {plan}, 100, 0.7);
  prime_banks(env, plan);
  for (int c = 0; c < CHAINS; c++) env.apb_write_ok(chain_reg(c, CRB_CH_CTRL), 0);

  int accepted[2] = {}, refused[2] = {};
  for (int pulse = 0; pulse < 2; pulse++) {
    for (int offset = -8; offset < 24; offset++) {
      const int c = (offset + 8) % CHAINS;
      wait_plan_idle(env, c, 4 * SYMBOL_CLOCKS);
      write_pulses(env, c, 0.4);
      auto request = std::make_shared<ApbOp>();
      request->write = true;
      request->addr = chain_reg(c, pulse ? CRB_CH_PLAN_ARM : CRB_CH_SWAP);
      request->wdata = 1;
      const int word = offset + 8;
      const uint32_t addr = pulse ? pulse_addr(c, word % STAGES, word) : lut_addr(c, word % BRANCHES, word);
      std::shared_ptr<AxiBurst> w;
      if (offset < 0) {
        w = single_write(env, addr);
        env.run(uint64_t(-offset));
        env.apb_queue(request);
      } else {
        env.apb_queue(request);
        env.run(uint64_t(offset));
        w = single_write(env, addr);
      }
      env.wait_until([&] { return request->done && w->done; }, 2000, "the request and the write");
      (w->bresp == crb::AXI_OKAY ? accepted : refused)[pulse]++;
      if (pulse) {
        wait_plan_idle(env, c, 4 * SYMBOL_CLOCKS);
      } else {
        env.wait_until(
            [&] {
              uint32_t status = 0;
              env.model().regs().peek(chain_reg(c, CRB_CH_STATUS), &status);
              return (status & CRB_CH_STATUS_SWAP_PENDING) == 0 && !env.model().regs().control(c).swap_req;
            },
            4 * SYMBOL_CLOCKS, "the swap");
      }
      env.axi_read(addr, 1);
      env.apb_read(chain_reg(c, CRB_CH_STATUS));
    }
  }
  for (int pulse = 0; pulse < 2; pulse++)
    env.check(accepted[pulse] > 0 && refused[pulse] > 0,
              format("%s writes: %d accepted and %d refused, the sweep missed the edge", pulse ? "pulse" : "LUT",
                     accepted[pulse], refused[pulse]));
  require_signal(env, 20000);
});

// chain reset while a plan is in flight or armed and while a swap is pending
TestRegistrar chain_reset_plan("chain_reset_plan", 1500000, [](Env &env) {
  const std::vector<std::pair<double, uint16_t>> plan = {{-30.0, 0x3000}, {25.0, 0x3000}};
  datapath(env, {plan}, 100, 0.7);
  prime_banks(env, plan);
  for (int c = 0; c < CHAINS; c++) env.apb_write_ok(chain_reg(c, CRB_CH_CTRL), 0);

  for (int round = 0; round < 12; round++) {
    const int c = round % CHAINS;
    wait_plan_idle(env, c, 4 * SYMBOL_CLOCKS);
    write_tables(env, c, 0.03 * round);
    write_pulses(env, c, 0.3 + 0.02 * round);
    arm_plan(env, c, {{-50.0 + 9 * round, 0x2800}, {40.0, 0x2000}});
    env.apb_write_ok(chain_reg(c, CRB_CH_SWAP), CRB_CH_SWAP_REQUEST);

    // the reset lands before, at or after the strobe, depending on the round
    env.run(uint64_t(env.rng().range(0, int(SYMBOL_CLOCKS) + 300)));
    env.apb_write_ok(CRB_CTRL, CRB_CTRL_CHAIN_RESET(c));
    env.apb_read(chain_reg(c, CRB_CH_STATUS));
    env.run(uint64_t(env.rng().range(10, 400)));

    // release it and access the chain in the first clock after the reset ends
    auto release = std::make_shared<ApbOp>();
    release->write = true;
    release->addr = CRB_CTRL;
    release->wdata = 0;
    env.apb_queue(release);
    env.wait_until([&] { return !env.model().regs().control(c).flush; }, 200, "the chain reset to end");
    auto status = std::make_shared<ApbOp>();
    status->addr = chain_reg(c, CRB_CH_STATUS);
    env.apb_queue(status);
    auto read = std::make_shared<AxiBurst>();
    read->addr = pulse_addr(c, 0, 0);
    read->beats = 8;
    env.axi_queue(read);
    env.wait_until([&] { return env.apb_idle() && env.axi_idle(); }, 2000, "accesses after the chain reset");
    env.apb_read(chain_reg(c, CRB_CH_IRQ_STATUS));
  }
  for (int c = 0; c < CHAINS; c++) {
    wait_plan_idle(env, c, 4 * SYMBOL_CLOCKS);
    env.apb_read(chain_reg(c, CRB_CH_STATUS));
  }
  env.run(3000);
  require_signal(env, 10000);
});

// pulse read-back while the generators are busy: every read burst finishes within a fixed bound
TestRegistrar pulse_readback_busy("pulse_readback_busy", 1000000, [](Env &env) {
  const std::vector<std::pair<double, uint16_t>> plan = {{-30.0, 0x3800}, {25.0, 0x3800}};
  datapath(env, {plan}, 100, 0.7);
  prime_banks(env, plan);
  cfr_on(env, 0x1800);
  for (int c = 0; c < CHAINS; c++) arm_plan(env, c, plan);
  for (int c = 0; c < CHAINS; c++) wait_plan_idle(env, c, 4 * SYMBOL_CLOCKS);
  uint64_t worst = 0;
  for (int n = 0; n < 60; n++) {
    const uint64_t start = env.cycle();
    env.axi_read(pulse_addr(n % CHAINS, n % STAGES, 0), 128);
    worst = std::max(worst, env.cycle() - start);
  }
  env.check(worst < 128 + 64, format("a 128-beat pulse read took %llu clocks", (unsigned long long)worst));
  read_cfr_counters(env);
  require_signal(env, 5000);
});

// everything at once: random register traffic, memory bursts, plans, swaps, chain resets, strobes off
// the grid, pausing sources and stalling sinks, all compared with the model
TestRegistrar soak_random("soak_random", 600000, [](Env &env) {
  const std::vector<std::pair<double, uint16_t>> plan = {{-30.0, 0x3000}, {25.0, 0x3000}};
  datapath(env, {plan}, 100, 0.6);
  prime_banks(env, plan);
  env.apb_gap_max = 4;
  env.axi_valid_prob = 0.8;

  const std::vector<uint32_t> config = {CRB_CH_CTRL,     CRB_CH_IRQ_ENABLE, CRB_CH_CAR_CTRL(0), CRB_CH_CAR_FREQ(0),
                                        CRB_CH_CAR_PHASE(0), CRB_CH_CFR_THRESH(0), CRB_CH_CFR_CTRL(0),
                                        CRB_CH_CFR_THRESH(STAGES - 1), CRB_CH_CFR_CTRL(STAGES - 1),
                                        CRB_CH_DPD_TAP(0), CRB_CH_OC_DELAY, CRB_CH_OC_GAIN, CRB_CH_OC_IQ_I,
                                        CRB_CH_OC_IQ_Q, CRB_CH_OC_DC, CRB_CH_OC_RAMP};
  const auto regs = env.model().regs().register_list();
  const uint64_t end = env.cycle() + 150000;
  while (env.cycle() < end) {
    const int c = env.rng().range(0, CHAINS - 1);
    const int action = env.rng().range(0, 99);
    if (action < 30) {
      auto op = std::make_shared<ApbOp>();
      op->write = true;
      op->addr = chain_reg(c, config[size_t(env.rng().range(0, int(config.size()) - 1))]);
      op->wdata = uint32_t(env.rng().next());
      if (op->addr == chain_reg(c, CRB_CH_OC_GAIN)) op->wdata = uint32_t(env.rng().range(0x1000, 0x7000));
      op->strb = uint8_t(env.rng().chance(0.8) ? 0xf : env.rng().range(1, 15));
      env.apb_queue(op);
    } else if (action < 45) {
      auto op = std::make_shared<ApbOp>();
      op->addr = regs[size_t(env.rng().range(0, int(regs.size()) - 1))].addr;
      env.apb_queue(op);
    } else if (action < 65) {
      auto b = std::make_shared<AxiBurst>();
      b->write = env.rng().chance(0.5);
      b->id = uint8_t(env.rng().range(0, 15));
      b->burst = env.rng().range(0, 2);
      b->beats = b->burst == 2 ? 1 << env.rng().range(1, 4) : env.rng().range(1, 64);
      const bool lut = env.rng().chance(0.5);
      b->addr = lut ? lut_addr(c, env.rng().range(0, BRANCHES - 1), env.rng().range(0, 255 - b->beats))
                    : pulse_addr(c, env.rng().range(0, STAGES - 1), env.rng().range(0, 127 - b->beats));
      if (b->burst == 2) b->addr &= ~uint32_t(4 * b->beats - 1);
      if (b->write) b->data = random_words(env, b->beats);
      env.axi_queue(b);
    } else if (action < 72) {
      auto op = std::make_shared<ApbOp>();
      op->write = true;
      op->addr = chain_reg(c, env.rng().chance(0.5) ? CRB_CH_PLAN_ARM : CRB_CH_SWAP);
      op->wdata = 1;
      env.apb_queue(op);
    } else if (action < 75) {
      env.wait_until([&] { return env.apb_idle(); }, 20000, "APB queue");
      env.apb_write_ok(CRB_CTRL, CRB_CTRL_CHAIN_RESET(c));
      env.run(uint64_t(env.rng().range(1, 200)));
      env.apb_write_ok(CRB_CTRL, 0);
    } else if (action < 77) {
      env.timing.extra.insert(off_grid(env, uint64_t(env.rng().range(5, 500)), env.rng().range(1, 2)));
    } else if (action < 82) {
      const int k = env.rng().range(0, CARRIERS - 1);
      env.source[c][k].valid_prob = env.rng().chance(0.5) ? 1.0 : 0.2 + 0.2 * env.rng().range(0, 3);
      env.sink[c].mode = env.rng().chance(0.7) ? DacSink::Ready::ALWAYS : DacSink::Ready::DROPS;
      env.sink[c].drop_prob = 0.02;
    }
    env.run(uint64_t(env.rng().range(0, 150)));
    if (env.rng().chance(0.05))
      env.wait_until([&] { return env.apb_idle() && env.axi_idle(); }, 50000, "the managers to drain");
  }
  env.wait_until([&] { return env.apb_idle() && env.axi_idle(); }, 50000, "the managers to drain");
  require_signal(env, 50000);
});

// upconverter spectrum capture for the spectral check script
TestRegistrar duc_spectrum("duc_spectrum", 200000, [](Env &env) {
  const std::string path = plusarg("capture");
  env.check(!path.empty(), "no +capture=PATH given");
  env.reset();
  start_timing(env);
  CarrierSource &src = env.source[0][0];
  src.pattern = CarrierSource::Pattern::TONE;
  src.freq = 10.1 / 122.88;
  src.amplitude = 0.7;
  src.full_scale = 32768.0;
  src.phase = 0.0;
  env.apb_write_ok(chain_reg(0, CRB_CH_CAR_FREQ(0)), uint32_t(std::llround(60e6 / 737.28e6 * 4294967296.0)));
  env.apb_write_ok(chain_reg(0, CRB_CH_CAR_PHASE(0)), 0x01234567u);
  env.apb_write_ok(chain_reg(0, CRB_CH_CAR_CTRL(0)), car_ctrl(true, 0x4000));
  env.apb_write_ok(chain_reg(0, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
  env.wait_until([&] { return env.top().o_dac_tdata[0] != 0; }, 20000, "the first DAC beat with samples");
  env.run(1024);

  FILE *file = std::fopen(path.c_str(), "w");
  env.check(file != nullptr, "cannot open " + path);
  for (int n = 0; n < 33000; n++) {
    std::fprintf(file, "%016llx\n", (unsigned long long)env.top().o_dac_tdata[0]);
    env.tick();
  }
  std::fclose(file);
  require_signal(env, 30000);
});

}  // namespace

}  // namespace tb
