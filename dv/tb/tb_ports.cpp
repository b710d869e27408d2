#include <algorithm>
#include <cstdio>
#include <map>
#include <memory>
#include <set>

#include "crb_dfe_regs.h"
#include "tb_env.h"

namespace tb {

namespace {

constexpr int OKAY = crb::AXI_OKAY;
constexpr int SLVERR = crb::AXI_SLVERR;
constexpr int DECERR = crb::AXI_DECERR;
constexpr int FIXED = 0, INCR = 1, WRAP = 2;

uint32_t lut_addr(int c, int b, int entry) { return CRB_MEM_LUT_BRANCH(c, b) + 4u * uint32_t(entry); }
uint32_t pulse_addr(int c, int s, int tap) { return CRB_MEM_PULSE_STAGE(c, s) + 4u * uint32_t(tap); }

std::vector<uint32_t> random_words(Env &env, int count) {
  std::vector<uint32_t> words(static_cast<size_t>(count));
  for (auto &w : words) w = uint32_t(env.rng().next());
  return words;
}

uint32_t lane_mask(int strb) {
  uint32_t mask = 0;
  for (int lane = 0; lane < 4; lane++)
    if (strb & (1 << lane)) mask |= 0xffu << (8 * lane);
  return mask;
}

// memory map and burst rules, apart from the model

int map_resp(uint32_t addr) {
  if (addr < CRB_MEM_PULSE_BASE) {
    const int c = int(addr >> 14), b = int((addr >> 10) & 15u);
    return c < CHAINS && b < BRANCHES ? OKAY : DECERR;
  }
  if (addr < CRB_MEM_PULSE_BASE + 0x2000u) {
    const int c = int((addr - CRB_MEM_PULSE_BASE) >> 11), s = int((addr >> 9) & 3u);
    return c < CHAINS && s < STAGES ? OKAY : DECERR;
  }
  if (addr >= CRB_MEM_TX_CAPTURE_BASE && addr < CRB_MEM_OBS_CAPTURE_BASE + 0x10000u) return OKAY;
  return DECERR;
}

bool is_capture(uint32_t addr) { return addr >= CRB_MEM_TX_CAPTURE_BASE && addr < CRB_MEM_OBS_CAPTURE_BASE + 0x10000u; }

bool burst_refused(const AxiBurst &b) {
  const bool wrap_length = b.beats == 2 || b.beats == 4 || b.beats == 8 || b.beats == 16;
  return b.size != 2 || b.burst == 3 || (b.addr & 3u) || (b.burst == WRAP && !wrap_length);
}

uint32_t address_of(const AxiBurst &b, int beat) {
  if (b.burst == FIXED) return b.addr;
  if (b.burst == WRAP) {
    const uint32_t span = 4u * uint32_t(b.beats);
    const uint32_t base = b.addr & ~(span - 1u);
    return base + (b.addr - base + 4u * uint32_t(beat)) % span;
  }
  return (b.addr & ~3u) + 4u * uint32_t(beat);
}

// words written by the test and the answer of each beat
struct Memory {
  explicit Memory(Env &env) : env(env) {}

  Env &env;
  std::map<uint32_t, uint32_t> words;
  std::function<bool(uint32_t, bool)> refused = [](uint32_t, bool) { return false; };
  uint64_t data_checks = 0;
  uint64_t beats_checked = 0;

  int expect(const AxiBurst &b, int beat) const {
    if (burst_refused(b)) return SLVERR;
    const uint32_t addr = address_of(b, beat);
    if (map_resp(addr) == DECERR) return DECERR;
    if (b.write && b.strb[size_t(beat)] != 0xf) return SLVERR;
    if (b.write && is_capture(addr)) return SLVERR;
    return refused(addr, b.write) ? SLVERR : OKAY;
  }

  std::shared_ptr<AxiBurst> make(bool write, uint32_t addr, int beats, int burst_type = INCR, uint8_t id = 0) {
    auto b = std::make_shared<AxiBurst>();
    b->write = write;
    b->addr = addr;
    b->beats = beats;
    b->burst = burst_type;
    b->id = id;
    if (write) {
      b->data = random_words(env, beats);
      b->strb.assign(size_t(beats), 0xf);
    }
    return b;
  }

  void settle(const AxiBurst &b) {
    env.check(b.done && !b.aborted, format("AXI burst at %05x did not finish", b.addr));
    if (b.write) {
      int worst = OKAY;
      for (int beat = 0; beat < b.beats; beat++) {
        const int resp = expect(b, beat);
        if (resp == DECERR || (resp == SLVERR && worst == OKAY)) worst = resp;
        if (resp == OKAY) words[address_of(b, beat)] = b.data[size_t(beat)];
      }
      env.check(b.bresp == worst, format("AXI write %05x burst %d beats %d: bresp %d, the map gives %d", b.addr,
                                         b.burst, b.beats, b.bresp, worst));
      return;
    }
    for (int beat = 0; beat < b.beats; beat++) {
      const uint32_t addr = address_of(b, beat);
      const int resp = expect(b, beat);
      env.check(b.resp[size_t(beat)] == resp, format("AXI read %05x burst %d beat %d at %05x: rresp %d, the map gives %d",
                                                     b.addr, b.burst, beat, addr, b.resp[size_t(beat)], resp));
      beats_checked++;
      const auto known = words.find(addr);
      if (resp == OKAY && known != words.end()) {
        env.check(b.rdata[size_t(beat)] == known->second,
                  format("AXI read %05x burst %d beat %d at %05x: data %08x, written %08x", b.addr, b.burst, beat, addr,
                         b.rdata[size_t(beat)], known->second));
        data_checks++;
      }
    }
  }

  std::shared_ptr<AxiBurst> run(const std::shared_ptr<AxiBurst> &b) {
    env.axi_queue(b);
    env.axi_wait(b);
    settle(*b);
    return b;
  }

  void fill() {
    for (int c = 0; c < CHAINS; c++) {
      for (int b = 0; b < BRANCHES; b++) run(make(true, lut_addr(c, b, 0), 256));
      for (int s = 0; s < STAGES; s++) run(make(true, pulse_addr(c, s, 0), 128));
    }
  }
};

// memory port grants and handshake timing, checked at the pins in every clock
class PortWatch {
public:
  struct Grant {
    bool write;
    uint64_t rise;
    uint64_t handshake;
    int beats;
    bool after_response;  // a read taken in the clock after a write response while a write waited
  };

  explicit PortWatch(Env &env) : env_(env) {}

  static std::shared_ptr<PortWatch> attach(Env &env) {
    auto watch = std::make_shared<PortWatch>(env);
    env.monitors.push_back([watch] { watch->step(); });
    return watch;
  }

