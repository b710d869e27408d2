#include <verilated.h>

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <iterator>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vcrb_dpd_unit_top.h"
#include "crb_format.h"
#include "crb_model_dpd.h"

using namespace crb;

namespace {

constexpr int BRANCHES = NUM_BRANCHES;
constexpr int TAP_BITS = 9;
constexpr int BAND_BITS = 17;
constexpr int STREAM_WORDS = 7;
constexpr int TAP_WORDS = (NUM_BRANCHES_MAX * TAP_BITS + 31) / 32;
constexpr uint64_t WATCHDOG_CLOCKS = 2000000;

// bit fields of the wide ports, least significant word first
void set_bits(uint32_t *words, int position, int width, uint64_t value) {
  for (int k = 0; k < width; k++) {
    const int bit = position + k;
    words[bit / 32] = (words[bit / 32] & ~(1u << bit % 32)) | uint32_t(value >> k & 1) << bit % 32;
  }
}

uint64_t get_bits(const uint32_t *words, int position, int width) {
  uint64_t value = 0;
  for (int k = 0; k < width; k++) value |= uint64_t(words[(position + k) / 32] >> (position + k) % 32 & 1) << k;
  return value;
}

template <typename T>
void put_port(T &port, const uint32_t *words) {
  if constexpr (std::is_integral_v<T>)
    port = T(uint64_t(words[0]) | uint64_t(words[1]) << 32);
  else
    for (size_t k = 0; k < sizeof(port) / 4; k++) port[k] = words[k];
}

template <typename T>
void get_port(const T &port, uint32_t *words) {
  if constexpr (std::is_integral_v<T>) {
    words[0] = uint32_t(uint64_t(port));
    words[1] = uint32_t(uint64_t(port) >> 32);
  } else {
    for (size_t k = 0; k < sizeof(port) / 4; k++) words[k] = port[k];
  }
}

int64_t sign_extend(uint64_t value, int width) {
  const uint64_t sign = 1ull << (width - 1);
  return int64_t((value ^ sign) - sign);
}

struct TestFailure {
  std::string message;
};

uint32_t lut_addr(int branch, int entry) { return uint32_t(branch) << 8 | uint32_t(entry); }

// the bench's own record of one bank, each write kept with the clock in which it lands
class TableRecord {
public:
  void resize(int words) { history_.assign(words, {}); }

  void write(int index, uint64_t landing, uint32_t value) {
    auto &writes = history_[index];
    auto at = writes.end();
    while (at != writes.begin() && std::prev(at)->first > landing) --at;
    writes.insert(at, {landing, value});
    if (writes.size() > 8) writes.erase(writes.begin());
  }

  // the last word written, -1 when unknown
  int64_t operator[](int index) const { return history_[index].empty() ? -1 : history_[index].back().second; }

  // the word that a read landing in the given clock sees, -1 when unknown
  int64_t at(int index, uint64_t landing) const {
    const auto &writes = history_[index];
    for (auto it = writes.rbegin(); it != writes.rend(); ++it)
      if (it->first < landing) return it->second;
    return -1;
  }

private:
  std::vector<std::vector<std::pair<uint64_t, uint32_t>>> history_;
};

class Bench {
public:
  explicit Bench(uint64_t seed) : rng(seed), model(BRANCHES) {
    context = std::make_unique<VerilatedContext>();
    const std::string seed_arg = format("+verilator+seed+%u", unsigned(seed % 1000000 + 1));
    const char *argv[] = {"dpd_unit_tb", "+verilator+rand+reset+2", seed_arg.c_str()};
    context->commandArgs(3, argv);
    top = std::make_unique<Vcrb_dpd_unit_top>(context.get());
    top->i_clk = 0;
    top->i_rst_n = 0;
    top->eval();
    for (auto &record : shadow_known) record.resize(BRANCHES * 256);
  }

  ~Bench() { top->final(); }

  // inputs for the coming clock
  Beat in;
  BandIq band_a[2];
  BandIq band_b[2];
  bool rst_n = true;
  bool flush = false;
  bool bypass = false;
  bool swap_req = false;
  bool withdraw = false;
  bool lut_own = false;
  MemReq req;
  DpdTap tap[NUM_BRANCHES_MAX];
  // branches take random signal and index sources in random_taps
  bool band_sources = true;
  // the model sees u_A and u_B; without them it is the one-band actuator of release 1.0
  bool model_bands = true;
  // the assertion probe drives signal source 3, which the model never sees
  bool source_three = false;

  // engine write of the coming clock, one entry of every branch
  bool engine_valid = false;
  int engine_entry = 0;
  int engine_chain = 0;
  uint32_t engine_data[NUM_BRANCHES_MAX] = {};

  bool compare_samples = false;

  // outputs seen in the last clock
  Beat out;
  Beat expected;
  DpdActuatorModel::Events seen;
  MemRsp seen_rsp;
  MemRsp last_rsp;
  bool rsp_due = false;
  MemReq last_req;

  std::mt19937_64 rng;
  DpdActuatorModel model;
  uint64_t cycle = 0;

  // bench's own view of the tables
  TableRecord shadow_known[2];

  // coverage of the run
  uint64_t samples_compared = 0;
  int reads_before_done = 0;
  int requests_at_done = 0;
  int requests_in_reset = 0;
  int responses_cut = 0;
  std::vector<bool> index_seen = std::vector<bool>(256, false);
  std::vector<bool> band_index_seen = std::vector<bool>(3 * 256, false);
  std::vector<bool> pair_active = std::vector<bool>(3 * 4, false);
  int swaps = 0;
  int refused_writes = 0;
  int writes_after_flip = 0;
  int sat_events = 0;
  int flush_with_pending = 0;
  int engine_writes = 0;
  int owned_refusals = 0;
  int withdrawals = 0;
  uint64_t last_flip_cycle = ~0ull;

  void clock();
  void clocks(int count) {
    for (int k = 0; k < count; k++) clock();
  }
  void do_reset(int length);

  // assertion failures are counted instead of stopping the run
  void count_assertions() { context->errorLimit(1000000); }
  int assertion_failures() const { return context->errorCount(); }
  int rand_int(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; }

  void fail(const std::string &message) {
    throw TestFailure{format("clock %" PRIu64 ": ", cycle) + message};
  }

private:
  struct Pending {
    uint64_t due;
    MemRsp rsp;
    MemReq req;
    int bank;
    bool pending_seen;
    bool owned;
  };

