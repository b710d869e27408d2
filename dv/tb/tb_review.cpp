#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <map>
#include <memory>
#include <vector>

#include "crb_dfe_regs.h"
#include "tb_env.h"

namespace tb {

namespace {

constexpr uint64_t STROBE_PERIOD = 600;
constexpr uint64_t DL_PERIOD = 3000;
constexpr int LEVEL_OPEN = 1024;
constexpr int UNITY = 32768;

uint32_t pack(int i, int q) { return (uint32_t(uint16_t(q)) << 16) | uint16_t(i); }
int part_i(uint32_t word) { return int16_t(uint16_t(word)); }
int part_q(uint32_t word) { return int16_t(uint16_t(word >> 16)); }
uint32_t lane_word(uint64_t beat, int lane) { return uint32_t(beat >> (32 * lane)); }

int64_t floor_shift(int64_t value, int shift) {
  const int64_t divisor = int64_t(1) << shift;
  int64_t quotient = value / divisor;
  if (value % divisor != 0 && value < 0) quotient--;
  return quotient;
}

// raised-cosine gate gain of the output conditioner chapter, from its formula
int ramp_point(int i) { return int(std::floor(32768.0 * (1.0 - std::cos(M_PI * i / 128.0)) / 2.0 + 0.5)); }

int gate_gain(int v) {
  if (v >= 2 * LEVEL_OPEN) return UNITY;
  const int i = v >> 4;
  const int f = v & 15;
  return ramp_point(i) + (((ramp_point(i + 1) - ramp_point(i)) * f + 8) >> 4);
}

uint32_t gated(uint32_t word, int gain) {
  const int64_t i = floor_shift(int64_t(part_i(word)) * gain + (1 << 14), 15);
  const int64_t q = floor_shift(int64_t(part_q(word)) * gain + (1 << 14), 15);
  return pack(int(i), int(q));
}

uint32_t lut_addr(int c, int b, int entry) { return CRB_MEM_LUT_BRANCH(c, b) + 4u * uint32_t(entry); }

std::vector<uint32_t> table_words(uint32_t tag) {
  std::vector<uint32_t> words(256);
  for (int entry = 0; entry < 256; entry++) words[size_t(entry)] = tag | (uint32_t(entry) * 0x00010001u);
  return words;
}

void swap_and_wait(Env &env, int c) {
  const bool bank = env.model().chain(c).status().lut_bank;
  env.apb_write_ok(chain_reg(c, CRB_CH_SWAP), CRB_CH_SWAP_REQUEST);
  env.wait_until([&] { return env.model().chain(c).status().lut_bank != bank; }, 4 * STROBE_PERIOD,
                 format("LUT swap of chain %d", c));
}

uint16_t prot_reg(uint32_t offset) { return uint16_t(CRB_EXT_PROTECT_BASE + offset); }

std::shared_ptr<ApbOp> apb_op(Env &env, bool write, uint16_t addr, uint32_t data = 0) {
  auto op = std::make_shared<ApbOp>();
  op->write = write;
  op->addr = addr;
  op->wdata = data;
  env.apb_queue(op);
  env.wait_until([&] { return op->done; }, 1000, format("APB access %04x", addr));
  env.check(!op->slverr, format("APB access %04x refused", addr));
  return op;
}

uint64_t dac_beat(const std::map<uint64_t, uint64_t> &log, uint64_t clock, Env &env) {
  auto found = log.find(clock);
  env.check(found != log.end(), format("no DAC beat recorded for clock %llu", (unsigned long long)clock));
  return found->second;
}

}  // namespace

// downlink edges at the DAC: the marker latency comes from the interface latency table and the ramp gains
// from the raised-cosine formula, so neither depends on the model
TestRegistrar dl_edge_latency("dl_edge_latency", 60000, [](Env &env) {
  const uint64_t marker_latency = MARKER_LATENCY;
  env.reset();
  env.timing.strobe_on = true;
  env.timing.first = env.since_reset() + 30;
  env.timing.period = STROBE_PERIOD;

  // one constant carrier per chain at frequency 0, CFR stages and predistorter bypassed as after reset
  const int input_i[2] = {20000, -23000};
  const int input_q[2] = {-12001, 9001};
  for (int c = 0; c < CHAINS; c++) {
    CarrierSource &src = env.source[c][0];
    src.pattern = CarrierSource::Pattern::FILE;
    src.file = std::make_shared<const std::vector<uint32_t>>(1, pack(input_i[c % 2], input_q[c % 2]));
    src.valid_prob = 1.0;
    for (int k = 0; k < CARRIERS; k++) {
      env.apb_write_ok(chain_reg(c, CRB_CH_CAR_FREQ(k)), 0);
      env.apb_write_ok(chain_reg(c, CRB_CH_CAR_PHASE(k)), 0);
      env.apb_write_ok(chain_reg(c, CRB_CH_CAR_CTRL(k)),
                       k == 0 ? (CRB_CAR_GAIN_UNITY << CRB_CAR_CTRL_GAIN_SHIFT) | CRB_CAR_CTRL_ENABLE : 0u);
    }
    env.apb_write_ok(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
  }

  // downlink edges on the slot grid, so that the edge clock u is the input of slot clock u + 2
  env.timing.dl_always = false;
  env.timing.dl_period = DL_PERIOD;
  env.timing.dl_high = DL_PERIOD / 2;
  env.timing.dl_offset = (3 - env.timing.first % 3) % 3;
  env.run(2000);

  std::map<uint64_t, uint64_t> log[TB_CHAINS];
  env.monitors.push_back([&] {
    for (int c = 0; c < CHAINS; c++) log[c][env.since_reset()] = env.top().o_dac_tdata[c];
  });

  // ramp codes 0 to 10, each for one fall and the rise after it; the code is written once the last ramp
  // has passed the gate and well before the next edge reaches it
  const std::map<uint64_t, int> edge_code = ramp_code_edges(env, {0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10}, DL_PERIOD);
  const uint64_t last_edge = edge_code.rbegin()->first;
  env.wait_until([&] { return env.since_reset() > last_edge + marker_latency + 600; }, 2 * DL_PERIOD,
                 "the last ramp at the DAC");

  // every beat around each edge against the gate rule, from the level before the edge
  int edges = 0;
  for (int c = 0; c < CHAINS; c++) {
    const uint64_t first_fall = edge_code.begin()->first;
    const uint64_t steady = dac_beat(log[c], first_fall + marker_latency - 20, env);
    const uint32_t constant = lane_word(steady, 0);
    env.check(constant != 0 && lane_word(steady, 1) == constant,
              format("chain %d: DAC beat %016llx before the first edge is not a constant pair", c,
                     (unsigned long long)steady));
    for (const auto &edge : edge_code) {
      const uint64_t u = edge.first;
      const int code = edge.second;
      const bool rising = env.timing.dl(u);
      const int step = 1 << (10 - code);
      const int beats = (1 << code) / 2 + 3;
      int gate_level = rising ? 0 : LEVEL_OPEN;
      for (uint64_t t = u + marker_latency - 2; t < u + marker_latency + uint64_t(beats); t++) {
        const bool open = (t >= u + marker_latency) == rising;
        const uint64_t seen = dac_beat(log[c], t, env);
        for (int lane = 0; lane < 2; lane++) {
          const int next = open ? std::min(gate_level + step, LEVEL_OPEN) : std::max(gate_level - step, 0);
          const uint32_t want = gated(constant, gate_gain(gate_level + next));
          gate_level = next;
          env.check(lane_word(seen, lane) == want,
                    format("chain %d, %s edge in clock %llu, ramp code %d: DAC beat of clock u + %lld sample %d "
                           "is %08x, expected %08x",
                           c, rising ? "rising" : "falling", (unsigned long long)u, code,
                           (long long)(t - u), lane, lane_word(seen, lane), want));
        }
      }
      edges++;
    }
  }
  std::printf("%d downlink edges checked at u + %llu\n", edges, (unsigned long long)marker_latency);
  env.check(edges == 22 * CHAINS, format("%d edges checked, expected %d", edges, 22 * CHAINS));
});

// a 256-beat read of the LUT shadow bank whose beats reach the predistorter in every clock around a swap;
// the beat that arrives in the clock before o_swap_done and every later one are served from the bank that
// was active, the earlier ones from the shadow bank that the swap brings in
TestRegistrar lut_read_at_swap("lut_read_at_swap", 60000, [](Env &env) {
  constexpr int beats = 256;
  env.reset();
  env.timing.strobe_on = true;
  env.timing.first = env.since_reset() + 30;
  env.timing.period = STROBE_PERIOD;

  const std::vector<uint32_t> old_table = table_words(0x40000000u);
  const std::vector<uint32_t> new_table = table_words(0x20000000u);
  for (int b = 0; b < BRANCHES; b++)
    env.check(env.axi_write(lut_addr(0, b, 0), old_table)->bresp == crb::AXI_OKAY, "LUT write refused");
  swap_and_wait(env, 0);
  for (int b = 0; b < BRANCHES; b++)
    env.check(env.axi_write(lut_addr(0, b, 0), new_table)->bresp == crb::AXI_OKAY, "LUT write refused");

  uint64_t done_clock = 0;
  int done_count = 0;
  env.monitors.push_back([&] {
    if (env.model().chain(0).status().swap_done) {
      done_clock = env.cycle();
      done_count++;
    }
  });

  for (int round = 0; round < 4; round++) {
    // the request goes in just after a marker has passed the decision stage, so the next strobe takes it,
    // with o_swap_done STROBE_TO_DPD + 9 clocks after that strobe
    const uint64_t marker_to_done = STROBE_TO_DPD + 9;
    uint64_t strobe = env.timing.first;
    while (strobe + marker_to_done + 10 < env.since_reset()) strobe += STROBE_PERIOD;
    env.wait_until([&] { return env.since_reset() >= strobe + marker_to_done + 10; }, 2 * STROBE_PERIOD,
                   "a marker past the decision stage");
    const uint64_t done_expected = strobe + STROBE_PERIOD + marker_to_done;
    env.apb_write_ok(chain_reg(0, CRB_CH_SWAP), CRB_CH_SWAP_REQUEST);

    // the read starts so that the swap falls near beat 100 + 40 x round
    const uint64_t issue = done_expected - 100 - 40 * uint64_t(round);
    env.wait_until([&] { return env.since_reset() >= issue; }, 2 * STROBE_PERIOD, "the clock to issue the read");
    auto read = std::make_shared<AxiBurst>();
    read->addr = lut_addr(0, round % BRANCHES, 0);
    read->beats = beats;
    read->id = uint8_t(round);
    const int before = done_count;
    env.axi_queue(read);
    env.axi_wait(read);
    env.check(done_count == before + 1, format("round %d: %d swaps done during the read", round, done_count - before));

    // beat k reaches the predistorter in clock H + 2 + k, H being the clock of the AR handshake
    const uint64_t first_beat = read->ar_clock + 2;
    env.check(done_clock > first_beat + 1 && done_clock < first_beat + beats,
              format("round %d: o_swap_done in clock %llu, outside the read from clock %llu", round,
                     (unsigned long long)done_clock, (unsigned long long)first_beat));
    const std::vector<uint32_t> &before_swap = round % 2 == 0 ? new_table : old_table;
    const std::vector<uint32_t> &after_swap = round % 2 == 0 ? old_table : new_table;
    for (int k = 0; k < beats; k++) {
      const bool late = first_beat + uint64_t(k) + 1 >= done_clock;
      const uint32_t want = (late ? after_swap : before_swap)[size_t(k)];
      env.check(read->resp[size_t(k)] == crb::AXI_OKAY, format("round %d: beat %d refused", round, k));
      env.check(read->rdata[size_t(k)] == want,
                format("round %d: beat %d reached the predistorter in clock done %+lld and read %08x, expected %08x",
                       round, k, (long long)(first_beat + uint64_t(k)) - (long long)done_clock,
                       read->rdata[size_t(k)], want));
    }
  }
  std::printf("4 reads across a swap checked\n");
});

// with a unity table on branch 0 the actuator output is its input two samples later, so the delayed input
// power of every protection window must equal its output power exactly; in bypass the output leads by two
// samples and the two sums part on a beating two-carrier signal, which shows that the check sees one clock
TestRegistrar prot_identity_windows("prot_identity_windows", 60000, [](Env &env) {
  constexpr int window_log2 = 8;
  constexpr uint64_t window_clocks = uint64_t(1) << (window_log2 - 1);
  env.reset();
  env.timing.strobe_on = true;
  env.timing.first = env.since_reset() + 30;
  env.timing.period = STROBE_PERIOD;

  const double tone[2] = {0.011, -0.029};
  const uint32_t nco[2] = {0x02000000u, 0xfb000000u};
  for (int c = 0; c < CHAINS; c++) {
    for (int k = 0; k < CARRIERS; k++) {
      CarrierSource &src = env.source[c][k];
      src.pattern = CarrierSource::Pattern::TONE;
      src.freq = tone[k % 2] + 0.003 * c;
      src.amplitude = 0.35;
      src.phase = 0.4 * k + 0.9 * c;
      const bool enable = k < 2;
      env.apb_write_ok(chain_reg(c, CRB_CH_CAR_FREQ(k)), nco[k % 2] + 0x00100000u * uint32_t(c));
      env.apb_write_ok(chain_reg(c, CRB_CH_CAR_PHASE(k)), 0);
      env.apb_write_ok(chain_reg(c, CRB_CH_CAR_CTRL(k)),
                       enable ? (CRB_CAR_GAIN_UNITY << CRB_CAR_CTRL_GAIN_SHIFT) | CRB_CAR_CTRL_ENABLE : 0u);
    }
    env.apb_write_ok(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
  }

  // unity on branch 0 and zero elsewhere in both banks, branch delays zero
  const std::vector<uint32_t> unity(256, 0x00004000u);
  const std::vector<uint32_t> zero(256, 0u);
  for (int c = 0; c < CHAINS; c++) {
    for (int round = 0; round < 2; round++) {
      for (int b = 0; b < BRANCHES; b++)
        env.check(env.axi_write(lut_addr(c, b, 0), b == 0 ? unity : zero)->bresp == crb::AXI_OKAY,
                  "LUT write refused");
      swap_and_wait(env, c);
    }
  }

  auto windows = [&](int c, bool bypass, int count) {
    env.apb_write_ok(chain_reg(c, CRB_CH_CTRL), bypass ? CRB_CH_CTRL_DPD_BYPASS : 0u);
    env.run(200);
    auto ctrl = apb_op(env, true, prot_reg(CRB_PROT_CH_CTRL(c)), uint32_t(window_log2) << CRB_PROT_CTRL_WINDOW_SHIFT);
    int differ = 0;
    for (int m = 2; m < 2 + count; m++) {
      // the means of the window ending in t_e are loaded at t_e + 5 and held for one window
      const uint64_t t_e = ctrl->apply_clock + uint64_t(m) * window_clocks;
      env.wait_until([&] { return env.cycle() >= t_e + 6; }, 4 * window_clocks, "a protection decision");
      auto out = apb_op(env, false, prot_reg(CRB_PROT_CH_OUT_POWER(c)));
      auto in = apb_op(env, false, prot_reg(CRB_PROT_CH_IN_POWER(c)));
      env.check(out->apply_clock >= t_e + 6 && in->apply_clock < t_e + window_clocks + 6,
                format("chain %d: means read outside one decided window", c));
      env.check(out->rdata > 1000000u, format("chain %d: window %d carries no signal (%u)", c, m, out->rdata));
      if (!bypass)
        env.check(out->rdata == in->rdata,
                  format("chain %d, window %d with a unity table: OUT_POWER %u, IN_POWER %u", c, m, out->rdata,
                         in->rdata));
      differ += out->rdata != in->rdata;
    }
    return differ;
  };

  for (int c = 0; c < CHAINS; c++) {
    windows(c, false, 24);
    const int differ = windows(c, true, 24);
    env.check(differ > 0, format("chain %d: bypassed windows never differ, so the check cannot see a clock", c));
    std::printf("chain %d: %d of 24 bypassed windows differ\n", c, differ);
  }
});

}  // namespace tb