  std::vector<Grant> grants;
  std::vector<uint64_t> w_clocks;
  int rule_one = 0;
  int same_clock = 0;
  std::set<int> bids, rids;
  uint64_t r_beats = 0;
  uint64_t longest_r_stall = 0, longest_b_stall = 0;
  std::set<int> stall_beats;  // read beat index at which rready first dropped with data waiting
  bool comb_check = false;
  uint64_t comb_checks = 0;
  uint64_t reset_clocks = 0;

private:
  void step() {
    auto &top = env_.top();
    const uint64_t t = env_.cycle();
    if (!top.i_rst_n) {
      busy_ = false;
      grant_ = 0;
      end_ = t;
      response_valid_ = false;
      aw_prev_ = ar_prev_ = aw_hs_prev_ = ar_hs_prev_ = false;
      r_stall_ = b_stall_ = 0;
      reset_clocks++;
      return;
    }
    if (comb_check) check_comb();

    const bool awvalid = top.i_awvalid, arvalid = top.i_arvalid;
    if (awvalid && (!aw_prev_ || aw_hs_prev_)) aw_rise_ = t;
    if (arvalid && (!ar_prev_ || ar_hs_prev_)) ar_rise_ = t;
    const bool aw_hs = awvalid && top.o_awready;
    const bool ar_hs = arvalid && top.o_arready;
    if (bool(top.o_awready) != (grant_ == 1) || bool(top.o_arready) != (grant_ == 2))
      env_.fail(format("AXI awready %d arready %d, the ordering rules grant %s", top.o_awready, top.o_arready,
                       grant_ == 1 ? "the write" : grant_ == 2 ? "the read" : "nothing"));
    grant_ = 0;

    // write data and response
    const bool w_hs = top.i_wvalid && top.o_wready;
    const bool writing = busy_ && write_;
    const bool data_phase = writing && t > start_ && w_left_ > 0;
    if (data_phase && top.i_wvalid && !top.o_wready) env_.fail("AXI write beat not taken in the data phase");
    if (!data_phase && w_hs) env_.fail("AXI write beat taken outside the data phase of a write burst");
    if (w_hs) {
      w_clocks.push_back(t);
      if (--w_left_ == 0) last_w_ = t;
    }
    const bool b_due = writing && w_left_ == 0 && t >= last_w_ + 7;
    if (bool(top.o_bvalid) != b_due)
      env_.fail(format("AXI bvalid %d, expected %d (last write beat in clock %llu)", top.o_bvalid, b_due,
                       (unsigned long long)last_w_));
    b_stall_ = top.o_bvalid && !top.i_bready ? b_stall_ + 1 : 0;
    longest_b_stall = std::max(longest_b_stall, b_stall_);
    if (top.o_bvalid && top.i_bready) {
      bids.insert(top.o_bid);
      busy_ = false;
      end_ = t;
      response_ = t;
      response_valid_ = true;
    }

    // read data
    const bool rvalid = top.o_rvalid;
    if (busy_ && !write_) {
      if (t < start_ + 8 && rvalid) env_.fail("AXI read beat earlier than eight clocks after the address");
      if (t == start_ + 8 && !rvalid) env_.fail("AXI first read beat not valid eight clocks after the address");
      if (t > start_ + 8 && !r_stalled_ && r_left_ > 0 && !rvalid)
        env_.fail("AXI read beats not one per clock while rready stayed high");
      if (rvalid && !top.i_rready) {
        if (r_stall_ == 0) stall_beats.insert(beats_ - r_left_);
        r_stalled_ = true;
      }
      if (rvalid && top.i_rready) {
        rids.insert(top.o_rid);
        r_beats++;
        if (--r_left_ == 0) {
          busy_ = false;
          end_ = t;
        }
      }
    } else if (rvalid) {
      env_.fail("AXI rvalid with no read burst in service");
    }
    r_stall_ = rvalid && !top.i_rready ? r_stall_ + 1 : 0;
    longest_r_stall = std::max(longest_r_stall, r_stall_);
    if (!rvalid && (top.o_rdata || top.o_rresp || top.o_rlast))
      env_.fail(format("AXI R fields %08x resp %d last %d while rvalid is low", uint32_t(top.o_rdata), top.o_rresp,
                       top.o_rlast));

    // address handshakes
    if (aw_hs || ar_hs) {
      busy_ = true;
      write_ = aw_hs;
      start_ = t;
      beats_ = (aw_hs ? top.i_awlen : top.i_arlen) + 1;
      w_left_ = beats_;
      r_left_ = beats_;
      r_stalled_ = false;
      grants.push_back({aw_hs, aw_hs ? aw_rise_ : ar_rise_, t, beats_, after_response_});
      after_response_ = false;
    }

    // grant for the next clock
    const bool free = !busy_ && t > end_;
    const bool aw_waiting = awvalid && !aw_hs, ar_waiting = arvalid && !ar_hs;
    if (free && (aw_waiting || ar_waiting)) {
      if (ar_waiting && response_valid_ && t == response_ + 1) {
        grant_ = 2;
        if (aw_waiting && aw_rise_ <= ar_rise_) {
          rule_one++;
          after_response_ = true;
        }
      } else if (aw_waiting && ar_waiting) {
        grant_ = aw_rise_ <= ar_rise_ ? 1 : 2;
        if (aw_rise_ == ar_rise_) same_clock++;
      } else {
        grant_ = aw_waiting ? 1 : 2;
      }
    }
    aw_prev_ = awvalid;
    ar_prev_ = arvalid;
    aw_hs_prev_ = aw_hs;
    ar_hs_prev_ = ar_hs;
  }

  // every ready and valid output and the APB answer stay put when the inputs of the same clock change
  void check_comb() {
    auto &top = env_.top();
    auto outputs = [&] {
      std::vector<uint64_t> out = {top.o_awready, top.o_wready,  top.o_arready,  top.o_bvalid, top.o_rvalid,
                                   top.o_pready,  top.o_pslverr, top.o_prdata,   top.o_irq,    top.o_obs_tready};
      for (int c = 0; c < CHAINS; c++) {
        out.push_back(top.o_dac_tvalid[c]);
        for (int k = 0; k < CARRIERS; k++) out.push_back(top.o_car_tready[c][k]);
      }
      return out;
    };
    const auto before = outputs();
    const auto rst_n = top.i_rst_n, awvalid = top.i_awvalid, wvalid = top.i_wvalid, arvalid = top.i_arvalid;
    const auto bready = top.i_bready, rready = top.i_rready, psel = top.i_psel, penable = top.i_penable;
    const auto pwrite = top.i_pwrite, obs_tvalid = top.i_obs_tvalid;
    const auto paddr = top.i_paddr;
    const auto awaddr = top.i_awaddr, araddr = top.i_araddr;
    uint8_t dac_tready[TB_CHAINS], car_tvalid[TB_CHAINS][TB_CARRIERS];
    for (int c = 0; c < CHAINS; c++) {
      dac_tready[c] = top.i_dac_tready[c];
      for (int k = 0; k < CARRIERS; k++) car_tvalid[c][k] = top.i_car_tvalid[c][k];
    }

    top.i_rst_n = !rst_n;
    top.i_awvalid = !awvalid;
    top.i_wvalid = !wvalid;
    top.i_arvalid = !arvalid;
    top.i_bready = !bready;
    top.i_rready = !rready;
    top.i_psel = !psel;
    top.i_penable = !penable;
    top.i_pwrite = !pwrite;
    top.i_obs_tvalid = !obs_tvalid;
    top.i_paddr = uint16_t(paddr ^ 0x0ff0u);
    top.i_awaddr = awaddr ^ 0x10000u;
    top.i_araddr = araddr ^ 0x10000u;
    for (int c = 0; c < CHAINS; c++) {
      top.i_dac_tready[c] = !dac_tready[c];
      for (int k = 0; k < CARRIERS; k++) top.i_car_tvalid[c][k] = !car_tvalid[c][k];
    }
    top.eval();
    const auto after = outputs();

    top.i_rst_n = rst_n;
    top.i_awvalid = awvalid;
    top.i_wvalid = wvalid;
    top.i_arvalid = arvalid;
    top.i_bready = bready;
    top.i_rready = rready;
    top.i_psel = psel;
    top.i_penable = penable;
    top.i_pwrite = pwrite;
    top.i_obs_tvalid = obs_tvalid;
    top.i_paddr = paddr;
    top.i_awaddr = awaddr;
    top.i_araddr = araddr;
    for (int c = 0; c < CHAINS; c++) {
      top.i_dac_tready[c] = dac_tready[c];
      for (int k = 0; k < CARRIERS; k++) top.i_car_tvalid[c][k] = car_tvalid[c][k];
    }
    top.eval();
    for (size_t n = 0; n < before.size(); n++)
      if (before[n] != after[n])
        env_.fail(format("output %zu of the ready and valid list follows the inputs of its own clock", n));
    comb_checks++;
  }