  void drive();
  void sample();
  void compare();

  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vcrb_dpd_unit_top> top;
  std::deque<Pending> responses;
  bool previous_known = false;
  bool previous_bank = false;
  bool previous_pending = false;
  DpdTap previous_tap[NUM_BRANCHES_MAX];
};

void Bench::drive() {
  top->i_rst_n = rst_n;
  top->i_flush = flush;
  top->i_bypass = bypass;
  top->i_swap_req = swap_req;
  top->i_swap_withdraw = withdraw;
  top->i_lut_own = lut_own;

  // crb_lut_wr_t: valid, chain, entry, then data[11] down to data[0]
  for (int b = 0; b < NUM_BRANCHES_MAX; b++) top->i_lut_wr[b] = engine_data[b];
  top->i_lut_wr[12] = uint32_t(engine_entry & 0xff) | uint32_t(engine_chain & 3) << 8 | uint32_t(engine_valid) << 10;

  // crb_split_stream_t: valid, sym, flip, dl, sample[1:0], band_a[1:0], band_b[1:0]
  uint32_t stream[STREAM_WORDS] = {};
  for (int lane = 0; lane < 2; lane++) {
    set_bits(stream, 2 * BAND_BITS * lane, BAND_BITS, uint64_t(band_b[lane].i));
    set_bits(stream, 2 * BAND_BITS * lane + BAND_BITS, BAND_BITS, uint64_t(band_b[lane].q));
    set_bits(stream, 4 * BAND_BITS + 2 * BAND_BITS * lane, BAND_BITS, uint64_t(band_a[lane].i));
    set_bits(stream, 4 * BAND_BITS + 2 * BAND_BITS * lane + BAND_BITS, BAND_BITS, uint64_t(band_a[lane].q));
    set_bits(stream, 8 * BAND_BITS + 32 * lane, 32, pack_iq(in.sample[lane]));
  }
  set_bits(stream, 8 * BAND_BITS + 64, 4,
           uint32_t(in.valid) << 3 | uint32_t(in.sym) << 2 | uint32_t(in.flip) << 1 | uint32_t(in.dl));
  put_port(top->i_stream, stream);

  // crb_dpd_tap_t: source, index, mem_delay, lag
  uint32_t taps[TAP_WORDS + 1] = {};
  for (int b = 0; b < BRANCHES; b++) {
    const uint64_t field = uint64_t(tap[b].source & 3) << 7 | uint64_t(tap[b].index & 3) << 5 |
                           uint64_t(tap[b].mem_delay & 3) << 3 | uint64_t(tap[b].lag & 7);
    set_bits(taps, TAP_BITS * b, TAP_BITS, field);
  }
  put_port(top->i_tap, taps);

  top->i_mem_req = uint64_t(req.valid) << 45 | uint64_t(req.write) << 44 |
                   uint64_t(req.addr & 0xfff) << 32 | req.wdata;
}

void Bench::sample() {
  out.sample[0] = unpack_iq(top->o_stream[0]);
  out.sample[1] = unpack_iq(top->o_stream[1]);
  const uint32_t flags = top->o_stream[2];
  out.valid = flags >> 3 & 1;
  out.sym = flags >> 2 & 1;
  out.flip = flags >> 1 & 1;
  out.dl = flags & 1;

  seen.sat = top->o_sat;
  seen.swap_pending = top->o_swap_pending;
  seen.swap_done = top->o_swap_done;
  seen.bank = top->o_bank;
  uint32_t taps[TAP_WORDS + 1] = {};
  get_port(top->o_tap_active, taps);
  for (int b = 0; b < BRANCHES; b++) {
    const int field = int(get_bits(taps, TAP_BITS * b, TAP_BITS));
    seen.tap_active[b].mem_delay = field >> 3 & 3;
    seen.tap_active[b].lag = (field & 4) ? (field & 7) - 8 : (field & 7);
    seen.tap_active[b].source = field >> 7 & 3;
    seen.tap_active[b].index = field >> 5 & 3;
  }

  const uint64_t rsp = top->o_mem_rsp;
  seen_rsp.valid = rsp >> 33 & 1;
  seen_rsp.err = rsp >> 32 & 1;
  seen_rsp.rdata = uint32_t(rsp);
}

void Bench::clock() {
  if (cycle > WATCHDOG_CLOCKS) fail("cycle watchdog expired");

  // model side of the clock
  rsp_due = false;
  if (!rst_n) {
    // a request in a reset clock is ignored, and one in flight loses its
    // response while an accepted write stays applied
    if (req.valid) requests_in_reset++;
    for (const Pending &p : responses) {
      if (p.req.write && !p.rsp.err && int(p.req.addr >> 8) < BRANCHES)
        shadow_known[p.bank].write(int(p.req.addr >> 8) * 256 + int(p.req.addr & 0xff), p.due - MEM_RSP_LATENCY + 1,
                                   p.req.wdata);
      if (p.due > cycle) responses_cut++;
    }
    model.reset();
    responses.clear();
    previous_known = false;
  } else {
    model.set_lut_own(lut_own);
    if (req.valid) {
      const int shadow = model.access_bank();
      if (!req.write && shadow == int(model.active_bank())) reads_before_done++;
      const MemRsp rsp = model.mem_access(req);
      responses.push_back({cycle + MEM_RSP_LATENCY, rsp, req, shadow, false, lut_own});
    }
    if (in.valid && !flush)
      for (int lane = 0; lane < 2; lane++) {
        index_seen[DpdActuatorModel::magnitude_index(in.sample[lane])] = true;
        band_index_seen[DpdActuatorModel::magnitude_index(band_a[lane])] = true;
        band_index_seen[256 + DpdActuatorModel::magnitude_index(band_b[lane])] = true;
        band_index_seen[512 + DpdActuatorModel::power_index(DpdActuatorModel::power(band_a[lane]) +
                                                            DpdActuatorModel::power(band_b[lane]))] = true;
      }
    model.set_bypass(bypass);
    model.set_flush(flush);
    model.set_swap_req(swap_req);
    model.set_swap_withdraw(withdraw);
    model.set_engine_write(engine_valid, engine_entry, engine_data);
    // the registers refuse signal source 3 and the model rejects it, so only the design sees it
    for (int b = 0; b < BRANCHES; b++) {
      DpdTap model_tap = tap[b];
      if (model_tap.source == 3) model_tap.source = 0;
      model.set_tap(b, model_tap);
    }
    SplitBeat split;
    split.beat = in;
    for (int lane = 0; model_bands && lane < 2; lane++) {
      split.band_a[lane] = band_a[lane];
      split.band_b[lane] = band_b[lane];
    }
    expected = model.step(split);

    // bench's own record: the write lands in the bank that is shadow in the next clock
    if (engine_valid) {
      const int shadow = model.active_bank() ? 0 : 1;
      for (int b = 0; b < BRANCHES; b++) shadow_known[shadow].write(b * 256 + (engine_entry & 0xff), cycle + 1, engine_data[b]);
      engine_writes++;
    }
    if (withdraw) withdrawals++;
  }

  // design side of the clock
  drive();
  top->i_clk = 0;
  top->eval();
  sample();
  if (req.valid && rst_n) responses.back().pending_seen = seen.swap_pending;
  if (rst_n) compare();
  top->i_clk = 1;
  top->eval();
  context->timeInc(1);

  if (rst_n && model.events().swap_done) {
    for (int b = 0; b < BRANCHES; b++) {
      const DpdTap &active = model.events().tap_active[b];
      pair_active[active.source * 4 + active.index] = true;
    }
    if (swap_req) requests_at_done++;
    swaps++;
    last_flip_cycle = cycle;
  }
  req = MemReq{};
  swap_req = false;
  withdraw = false;
  engine_valid = false;
  cycle++;
}

void Bench::compare() {
  const auto &ev = model.events();

  // markers and valid are control and always compared
  if (out.valid != expected.valid || out.sym != expected.sym || out.flip != expected.flip ||
      out.dl != expected.dl)
    fail(format("markers seen v%d s%d f%d d%d expected v%d s%d f%d d%d", out.valid, out.sym,
                out.flip, out.dl, expected.valid, expected.sym, expected.flip, expected.dl));

  if (!expected.valid || compare_samples) {
    if (expected.valid) samples_compared += 2;
    for (int lane = 0; lane < 2; lane++)
      if (out.sample[lane] != expected.sample[lane])
        fail(format("lane %d sample seen (%d, %d) expected (%d, %d), valid %d", lane,
                    out.sample[lane].i, out.sample[lane].q, expected.sample[lane].i,
                    expected.sample[lane].q, expected.valid));
  }
  if (compare_samples) {
    if (seen.sat != ev.sat) fail(format("o_sat %d expected %d", seen.sat, ev.sat));
    sat_events += ev.sat;
  }

  // own rules of the swap outputs, from the design's previous clock
  if (previous_known) {
    if (seen.swap_done) {
      if (seen.bank == previous_bank || !previous_pending || seen.swap_pending)
        fail("o_swap_done without a bank flip out of a pending swap");
      for (int b = 0; b < BRANCHES; b++)
        if (!(seen.tap_active[b] == previous_tap[b])) fail(format("o_tap_active[%d] is not the i_tap of the swap", b));
    } else if (seen.bank != previous_bank) {
      fail("o_bank flipped without o_swap_done");
    }
  }
  previous_known = true;
  previous_bank = seen.bank;
  previous_pending = seen.swap_pending;
  for (int b = 0; b < BRANCHES; b++) previous_tap[b] = tap[b];

  if (seen.swap_pending != ev.swap_pending)
    fail(format("o_swap_pending %d expected %d", seen.swap_pending, ev.swap_pending));
  if (seen.swap_done != ev.swap_done)
    fail(format("o_swap_done %d expected %d", seen.swap_done, ev.swap_done));
  if (seen.bank != ev.bank) fail(format("o_bank %d expected %d", seen.bank, ev.bank));
  for (int b = 0; b < BRANCHES; b++) {
    DpdTap expected_tap = ev.tap_active[b];
    if (source_three && seen.tap_active[b].source == 3 && expected_tap.source == 0) expected_tap.source = 3;
    if (!(seen.tap_active[b] == expected_tap))
      fail(format("o_tap_active[%d] mem %d lag %d source %d index %d expected mem %d lag %d source %d index %d", b,
                  seen.tap_active[b].mem_delay, seen.tap_active[b].lag, seen.tap_active[b].source,
                  seen.tap_active[b].index, expected_tap.mem_delay, expected_tap.lag, expected_tap.source,
                  expected_tap.index));
  }

  // memory responses, exactly MEM_RSP_LATENCY clocks after the request
  if (!responses.empty() && responses.front().due == cycle) {
    const Pending p = responses.front();
    responses.pop_front();
    rsp_due = true;
    last_rsp = seen_rsp;
    last_req = p.req;
    if (!seen_rsp.valid) fail("memory response missing");
    if (seen_rsp.err != p.rsp.err)
      fail(format("memory %s 0x%03x err %d expected %d", p.req.write ? "write" : "read", p.req.addr,
                  seen_rsp.err, p.rsp.err));
    const int index = int(p.req.addr >> 8) * 256 + int(p.req.addr & 0xff);
    if ((p.req.write || p.rsp.err) && seen_rsp.rdata != 0)
      fail(format("rdata 0x%08x on a write or refused request", seen_rsp.rdata));
    if (int(p.req.addr >> 8) >= BRANCHES) {
      if (!seen_rsp.err) fail(format("access to branch %d answered without err", int(p.req.addr >> 8)));
    } else if (p.owned) {
      // own rule: every access while the engine owns the bank is refused
      if (!seen_rsp.err) fail(format("%s 0x%03x answered without err while owned", p.req.write ? "write" : "read", p.req.addr));
      owned_refusals++;
    } else if (p.req.write) {
      // own rule: a write is refused exactly when o_swap_pending was high in its clock
      if (seen_rsp.err != p.pending_seen)
        fail(format("write 0x%03x err %d with o_swap_pending %d in its clock", p.req.addr, seen_rsp.err,
                    p.pending_seen));
      if (p.rsp.err) refused_writes++;
      if (!p.rsp.err && last_flip_cycle != ~0ull && p.due - MEM_RSP_LATENCY == last_flip_cycle)
        writes_after_flip++;
      if (!p.rsp.err) shadow_known[p.bank].write(index, p.due - MEM_RSP_LATENCY + 1, p.req.wdata);
    } else if (!p.rsp.err) {
      const int64_t known = shadow_known[p.bank].at(index, p.due - MEM_RSP_LATENCY + 1);
      if (seen_rsp.rdata != p.rsp.rdata && known >= 0)
        fail(format("memory read 0x%03x data 0x%08x expected 0x%08x", p.req.addr, seen_rsp.rdata,
                    p.rsp.rdata));
      // bench's own record, independent of the model
      if (known >= 0 && seen_rsp.rdata != uint32_t(known))
        fail(format("memory read 0x%03x data 0x%08x, last accepted write 0x%08x", p.req.addr,
                    seen_rsp.rdata, uint32_t(known)));
    }
  } else if (seen_rsp.valid) {
    fail("memory response without a request");
  }
}

void Bench::do_reset(int length) {
  rst_n = false;
  in = Beat{};
  for (int k = 0; k < length; k++) clock();
  rst_n = true;
}

// stimulus

Iq random_sample(Bench &bench, int mode) {
  Iq s;
  switch (mode) {
    case 0:
      s.i = int16_t(bench.rand_int(-32768, 32767));
      s.q = int16_t(bench.rand_int(-32768, 32767));
      break;
    case 1: {
      const double magnitude = std::uniform_real_distribution<double>(0, 1.05)(bench.rng);
      const double phase = std::uniform_real_distribution<double>(0, 6.283185307179586)(bench.rng);
      s.i = int16_t(std::max(-32768.0, std::min(32767.0, std::round(magnitude * 32768 * std::cos(phase)))));
      s.q = int16_t(std::max(-32768.0, std::min(32767.0, std::round(magnitude * 32768 * std::sin(phase)))));
      break;
    }
    case 2:
      s.i = int16_t(bench.rand_int(-600, 600));
      s.q = int16_t(bench.rand_int(-600, 600));
      break;
    default: {
      static const int16_t edges[] = {-32768, -32767, -1, 0, 1, 32767, 16384, -16384, 23170, -23170};
      s.i = edges[bench.rand_int(0, 9)];
      s.q = edges[bench.rand_int(0, 9)];
      break;
    }
  }
  return s;
}

// u_A and u_B of one sample, independent of u: mostly moderate levels, some full-range
// 17-bit parts, some clamp edges and some joint magnitudes near full scale
void random_bands(Bench &bench, BandIq &a, BandIq &b) {
  static const int32_t edges[] = {-65536, -32769, -32768, -32767, -1, 0, 1, 32767, 32768, 65535, 23170, -23170};
  auto polar = [&](double magnitude) {
    const double phase = std::uniform_real_distribution<double>(0, 6.283185307179586)(bench.rng);
    return BandIq{int32_t(std::lround(magnitude * std::cos(phase))), int32_t(std::lround(magnitude * std::sin(phase)))};
  };
  const int mode = bench.rand_int(0, 9);
  if (mode < 5) {
    a = polar(std::uniform_real_distribution<double>(0, 0.75)(bench.rng) * 32768);
    b = polar(std::uniform_real_distribution<double>(0, 0.75)(bench.rng) * 32768);
  } else if (mode < 7) {
    a = BandIq{bench.rand_int(-65536, 65535), bench.rand_int(-65536, 65535)};
    b = BandIq{bench.rand_int(-65536, 65535), bench.rand_int(-65536, 65535)};
  } else if (mode < 9) {
    // joint power near 2^30, where the joint index reaches its clamp
    const double joint = std::uniform_real_distribution<double>(0.99, 1.01)(bench.rng) * 32768;
    const double angle = std::uniform_real_distribution<double>(0, 1.5707963267948966)(bench.rng);
    a = polar(joint * std::cos(angle));
    b = polar(joint * std::sin(angle));
  } else {
    a = BandIq{edges[bench.rand_int(0, 11)], edges[bench.rand_int(0, 11)]};
    b = BandIq{edges[bench.rand_int(0, 11)], edges[bench.rand_int(0, 11)]};
  }
}

struct Source {
  int sym_min = 40;
  int sym_max = 200;
  double gap_chance = 0.0;
  double dl_toggle = 0.2;
  double flip_chance = 0.3;
  bool constant = false;
  Iq constant_value;
  int until_sym = 0;
  bool dl = true;

