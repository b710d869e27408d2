#include "tb_env.h"

#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdio>

#include "crb_dfe_regs.h"

namespace tb {

bool verbose = false;

namespace {
std::vector<std::string> arguments;
}

void set_plusargs(int argc, char **argv) { arguments.assign(argv + 1, argv + argc); }

std::string plusarg(const std::string &name) {
  const std::string prefix = "+" + name + "=";
  for (const auto &arg : arguments)
    if (arg.compare(0, prefix.size(), prefix) == 0) return arg.substr(prefix.size());
  return "";
}

std::vector<TestCase> &test_registry() {
  static std::vector<TestCase> registry;
  return registry;
}

namespace {

uint32_t pack(int i, int q) { return (uint32_t(uint16_t(q)) << 16) | uint16_t(i); }

int clamp16(double value) {
  const long rounded = std::lround(value);
  return int(std::max(-32768L, std::min(32767L, rounded)));
}

const char *resp_name(int resp) {
  static const char *names[] = {"OKAY", "EXOKAY", "SLVERR", "DECERR"};
  return resp >= 0 && resp < 4 ? names[resp] : "none";
}

}  // namespace

uint32_t CarrierSource::sample(uint64_t n, Rng &rng) const {
  const double full = full_scale * amplitude;
  switch (pattern) {
    case Pattern::ZERO: return 0;
    case Pattern::TONE: {
      const double angle = 2.0 * M_PI * (freq * double(n)) + phase;
      return pack(clamp16(full * std::cos(angle)), clamp16(full * std::sin(angle)));
    }
    case Pattern::RANDOM: {
      const int span = int(full);
      return pack(span ? rng.range(-span, span) : 0, span ? rng.range(-span, span) : 0);
    }
    case Pattern::RAMP: {
      const int value = int(n % 4096) * 8 - 16384;
      return pack(value, -value);
    }
    case Pattern::FILE:
      if (!file || file->empty()) return 0;
      return (*file)[size_t((n + file_offset) % file->size())];
  }
  return 0;
}

bool TimingGen::strobe(uint64_t t) const {
  if (extra.count(t)) return true;
  if (!strobe_on || t < first) return false;
  return (t - first) % period == 0;
}

bool TimingGen::dl(uint64_t t) const {
  if (dl_always) return true;
  return ((t + dl_offset) % dl_period) < dl_high;
}

uint32_t AxiBurst::beat_addr(int beat) const {
  const uint32_t bytes = 1u << size;
  if (burst == 0) return addr;
  if (burst == 2) {
    const uint32_t span = bytes * uint32_t(beats);
    const uint32_t base = addr & ~(span - 1u);
    return base + ((addr - base + bytes * uint32_t(beat)) % span);
  }
  const uint32_t aligned = addr & ~(bytes - 1u);
  return beat == 0 ? addr : aligned + bytes * uint32_t(beat);
}

Env::Env(const std::string &test, uint64_t seed, uint64_t max_cycles)
    : test_(test), seed_(seed), max_cycles_(max_cycles), rng_(seed * 0x9e3779b97f4a7c15ull + 1) {
  context_ = std::make_unique<VerilatedContext>();
  const std::string reset_arg = "+verilator+rand+reset+2";
  const std::string seed_arg = format("+verilator+seed+%llu", (unsigned long long)(seed % 1000000 + 1));
  const char *argv[] = {"tb", reset_arg.c_str(), seed_arg.c_str()};
  context_->commandArgs(3, argv);
  context_->fatalOnError(false);
  top_ = std::make_unique<Vcrb_dfe_top>(context_.get());
  model_ = std::make_unique<crb::DfeModel>(sizes());
  for (const auto &unit : model_->stand_ins()) std::printf("reference model stand-in: %s\n", unit.c_str());

  // quiet inputs before the first edge
  top_->i_clk = 0;
  top_->i_rst_n = 0;
  top_->i_psel = 0;
  top_->i_penable = 0;
  top_->i_awvalid = 0;
  top_->i_wvalid = 0;
  top_->i_arvalid = 0;
  top_->i_bready = 1;
  top_->i_rready = 1;
  top_->eval();
}

Env::~Env() { top_->final(); }

crb::Sizes Env::sizes() const {
  crb::Sizes s;
  s.chains = CHAINS;
  s.carriers = CARRIERS;
  s.stages = STAGES;
  s.generators = GENERATORS;
  s.branches = BRANCHES;
  return s;
}

void Env::fail(const std::string &what) const {
  throw TestFailure(format("clock %llu: ", (unsigned long long)cycle_) + what);
}

void Env::reset(int clocks) {
  rst_asserted_ = true;
  run(uint64_t(clocks));
  rst_asserted_ = false;
}

void Env::run(uint64_t clocks) {
  for (uint64_t n = 0; n < clocks; n++) tick();
}

void Env::wait_until(const std::function<bool()> &done, uint64_t timeout, const std::string &what) {
  const uint64_t limit = cycle_ + timeout;
  while (!done()) {
    if (cycle_ >= limit) fail("timeout waiting for " + what);
    tick();
  }
}

// input drivers
void Env::drive_inputs() {
  in_reset_ = rst_asserted_;
  top_->i_rst_n = !rst_asserted_;
  const uint64_t t = since_reset();
  top_->i_symbol_strobe = !in_reset_ && timing.strobe(t);
  top_->i_tdd_dl_en = timing.dl(t);

  for (int c = 0; c < CHAINS; c++) {
    for (int k = 0; k < CARRIERS; k++) {
      CarrierSource &src = source[c][k];

      // a pause starts after the sample on offer is taken, because tvalid may not fall before that
      if (src.pause_every > 0 && cycle_ % uint64_t(src.pause_every) == 0) src.pause_due = true;
      if (!src.tvalid) {
        if (src.pause_due) {
          src.pause_due = false;
          src.pause_left = src.pause_length;
        }
        if (src.pause_left > 0) {
          src.pause_left--;
        } else if (rng_.chance(src.valid_prob)) {
          src.tvalid = true;
          src.tdata = src.sample(src.sent, rng_);
        }
      }
      top_->i_car_tvalid[c][k] = src.tvalid;
      top_->i_car_tdata[c][k] = src.tvalid ? src.tdata : uint32_t(rng_.next());
    }

    DacSink &sink_c = sink[c];
    switch (sink_c.mode) {
      case DacSink::Ready::ALWAYS: sink_c.tready = true; break;
      case DacSink::Ready::DROPS: sink_c.tready = !rng_.chance(sink_c.drop_prob); break;
      case DacSink::Ready::STRETCH:
        sink_c.tready = sink_c.stretch_every == 0 ||
                        (cycle_ % uint64_t(sink_c.stretch_every)) >= uint64_t(sink_c.stretch_length);
        break;
    }
    top_->i_dac_tready[c] = sink_c.tready;
  }

  top_->i_obs_tvalid = obs_on && obs.tvalid();
  top_->i_obs_tdata = obs_on ? obs.tdata() : 0;

  apb_drive();
  axi_drive();
}

void Env::check_reset_ports() {
  for (int c = 0; c < CHAINS; c++)
    for (int k = 0; k < CARRIERS; k++)
      check(!top_->o_car_tready[c][k], format("o_car_tready[%d][%d] high in full reset", c, k));
  check(!top_->o_awready && !top_->o_wready && !top_->o_arready, "AXI ready high in full reset");
  check(!top_->o_pready, "o_pready high in full reset");
  for (int c = 0; c < CHAINS; c++) check(!top_->o_dac_tvalid[c], format("o_dac_tvalid[%d] high in full reset", c));
  check(!top_->o_obs_tready, "o_obs_tready high in full reset");
  check(!top_->o_bvalid && !top_->o_rvalid, "AXI bvalid or rvalid high in full reset");
  check(!top_->o_pslverr, "o_pslverr high in full reset");
  check(top_->o_prdata == 0, format("o_prdata %08x in full reset", top_->o_prdata));
  check(top_->o_obs_chain_sel == 0, format("o_obs_chain_sel %d in full reset", top_->o_obs_chain_sel));
  check(!top_->o_irq, "o_irq high in full reset");
  for (int c = 0; c < CHAINS; c++)
    check(top_->o_dac_tdata[c] == 0, format("o_dac_tdata[%d] %016llx in full reset", c,
                                            (unsigned long long)top_->o_dac_tdata[c]));
}

void Env::abort_transfers() {
  auto abort_all = [](std::deque<std::shared_ptr<AxiBurst>> &queue) {
    for (auto &b : queue) {
      b->aborted = true;
      b->done = true;
    }
    queue.clear();
  };
  if (!apb_hold_in_reset) {
    if (apb_active_) apb_queue_.push_front(apb_active_);
    for (auto &op : apb_queue_) {
      op->aborted = true;
      op->done = true;
    }
    apb_queue_.clear();
    apb_active_.reset();
    apb_gap_ = 0;
    apb_phase_ = 0;
  }
  abort_all(aw_queue_);
  abort_all(w_queue_);
  abort_all(b_queue_);
  abort_all(ar_queue_);
  abort_all(r_queue_);
  deferred_writes_.clear();
  awvalid_ = wvalid_ = arvalid_ = false;
  r_beat_ = 0;
  prev_bvalid_stall_ = prev_rvalid_stall_ = false;
  for (int c = 0; c < CHAINS; c++) dac_stall_[c] = false;
}

void Env::tick() {
  if (cycle_ >= max_cycles_) fail("watchdog: test ran past its cycle limit");

  drive_inputs();
  top_->i_clk = 0;
  top_->eval();
  if (context_->gotError()) fail("RTL assertion or $error, see the log above");

  if (in_reset_) {
    // the synchronous reset reaches registered ready outputs at the first edge
    if (reset_clocks_++ > 0) {
      check_reset_ports();
    } else if (cycle_ > 0) {
      for (int c = 0; c < CHAINS; c++)
        check(top_->o_dac_tvalid[c], format("o_dac_tvalid[%d] low in the first clock of full reset", c));
    }
    model_->reset();
    abort_transfers();

    // a held transfer counts its access clocks again from the first clock after reset
    if (apb_active_) apb_phase_ = 2;
  } else {
    reset_clocks_ = 0;
    crb::DfeInputs in;
    in.symbol_strobe = top_->i_symbol_strobe;
    in.tdd_dl_en = top_->i_tdd_dl_en;
    for (int c = 0; c < CHAINS; c++) {
      for (int k = 0; k < CARRIERS; k++) {
        in.car_tvalid[c][k] = top_->i_car_tvalid[c][k];
        in.car_tdata[c][k] = top_->i_car_tdata[c][k];
      }
      in.dac_tready[c] = top_->i_dac_tready[c];
    }
    in.apb = apb_apply_request();
    in.obs_tvalid = top_->i_obs_tvalid;
    in.obs_tdata = top_->i_obs_tdata;

    axi_sample_before_model();
    crb::DfeOutputs out;
    try {
      out = model_->step(in);
    } catch (const crb::ModelIncomplete &e) {
      fail(std::string("reference model incomplete: ") + e.what());
    }
    compare(out);
    apb_sample(out);
    axi_sample_after();

    for (int c = 0; c < CHAINS; c++) {
      for (int k = 0; k < CARRIERS; k++) {
        CarrierSource &src = source[c][k];
        if (src.tvalid && top_->o_car_tready[c][k]) {
          src.tvalid = false;
          src.sent++;
        }
      }
    }
    clocks_out_of_reset++;
  }

  // the observation path sees this clock's DAC beats and chain select
  if (obs_on) {
    uint64_t beats[TB_CHAINS];
    bool taken[TB_CHAINS];
    for (int c = 0; c < CHAINS; c++) {
      beats[c] = top_->o_dac_tdata[c];
      taken[c] = top_->o_dac_tvalid[c] && top_->i_dac_tready[c];
    }
    const uint64_t next = since_reset() + 1;
    obs.gap = next >= obs_gap_from && next < obs_gap_to;
    obs.step(beats, taken, top_->o_obs_chain_sel, top_->o_obs_tready);
  }
  for (auto &monitor : monitors) monitor();

  top_->i_clk = 1;
  top_->eval();
  if (context_->gotError()) fail("RTL assertion or $error, see the log above");
  if (context_->gotFinish()) fail("RTL called $finish");
  cycle_++;
  if (in_reset_) reset_end_ = cycle_;
}

void Env::finish() {
  wait_until([&] { return apb_idle() && axi_idle(); }, 20000, "the APB and AXI managers to drain");
}

// scoreboard
void Env::compare(const crb::DfeOutputs &out) {
  for (int c = 0; c < CHAINS; c++) {
    for (int k = 0; k < CARRIERS; k++) {
      const bool seen = top_->o_car_tready[c][k];
      if (seen != out.car_tready[c][k])
        fail(format("o_car_tready[%d][%d] expected %d seen %d", c, k, out.car_tready[c][k], seen));
    }

    const bool tvalid = top_->o_dac_tvalid[c];
    const uint64_t tdata = top_->o_dac_tdata[c];
    if (tvalid != out.dac_tvalid[c])
      fail(format("o_dac_tvalid[%d] expected %d seen %d", c, out.dac_tvalid[c], tvalid));
    // tvalid is a register, so it rises in the second clock after the reset
    check(tvalid || since_reset() == 0, format("o_dac_tvalid[%d] low outside full reset", c));
    check(!tvalid || since_reset() > 0, format("o_dac_tvalid[%d] high in the first clock after full reset", c));
    if (compare_dac && tdata != out.dac_tdata[c])
      fail(format("o_dac_tdata[%d] expected %016llx seen %016llx", c, (unsigned long long)out.dac_tdata[c],
                  (unsigned long long)tdata));
    if (compare_dac) {
      compared_beats++;
      if (tdata) compared_nonzero++;
    }

    // the held beat stays stable while the sink is not ready
    if (dac_stall_[c] && tdata != dac_prev_[c])
      fail(format("o_dac_tdata[%d] changed while tready was low", c));
    const bool tready = top_->i_dac_tready[c];
    dac_stall_[c] = tvalid && !tready;
    dac_prev_[c] = tdata;
    if (tvalid && tready) dac_beats[c]++;
    if (!tready) sink[c].low_clocks++;
    if (tvalid && tready) sink[c].accepted++;
  }
  if (since_reset() > 0) beat_clocks++;
  if (bool(top_->o_irq) != out.irq) fail(format("o_irq expected %d seen %d", out.irq, bool(top_->o_irq)));
  if (top_->o_obs_chain_sel != out.obs_chain_sel)
    fail(format("o_obs_chain_sel expected %d seen %d", out.obs_chain_sel, top_->o_obs_chain_sel));
  if (bool(top_->o_obs_tready) != out.obs_tready)
    fail(format("o_obs_tready expected %d seen %d", out.obs_tready, bool(top_->o_obs_tready)));
}

// APB manager
void Env::apb_queue(const std::shared_ptr<ApbOp> &op) { apb_queue_.push_back(op); }

std::shared_ptr<ApbOp> Env::apb_queue(bool write, uint16_t addr, uint32_t data, uint8_t strb) {
  auto op = std::make_shared<ApbOp>();
  op->write = write;
  op->addr = addr;
  op->wdata = data;
  op->strb = strb;
  apb_queue(op);
  return op;
}

void Env::apb_drive() {
  if (in_reset_ && !apb_hold_in_reset) {
    top_->i_psel = 0;
    top_->i_penable = 0;
    return;
  }
  if (!apb_active_) {
    if (apb_gap_ > 0) {
      apb_gap_--;
    } else if (!apb_queue_.empty()) {
      apb_active_ = apb_queue_.front();
      apb_queue_.pop_front();
      apb_phase_ = 1;
      apb_prot_ = uint8_t(rng_.next() & 7u);
      if (!apb_active_->write) apb_active_->wdata = uint32_t(rng_.next());
    }
  }
  if (!apb_active_) {
    top_->i_pprot = uint8_t(rng_.next() & 7u);
    top_->i_psel = 0;
    top_->i_penable = 0;
    top_->i_paddr = uint16_t(rng_.next());
    top_->i_pwdata = uint32_t(rng_.next());
    top_->i_pwrite = rng_.next() & 1u;
    top_->i_pstrb = uint8_t(rng_.next() & 0xfu);
    return;
  }
  const ApbOp &op = *apb_active_;
  top_->i_psel = 1;
  top_->i_penable = apb_phase_ >= 2;
  top_->i_pwrite = op.write;
  top_->i_paddr = op.addr;
  top_->i_pwdata = op.wdata;
  top_->i_pstrb = op.write ? op.strb : 0;
  top_->i_pprot = apb_prot_;
}

crb::ApbReq Env::apb_apply_request() {
  crb::ApbReq req;
  if (apb_active_ && apb_phase_ == 3) {
    req.valid = true;
    req.write = apb_active_->write;
    req.addr = apb_active_->addr;
    req.wdata = apb_active_->wdata;
    req.strb = apb_active_->write ? apb_active_->strb : 0;
  }
  return req;
}

void Env::apb_sample(const crb::DfeOutputs &out) {
  const bool pready = top_->o_pready;
  const bool pslverr = top_->o_pslverr;
  const uint32_t prdata = top_->o_prdata;

  const bool read_data = pready && apb_active_ && !apb_active_->write && !pslverr;
  if (!read_data && prdata != 0) fail(format("o_prdata %08x outside the ready clock of a read", prdata));

  if (!apb_active_ || apb_phase_ < 2) {
    check(!pready, "o_pready outside an access phase");
    if (apb_active_) apb_phase_++;
    return;
  }

  ApbOp &op = *apb_active_;
  const int access = apb_phase_ - 1;
  if (access == 2) {
    op.expected = out.apb;
    op.apply_clock = cycle_;
  }
  if (!pready) {
    if (access >= 4) fail(format("no o_pready in the 4th access clock (addr %04x)", op.addr));
    apb_phase_++;
    return;
  }
  if (access != 4) fail(format("o_pready in access clock %d, expected 4 (addr %04x)", access, op.addr));

  op.rdata = prdata;
  op.slverr = pslverr;
  op.done = true;
  if (verbose)
    std::printf("%llu APB %s %04x %08x strb %x -> %08x%s\n", (unsigned long long)cycle_, op.write ? "write" : "read ",
                op.addr, op.write ? op.wdata : op.rdata, op.strb, op.rdata, op.slverr ? " pslverr" : "");
  if (op.check) {
    if (op.slverr != op.expected.slverr)
      fail(format("APB %s %04x data %08x strb %x: pslverr expected %d seen %d", op.write ? "write" : "read",
                  op.addr, op.wdata, op.strb, op.expected.slverr, op.slverr));
    if (!op.write && ((op.rdata ^ op.expected.rdata) & op.expected.rmask))
      fail(format("APB read %04x: expected %08x (mask %08x) seen %08x", op.addr, op.expected.rdata,
                  op.expected.rmask, op.rdata));
  }
  apb_active_.reset();
  apb_phase_ = 0;
  apb_gap_ = apb_gap_max > 0 ? rng_.range(0, apb_gap_max) : 0;
}

bool Env::apb_write(uint16_t addr, uint32_t data, uint8_t strb) {
  auto op = apb_queue(true, addr, data, strb);
  wait_until([&] { return op->done; }, 1000, format("APB write %04x", addr));
  if (op->aborted) fail(format("APB write %04x aborted by reset", addr));
  return op->slverr;
}

void Env::apb_write_ok(uint16_t addr, uint32_t data) {
  if (apb_write(addr, data)) fail(format("APB write %04x data %08x refused", addr, data));
}

uint32_t Env::apb_read(uint16_t addr, bool *slverr) {
  auto op = apb_queue(false, addr);
  wait_until([&] { return op->done; }, 1000, format("APB read %04x", addr));
  if (op->aborted) fail(format("APB read %04x aborted by reset", addr));
  if (slverr) *slverr = op->slverr;
  return op->rdata;
}

// AXI manager
void Env::axi_queue(const std::shared_ptr<AxiBurst> &burst) {
  burst->resp.assign(size_t(burst->beats), -1);
  burst->expected.assign(size_t(burst->beats), -1);
  burst->rdata.assign(size_t(burst->beats), 0);
  burst->predicted.assign(size_t(burst->beats), -1);
  burst->predicted_data.assign(size_t(burst->beats), 0);
  burst->predicted_known.assign(size_t(burst->beats), true);
  if (burst->write) {
    burst->data.resize(size_t(burst->beats), 0);
    burst->strb.resize(size_t(burst->beats), 0xf);
    aw_queue_.push_back(burst);
    w_queue_.push_back(burst);
  } else {
    ar_queue_.push_back(burst);
  }
}

bool Env::axi_idle() const {
  return aw_queue_.empty() && w_queue_.empty() && b_queue_.empty() && ar_queue_.empty() && r_queue_.empty();
}

void Env::axi_wait(const std::shared_ptr<AxiBurst> &burst) {
  wait_until([&] { return burst->done; }, 4000 + 8 * uint64_t(burst->beats),
             format("AXI %s burst at %05x", burst->write ? "write" : "read", burst->addr));
  if (burst->aborted) fail(format("AXI burst at %05x aborted by reset", burst->addr));
}

std::shared_ptr<AxiBurst> Env::axi_write(uint32_t addr, const std::vector<uint32_t> &data, int burst_type,
                                         uint8_t id, uint8_t strb) {
  auto b = std::make_shared<AxiBurst>();
  b->write = true;
  b->addr = addr;
  b->beats = int(data.size());
  b->burst = burst_type;
  b->id = id;
  b->data = data;
  b->strb.assign(data.size(), strb);
  axi_queue(b);
  axi_wait(b);
  return b;
}

std::shared_ptr<AxiBurst> Env::axi_read(uint32_t addr, int beats, int burst_type, uint8_t id) {
  auto b = std::make_shared<AxiBurst>();
  b->addr = addr;
  b->beats = beats;
  b->burst = burst_type;
  b->id = id;
  axi_queue(b);
  axi_wait(b);
  return b;
}

void Env::axi_drive() {
  if (in_reset_) {
    top_->i_awvalid = 0;
    top_->i_wvalid = 0;
    top_->i_arvalid = 0;
    top_->i_bready = rng_.next() & 1u;
    top_->i_rready = rng_.next() & 1u;
    return;
  }
  if (!awvalid_ && !aw_queue_.empty() && rng_.chance(axi_valid_prob)) {
    awvalid_ = true;
    aw_since_ = cycle_;
  }
  if (!wvalid_ && !w_queue_.empty() && rng_.chance(axi_valid_prob)) wvalid_ = true;
  if (!arvalid_ && !ar_queue_.empty() && rng_.chance(axi_valid_prob)) {
    arvalid_ = true;
    ar_since_ = cycle_;
  }
  bready_ = rng_.chance(axi_ready_prob);
  rready_ = rng_.chance(axi_ready_prob);

  top_->i_awvalid = awvalid_;
  if (!aw_queue_.empty()) {
    const AxiBurst &b = *aw_queue_.front();
    top_->i_awid = b.id;
    top_->i_awaddr = b.addr;
    top_->i_awlen = uint8_t(b.beats - 1);
    top_->i_awsize = uint8_t(b.size);
    top_->i_awburst = uint8_t(b.burst);
  }
  top_->i_wvalid = wvalid_;
  if (!w_queue_.empty()) {
    const AxiBurst &b = *w_queue_.front();
    top_->i_wdata = b.data[size_t(b.beats_sent)];
    top_->i_wstrb = b.strb[size_t(b.beats_sent)];
    top_->i_wlast = b.beats_sent == b.beats - 1;
  } else {
    top_->i_wdata = uint32_t(rng_.next());
    top_->i_wlast = 0;
  }
  top_->i_arvalid = arvalid_;
  if (!ar_queue_.empty()) {
    const AxiBurst &b = *ar_queue_.front();
    top_->i_arid = b.id;
    top_->i_araddr = b.addr;
    top_->i_arlen = uint8_t(b.beats - 1);
    top_->i_arsize = uint8_t(b.size);
    top_->i_arburst = uint8_t(b.burst);
  }
  top_->i_bready = bready_;
  top_->i_rready = rready_;
}

// the answer crb_axi_mem gives itself, in the order of precedence, or -1 for a beat that reaches its unit
int Env::axi_precheck(const AxiBurst &b, int beat) {
  if (crb::RegModel::axi_burst_resp(b.addr, b.beats, b.size, b.burst) != crb::AXI_OKAY) return crb::AXI_SLVERR;
  const crb::AxiDecode decode = model_->regs().axi_decode(b.beat_addr(beat), b.write, 0xf, 2);
  if (decode.resp == crb::AXI_DECERR) return crb::AXI_DECERR;
  if (b.write && b.strb[size_t(beat)] != 0xf) return crb::AXI_SLVERR;
  return -1;
}

// the unit decides with its state in the current clock
int Env::axi_unit(const AxiBurst &b, int beat, uint32_t *rdata) {
  *rdata = 0;
  const uint32_t wdata = b.write ? b.data[size_t(beat)] : 0;
  return model_->axi_access(b.beat_addr(beat) & 0xfffffu, b.write, wdata, 0xf, uint8_t(b.size), rdata);
}

void Env::axi_sample_before_model() {
  w_fire_ = wvalid_ && top_->o_wready;
  r_fire_ = top_->o_rvalid && rready_;

  // a write beat reaches its unit in the clock after its W handshake
  for (auto &entry : deferred_writes_) {
    uint32_t unused;
    entry.first->expected[size_t(entry.second)] = axi_unit(*entry.first, entry.second, &unused);
  }
  deferred_writes_.clear();
  if (w_fire_) {
    auto b = w_queue_.front();
    const int pre = axi_precheck(*b, b->beats_sent);
    if (pre >= 0)
      b->expected[size_t(b->beats_sent)] = pre;
    else
      deferred_writes_.push_back({b, b->beats_sent});
  }

  // read beat k reaches its unit in clock H + 2 + k after the AR handshake in H while the manager keeps
  // pace, so the prediction is made then; with a throttled rready it is made at the R handshake
  if (!r_queue_.empty() && axi_ready_prob >= 1.0) {
    AxiBurst &b = *r_queue_.front();
    const uint64_t k = cycle_ - b.ar_clock - 2;
    if (cycle_ >= b.ar_clock + 2 && k < uint64_t(b.beats) && b.predicted[k] < 0) {
      const int pre = axi_precheck(b, int(k));
      uint32_t data = 0;
      b.predicted[k] = pre >= 0 ? pre : axi_unit(b, int(k), &data);
      b.predicted_data[k] = data;
      b.predicted_known[k] = model_->read_known();
    }
  }

  if (r_fire_) {
    if (r_queue_.empty()) fail("AXI read data with no read burst outstanding");
    AxiBurst &b = *r_queue_.front();
    const int beat = r_beat_;
    uint32_t expected_data = b.predicted_data[size_t(beat)];
    int expected = b.predicted[size_t(beat)];
    if (expected < 0) {
      expected = axi_precheck(b, beat);
      if (expected < 0) expected = axi_unit(b, beat, &expected_data);
      b.predicted_known[size_t(beat)] = model_->read_known();
    }
    b.expected[size_t(beat)] = expected;
    b.resp[size_t(beat)] = top_->o_rresp;
    b.rdata[size_t(beat)] = top_->o_rdata;
    if (top_->o_rid != b.id) fail(format("AXI rid %d, expected %d", top_->o_rid, b.id));
    if (bool(top_->o_rlast) != (beat == b.beats - 1))
      fail(format("AXI rlast %d on beat %d of %d", top_->o_rlast, beat, b.beats));
    if (b.check) {
      const uint32_t addr = b.beat_addr(beat);
      if (top_->o_rresp != expected)
        fail(format("AXI read %05x beat %d: rresp expected %s seen %s", addr, beat, resp_name(expected),
                    resp_name(top_->o_rresp)));
      if (expected == crb::AXI_OKAY && b.predicted_known[size_t(beat)] && top_->o_rdata != expected_data)
        fail(format("AXI read %05x: expected %08x seen %08x", addr, expected_data, uint32_t(top_->o_rdata)));
      if (top_->o_rresp != crb::AXI_OKAY && top_->o_rdata != 0)
        fail(format("AXI read %05x: data %08x on an error beat", addr, uint32_t(top_->o_rdata)));
    }
  }
}

void Env::axi_sample_after() {
  // the subordinate holds a response stable until it is taken
  const uint32_t bword = uint32_t(top_->o_bid) << 2 | top_->o_bresp;
  if (prev_bvalid_stall_ && (!top_->o_bvalid || bword != prev_bword_)) fail("AXI B changed while bready was low");
  const uint64_t rword = uint64_t(top_->o_rdata) << 8 | uint64_t(top_->o_rid) << 3 |
                         uint64_t(top_->o_rresp) << 1 | top_->o_rlast;
  if (prev_rvalid_stall_ && (!top_->o_rvalid || rword != prev_rword_)) fail("AXI R changed while rready was low");
  prev_bvalid_stall_ = top_->o_bvalid && !bready_;
  prev_rvalid_stall_ = top_->o_rvalid && !rready_;
  prev_bword_ = bword;
  prev_rword_ = rword;

  // bursts are served in the order their valid rose, a write first when both rose together, except that
  // a read chosen in the clock after a write response goes first
  if (awvalid_ && top_->o_awready && arvalid_ && ar_since_ < aw_since_)
    fail("AXI write burst accepted before an earlier read burst");
  if (arvalid_ && top_->o_arready && awvalid_ && aw_since_ <= ar_since_ && cycle_ != b_handshake_ + 2)
    fail("AXI read burst accepted before an earlier or simultaneous write burst");

  if (awvalid_ && top_->o_awready) {
    auto b = aw_queue_.front();
    aw_queue_.pop_front();
    b->aw_done = true;
    b_queue_.push_back(b);
    awvalid_ = false;
  }
  if (w_fire_) {
    auto b = w_queue_.front();
    b->beats_sent++;
    if (b->beats_sent == b->beats) w_queue_.pop_front();
    wvalid_ = false;
  }
  if (arvalid_ && top_->o_arready) {
    ar_queue_.front()->ar_clock = cycle_;
    r_queue_.push_back(ar_queue_.front());
    ar_queue_.pop_front();
    arvalid_ = false;
  }
  if (r_fire_) {
    auto b = r_queue_.front();
    r_beat_++;
    if (r_beat_ == b->beats) {
      if (verbose)
        std::printf("%llu AXI read %05x beats %d burst %d\n", (unsigned long long)cycle_, b->addr, b->beats, b->burst);
      b->done = true;
      r_queue_.pop_front();
      r_beat_ = 0;
    }
  }
  if (top_->o_bvalid && bready_) {
    if (b_queue_.empty()) fail("AXI write response with no write burst outstanding");
    auto b = b_queue_.front();
    if (b->beats_sent != b->beats) fail(format("AXI write response before the last W beat (%05x)", b->addr));
    if (top_->o_bid != b->id) fail(format("AXI bid %d, expected %d", top_->o_bid, b->id));
    int worst = crb::AXI_OKAY;
    for (int e : b->expected) {
      if (e == crb::AXI_DECERR) worst = crb::AXI_DECERR;
      if (e == crb::AXI_SLVERR && worst != crb::AXI_DECERR) worst = crb::AXI_SLVERR;
    }
    b->bresp = top_->o_bresp;
    if (b->check && b->bresp != worst)
      fail(format("AXI write %05x (%d beats): bresp expected %s seen %s", b->addr, b->beats, resp_name(worst),
                  resp_name(b->bresp)));
    b->done = true;
    b_queue_.pop_front();
    b_handshake_ = cycle_;
    if (verbose)
      std::printf("%llu AXI write %05x beats %d burst %d -> %d\n", (unsigned long long)cycle_, b->addr, b->beats,
                  b->burst, b->bresp);
  }
}

// shared test steps

namespace {

uint16_t chain_register(int c, uint32_t offset) { return uint16_t(CRB_CHAIN_BASE(c) + offset); }

}  // namespace

uint32_t register_value(Env &env, uint16_t addr) {
  uint32_t value = 0;
  env.model().regs().peek(addr, &value);
  return value;
}

bool chain_status_has(Env &env, int c, uint32_t bits) {
  return (register_value(env, chain_register(c, CRB_CH_STATUS)) & bits) != 0;
}

void require_signal(Env &env, uint64_t minimum) {
  env.check(env.compared_nonzero >= minimum,
            format("only %llu non-zero DAC beats compared, expected at least %llu",
                   (unsigned long long)env.compared_nonzero, (unsigned long long)minimum));
}

void hold_downlink_low(Env &env) {
  env.timing.dl_always = false;
  env.timing.dl_period = uint64_t(1) << 40;
  env.timing.dl_high = 0;
}

void axi_write_ok(Env &env, uint32_t addr, const std::vector<uint32_t> &data, uint8_t id) {
  auto b = env.axi_write(addr, data, 1, id);
  env.check(b->bresp == crb::AXI_OKAY, format("AXI write %05x answered %d", addr, b->bresp));
}

// Hann-windowed sinc of 128 taps with zeros 6 taps apart
std::vector<uint32_t> sinc_pulse_taps(double scale) {
  std::vector<uint32_t> taps(128);
  for (int k = 0; k < 128; k++) {
    const double x = (k - 64) / 6.0;
    const double sinc = x == 0.0 ? 1.0 : std::sin(M_PI * x) / (M_PI * x);
    const double window = 0.5 - 0.5 * std::cos(2.0 * M_PI * k / 128.0);
    const int i = int(std::lround(std::min(32767.0, 32767.0 * scale * sinc * window)));
    taps[size_t(k)] = uint32_t(uint16_t(i));
  }
  return taps;
}

// every stage of chain c, once the plan lock and the drain are over
void write_pulses(Env &env, int c, double scale) {
  env.wait_until([&] { return !chain_status_has(env, c, CRB_CH_STATUS_PLAN_LOCK | CRB_CH_STATUS_PULSE_DRAIN); },
                 4 * 1200, format("the pulse banks of chain %d to be free", c));
  for (int s = 0; s < STAGES; s++) axi_write_ok(env, CRB_MEM_PULSE_STAGE(c, s), sinc_pulse_taps(scale), uint8_t(s));
}

// waits for SWAP_DONE, at most four 1200-clock symbols
void swap_luts(Env &env, int c) {
  env.apb_write_ok(chain_register(c, CRB_CH_IRQ_STATUS), CRB_CH_IRQ_SWAP_DONE);
  env.apb_write_ok(chain_register(c, CRB_CH_SWAP), CRB_CH_SWAP_REQUEST);
  env.wait_until([&] { return (register_value(env, chain_register(c, CRB_CH_IRQ_STATUS)) & CRB_CH_IRQ_SWAP_DONE) != 0; },
                 4 * 1200, format("LUT swap of chain %d", c));
}

// identity tables swapped into both banks of every chain, predistorter on
void identity_luts(Env &env, uint64_t swap_timeout, uint32_t swap_wait) {
  const std::vector<uint32_t> unity(256, 0x4000u), zero(256, 0u);
  for (int round = 0; round < 2; round++) {
    for (int c = 0; c < CHAINS; c++) {
      for (int b = 0; b < BRANCHES; b++) {
        auto write = env.axi_write(CRB_MEM_LUT_BRANCH(c, b), b == 0 ? unity : zero, 1, uint8_t(b));
        env.check(write->bresp == crb::AXI_OKAY, format("identity table write of chain %d refused", c));
      }
      env.apb_write_ok(chain_register(c, CRB_CH_SWAP), CRB_CH_SWAP_REQUEST);
    }
    env.wait_until(
        [&] {
          for (int c = 0; c < CHAINS; c++)
            if (chain_status_has(env, c, swap_wait)) return false;
          return true;
        },
        swap_timeout, "the identity swaps");
  }
  for (int c = 0; c < CHAINS; c++) env.apb_write_ok(chain_register(c, CRB_CH_CTRL), 0);
}

// noise-like carriers at -50.01 and +50.01 MHz on every chain, observation on, identity tables,
// PEAK_MIN 0x1000
void adaptation_traffic(Env &env, double amplitude, uint64_t swap_timeout, const TrafficSetup &setup) {
  env.reset();
  env.timing.strobe_on = true;
  env.timing.first = env.since_reset() + 30;
  env.timing.period = setup.symbol;
  env.obs_on = true;
  for (int c = 0; c < CHAINS; c++) {
    for (int k = 0; k < CARRIERS && k < 2; k++) {
      env.source[c][k].pattern = CarrierSource::Pattern::RANDOM;
      env.source[c][k].amplitude = amplitude;
      const double mhz = k == 0 ? -50.01 : 50.01;
      env.apb_write_ok(chain_register(c, CRB_CH_CAR_FREQ(k)),
                       uint32_t(int64_t(std::llround(mhz / 737.28 * 4294967296.0))));
      env.apb_write_ok(chain_register(c, CRB_CH_CAR_CTRL(k)),
                       (0x4000u << CRB_CAR_CTRL_GAIN_SHIFT) | CRB_CAR_CTRL_ENABLE);
    }
    env.apb_write_ok(chain_register(c, CRB_CH_PLAN_ARM), CRB_CH_PLAN_ARM_ARM);
  }
  identity_luts(env, swap_timeout, setup.swap_wait);

  // engine settings
  env.apb_write_ok(ENGINE_HOLDOFF, setup.holdoff);
  if (setup.lead_in) env.apb_write_ok(ENGINE_LEAD_IN, *setup.lead_in);
  env.apb_write_ok(ENGINE_PEAK_MIN, 0x1000);
  if (setup.sat_limit) env.apb_write_ok(ENGINE_SAT_LIMIT, *setup.sat_limit);
  if (setup.irq_enable) {
    env.apb_write_ok(ENGINE_IRQ_ENABLE, setup.irq_enable);
    env.apb_write_ok(CRB_IRQ_ENABLE, CRB_IRQ_BLOCK(0));
  }
}

// both banks of chain c get the tables, so the random power-up contents are never used; the last
// table and tap 0 serve every branch beyond the lists
void load_luts(Env &env, int c, const std::vector<std::vector<uint32_t>> &tables, const std::vector<uint32_t> &taps) {
  for (int round = 0; round < 2; round++) {
    for (int b = 0; b < BRANCHES; b++) {
      axi_write_ok(env, CRB_MEM_LUT_BRANCH(c, b), tables[std::min(size_t(b), tables.size() - 1)]);
      env.apb_write_ok(chain_register(c, CRB_CH_DPD_TAP(b)), b < int(taps.size()) ? taps[size_t(b)] : 0u);
    }
    swap_luts(env, c);
  }
}

StatsResults read_stats_results(Env &env) {
  namespace sr = crb::stats_reg;
  const auto stats_register = [](uint16_t offset) { return uint16_t(CRB_EXT_STATS_BASE + offset); };
  StatsResults r;
  r.samples = env.apb_read(stats_register(sr::SAMPLES));
  r.power = env.apb_read(stats_register(sr::POWER_LO));
  r.power |= uint64_t(env.apb_read(stats_register(sr::POWER_HI))) << 32;
  r.peak = env.apb_read(stats_register(sr::PEAK));
  for (int j = 0; j < sr::THRESHOLDS; j++) r.ccdf[size_t(j)] = env.apb_read(stats_register(sr::ccdf(j)));
  return r;
}

std::map<uint64_t, int> ramp_code_edges(Env &env, const std::vector<int> &codes, uint64_t dl_period) {
  std::map<uint64_t, int> edge_code;
  uint64_t fall = env.since_reset() + 400;
  while (env.timing.dl(fall) || !env.timing.dl(fall - 1)) fall++;
  for (int code : codes) {
    env.wait_until([&] { return env.since_reset() >= fall - 300; }, 2 * dl_period, "the clock before a downlink fall");
    for (int c = 0; c < CHAINS; c++) env.apb_write_ok(chain_reg(c, CRB_CH_OC_RAMP), uint32_t(code));
    env.check(env.since_reset() < fall, "ramp code written after its downlink edge");
    edge_code[fall] = code;
    edge_code[fall + dl_period / 2] = code;
    fall += dl_period;
  }
  return edge_code;
}

}  // namespace tb