  Env &env_;
  int grant_ = 0;  // 1 write, 2 read, granted for the next clock
  bool busy_ = false, write_ = false, r_stalled_ = false, after_response_ = false;
  uint64_t start_ = 0, end_ = 0, last_w_ = 0, response_ = 0;
  bool response_valid_ = false;
  int beats_ = 0, w_left_ = 0, r_left_ = 0;
  uint64_t aw_rise_ = 0, ar_rise_ = 0;
  bool aw_prev_ = false, ar_prev_ = false, aw_hs_prev_ = false, ar_hs_prev_ = false;
  uint64_t r_stall_ = 0, b_stall_ = 0;
};

// pprot stepped per transfer, and transfers with no idle clock before them
class ApbWatch {
public:
  explicit ApbWatch(Env &env) : env_(env) {}

  static std::shared_ptr<ApbWatch> attach(Env &env) {
    auto watch = std::make_shared<ApbWatch>(env);
    env.monitors.push_back([watch] { watch->step(); });
    return watch;
  }

  // answered transfers by pprot, write and error
  int seen[8][2][2] = {};
  int back_to_back = 0;
  int transfers = 0;

private:
  void step() {
    auto &top = env_.top();
    if (!top.i_rst_n) {
      psel_prev_ = pready_prev_ = false;
      return;
    }
    if (top.i_psel && (!psel_prev_ || pready_prev_)) {
      prot_ = uint8_t(next_++ & 7);
      transfers++;
      if (pready_prev_) back_to_back++;
    }
    if (top.i_psel) top.i_pprot = prot_;
    if (top.o_pready) seen[prot_][top.i_pwrite ? 1 : 0][top.o_pslverr ? 1 : 0]++;
    psel_prev_ = top.i_psel;
    pready_prev_ = top.o_pready;
  }

  Env &env_;
  uint8_t prot_ = 0;
  unsigned next_ = 0;
  bool psel_prev_ = false, pready_prev_ = false;
};

// a manager that keeps its valids and APB select through the full reset instead of dropping them
struct ResetHold {
  bool enabled = false;
  uint8_t awvalid = 0, wvalid = 0, arvalid = 0, psel = 0, penable = 0;