  Beat next(Bench &bench) {
    Beat b;
    if (gap_chance > 0 && bench.chance(gap_chance)) return b;
    b.valid = true;
    if (until_sym <= 0) {
      b.sym = true;
      b.flip = bench.chance(flip_chance);
      if (bench.chance(dl_toggle)) dl = !dl;
      until_sym = bench.rand_int(sym_min, sym_max);
    }
    until_sym--;
    b.dl = dl;
    for (int lane = 0; lane < 2; lane++) {
      if (constant)
        b.sample[lane] = constant_value;
      else
        b.sample[lane] = random_sample(bench, bench.rand_int(0, 9) < 6 ? 1 : bench.rand_int(0, 3));
      random_bands(bench, bench.band_a[lane], bench.band_b[lane]);
    }
    return b;
  }
};

uint32_t random_lut_word(Bench &bench, int branch, int style) {
  switch (style) {
    case 0: {
      // near-identity main branch, small memory terms
      const int base = branch == 0 ? 16384 : 0;
      const int spread = branch == 0 ? 3000 : 1200;
      const int i = base + bench.rand_int(-spread, spread);
      const int q = bench.rand_int(-spread, spread);
      return pack_iq(Iq{int16_t(i), int16_t(q)});
    }
    case 1:
      return uint32_t(bench.rng());
    default: {
      const int i = bench.rand_int(-32768, 32767);
      return pack_iq(Iq{int16_t(i), int16_t(bench.rand_int(-32768, 32767))});
    }
  }
}

// write every entry of every branch of the shadow bank, one request per clock
void fill_shadow(Bench &bench, Source *source, const std::function<uint32_t(int, int)> &word) {
  for (int b = 0; b < BRANCHES; b++)
    for (int e = 0; e < 256; e++) {
      bench.req = MemReq{true, true, lut_addr(b, e), word(b, e)};
      if (source) bench.in = source->next(bench);
      bench.clock();
    }
}

// one engine write of every branch, with junk in the unused branch slots and the chain field
void engine_write(Bench &bench, int entry, int style) {
  bench.engine_valid = true;
  bench.engine_entry = entry;
  bench.engine_chain = bench.rand_int(0, 3);
  for (int b = 0; b < NUM_BRANCHES_MAX; b++)
    bench.engine_data[b] = b < BRANCHES ? random_lut_word(bench, b, style) : uint32_t(bench.rng());
}

void random_taps(Bench &bench) {
  for (int b = 0; b < BRANCHES; b++) {
    bench.tap[b].mem_delay = bench.rand_int(0, 3);
    bench.tap[b].lag = bench.rand_int(-2, 2);
    bench.tap[b].source = bench.band_sources ? bench.rand_int(0, 2) : 0;
    bench.tap[b].index = bench.band_sources ? bench.rand_int(0, 3) : 0;
  }
}

// request a swap and run the source until it completes
void swap_now(Bench &bench, Source &source) {
  if (bench.model.events().swap_pending) bench.fail("bench error: swap already pending");
  bench.swap_req = true;
  for (int k = 0;; k++) {
    bench.in = source.next(bench);
    bench.clock();
    if (bench.model.events().swap_done) break;
    if (k > 20 * source.sym_max + 100) bench.fail("swap did not complete");
  }
}

// reset, then load both banks so every compared sample is known
void bring_up(Bench &bench, Source &source, int style) {
  bench.do_reset(8);
  bench.in = Beat{};
  bench.clocks(4);
  for (int pass = 0; pass < 2; pass++) {
    fill_shadow(bench, nullptr, [&](int b, int) { return random_lut_word(bench, b, style); });
    bench.clocks(MEM_RSP_LATENCY);
    swap_now(bench, source);
  }
  fill_shadow(bench, nullptr, [&](int b, int) { return random_lut_word(bench, b, style); });
  bench.clocks(MEM_RSP_LATENCY);
}

// tests

void test_mem_access(Bench &bench) {
  bench.do_reset(8);
  std::vector<int64_t> mirror(BRANCHES * 256, -1);
  int reads = 0;
  for (int k = 0; k < 6000; k++) {
    const int b = bench.rand_int(0, BRANCHES - 1);
    const int e = bench.chance(0.3) ? bench.rand_int(0, 3) : bench.rand_int(0, 255);
    const int index = b * 256 + e;
    if (bench.chance(0.8)) {
      if (mirror[index] < 0 || bench.chance(0.5)) {
        bench.req = MemReq{true, true, lut_addr(b, e), uint32_t(bench.rng())};
        mirror[index] = bench.req.wdata;
      } else {
        bench.req = MemReq{true, false, lut_addr(b, e), 0};
        reads++;
      }
    }
    bench.clock();
  }
  bench.clocks(MEM_RSP_LATENCY + 2);

  // branches beyond the build answer err, and a refused write must not alias into a real branch
  int refused = 0;
  for (int b = BRANCHES; b < 16; b++)
    for (int k = 0; k < 20; k++) {
      bench.req = MemReq{true, bench.chance(0.5), lut_addr(b, bench.rand_int(0, 255)), uint32_t(bench.rng())};
      bench.clock();
      refused++;
    }
  bench.clocks(MEM_RSP_LATENCY + 2);
  if (BRANCHES < 16 && refused == 0) bench.fail("bench error: no out-of-range access");

  // read everything back, back to back
  for (int index = 0; index < BRANCHES * 256; index++) {
    if (mirror[index] < 0) continue;
    bench.req = MemReq{true, false, lut_addr(index / 256, index % 256), 0};
    bench.clock();
    reads++;
  }
  bench.clocks(MEM_RSP_LATENCY + 2);
  if (reads < 1000) bench.fail(format("only %d reads", reads));
}

struct RandomOptions {
  int clocks = 200000;
  int style = 0;
  double write_chance = 0.3;
  double read_chance = 0.1;
  double bypass_toggle = 0.0;
  double flush_chance = 0.0;
  double swap_chance = 0.01;
  double tap_change = 0.001;
  double tap_change_pending = 0.0;
  double gap_chance = 0.0;
  double own_toggle = 0.0;
  double engine_chance = 0.5;
  double withdraw_chance = 0.0;
  int min_swaps = 10;
  int min_sat = 0;
};

void run_random(Bench &bench, const RandomOptions &options) {
  Source source;
  source.gap_chance = options.gap_chance;
  random_taps(bench);
  bring_up(bench, source, options.style);
  bench.compare_samples = true;

  int flush_left = 0;
  bool flush_idle = true;
  int quiet = 0;
  for (int k = 0; k < options.clocks; k++) {
    const auto &ev = bench.model.events();
    bench.in = source.next(bench);

    // upstream units send idle beats during a flush, but the actuator must
    // remove live ones too, so half the flushes keep the source running
    bool flush_ended = false;
    if (flush_left > 0) {
      flush_left--;
      bench.flush = flush_left > 0;
      flush_ended = !bench.flush;
      if (bench.flush && flush_idle) bench.in = Beat{};
    } else if (options.flush_chance > 0 && bench.chance(options.flush_chance)) {
      flush_left = bench.rand_int(1, 40);
      flush_idle = bench.chance(0.5);
      bench.flush = true;
      if (flush_idle) bench.in = Beat{};
      if (ev.swap_pending) bench.flush_with_pending++;
    }

    if (options.bypass_toggle > 0 && bench.chance(options.bypass_toggle)) bench.bypass = !bench.bypass;

    // the register file refuses a request and tap writes while pending, and may
    // send the next request in the clock of o_swap_done
    quiet = quiet > 0 ? quiet - 1 : 0;
    const bool done_clock = ev.swap_pending && !bench.model.swap_pending();
    if (!bench.model.swap_pending() && quiet == 0) {
      if (bench.chance(options.tap_change)) random_taps(bench);
      if (bench.chance(done_clock ? 0.2 : options.swap_chance)) {
        bench.swap_req = true;
        quiet = 2;
      }
    } else {
      // the register file never sends these; the actuator ignores the request
      // and takes the delays as they are one clock after the decision
      if (bench.chance(0.02)) bench.swap_req = true;
      if (bench.chance(options.tap_change_pending)) random_taps(bench);
    }

    // writes are hammered around a pending swap to probe the refusal edges
    const bool near_swap = ev.swap_pending || bench.cycle - bench.last_flip_cycle < 3;
    const double write_chance = near_swap ? 0.5 : options.write_chance;
    const double read_chance = near_swap ? 0.9 : options.read_chance;
    if (bench.chance(write_chance)) {
      const int b = bench.rand_int(0, BRANCHES - 1);
      bench.req = MemReq{true, true, lut_addr(b, bench.rand_int(0, 255)),
                         random_lut_word(bench, b, options.style)};
    } else if (bench.chance(read_chance)) {
      bench.req = MemReq{true, false, lut_addr(bench.rand_int(0, BRANCHES - 1), bench.rand_int(0, 255)), 0};
    }
    // engine ownership periods with writes of its own and, rarely, withdrawals
    if (options.own_toggle > 0 && bench.chance(options.own_toggle)) bench.lut_own = !bench.lut_own;
    if (bench.lut_own && !bench.model.swap_pending() && bench.chance(options.engine_chance))
      engine_write(bench, bench.rand_int(0, 255), options.style);
    if (options.withdraw_chance > 0 && bench.chance(ev.swap_pending ? options.withdraw_chance : 0.001))
      bench.withdraw = true;

    if (flush_ended && !bench.req.valid)
      bench.req = MemReq{true, false, lut_addr(bench.rand_int(0, BRANCHES - 1), bench.rand_int(0, 255)), 0};
    bench.clock();
  }
  bench.flush = false;
  bench.in = Beat{};
  bench.clocks(bench.model.latency() + MEM_RSP_LATENCY + 2);

  if (bench.swaps < options.min_swaps) bench.fail(format("only %d swaps", bench.swaps));
  if (bench.refused_writes < 1) bench.fail("no write was refused");
  if (bench.writes_after_flip < 1) bench.fail("no write accepted in the clock of a flip");
  if (bench.sat_events < options.min_sat) bench.fail(format("only %d saturations", bench.sat_events));
  if (bench.reads_before_done < 1) bench.fail("no read in the clock before o_swap_done");
  if (bench.requests_at_done < 1) bench.fail("no swap request in the clock of o_swap_done");
  const auto unseen = std::count(bench.index_seen.begin(), bench.index_seen.end(), false);
  if (unseen) bench.fail(format("%d table indices never addressed", int(unseen)));
}

// every branch on u and idx(u) with u_A and u_B running: the release 1.0 actuator, which the model
// gives without the bands
void test_random(Bench &bench) {
  RandomOptions options;
  options.style = 0;
  bench.band_sources = false;
  bench.model_bands = false;
  run_random(bench, options);
}

// random signal and index sources on every branch, changed between swaps, and every index of
// u_A, u_B and the joint power addressed
void test_random_bands(Bench &bench) {
  RandomOptions options;
  options.style = 0;
  options.tap_change = 0.01;
  run_random(bench, options);
  const auto unseen = std::count(bench.band_index_seen.begin(), bench.band_index_seen.end(), false);
  if (unseen) bench.fail(format("%d band or joint indices never addressed", int(unseen)));
  const auto unused = std::count(bench.pair_active.begin(), bench.pair_active.end(), false);
  if (unused) bench.fail(format("%d pairs of signal and index source never active", int(unused)));
}

void test_random_wide(Bench &bench) {
  RandomOptions options;
  options.style = 2;
  options.clocks = 100000;
  options.min_sat = 100;
  options.gap_chance = 0.05;
  run_random(bench, options);
}

void test_tap_while_pending(Bench &bench) {
  RandomOptions options;
  options.clocks = 100000;
  options.tap_change_pending = 0.3;
  run_random(bench, options);
}

void test_bypass(Bench &bench) {
  RandomOptions options;
  options.clocks = 100000;
  options.bypass_toggle = 0.002;
  options.gap_chance = 0.03;
  options.min_sat = 0;
  run_random(bench, options);
}

void test_flush(Bench &bench) {
  RandomOptions options;
  options.clocks = 150000;
  options.flush_chance = 0.004;
  options.swap_chance = 0.03;
  run_random(bench, options);
  if (bench.flush_with_pending < 3)
    bench.fail(format("only %d flushes with a swap pending", bench.flush_with_pending));
}

void test_bank_signature(Bench &bench) {
  // bank 0 answers in I and bank 1 in Q, one bit per branch, so any mix is visible
  const int full = (1 << BRANCHES) - 1;
  Source source;
  source.sym_min = 20;
  source.sym_max = 90;
  source.constant = true;
  source.constant_value = Iq{16384, 0};
  bench.band_sources = false;
  random_taps(bench);

  bench.do_reset(8);
  bench.in = Beat{};
  bench.clocks(4);
  auto signature = [&](int bank, int branch) {
    return bank == 0 ? pack_iq(Iq{int16_t(1 << branch), 0}) : pack_iq(Iq{0, int16_t(1 << branch)});
  };
  for (int pass = 0; pass < 2; pass++) {
    const int shadow = bench.model.active_bank() ? 0 : 1;
    fill_shadow(bench, nullptr, [&](int b, int) { return signature(shadow, b); });
    bench.clocks(MEM_RSP_LATENCY);
    swap_now(bench, source);
  }

  int valid_run = 0;
  int checked = 0;
  int bank_seen = -1;
  bool expect_change = true;
  int quiet = 0;
  bench.compare_samples = true;
  for (int k = 0; k < 100000; k++) {
    const auto &ev = bench.model.events();
    bench.in = source.next(bench);
    quiet = quiet > 0 ? quiet - 1 : 0;
    if (!ev.swap_pending && quiet == 0 && bench.chance(0.02)) {
      bench.swap_req = true;
      quiet = 2;
    }
    if (bench.model.swap_pending() && bench.chance(0.8)) {
      // garbage that would break the signature if it were accepted
      bench.req = MemReq{true, true, lut_addr(bench.rand_int(0, BRANCHES - 1), bench.rand_int(0, 255)),
                         uint32_t(bench.rng()) | 0x00010001u};
    } else if (!bench.model.swap_pending() && bench.chance(0.3)) {
      const int shadow = bench.model.access_bank();
      const int b = bench.rand_int(0, BRANCHES - 1);
      bench.req = MemReq{true, true, lut_addr(b, bench.rand_int(0, 255)), signature(shadow, b)};
    }
    if (ev.swap_pending) expect_change = true;
    bench.clock();

    // own check on the design output
    const Beat &out = bench.out;
    if (!out.valid) {
      valid_run = 0;
      continue;
    }
    valid_run++;
    if (valid_run < 8) continue;
    int pair_bank = -1;
    for (int lane = 0; lane < 2; lane++) {
      const Iq s = out.sample[lane];
      int lane_bank;
      if (s.i == full && s.q == 0)
        lane_bank = 0;
      else if (s.i == 0 && s.q == full)
        lane_bank = 1;
      else
        bench.fail(format("mixed bank: lane %d output (%d, %d)", lane, s.i, s.q));
      if (pair_bank >= 0 && lane_bank != pair_bank) bench.fail("the two lanes of a pair use different banks");
      pair_bank = lane_bank;
    }
    if (bank_seen >= 0 && pair_bank != bank_seen) {
      if (!out.sym) bench.fail("bank changed on a pair without sym");
      if (!expect_change) bench.fail("bank changed without a swap request");
      expect_change = false;
    }
    bank_seen = pair_bank;
    checked++;
  }
  if (bench.swaps < 20) bench.fail(format("only %d swaps", bench.swaps));
  if (checked < 90000) bench.fail(format("only %d pairs checked", checked));
}

void test_pending_refusal(Bench &bench) {
  Source source;
  source.sym_min = 150;
  source.sym_max = 300;
  random_taps(bench);
  bring_up(bench, source, 0);
  bench.compare_samples = true;

  for (int round = 0; round < 12; round++) {
    const int active = bench.model.active_bank() ? 1 : 0;

    bench.swap_req = true;
    bench.in = source.next(bench);
    bench.clock();
    int refused = 0;
    uint64_t done_cycle = 0;
    for (int k = 0; k < 2000; k++) {
      const int b = bench.rand_int(0, BRANCHES - 1);
      bench.req = MemReq{true, true, lut_addr(b, bench.rand_int(0, 255)), uint32_t(bench.rng())};
      bench.in = source.next(bench);
      bench.clock();
      if (bench.rsp_due && bench.last_req.write && bench.last_rsp.err) refused++;
      if (bench.seen.swap_done && done_cycle == 0) done_cycle = bench.cycle;
      if (done_cycle && bench.cycle > done_cycle + MEM_RSP_LATENCY + 2) break;
    }
    if (!done_cycle) bench.fail("swap did not complete");
    if (refused < 1) bench.fail("no write refused while pending");
    bench.clocks(MEM_RSP_LATENCY);

    // read back the new shadow bank, checked against the bench's own record of it
    const int shadow = bench.model.active_bank() ? 0 : 1;
    if (shadow != active) bench.fail("bank select did not flip");
    for (int index = 0; index < BRANCHES * 256; index++) {
      bench.req = MemReq{true, false, lut_addr(index / 256, index % 256), 0};
      bench.in = source.next(bench);
      bench.clock();
    }
    bench.clocks(MEM_RSP_LATENCY + 1);
  }
  if (bench.writes_after_flip < 6) bench.fail(format("only %d writes right after a flip", bench.writes_after_flip));
}

void test_saturation(Bench &bench) {
  Source source;
  source.constant = true;
  source.constant_value = Iq{29491, 0};
  bench.band_sources = false;
  random_taps(bench);
  bench.do_reset(8);
  bench.clocks(4);
  for (int pass = 0; pass < 2; pass++) {
    const int sign = pass == 0 ? 1 : -1;
    fill_shadow(bench, nullptr, [&](int, int) {
      return pack_iq(Iq{int16_t(sign > 0 ? 32767 : -32768), 0});
    });
    bench.clocks(MEM_RSP_LATENCY);
    swap_now(bench, source);
  }
  bench.compare_samples = true;

  // every branch gives about 1.8 on I, so every sample saturates
  for (int pass = 0; pass < 2; pass++) {
    const int expected_i = bench.model.events().bank ? 32767 : -32768;
    int saturated_clocks = 0;
    for (int k = 0; k < 600; k++) {
      bench.in = source.next(bench);
      if (source.until_sym < 5) source.until_sym = 1000;
      bench.clock();
      if (k < bench.model.latency() + 2) continue;
      if (!bench.out.valid) bench.fail("output not valid");
      for (int lane = 0; lane < 2; lane++)
        if (bench.out.sample[lane].i != expected_i || bench.out.sample[lane].q != 0)
          bench.fail(format("saturated output (%d, %d)", bench.out.sample[lane].i, bench.out.sample[lane].q));
      if (bench.seen.sat != 2) bench.fail(format("o_sat %d on a saturated pair", bench.seen.sat));
      saturated_clocks++;
    }
    if (saturated_clocks < 500) bench.fail("too few saturated clocks");
    swap_now(bench, source);
  }
}

// the sym beat enters at a chosen offset from the request; the swap must land
// at entry + 9 exactly when o_swap_pending is high seven clocks after entry
void test_swap_edges(Bench &bench) {
  Source source;
  random_taps(bench);
  bring_up(bench, source, 0);
  bench.compare_samples = true;
  source.sym_min = 100000;
  source.sym_max = 100000;
  source.until_sym = 100000;

  int landed = 0;
  for (int offset = -10; offset <= 6; offset++) {
    for (int k = 0; k < 30; k++) {
      bench.in = source.next(bench);
      bench.clock();
    }
    random_taps(bench);
    const uint64_t request = bench.cycle + 12;
    const uint64_t entry = request + offset;
    uint64_t done = 0;
    for (uint64_t c = bench.cycle; c < request + 40; c = bench.cycle) {
      if (c == request) bench.swap_req = true;
      if (c == entry) source.until_sym = 0;
      bench.in = source.next(bench);
      bench.clock();
      if (bench.seen.swap_done && !done) done = c;
    }
    const bool expect = offset >= -6;
    if (expect && done != entry + 9)
      bench.fail(format("offset %d: swap done at %" PRIu64 ", expected %" PRIu64, offset, done, entry + 9));
    if (!expect && done) bench.fail(format("offset %d: swap without a sym after the request", offset));
    if (!expect) {
      // a later sym completes it
      source.until_sym = 5;
      for (int k = 0; k < 30; k++) {
        bench.in = source.next(bench);
        bench.clock();
      }
      if (bench.seen.swap_pending) bench.fail("swap still pending after a later sym");
    } else {
      landed++;
    }
    source.until_sym = 100000;
  }
  if (landed != 13) bench.fail("bench error: edge count");
}

// a flush at every offset from the sym beat's entry; the swap lands at entry + 9
// only if no flush clock falls in entry to entry + 7
void test_flush_edges(Bench &bench) {
  Source source;
  random_taps(bench);
  bring_up(bench, source, 0);
  bench.compare_samples = true;
  source.sym_min = 100000;
  source.sym_max = 100000;
  source.until_sym = 100000;

  for (int length = 1; length <= 3; length++) {
    for (int offset = -4; offset <= 20; offset++) {
      for (int k = 0; k < 30; k++) {
        bench.in = source.next(bench);
        bench.clock();
      }
      random_taps(bench);
      bench.swap_req = true;
      bench.in = source.next(bench);
      bench.clock();
      const uint64_t entry = bench.cycle + 6;
      const uint64_t flush_start = entry + offset;
      bool killed = false;
      uint64_t done = 0;
      for (uint64_t c = bench.cycle; c < entry + 40; c = bench.cycle) {
        bench.flush = c >= flush_start && c < flush_start + length;
        if (bench.flush && c >= entry && c <= entry + 7) killed = true;
        if (bench.flush && bench.model.swap_pending()) bench.flush_with_pending++;
        if (c == entry) source.until_sym = 0;
        // the beat entering with the flush is driven too, because it must leave idle
        bench.in = source.next(bench);
        bench.clock();
        if (bench.seen.swap_done && !done) done = c;
      }
      bench.flush = false;
      if (!killed && done != entry + 9)
        bench.fail(format("flush %d at %d: swap done at %" PRIu64 ", expected %" PRIu64, length, offset, done,
                          entry + 9));
      if (killed && done) bench.fail(format("flush %d at %d: swap on a flushed sym", length, offset));
      if (killed) {
        source.until_sym = 3;
        for (int k = 0; k < 30; k++) {
          bench.in = source.next(bench);
          bench.clock();
        }
        if (bench.seen.swap_pending) bench.fail("swap still pending after the flush");
      }
      source.until_sym = 100000;
    }
  }
}

// full reset in mid-traffic, with and without a pending swap, then an access in
// the first clock after the reset
void test_reset(Bench &bench) {
  Source source;
  random_taps(bench);
  bring_up(bench, source, 0);
  bench.compare_samples = true;

  int reads_after_reset = 0;
  for (int round = 0; round < 24; round++) {
    const int run = bench.rand_int(50, 3000);
    for (int k = 0; k < run; k++) {
      bench.in = source.next(bench);
      if (!bench.model.swap_pending() && bench.chance(0.01)) bench.swap_req = true;
      if (bench.chance(k > run - 6 ? 0.8 : 0.3)) {
        const int b = bench.rand_int(0, BRANCHES - 1);
        bench.req = MemReq{true, bench.chance(0.5), lut_addr(b, bench.rand_int(0, 255)), random_lut_word(bench, b, 0)};
      }
      bench.clock();
    }
    if (round % 2 == 0 && !bench.model.swap_pending()) {
      bench.swap_req = true;
      bench.in = source.next(bench);
      bench.clock();
    }
    bench.rst_n = false;
    for (int k = bench.rand_int(1, 4); k > 0; k--) {
      if (bench.chance(0.5)) {
        const int b = bench.rand_int(0, BRANCHES - 1);
        bench.req = MemReq{true, bench.chance(0.5), lut_addr(b, bench.rand_int(0, 255)), uint32_t(bench.rng())};
      }
      bench.in = Beat{};
      bench.clock();
    }
    bench.rst_n = true;
    if (bench.model.events().swap_pending || bench.model.active_bank())
      bench.fail("bench error: model state after reset");

    // first clock after the reset
    const int b = bench.rand_int(0, BRANCHES - 1);
    bench.req = MemReq{true, false, lut_addr(b, bench.rand_int(0, 255)), 0};
    bench.in = source.next(bench);
    bench.clock();
    reads_after_reset++;
    if (bench.seen.bank || bench.seen.swap_pending) bench.fail("bank or pending not reset");
  }
  bench.clocks(MEM_RSP_LATENCY + 1);

  // the tables survive the reset: read back every word the bench knows
  for (int bank = 0; bank < 2; bank++) {
    if (bank == 1) {
      source.until_sym = 2;
      swap_now(bench, source);
    }
    for (int index = 0; index < BRANCHES * 256; index++) {
      bench.req = MemReq{true, false, lut_addr(index / 256, index % 256), 0};
      bench.in = source.next(bench);
      bench.clock();
    }
    bench.clocks(MEM_RSP_LATENCY + 1);
  }
  if (reads_after_reset < 24) bench.fail("bench error: reads after reset");
  if (bench.requests_in_reset < 5 || bench.responses_cut < 5)
    bench.fail(format("only %d requests in reset and %d responses cut by a reset", bench.requests_in_reset,
                      bench.responses_cut));
}

// the transfer function recomputed here from the bench's own record of the
// active tables, the input samples and LATENCY, without the model's pipeline
int formula_index(const Iq &s) {
  const double power = double(s.i) * s.i + double(s.q) * s.q;
  return std::min(255, int(std::floor(std::sqrt(power) / 128.0)));
}

void test_formula(Bench &bench) {
  Source source;
  bench.band_sources = false;
  random_taps(bench);
  bring_up(bench, source, 0);
  bench.compare_samples = true;
  source.sym_min = 100000;
  source.sym_max = 100000;
  source.until_sym = 100000;

  const int active = bench.model.active_bank() ? 1 : 0;
  for (int index = 0; index < BRANCHES * 256; index++)
    if (bench.shadow_known[active][index] < 0 && bench.shadow_known[1 - active][index] < 0)
      bench.fail("bench error: unknown table word");

  // the active bank was the shadow bank before the last swap
  const TableRecord &table = bench.shadow_known[active];
  std::vector<Iq> input;
  std::vector<Iq> output;
  const int clocks = 100000;
  std::vector<bool> bypass_of(clocks, false);
  for (int k = 0; k < clocks + DpdActuatorModel::LATENCY; k++) {
    bench.bypass = k < clocks && bench.chance(0.05);
    if (k < clocks) bypass_of[k] = bench.bypass;
    bench.in = source.next(bench);
    if (bench.chance(0.1)) bench.in.sample[bench.rand_int(0, 1)] = Iq{int16_t(-32768), int16_t(-32768)};
    input.push_back(bench.in.sample[0]);
    input.push_back(bench.in.sample[1]);
    bench.clock();
    if (k >= DpdActuatorModel::LATENCY) {
      output.push_back(bench.out.sample[0]);
      output.push_back(bench.out.sample[1]);
    }
  }
  bench.bypass = false;

  for (int n = 16; n < 2 * clocks; n++) {
    Iq expected;
    if (bypass_of[n / 2]) {
      expected = input[n];
    } else {
      int64_t sum_i = 0;
      int64_t sum_q = 0;
      for (int b = 0; b < BRANCHES; b++) {
        const Iq d = input[n - 2 - bench.tap[b].mem_delay];
        const Iq x = input[n - 2 - bench.tap[b].mem_delay - bench.tap[b].lag];
        const Iq g = unpack_iq(uint32_t(table[b * 256 + formula_index(x)]));
        sum_i += int64_t(d.i) * g.i - int64_t(d.q) * g.q;
        sum_q += int64_t(d.i) * g.q + int64_t(d.q) * g.i;
      }
      expected.i = int16_t(std::max<int64_t>(-32768, std::min<int64_t>(32767, (sum_i + 8192) >> 14)));
      expected.q = int16_t(std::max<int64_t>(-32768, std::min<int64_t>(32767, (sum_q + 8192) >> 14)));
    }
    if (output[n] != expected)
      bench.fail(format("sample %d: (%d, %d), formula gives (%d, %d)", n, output[n].i, output[n].q, expected.i,
                        expected.q));
  }
}

// model-only: the fixed-point actuator against its double-precision twin, which
// differ by the output rounding alone while nothing saturates
void test_float_twin(Bench &bench) {
  double worst = 0;
  for (int round = 0; round < 8; round++) {
    DpdActuatorModel fixed(BRANCHES);
    DpdActuatorFloatModel twin(BRANCHES);
    std::array<DpdTap, NUM_BRANCHES_MAX> taps{};
    for (int b = 0; b < BRANCHES; b++) {
      // the first round keeps every branch on u and idx(u)
      taps[b] = DpdTap{bench.rand_int(0, 3), bench.rand_int(-2, 2)};
      if (round > 0) {
        taps[b].source = bench.rand_int(0, 2);
        taps[b].index = bench.rand_int(0, 3);
      }
      fixed.set_tap(b, taps[b]);
      twin.set_tap(b, taps[b]);
      for (int e = 0; e < 256; e++) {
        const uint32_t word = random_lut_word(bench, b, 0);
        fixed.mem_access(MemReq{true, true, lut_addr(b, e), word});
        twin.set_lut_word(b, e, word);
      }
    }

    // swap the loaded bank in together with the delays
    Beat idle;
    idle.valid = true;
    fixed.set_swap_req(true);
    fixed.step(idle);
    fixed.set_swap_req(false);
    idle.sym = true;
    fixed.step(idle);
    idle.sym = false;
    for (int k = 0; k < DpdActuatorModel::LATENCY + 4; k++) fixed.step(idle);
    if (!fixed.active_bank() || !(fixed.events().tap_active[0] == taps[0])) bench.fail("bench error: model swap");

    std::deque<std::array<std::complex<double>, 2>> expected;
    for (int k = 0; k < 4000; k++) {
      SplitBeat in;
      in.beat.valid = true;
      for (int lane = 0; lane < 2; lane++) {
        Iq &sample = in.beat.sample[lane];
        sample = random_sample(bench, 1);
        sample.i = int16_t(sample.i / 2);
        sample.q = int16_t(sample.q / 2);
        random_bands(bench, in.band_a[lane], in.band_b[lane]);
        in.band_a[lane] = BandIq{in.band_a[lane].i / 2, in.band_a[lane].q / 2};
        in.band_b[lane] = BandIq{in.band_b[lane].i / 2, in.band_b[lane].q / 2};
      }
      std::array<std::complex<double>, 2> ideal;
      auto complex_of = [](int32_t i, int32_t q) { return std::complex<double>(i / 32768.0, q / 32768.0); };
      for (int lane = 0; lane < 2; lane++)
        ideal[lane] = twin.step(complex_of(in.beat.sample[lane].i, in.beat.sample[lane].q),
                                complex_of(in.band_a[lane].i, in.band_a[lane].q),
                                complex_of(in.band_b[lane].i, in.band_b[lane].q)) *
                      32768.0;
      expected.push_back(ideal);
      const Beat out = fixed.step(in);
      if (expected.size() <= size_t(DpdActuatorModel::LATENCY)) continue;
      const auto ideal_out = expected.front();
      expected.pop_front();
      if (k < DpdActuatorModel::LATENCY + 8 || fixed.events().sat) continue;
      for (int lane = 0; lane < 2; lane++) {
        worst = std::max({worst, std::fabs(ideal_out[lane].real() - out.sample[lane].i),
                          std::fabs(ideal_out[lane].imag() - out.sample[lane].q)});
        bench.samples_compared++;
      }
    }
  }
  if (bench.samples_compared < 40000) bench.fail("too few samples compared with the twin");
  if (worst > 0.5 + 1e-9) bench.fail(format("fixed point differs from the twin by %.3f LSB", worst));
}

// the engine fills the shadow bank while every bus access is refused; the bus reads it back
// once ownership is released, and the engine swaps it in with a last write in the request clock
void test_engine_write(Bench &bench) {
  Source source;
  random_taps(bench);
  bring_up(bench, source, 0);
  bench.compare_samples = true;

  for (int round = 0; round < 6; round++) {
    const int style = round % 3;
    const int first = bench.rand_int(0, BRANCHES - 1);
    bench.req = MemReq{true, true, lut_addr(first, bench.rand_int(0, 255)), random_lut_word(bench, first, style)};
    bench.in = source.next(bench);
    bench.clock();

    bench.lut_own = true;
    std::vector<int> order(256);
    for (int e = 0; e < 256; e++) order[e] = e;
    std::shuffle(order.begin(), order.end(), bench.rng);
    for (int e : order) {
      engine_write(bench, e, style);
      if (bench.chance(0.5)) {
        const int b = bench.rand_int(0, BRANCHES - 1);
        bench.req = MemReq{true, bench.chance(0.5), lut_addr(b, bench.rand_int(0, 255)), uint32_t(bench.rng())};
      }
      bench.in = source.next(bench);
      bench.clock();
      if (bench.chance(0.1)) {
        bench.in = source.next(bench);
        bench.clock();
      }
    }

    bench.lut_own = false;
    for (int index = 0; index < BRANCHES * 256; index++) {
      bench.req = MemReq{true, false, lut_addr(index / 256, index % 256), 0};
      bench.in = source.next(bench);
      bench.clock();
    }
    bench.clocks(MEM_RSP_LATENCY + 1);

    bench.lut_own = true;
    engine_write(bench, bench.rand_int(0, 255), style);
    swap_now(bench, source);
    bench.in = source.next(bench);
    bench.clock();
    bench.lut_own = false;
  }
  bench.in = Beat{};
  bench.clocks(bench.model.latency() + MEM_RSP_LATENCY + 2);
  if (bench.engine_writes < 6 * 257) bench.fail(format("only %d engine writes", bench.engine_writes));
  if (bench.owned_refusals < 300) bench.fail(format("only %d bus accesses refused while owned", bench.owned_refusals));
}

// bus accesses at every clock around the rise and the fall of i_lut_own, with an engine
// write of the same entry next to each edge
void test_own_edges(Bench &bench) {
  Source source;
  random_taps(bench);
  bring_up(bench, source, 0);
  bench.compare_samples = true;

  for (int offset = -3; offset <= 3; offset++) {
    for (int edge = 0; edge < 2; edge++) {
      const int branch = bench.rand_int(0, BRANCHES - 1);
      const int entry = bench.rand_int(0, 255);
      const uint64_t at = bench.cycle + 6;
      for (uint64_t c = bench.cycle; c < at + 6; c = bench.cycle) {
        // rise: owned from clock at, engine write in clock at; fall: owned until at - 1, engine write in at - 1
        bench.lut_own = edge == 0 ? c >= at : c < at;
        if (edge == 0 && c == at) engine_write(bench, entry, 0);
        if (edge == 1 && c + 1 == at) engine_write(bench, entry, 0);
        if (c == at + offset) {
          const bool write = bench.chance(0.5);
          bench.req = MemReq{true, write, lut_addr(branch, entry), write ? random_lut_word(bench, branch, 0) : 0};
        }
        bench.in = source.next(bench);
        bench.clock();
      }
      bench.lut_own = false;
      bench.clocks(2);
      for (int b = 0; b < BRANCHES; b++) {
        bench.req = MemReq{true, false, lut_addr(b, entry), 0};
        bench.in = source.next(bench);
        bench.clock();
      }
      bench.clocks(MEM_RSP_LATENCY + 1);
    }
  }
  if (bench.owned_refusals < 5) bench.fail(format("only %d accesses refused at the edges", bench.owned_refusals));
}

// a withdrawal in every clock from two before the request to four after the decision of the
// swap beat; only one in the select stage (decision + 1) or later leaves the swap to complete
void test_withdraw_edges(Bench &bench) {
  Source source;
  random_taps(bench);
  bring_up(bench, source, 0);
  bench.compare_samples = true;
  source.sym_min = 100000;
  source.sym_max = 100000;
  source.until_sym = 100000;

  int completed = 0;
  int cancelled = 0;
  for (int round = 0; round < 2; round++) {
    for (int offset = -12; offset <= 4; offset++) {
      for (int k = 0; k < 30; k++) {
        bench.in = source.next(bench);
        bench.clock();
      }
      random_taps(bench);
      const uint64_t request = bench.cycle + 4;
      const uint64_t entry = request + 3;
      const uint64_t decision = entry + 7;
      const uint64_t withdraw = decision + offset;
      uint64_t done = 0;
      for (uint64_t c = bench.cycle; c < decision + 30; c = bench.cycle) {
        if (c == request) bench.swap_req = true;
        if (c == withdraw) bench.withdraw = true;
        if (c == entry) source.until_sym = 0;
        // the second round lets the engine own the bank and write until the request
        bench.lut_own = round == 1;
        if (round == 1 && c <= request && !bench.model.swap_pending()) engine_write(bench, bench.rand_int(0, 255), 0);
        bench.in = source.next(bench);
        bench.clock();
        if (bench.seen.swap_done && !done) done = c;
        if (c == withdraw + 1 && withdraw >= request && withdraw <= decision && bench.seen.swap_pending)
          bench.fail(format("offset %d: o_swap_pending high in the clock after the withdrawal", offset));
      }
      const bool expect = withdraw < request || withdraw > decision;
      if (expect && done != entry + 9)
        bench.fail(format("offset %d: swap done at %" PRIu64 ", expected %" PRIu64, offset, done, entry + 9));
      if (!expect && done) bench.fail(format("offset %d: swap completed after a withdrawal", offset));
      if (!expect) {
        // a later sym finds nothing pending
        source.until_sym = 3;
        for (int k = 0; k < 30; k++) {
          bench.in = source.next(bench);
          bench.clock();
          if (bench.seen.swap_done) bench.fail(format("offset %d: withdrawn swap completed later", offset));
        }
        cancelled++;
      } else {
        completed++;
      }
      bench.lut_own = false;
      source.until_sym = 100000;
    }
  }
  if (completed != 12 || cancelled != 22) bench.fail("bench error: withdrawal edge count");
}

void test_engine_random(Bench &bench) {
  RandomOptions options;
  options.clocks = 150000;
  options.own_toggle = 0.002;
  options.withdraw_chance = 0.05;
  options.swap_chance = 0.03;
  run_random(bench, options);
  if (bench.engine_writes < 5000) bench.fail(format("only %d engine writes", bench.engine_writes));
  if (bench.withdrawals < 20) bench.fail(format("only %d withdrawals", bench.withdrawals));
}

// the port rules the module asserts: an engine write without ownership, one while a swap is
// pending, and a signal source of 3 at a swap must each fire an assertion
void test_assertions(Bench &bench) {
  static const char *const messages[] = {"no assertion on an engine write without i_lut_own",
                                         "no assertion on an engine write while a swap is pending",
                                         "no assertion on signal source 3 at a swap"};
  for (int round = 0; round < 3; round++) {
    Bench probe(bench.rng());
    probe.count_assertions();
    Source source;
    probe.do_reset(4);
    probe.clocks(4);
    const int before = probe.assertion_failures();
    if (round == 0) {
      engine_write(probe, 7, 0);
      probe.clocks(4);
    } else if (round == 2) {
      probe.source_three = true;
      probe.tap[probe.rand_int(0, BRANCHES - 1)].source = 3;
      source.until_sym = 4;
      probe.swap_req = true;
      for (int k = 0; k < 20; k++) {
        probe.in = source.next(probe);
        probe.clock();
      }
      if (probe.swaps != 1) bench.fail("bench error: no swap in the source probe");
    } else {
      probe.lut_own = true;
      probe.swap_req = true;
      probe.in = source.next(probe);
      probe.clock();
      for (int k = 0; k < 3; k++) {
        engine_write(probe, k, 0);
        probe.in = source.next(probe);
        probe.clock();
      }
      probe.clocks(4);
    }
    if (probe.assertion_failures() <= before) bench.fail(messages[round]);
  }
}

struct Test {
  const char *name;
  void (*run)(Bench &);
};

const Test TESTS[] = {
    {"mem_access", test_mem_access},
    {"random", test_random},
    {"random_bands", test_random_bands},
    {"random_wide", test_random_wide},
    {"bank_signature", test_bank_signature},
    {"pending_refusal", test_pending_refusal},
    {"saturation", test_saturation},
    {"bypass", test_bypass},
    {"tap_while_pending", test_tap_while_pending},
    {"flush", test_flush},
    {"swap_edges", test_swap_edges},
    {"flush_edges", test_flush_edges},
    {"reset", test_reset},
    {"formula", test_formula},
    {"float_twin", test_float_twin},
    {"engine_write", test_engine_write},
    {"own_edges", test_own_edges},
    {"withdraw_edges", test_withdraw_edges},
    {"engine_random", test_engine_random},
    {"assertions", test_assertions},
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
      for (const Test &test : TESTS) printf("dpd.%s.b%d\n", test.name, BRANCHES);
      return 0;
    }
  }

  int passed = 0;
  int failed = 0;
  for (const Test &test : TESTS) {
    if (only && strcmp(only, test.name)) continue;
    const std::string name = format("dpd.%s.b%d", test.name, BRANCHES);
    uint64_t test_seed = seed * 7919 + BRANCHES;
    for (const char *c = test.name; *c; c++) test_seed = test_seed * 31 + uint8_t(*c);
    try {
      Bench bench(test_seed);
      test.run(bench);
      printf("PASS %s (%" PRIu64 " clocks, %" PRIu64 " samples compared, %d swaps, %d writes refused, %d saturations)\n",
             name.c_str(), bench.cycle, bench.samples_compared, bench.swaps, bench.refused_writes, bench.sat_events);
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