  static std::shared_ptr<ResetHold> attach(Env &env) {
    auto hold = std::make_shared<ResetHold>();
    Env *e = &env;
    env.monitors.push_back([hold, e] {
      auto &top = e->top();
      if (top.i_rst_n) {
        hold->awvalid = top.i_awvalid;
        hold->wvalid = top.i_wvalid;
        hold->arvalid = top.i_arvalid;
        hold->psel = top.i_psel;
        hold->penable = top.i_penable;
      } else if (hold->enabled) {
        top.i_awvalid = hold->awvalid;
        top.i_wvalid = hold->wvalid;
        top.i_arvalid = hold->arvalid;
        top.i_psel = hold->psel;
        top.i_penable = hold->penable;
      }
    });
    return hold;
  }
};

void start_timing(Env &env, uint64_t period) {
  env.timing.strobe_on = true;
  env.timing.first = env.since_reset() + 30;
  env.timing.period = period;
}

void write_ok(Env &env, uint16_t addr, uint32_t data, uint8_t strb) {
  if (env.apb_write(addr, data, strb)) env.fail(format("APB write %04x data %08x strobe %x refused", addr, data, strb));
}

uint32_t model_reg(Env &env, uint16_t addr) {
  uint32_t value = 0;
  env.model().regs().peek(addr, &value);
  return value;
}

}  // namespace

// WRAP from every start of its window, FIXED, and every ID, on each memory kind

TestRegistrar axi_wrap_fixed("axi_wrap_fixed", 600000, [](Env &env) {
  env.reset();
  auto watch = PortWatch::attach(env);
  Memory memory(env);
  memory.fill();

  const uint32_t bases[4] = {lut_addr(CHAINS - 1, BRANCHES - 1, 64), pulse_addr(CHAINS - 1, STAGES - 1, 32),
                             CRB_MEM_TX_CAPTURE_BASE + 0x8000u, CRB_MEM_OBS_CAPTURE_BASE + 0xfe00u};
  int wraps = 0;
  for (int kind = 0; kind < 4; kind++) {
    for (int len : {2, 4, 8, 16}) {
      for (int start = 0; start < len; start++) {
        const uint32_t window = bases[kind] + 0x40u * uint32_t(start % 4);
        const uint32_t addr = window + 4u * uint32_t(start);
        memory.run(memory.make(true, addr, len, WRAP, uint8_t(start)));
        memory.run(memory.make(false, window, len, INCR));
        memory.run(memory.make(false, addr, len, WRAP, uint8_t(len - 1 - start)));
        wraps++;
      }
    }
  }

  // FIXED: every beat on one word, so the last accepted beat stays
  int fixed = 0;
  for (int kind = 0; kind < 4; kind++) {
    for (int len : {1, 2, 3, 16, 255, 256}) {
      const uint32_t addr = bases[kind] + 4u * uint32_t(len % 16);
      auto write = memory.make(true, addr, len, FIXED, uint8_t(len & 15));
      if (len >= 3) write->strb[size_t(len - 1)] = 0x7;
      memory.run(write);
      memory.run(memory.make(false, addr, len, FIXED, uint8_t((len + 3) & 15)));
      memory.run(memory.make(false, addr & ~0x3fu, 16, INCR));
      fixed++;
    }
  }

  // every ID on accepted, refused and undecoded bursts
  for (int id = 0; id < 16; id++) {
    const uint8_t tag = uint8_t(id);
    memory.run(memory.make(true, lut_addr(id % CHAINS, id % BRANCHES, 4 * id), 2, INCR, tag));
    memory.run(memory.make(false, pulse_addr(id % CHAINS, id % STAGES, 4 * id), 3, INCR, tag));
    memory.run(memory.make(true, 0x40000u + 0x100u * uint32_t(id), 1, INCR, tag));
    memory.run(memory.make(false, 0x40000u + 0x100u * uint32_t(id), 2, INCR, tag));
    auto size = memory.make(id & 1, lut_addr(0, 0, id), 2, INCR, tag);
    size->size = 1;
    memory.run(size);
    memory.run(memory.make(false, CRB_MEM_OBS_CAPTURE_BASE + 16u * uint32_t(id), 1, FIXED, tag));
  }

  std::printf("WRAP bursts %d, FIXED cases %d, beats checked %llu, data words compared %llu\n", wraps, fixed,
              (unsigned long long)memory.beats_checked, (unsigned long long)memory.data_checks);
  env.check(wraps == 4 * 30 && memory.data_checks > 2000, "too few WRAP bursts or data words compared");
  env.check(watch->bids.size() == 16 && watch->rids.size() == 16,
            format("%zu write and %zu read IDs seen, expected 16 each", watch->bids.size(), watch->rids.size()));
});

// INCR bursts across every branch, stage and chain boundary inside a 4 KiB page, with refused banks and
// the order of precedence between the answers

TestRegistrar axi_bank_edges("axi_bank_edges", 600000, [](Env &env) {
  env.reset();
  auto watch = PortWatch::attach(env);
  Memory memory(env);
  memory.fill();

  std::vector<uint32_t> edges;
  for (int c = 0; c < 4; c++)
    for (int b = 0; b < 15; b++)
      if ((b + 1) % 4) edges.push_back(lut_addr(c, b + 1, 0));
  for (int c = 0; c < 4; c++) {
    for (int s = 1; s < 4; s++) edges.push_back(pulse_addr(c, s, 0));
    if (c % 2 == 0) edges.push_back(pulse_addr(c + 1, 0, 0));
  }

  int mixed = 0;
  auto sweep = [&](int tag) {
    for (uint32_t edge : edges) {
      for (int before : {1, 4, 7}) {
        const uint32_t addr = edge - 4u * uint32_t(before);
        const int len = before + 5;
        auto write = memory.run(memory.make(true, addr, len, INCR, uint8_t(tag)));
        auto read = memory.run(memory.make(false, addr, len, INCR, uint8_t(tag + 1)));
        if (read->resp.front() != read->resp.back() || write->bresp != read->resp.front()) mixed++;
      }
    }
  };
  sweep(0);

  // chain 0 holds a swap and the last chain an armed plan, both kept by the absence of strobes
  const int locked = CHAINS - 1;
  env.apb_write_ok(chain_reg(0, CRB_CH_SWAP), CRB_CH_SWAP_REQUEST);
  env.apb_write_ok(chain_reg(locked, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
  env.run(4);
  env.check((model_reg(env, chain_reg(0, CRB_CH_STATUS)) & CRB_CH_STATUS_SWAP_PENDING) &&
                (model_reg(env, chain_reg(locked, CRB_CH_STATUS)) & CRB_CH_STATUS_PLAN_LOCK),
            "swap not pending or plan not locked");
  memory.refused = [locked](uint32_t addr, bool write) {
    if (!write) return false;
    if (addr < CRB_MEM_PULSE_BASE) return (addr >> 14) == 0;
    return int((addr - CRB_MEM_PULSE_BASE) >> 11) == locked;
  };
  sweep(4);

  // burst-level errors come before the map, the map before the strobes
  for (uint32_t addr : {0x40000u, 0x12000u, lut_addr(0, 15, 8), pulse_addr(0, 3, 8), 0xffff0u}) {
    for (int write = 0; write < 2; write++) {
      auto size = memory.make(write, addr, 4);
      size->size = 0;
      memory.run(size);
      memory.run(memory.make(write, addr, 4, 3));
      memory.run(memory.make(write, addr, 5, WRAP));
      memory.run(memory.make(write, addr + 2, 4));
    }
    auto strobes = memory.make(true, addr, 4);
    strobes->strb = {0x1, 0xf, 0x0, 0xe};
    memory.run(strobes);
  }
  if (BRANCHES % 4) {
    auto strobes = memory.make(true, lut_addr(1 % CHAINS, BRANCHES, 0) - 8u, 6);
    strobes->strb = {0xf, 0x3, 0xf, 0xc, 0xf, 0xf};
    memory.run(strobes);
    env.check(strobes->bresp == DECERR, "partial strobes across into a missing branch not answered DECERR");
  }
  auto partial = memory.make(true, lut_addr(CHAINS - 1, 0, 40), 8);
  partial->strb = {0xf, 0xf, 0xb, 0xf, 0xf, 0xf, 0x0, 0xf};
  memory.run(partial);
  env.check(partial->bresp == SLVERR, "partial strobes inside one bank not answered SLVERR");
  memory.run(memory.make(false, lut_addr(CHAINS - 1, 0, 40), 8));

  std::printf("%zu boundaries, %d bursts with a change of answer, beats checked %llu, data words %llu\n",
              edges.size(), mixed, (unsigned long long)memory.beats_checked,
              (unsigned long long)memory.data_checks);
  env.check(mixed >= 20, format("only %d bursts changed their answer across a boundary", mixed));
  env.check(watch->grants.size() > 500, "too few bursts granted");
});

// ordering rules: AR and AW together, reads into a write stream, writes into a read stream, both streams
// at once, and all of it throttled

TestRegistrar axi_arbitration("axi_arbitration", 800000, [](Env &env) {
  env.reset();
  auto watch = PortWatch::attach(env);
  Memory memory(env);
  memory.fill();
  auto random_addr = [&](int beats) {
    const int c = env.rng().range(0, CHAINS - 1);
    if (env.rng().chance(0.5)) return lut_addr(c, env.rng().range(0, BRANCHES - 1), env.rng().range(0, 256 - beats));
    return pulse_addr(c, env.rng().range(0, STAGES - 1), env.rng().range(0, 128 - beats));
  };

  // bursts are settled in the clock they finish, which is the order the port served them in
  std::vector<std::shared_ptr<AxiBurst>> queued;
  env.monitors.push_back([&] {
    for (auto it = queued.begin(); it != queued.end();) {
      if ((*it)->done) {
        memory.settle(**it);
        it = queued.erase(it);
      } else {
        ++it;
      }
    }
  });
  auto queue = [&](bool write, uint32_t addr, int beats) {
    auto b = memory.make(write, addr, beats, INCR, uint8_t(env.rng().range(0, 15)));
    env.axi_queue(b);
    queued.push_back(b);
    return b;
  };
  auto drain = [&](const char *what) {
    env.wait_until([&] { return env.axi_idle() && queued.empty(); }, 200000, what);
  };
  auto longest_wait = [&](size_t from, bool write) {
    uint64_t worst = 0;
    for (size_t n = from; n < watch->grants.size(); n++)
      if (watch->grants[n].write == write) worst = std::max(worst, watch->grants[n].handshake - watch->grants[n].rise);
    return worst;
  };

  // AR and AW rising in one clock on a free port, half of them on one address; the clock after a write
  // response is left out, because there rule 1 serves the read first
  watch->comb_check = true;
  for (int n = 0; n < 48; n++) {
    env.run(2);
    const int beats = env.rng().range(1, 16);
    const uint32_t addr = random_addr(beats);
    queue(true, addr, beats);
    queue(false, n % 2 ? addr : random_addr(beats), beats);
    drain("a write and a read issued together");
  }
  watch->comb_check = false;
  env.check(watch->same_clock >= 48, format("AR and AW rose together %d times, expected 48", watch->same_clock));

  // reads into a write stream: each is served right after the write in progress
  size_t first = watch->grants.size();
  const int rule_one_before = watch->rule_one;
  for (int n = 0; n < 80; n++) {
    const int beats = env.rng().range(1, 16);
    queue(true, random_addr(beats), beats);
  }
  int reads = 0;
  while (!env.axi_idle()) {
    env.run(uint64_t(env.rng().range(0, 30)));
    bool read_open = false;
    for (const auto &b : queued) read_open |= !b->write && !b->done;
    if (!read_open && reads < 40) {
      const int beats = env.rng().range(1, 16);
      queue(false, random_addr(beats), beats);
      reads++;
    }
  }
  drain("the write stream");
  const uint64_t read_wait = longest_wait(first, false);
  const int rule_one = watch->rule_one - rule_one_before;
  std::printf("reads into a write stream: %d reads, %d served after a write response ahead of an older write, "
              "longest read wait %llu clocks\n",
              reads, rule_one, (unsigned long long)read_wait);
  // one write burst of at most 16 beats, seven clocks to its response and two to the next grant
  env.check(read_wait <= 16 + 7 + 3, format("a read waited %llu clocks behind a write stream", (unsigned long long)read_wait));
  env.check(rule_one >= 10, format("only %d reads overtook a waiting write after a response", rule_one));

  // writes into a read stream: none is passed by a read that rose after it
  first = watch->grants.size();
  for (int n = 0; n < 80; n++) {
    const int beats = env.rng().range(1, 16);
    queue(false, random_addr(beats), beats);
  }
  int writes = 0;
  while (!env.axi_idle()) {
    env.run(uint64_t(env.rng().range(0, 30)));
    bool write_open = false;
    for (const auto &b : queued) write_open |= b->write && !b->done;
    if (!write_open && writes < 40) {
      const int beats = env.rng().range(1, 16);
      queue(true, random_addr(beats), beats);
      writes++;
    }
  }
  drain("the read stream");
  const uint64_t write_wait = longest_wait(first, true);
  std::printf("writes into a read stream: %d writes, longest write wait %llu clocks\n", writes,
              (unsigned long long)write_wait);

  // both streams at once alternate, so a read never waits behind more than one write
  first = watch->grants.size();
  for (int n = 0; n < 100; n++) {
    const int beats = env.rng().range(1, 16);
    const uint32_t addr = random_addr(beats);
    queue(true, addr, beats);
    queue(false, env.rng().chance(0.3) ? addr : random_addr(beats), beats);
  }
  drain("both streams");
  int run = 0, longest_run = 0;
  for (size_t n = first; n < watch->grants.size(); n++) {
    run = watch->grants[n].write ? run + 1 : 0;
    longest_run = std::max(longest_run, run);
  }
  const uint64_t both_read_wait = longest_wait(first, false);
  std::printf("both streams: longest run of writes %d, longest read wait %llu clocks, longest write wait %llu\n",
              longest_run, (unsigned long long)both_read_wait, (unsigned long long)longest_wait(first, true));
  env.check(longest_run <= 1, format("%d writes in a row while reads were queued", longest_run));
  // the rest of one read and one write of at most 16 beats each
  env.check(both_read_wait <= 2 * 16 + 17, format("a read waited %llu clocks in the mixed stream",
                                                  (unsigned long long)both_read_wait));

  // later bursts that passed each write
  int passed_max = 0, passed_total = 0;
  for (size_t n = 0; n < watch->grants.size(); n++) {
    const auto &g = watch->grants[n];
    if (!g.write) continue;
    int passed = 0;
    for (size_t m = 0; m < n; m++) {
      const auto &other = watch->grants[m];
      if (other.handshake > g.rise && other.rise > g.rise) {
        passed++;
        env.check(!other.write && other.after_response, "a write was passed by a later burst outside rule 1");
      }
    }
    passed_max = std::max(passed_max, passed);
    passed_total += passed;
  }
  std::printf("writes passed by a later read: %d in all, at most %d per write\n", passed_total, passed_max);
  env.check(passed_max <= 1, format("a write was passed by %d later bursts", passed_max));

  // throttled valids and readies, random mix
  env.axi_valid_prob = 0.6;
  env.axi_ready_prob = 0.6;
  for (int n = 0; n < 200; n++) {
    const int beats = env.rng().range(1, 32);
    queue(env.rng().chance(0.5), random_addr(beats), beats);
    if (n % 20 == 19) drain("the throttled mix");
  }
  drain("the throttled mix");
  env.axi_valid_prob = 1.0;
  env.axi_ready_prob = 1.0;
  std::printf("grants %zu, comb checks %llu, data words %llu\n", watch->grants.size(),
              (unsigned long long)watch->comb_checks, (unsigned long long)memory.data_checks);
  env.check(watch->comb_checks > 1000, "too few clocks checked for input to output paths");
  env.monitors.pop_back();
});

// rready and bready low for long stretches from every early read beat and around the write response

TestRegistrar axi_stall("axi_stall", 600000, [](Env &env) {
  env.reset();
  auto watch = PortWatch::attach(env);
  Memory memory(env);
  memory.fill();

  const std::vector<int> lengths = {1, 2, 7, 8, 9, 16, 64, 300};
  for (int beat = 0; beat < 12; beat++) {
    const int stall = lengths[size_t(beat) % lengths.size()];
    auto read = memory.make(false, lut_addr(beat % CHAINS, beat % BRANCHES, 8 * beat), 32, INCR, uint8_t(beat));
    env.axi_queue(read);
    const uint64_t before = watch->r_beats;
    env.wait_until([&] { return watch->r_beats >= before + uint64_t(beat) && env.top().o_rvalid; }, 200,
                   "read beats before the stall");
    env.axi_ready_prob = 0.0;
    auto behind = memory.make(true, pulse_addr(beat % CHAINS, beat % STAGES, 4 * beat), 4, INCR, 3);
    env.axi_queue(behind);
    env.run(uint64_t(stall));
    env.axi_ready_prob = 1.0;
    env.axi_wait(read);
    env.axi_wait(behind);
    memory.settle(*read);
    memory.settle(*behind);
  }
  for (int beat = 0; beat < 12; beat++)
    env.check(watch->stall_beats.count(beat), format("no rready stall began at read beat %d", beat));

  // write responses held from before bvalid rises, and long throttled runs of both
  for (int n = 0; n < 8; n++) {
    const int stall = lengths[size_t(n)];
    auto write = memory.make(true, lut_addr(n % CHAINS, 0, 16 * n), 8, INCR, uint8_t(n));
    env.axi_queue(write);
    env.run(uint64_t(n + 4));
    env.axi_ready_prob = 0.0;
    auto read = memory.make(false, lut_addr(n % CHAINS, 0, 16 * n), 8, INCR, uint8_t(n + 8));
    env.axi_queue(read);
    env.run(uint64_t(stall + 16));
    env.axi_ready_prob = 1.0;
    env.axi_wait(write);
    env.axi_wait(read);
    memory.settle(*write);
    memory.settle(*read);
  }
  env.axi_ready_prob = 0.1;
  for (int n = 0; n < 6; n++) {
    auto write = memory.make(true, pulse_addr(n % CHAINS, n % STAGES, 0), 64, INCR, uint8_t(n));
    auto read = memory.make(false, pulse_addr(n % CHAINS, n % STAGES, 0), 128, INCR, uint8_t(n));
    env.axi_queue(write);
    env.axi_queue(read);
    env.axi_wait(write);
    env.axi_wait(read);
    memory.settle(*write);
    memory.settle(*read);
  }
  env.axi_ready_prob = 1.0;

  std::printf("longest stall with read data waiting %llu clocks, with a write response waiting %llu clocks\n",
              (unsigned long long)watch->longest_r_stall, (unsigned long long)watch->longest_b_stall);
  env.check(watch->longest_r_stall >= 300 && watch->longest_b_stall >= 300, "stalls shorter than 300 clocks");
});

// register port: pprot values, byte strobes on every access type, reserved bits, no idle clocks

TestRegistrar apb_corners("apb_corners", 600000, [](Env &env) {
  env.reset();
  auto apb = ApbWatch::attach(env);

  // strobe patterns on full-width RW registers, against the merged value
  const std::vector<uint16_t> full = {chain_reg(0, CRB_CH_CAR_FREQ(0)), chain_reg(CHAINS - 1, CRB_CH_CAR_PHASE(CARRIERS - 1)),
                                      chain_reg(0, CRB_CH_OC_DC), chain_reg(CHAINS - 1, CRB_CH_OC_IQ_I),
                                      chain_reg(0, CRB_CH_OC_IQ_Q)};
  for (uint16_t addr : full) {
    uint32_t value = env.apb_read(addr);
    for (int strb = 0; strb < 16; strb++) {
      const uint32_t data = uint32_t(env.rng().next());
      env.check(!env.apb_write(addr, data, uint8_t(strb)), format("write %04x strobe %x refused", addr, strb));
      value = (value & ~lane_mask(strb)) | (data & lane_mask(strb));
      const uint32_t seen = env.apb_read(addr);
      env.check(seen == value, format("%04x after strobe %x reads %08x, expected %08x", addr, strb, seen, value));
    }
  }

  // every pattern on every other RW register, the model deciding refusals of merged fields
  auto regs = env.model().regs().register_list();
  for (const auto &reg : env.model().engine().register_list()) regs.push_back({reg.first, 0, 0, reg.second});
  int patterns = 0;
  for (const auto &reg : regs) {
    const std::string &name = reg.name;
    if (name.find("PLAN_ARM") != std::string::npos || name.find("SWAP") != std::string::npos) continue;
    if (name == "CTRL" || name == "ADAPT_CTRL" || name == "ADAPT_ENABLE" || name == "ADAPT_START") continue;
    for (int strb = 0; strb < 16; strb++) {
      env.apb_write(reg.addr, uint32_t(env.rng().next()), uint8_t(strb));
      env.apb_read(reg.addr);
      patterns++;
    }
  }

  // RO registers answer writes without error and keep their value
  const uint32_t config = uint32_t(CHAINS) | uint32_t(CARRIERS) << 4 | uint32_t(STAGES) << 8 |
                          uint32_t(GENERATORS) << 12 | uint32_t(BRANCHES) << 16;
  const std::vector<std::pair<uint16_t, uint32_t>> fixed_values = {
      {CRB_ID, CRB_ID_VALUE}, {CRB_VERSION, CRB_VERSION_VALUE}, {CRB_CONFIG, config}};
  for (int strb = 0; strb < 16; strb++) {
    for (const auto &reg : fixed_values) {
      env.check(!env.apb_write(reg.first, ~reg.second, uint8_t(strb)), format("RO write %04x refused", reg.first));
      env.check(env.apb_read(reg.first) == reg.second, format("RO register %04x changed by a write", reg.first));
    }
    for (uint16_t addr : {uint16_t(CRB_STATUS), chain_reg(0, CRB_CH_STATUS), chain_reg(1 % CHAINS, CRB_CH_DPD_TAP_ACTIVE(0)),
                          chain_reg(0, CRB_CH_DROPLOG_INDEX(15)), chain_reg(0, CRB_CH_DROPLOG_INFO(3))}) {
      const uint32_t before = env.apb_read(addr);
      env.check(!env.apb_write(addr, 0xffffffffu, uint8_t(strb)), format("RO write %04x refused", addr));
      env.check(env.apb_read(addr) == before, format("RO register %04x changed by a write", addr));
    }
  }

  // reserved bits read zero after a write of ones
  const std::vector<std::pair<uint16_t, uint32_t>> reserved = {
      {chain_reg(0, CRB_CH_CTRL), 0x1u},
      {chain_reg(0, CRB_CH_IRQ_ENABLE), 0xff0u | ((1u << CARRIERS) - 1u)},
      {chain_reg(0, CRB_CH_CAR_CTRL(0)), 0xffff0001u},
      {chain_reg(0, CRB_CH_CFR_THRESH(0)), 0xffffu},
      {chain_reg(0, CRB_CH_OC_DELAY), 0x3f1fu},
      {chain_reg(0, CRB_CH_OC_GAIN), 0xffffu},
      {CRB_CTRL, (1u << CHAINS) - 1u}};
  for (const auto &reg : reserved) {
    env.check(!env.apb_write(reg.first, 0xffffffffu), format("write of ones to %04x refused", reg.first));
    const uint32_t seen = env.apb_read(reg.first);
    env.check(seen == reg.second, format("%04x reads %08x after a write of ones, expected %08x", reg.first, seen, reg.second));
  }
  // all ones sets SOURCE to 3, which is refused, so the branch word is written with SOURCE 1
  const uint16_t tap = chain_reg(0, CRB_CH_DPD_TAP(0));
  const uint32_t tap_before = env.apb_read(tap);
  env.check(env.apb_write(tap, 0xffffffffu), format("write of ones to %04x accepted with SOURCE 3", tap));
  env.check(env.apb_read(tap) == tap_before, format("%04x changed by a refused write of ones", tap));
  const uint32_t source_a = (0xffffffffu & ~(CRB_DPD_TAP_SOURCE_MASK << CRB_DPD_TAP_SOURCE_SHIFT)) |
                            CRB_DPD_SOURCE_A << CRB_DPD_TAP_SOURCE_SHIFT;
  env.check(!env.apb_write(tap, source_a), format("write of %08x to %04x refused", source_a, tap));
  const uint32_t tap_seen = env.apb_read(tap);
  env.check(tap_seen == 0x3173u, format("%04x reads %08x after a write of %08x, expected 00003173", tap, tap_seen, source_a));

  env.apb_write_ok(CRB_IRQ_ENABLE, 0xffffffffu);
  const uint32_t enables = env.apb_read(CRB_IRQ_ENABLE);
  const uint32_t never = 0xffc00000u | 0x000c0000u | 0x0000fe00u | (0xffu & ~((1u << CHAINS) - 1u));
  env.check((enables & never) == 0, format("CRB_IRQ_ENABLE reads %08x after a write of ones", enables));
  for (uint16_t addr : {uint16_t(CRB_CTRL), uint16_t(CRB_IRQ_ENABLE), chain_reg(0, CRB_CH_IRQ_ENABLE)}) env.apb_write_ok(addr, 0);

  // write then read with no idle clock between them
  for (int n = 0; n < 40; n++) {
    auto write = std::make_shared<ApbOp>();
    write->write = true;
    write->addr = chain_reg(n % CHAINS, CRB_CH_OC_DC);
    write->wdata = uint32_t(env.rng().next());
    auto read = std::make_shared<ApbOp>();
    read->addr = write->addr;
    env.apb_queue(write);
    env.apb_queue(read);
    env.wait_until([&] { return read->done; }, 100, "a write and its read");
    env.check(read->rdata == write->wdata, "read right after a write does not return the written value");
  }

  // WO, W1C and WC under every strobe pattern
  // drops count only on valid beats, so the chain must reach its DAC port first
  start_timing(env, 600);
  env.run(1500);
  const int c = CHAINS - 1;
  int lanes_cleared = 0;
  for (int strb = 0; strb < 16; strb++) {
    const uint16_t status = chain_reg(c, CRB_CH_STATUS);
    env.check(env.apb_read(chain_reg(c, CRB_CH_PLAN_ARM)) == 0 && env.apb_read(chain_reg(c, CRB_CH_SWAP)) == 0,
              "a WO register reads non-zero");
    env.apb_write_ok(chain_reg(c, CRB_CH_SWAP), 0xfffffffeu);
    write_ok(env, chain_reg(c, CRB_CH_PLAN_ARM), 0xffffffffu, uint8_t(strb));
    write_ok(env, chain_reg(c, CRB_CH_SWAP), 0xffffffffu, uint8_t(strb));
    env.run(3);

    // a marker can complete either action within these few clocks, so its flag counts as well
    const uint32_t state = env.apb_read(status);
    const uint32_t flags = env.apb_read(chain_reg(c, CRB_CH_IRQ_STATUS));
    const bool armed = (state & CRB_CH_STATUS_PLAN_LOCK) || (flags & CRB_CH_IRQ_PLAN_DONE);
    const bool requested = (state & CRB_CH_STATUS_SWAP_PENDING) || (flags & CRB_CH_IRQ_SWAP_DONE);
    env.check(armed == bool(strb & 1), format("ARM under strobe %x: armed %d", strb, armed));
    env.check(requested == bool(strb & 1), format("swap request under strobe %x: requested %d", strb, requested));
    if (!armed) env.apb_write_ok(chain_reg(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
    if (!requested) env.apb_write_ok(chain_reg(c, CRB_CH_SWAP), CRB_CH_SWAP_REQUEST);
    env.sink[c].mode = DacSink::Ready::DROPS;
    env.sink[c].drop_prob = 1.0;
    env.run(3);
    env.sink[c].mode = DacSink::Ready::ALWAYS;
    uint64_t off_grid = env.since_reset() + 300;
    while ((off_grid - env.timing.first) % 3 == 0) off_grid++;
    env.timing.extra.insert(off_grid);
    env.wait_until([&] { return (model_reg(env, status) & (CRB_CH_STATUS_PLAN_LOCK | CRB_CH_STATUS_SWAP_PENDING)) == 0; },
                   4000, "the plan and the swap");
    env.run(400);

    const uint32_t raised = CRB_CH_IRQ_DAC_DROP | CRB_CH_IRQ_PLAN_DONE | CRB_CH_IRQ_SWAP_DONE;
    const uint32_t flags_set = env.apb_read(chain_reg(c, CRB_CH_IRQ_STATUS));
    env.check((flags_set & raised) == raised, format("events set the flags %03x, expected %03x", flags_set, raised));
    env.check(env.apb_read(CRB_IRQ_STATUS) & CRB_IRQ_STROBE_ERR, "no strobe error");
    env.apb_write_ok(chain_reg(c, CRB_CH_IRQ_STATUS), 0);
    write_ok(env, chain_reg(c, CRB_CH_IRQ_STATUS), 0xffffffffu & ~raised, uint8_t(strb));
    env.check((env.apb_read(chain_reg(c, CRB_CH_IRQ_STATUS)) & raised) == raised, "a W1C write of zeros cleared a flag");
    write_ok(env, chain_reg(c, CRB_CH_IRQ_STATUS), 0xffffffffu, uint8_t(strb));
    write_ok(env, CRB_IRQ_STATUS, 0xffffffffu, uint8_t(strb));
    const uint32_t left = env.apb_read(chain_reg(c, CRB_CH_IRQ_STATUS)) & raised;
    const uint32_t expected = (strb & 1 ? 0u : CRB_CH_IRQ_DAC_DROP) |
                              (strb & 2 ? 0u : CRB_CH_IRQ_PLAN_DONE | CRB_CH_IRQ_SWAP_DONE);
    env.check(left == expected, format("W1C under strobe %x leaves %03x, expected %03x", strb, left, expected));
    const bool strobe_err = env.apb_read(CRB_IRQ_STATUS) & CRB_IRQ_STROBE_ERR;
    env.check(strobe_err == !(strb & 2), format("STROBE_ERR W1C under strobe %x leaves %d", strb, strobe_err));
    lanes_cleared += left != raised;

    const uint16_t counter = chain_reg(c, CRB_CH_CNT_DAC_DROP);
    env.check(env.apb_read(counter) >= 6, "DAC drop counter did not count");
    env.check(!env.apb_write(counter, uint32_t(env.rng().next()), uint8_t(strb)), "counter clear refused");
    env.check(env.apb_read(counter) == 0, format("counter not cleared by a write under strobe %x", strb));
    write_ok(env, chain_reg(c, CRB_CH_DROPLOG_STATUS), 0, uint8_t(strb));
    env.apb_write_ok(chain_reg(c, CRB_CH_IRQ_STATUS), 0xffffffffu);
    env.apb_write_ok(CRB_IRQ_STATUS, 0xffffffffu);
  }

  // every pprot on reads and writes, accepted and refused
  for (int kind = 0; kind < 4; kind++) {
    for (int n = 0; n < 8; n++) {
      const bool write = kind & 1, refused = kind & 2;
      const uint16_t addr = refused ? uint16_t(0xa000 + 4 * n) : chain_reg(0, CRB_CH_OC_DC);
      if (write) {
        env.check(env.apb_write(addr, uint32_t(n)) == refused, "pprot changed an answer");
      } else {
        bool slverr = false;
        env.apb_read(addr, &slverr);
        env.check(slverr == refused, "pprot changed an answer");
      }
    }
  }
  int missing = 0;
  for (int prot = 0; prot < 8; prot++)
    for (int w = 0; w < 2; w++)
      for (int e = 0; e < 2; e++) missing += apb->seen[prot][w][e] == 0;
  std::printf("APB transfers %d, back to back %d, strobe patterns on %d registers, W1C lanes cleared %d\n",
              apb->transfers, apb->back_to_back, patterns / 16, lanes_cleared);
  env.check(missing == 0, format("%d combinations of pprot, direction and answer not seen", missing));
  env.check(apb->back_to_back > apb->transfers / 2, "most transfers had an idle clock before them");
  env.check(lanes_cleared == 12 && patterns >= 16 * 40, "too few W1C patterns or registers swept");
});

// every word of the external block window and of the internal window, read and, where refused, written

TestRegistrar apb_window("apb_window", 600000, [](Env &env) {
  env.reset();
  auto apb = ApbWatch::attach(env);
  int mapped[16] = {}, refused_writes = 0;
  std::set<uint16_t> answered;
  for (uint32_t base = 0; base < 0x10000u; base += 0x1000u) {
    std::vector<std::shared_ptr<ApbOp>> reads;
    for (uint32_t offset = 0; offset < 0x1000u; offset += 4) {
      auto op = std::make_shared<ApbOp>();
      op->addr = uint16_t(base + offset);
      env.apb_queue(op);
      reads.push_back(op);
    }
    env.wait_until([&] { return env.apb_idle(); }, 40000, "reads of a 4 KiB block");
    std::vector<std::shared_ptr<ApbOp>> writes;
    for (const auto &read : reads) {
      if (!read->slverr) {
        mapped[base >> 12]++;
        answered.insert(read->addr);
        continue;
      }
      auto op = std::make_shared<ApbOp>();
      op->write = true;
      op->addr = read->addr;
      op->wdata = uint32_t(env.rng().next());
      op->strb = uint8_t(env.rng().range(0, 15));
      env.apb_queue(op);
      writes.push_back(op);
    }
    env.wait_until([&] { return env.apb_idle(); }, 40000, "writes to unmapped words");
    for (const auto &op : writes) {
      env.check(op->slverr, format("write to %04x, whose read was refused, accepted", op->addr));
      refused_writes++;
    }
  }
  for (int block : {2, 3, 6, 7})
    env.check(mapped[8 + block] == 0, format("%d words of reserved block %d answered", mapped[8 + block], block));
  for (int block : {0, 1, 4, 5})
    env.check(mapped[8 + block] > 0, format("no word of external block %d answered", block));
  for (int c = CHAINS; c < 4; c++) env.check(mapped[1 + c] == 0, format("chain %d beyond the build answered", c));
  for (int block = 5; block < 8; block++) env.check(mapped[block] == 0, "words between 0x5000 and 0x7fff answered");

  // the clip counters answer for the built stages only
  for (int c = 0; c < CHAINS; c++)
    for (int s = 0; s < 4; s++) {
      const bool seen = answered.count(chain_reg(c, CRB_CH_CNT_CFR_CLIP(s))) != 0;
      env.check(seen == (s < STAGES), format("CRB_CH_CNT_CFR_CLIP(%d) of chain %d %s", s, c,
                                             seen ? "answered beyond the built stages" : "refused"));
    }

  // misaligned addresses in every block
  int misaligned = 0;
  for (uint32_t base = 0; base < 0x10000u; base += 0x1000u) {
    for (uint16_t low = 1; low < 4; low++) {
      bool slverr = false;
      env.apb_read(uint16_t(base + 0x40u + low), &slverr);
      env.check(slverr, format("misaligned read %04x answered", base + 0x40u + low));
      env.check(env.apb_write(uint16_t(base + low), 0), format("misaligned write %04x answered", base + low));
      misaligned++;
    }
  }
  std::printf("words answered per block:");
  for (int n = 0; n < 16; n++) std::printf(" %d", mapped[n]);
  std::printf(", refused writes %d, misaligned %d, transfers %d\n", refused_writes, misaligned, apb->transfers);
  env.check(refused_writes > 15000, "too few refused writes");
});

// full reset in every clock of an APB write, an AXI write burst and an AXI read burst, with the manager
// dropping its valids in reset and with a manager that holds them

TestRegistrar reset_sweep("reset_sweep", 600000, [](Env &env) {
  env.reset();
  auto watch = PortWatch::attach(env);
  auto hold = ResetHold::attach(env);
  Memory memory(env);
  memory.fill();
  const uint16_t reg = chain_reg(0, CRB_CH_OC_DC);
  auto pulse_reset = [&](int clocks) {
    env.set_reset(true);
    env.run(uint64_t(clocks));
    env.set_reset(false);
  };

  for (int holding = 0; holding < 2; holding++) {
    hold->enabled = holding;

    // APB: reset from the setup clock to the clock after ready
    for (int at = 0; at < 6; at++) {
      auto op = std::make_shared<ApbOp>();
      op->write = true;
      op->addr = reg;
      op->wdata = 0x12345678u + uint32_t(at);
      env.apb_queue(op);
      env.run(uint64_t(at));
      pulse_reset(2 + at % 2);
      env.check(op->done && (op->aborted || at == 5), "APB write neither finished nor aborted");
      auto id = std::make_shared<ApbOp>();
      id->addr = CRB_ID;
      env.apb_queue(id);
      auto write = memory.make(true, pulse_addr(0, 0, 4 * at), 4, INCR, uint8_t(at));
      env.axi_queue(write);
      const size_t grants = watch->grants.size();
      env.tick();
      env.check(env.top().i_psel, "APB read did not start in the first clock after reset");
      env.wait_until([&] { return id->done; }, 20, "CRB_ID after reset");
      env.check(id->rdata == CRB_ID_VALUE, "CRB_ID wrong after reset");
      env.check(env.apb_read(reg) == 0, format("register holds a value written across a reset at clock %d", at));
      env.axi_wait(write);
      memory.settle(*write);
      env.check(watch->grants.size() == grants + 1 && watch->grants.back().handshake == watch->grants.back().rise + 1,
                "write after reset not accepted in the second clock");
    }

    // AXI write of 8 beats: the beats that reached their unit before reset stay written
    int partial = 0;
    for (int at = 0; at < 22; at++) {
      const uint32_t addr = lut_addr(0, 1 % BRANCHES, 16 + 8 * at);
      memory.run(memory.make(true, addr, 8));
      auto write = memory.make(true, addr, 8, INCR, 5);
      watch->w_clocks.clear();
      env.axi_queue(write);
      env.run(uint64_t(at));
      const uint64_t reset_clock = env.cycle();
      pulse_reset(2);
      int reached = 0;
      for (uint64_t clock : watch->w_clocks) reached += clock + 1 < reset_clock;
      if (write->done && !write->aborted) {
        memory.settle(*write);
        reached = 8;
      }
      auto read = memory.make(false, addr, 8);
      env.axi_queue(read);
      env.tick();
      env.axi_wait(read);
      for (int beat = 0; beat < 8; beat++) {
        const uint32_t seen = read->rdata[size_t(beat)];
        const uint32_t expected = beat < reached ? write->data[size_t(beat)] : memory.words[addr + 4u * uint32_t(beat)];
        env.check(seen == expected, format("reset %d clocks into a write burst: beat %d reads %08x, expected %08x "
                                           "(%d beats reached the bank)",
                                           at, beat, seen, expected, reached));
        memory.words[addr + 4u * uint32_t(beat)] = seen;
      }
      partial += reached > 0 && reached < 8;
    }
    env.check(partial >= 6, format("only %d resets fell inside the write beats", partial));

    // AXI read of 8 beats: no beat after reset, and the next read is accepted in the second clock
    for (int at = 0; at < 20; at++) {
      const uint32_t addr = pulse_addr(CHAINS - 1, 1, 8 * at % 120);
      auto read = memory.make(false, addr, 8, INCR, 9);
      env.axi_queue(read);
      env.run(uint64_t(at));
      pulse_reset(2);
      env.check(read->done, "AXI read neither finished nor aborted");
      if (!read->aborted) memory.settle(*read);
      const size_t grants = watch->grants.size();
      auto again = memory.make(false, addr, 8, INCR, 10);
      env.axi_queue(again);
      env.tick();
      env.axi_wait(again);
      memory.settle(*again);
      env.check(watch->grants.size() == grants + 1 && watch->grants.back().handshake == watch->grants.back().rise + 1,
                "read after reset not accepted in the second clock");
    }
  }
  std::printf("reset clocks %llu, grants %zu\n", (unsigned long long)watch->reset_clocks, watch->grants.size());
});

}  // namespace tb
