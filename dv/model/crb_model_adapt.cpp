#include "crb_model_adapt.h"

#include <algorithm>
#include <cmath>
#include <cstdlib>

#include "crb_model_oc.h"

namespace crb {

namespace {

constexpr int SYNTH_OFFSET = 52;
constexpr int SYNTH_TAIL = 53;
constexpr int GAIN_LIMIT = 131071;
constexpr int V_PEAK_LIMIT = 46341;

int bitlen(unsigned __int128 value) {
  int bits = 0;
  while (value) {
    bits++;
    value >>= 1;
  }
  return bits;
}

uint64_t isqrt64(uint64_t value) {
  uint64_t root = 0;
  uint64_t bit = uint64_t(1) << 62;
  while (bit > value) bit >>= 2;
  while (bit) {
    if (value >= root + bit) {
      value -= root + bit;
      root = (root >> 1) + bit;
    } else {
      root >>= 1;
    }
    bit >>= 2;
  }
  return root;
}

int sat16(int64_t value) { return int(std::max<int64_t>(-32768, std::min<int64_t>(32767, value))); }

// the truncated squared magnitude of the correlation at one lag
struct LagPower {
  int64_t m = 0;
  int e = 0;
  unsigned __int128 value() const { return (unsigned __int128)m << (2 * e); }
};

// weights H_t(mu) of the refinement's interpolator, Q2.14
struct InterpTable {
  int weight[64][12];

  InterpTable() {
    auto bessel0 = [](double value) {
      double sum = 1.0, term = 1.0;
      for (int k = 1; k < 40; k++) {
        term *= (value / (2.0 * k)) * (value / (2.0 * k));
        sum += term;
      }
      return sum;
    };
    for (int mu = 0; mu < 64; mu++) {
      double raw[12], total = 0.0;
      for (int t = 0; t < 12; t++) {
        const double x = t - 5 - mu / 64.0;
        const double sinc = x == 0.0 ? 1.0 : std::sin(M_PI * x) / (M_PI * x);
        raw[t] = std::abs(x) < 6.0 ? sinc * bessel0(6.0 * std::sqrt(1.0 - (x / 6.0) * (x / 6.0))) / bessel0(6.0) : 0.0;
        total += raw[t];
      }
      for (int t = 0; t < 12; t++) weight[mu][t] = int(std::floor(16384.0 * raw[t] / total + 0.5));
    }
  }
};

const InterpTable &interp_table() {
  static const InterpTable table;
  return table;
}

LagPower lag_power(int64_t re, int64_t im) {
  const uint64_t a = uint64_t(std::llabs(re));
  const uint64_t b = uint64_t(std::llabs(im));
  LagPower p;
  p.e = std::max(0, bitlen(a | b) - 15);
  const int64_t r = int64_t(a >> p.e);
  const int64_t i = int64_t(b >> p.e);
  p.m = r * r + i * i;
  return p;
}

uint32_t merge(uint32_t current, uint32_t data, uint32_t mask) { return (current & ~mask) | (data & mask); }

uint32_t solver_image(uint32_t bits) { return ((bits >> 23) & 0xffu) == 0 ? 0u : bits; }

}  // namespace

static std::vector<FitPair> aligned_samples(const std::vector<Iq> &x, const std::vector<Iq> &y, int lag, int frac);

// alignment arithmetic
AlignResult align_estimate(const std::vector<Iq> &x, const std::vector<Iq> &y, int rho) {
  AlignResult res;

  // coarse lag
  LagPower power[256];
  int64_t sum_re[256], sum_im[256];
  int peak = 0;
  for (int lag = 0; lag < 256; lag++) {
    int64_t re = 0, im = 0;
    for (int n = 7168; n <= 9215; n++) {
      const Iq &a = y[size_t(n)];
      const Iq &b = x[size_t(n + 128 - lag)];
      re += int64_t(a.i) * b.i + int64_t(a.q) * b.q;
      im += int64_t(a.q) * b.i - int64_t(a.i) * b.q;
    }
    sum_re[lag] = re;
    sum_im[lag] = im;
    power[lag] = lag_power(re, im);
    if (power[lag].value() > power[peak].value()) peak = lag;
  }
  res.lag_edge = peak == 0 || peak == 255;

  // vertex of the parabola through three magnitudes, in 1/limit sample steps of 1/64
  auto vertex = [](const LagPower &lo, const LagPower &mid, const LagPower &hi, int64_t scale, int64_t limit) {
    const int top = std::max(lo.e, std::max(mid.e, hi.e));
    const int64_t r1 = int64_t(isqrt64(uint64_t(lo.m >> (2 * (top - lo.e))) << 16));
    const int64_t r2 = int64_t(isqrt64(uint64_t(mid.m >> (2 * (top - mid.e))) << 16));
    const int64_t r3 = int64_t(isqrt64(uint64_t(hi.m >> (2 * (top - hi.e))) << 16));
    const int64_t num = r3 - r1;
    const int64_t width = 2 * r2 - r1 - r3;
    if (width <= 0) return 0;
    const int64_t q = std::min<int64_t>(limit, (scale * std::llabs(num) + width) / (2 * width));
    return int(num < 0 ? -q : q);
  };

  // first fine step over the integer lags
  int fine = 64 * peak;
  if (!res.lag_edge) fine += vertex(power[peak - 1], power[peak], power[peak + 1], 64, 32);

  // refinement over interpolated correlations a quarter sample apart
  if (peak >= 6 && peak <= 249) {
    uint64_t all = 0;
    for (int lag = peak - 6; lag <= peak + 6; lag++)
      all |= uint64_t(std::llabs(sum_re[lag])) | uint64_t(std::llabs(sum_im[lag]));
    const int shift = std::max(0, bitlen(all) - 15);
    LagPower near[3];
    for (int s = -1; s <= 1; s++) {
      const int point = fine + 16 * s;
      const int base = point >> 6;
      const int *weight = interp_table().weight[point & 63];
      int64_t re = 0, im = 0;
      for (int t = 0; t < 12; t++) {
        const int lag = base - 5 + t;
        re += int64_t(weight[t]) * (sum_re[lag] >> shift);
        im += int64_t(weight[t]) * (sum_im[lag] >> shift);
      }
      near[s + 1] = lag_power(re, im);
    }
    fine += vertex(near[0], near[1], near[2], 16, 16);
  }
  res.lag = fine >> 6;
  res.frac = fine & 63;

  // loop gain over the aligned pairs
  const std::vector<FitPair> aligned = aligned_samples(x, y, res.lag, res.frac);
  int64_t cr_sum = 0, ci_sum = 0, px_sum = 0, py_sum = 0, peak_power = 0;
  for (const FitPair &pair : aligned) {
    const Iq &a = pair.v;
    const Iq &t = pair.x;
    cr_sum += int64_t(a.i) * t.i + int64_t(a.q) * t.q;
    ci_sum += int64_t(a.q) * t.i - int64_t(a.i) * t.q;
    px_sum += int64_t(t.i) * t.i + int64_t(t.q) * t.q;
    const int64_t pa = int64_t(a.i) * a.i + int64_t(a.q) * a.q;
    py_sum += pa;
    peak_power = std::max(peak_power, pa);
  }
  const uint64_t all = uint64_t(std::llabs(cr_sum)) | uint64_t(std::llabs(ci_sum)) | uint64_t(px_sum) |
                       uint64_t(py_sum);
  const int k = std::max(0, bitlen(all) - 22);
  const uint64_t cr = uint64_t(std::llabs(cr_sum)) >> k;
  const uint64_t ci = uint64_t(std::llabs(ci_sum)) >> k;
  const uint64_t px = uint64_t(px_sum) >> k;
  const uint64_t py = uint64_t(py_sum) >> k;
  const uint64_t d = cr * cr + ci * ci;
  auto quotient = [&](uint64_t numerator, bool &limited) {
    const unsigned __int128 scaled = (unsigned __int128)numerator << 15;
    const unsigned __int128 q = scaled / d;
    if (q >= (unsigned __int128)1 << 19) {
      limited = true;
      return GAIN_LIMIT;
    }
    const int g = int((uint64_t(q) + 1) >> 1);
    if (g > GAIN_LIMIT) {
      limited = true;
      return GAIN_LIMIT;
    }
    return g;
  };
  if (d == 0) {
    res.gain_i = GAIN_LIMIT;
    res.gain_q = 0;
    res.gain_sat = true;
  } else {
    bool limited = false;
    const int gi = quotient(px * cr, limited);
    const int gq = quotient(px * ci, limited);
    res.gain_i = cr_sum < 0 ? -gi : gi;
    res.gain_q = ci_sum > 0 ? -gq : gq;
    res.gain_sat = limited;
  }

  // quality against rho, without a division
  const unsigned __int128 product = (unsigned __int128)uint64_t(rho) * px * py;
  const unsigned __int128 threshold = product >> 16;
  const bool exact = (product & 0xffffu) == 0;
  res.quality_low = !((unsigned __int128)d > threshold || ((unsigned __int128)d == threshold && exact));

  // bound of |v|
  const uint64_t u = isqrt64(uint64_t(int64_t(res.gain_i) * res.gain_i + int64_t(res.gain_q) * res.gain_q));
  const uint64_t w = isqrt64(uint64_t(peak_power));
  res.v_peak = int(std::min<uint64_t>(V_PEAK_LIMIT, (((u + 1) * (w + 1)) >> 14) + 2));
  return res;
}

// the aligned observation a[n] in the place of v, before the gain
static std::vector<FitPair> aligned_samples(const std::vector<Iq> &x, const std::vector<Iq> &y, int lag, int frac) {
  std::vector<FitPair> pairs(FIT_PAIRS);
  const int base = 3968 + lag;
  int weight[4];
  for (int j = 0; j < 4; j++) weight[j] = OutCondModel::farrow_weight(frac, j);
  for (int n = 0; n < FIT_PAIRS; n++) {
    int64_t sum_i = 0, sum_q = 0;
    for (int j = 0; j < 4; j++) {
      const Iq &s = y[size_t(n + base - 1 + j)];
      sum_i += int64_t(weight[j]) * s.i;
      sum_q += int64_t(weight[j]) * s.q;
    }
    pairs[size_t(n)].v.i = int16_t(sat16((sum_i + (1 << 13)) >> 14));
    pairs[size_t(n)].v.q = int16_t(sat16((sum_q + (1 << 13)) >> 14));
    pairs[size_t(n)].x = x[size_t(4096 + n)];
  }
  return pairs;
}

std::vector<FitPair> align_pairs(const std::vector<Iq> &x, const std::vector<Iq> &y, const AlignResult &res) {
  std::vector<FitPair> pairs = aligned_samples(x, y, res.lag, res.frac);
  for (FitPair &pair : pairs) {
    const Iq a = pair.v;
    const int64_t gi = res.gain_i, gq = res.gain_q;
    pair.v.i = int16_t(sat16((gi * a.i - gq * a.q + (1 << 13)) >> 14));
    pair.v.q = int16_t(sat16((gi * a.q + gq * a.i + (1 << 13)) >> 14));
  }
  return pairs;
}

// LUT synthesis
SynthTables synthesize(const FitConfig &cfg, const std::array<SComplex, BASIS_MAX> &coef, const BlockExps &exps,
                       int v_peak, int num_branches) {
  constexpr int64_t LIMIT = (int64_t(1) << 28) - 1;
  int64_t a[NUM_BRANCHES_MAX][8][2] = {};
  for (int j = 0; j < BASIS_MAX; j++) {
    const BasisEntry &entry = cfg.basis[size_t(j)];
    if (!entry.used || entry.branch >= num_branches) continue;
    const SFloat parts[2] = {coef[size_t(j)].re, coef[size_t(j)].im};
    for (int p = 0; p < 2; p++) {
      const SFloat &value = parts[p];
      const int n = 136 + exps[X_EXP] - exps[size_t(j)] - value.exp;
      int64_t magnitude = 0;
      if (value.exp == 0) {
        magnitude = 0;
      } else if (n < 0) {
        magnitude = LIMIT;
      } else if (n >= 40) {
        magnitude = 0;
      } else {
        const int64_t significand = (int64_t(1) << 27) + int64_t(value.frac);
        magnitude = n == 0 ? significand : (significand + (int64_t(1) << (n - 1))) >> n;
      }
      const int64_t term = value.sign ? -magnitude : magnitude;
      int64_t &sum = a[entry.branch][entry.power][p];
      sum = std::max(-LIMIT, std::min(LIMIT, sum + term));
    }
  }

  SynthTables tables;
  const int top_bin = std::min(255, v_peak / 128);
  for (int b = 0; b < NUM_BRANCHES_MAX; b++) {
    for (int i = 0; i < 256; i++) {
      if (b >= num_branches) {
        tables.word[size_t(b)][size_t(i)] = 0;
        continue;
      }
      const int64_t u = 2 * std::min(i, top_bin) + 1;
      int value[2];
      bool saturated = false;
      for (int p = 0; p < 2; p++) {
        int64_t acc = a[b][7][p];
        for (int k = 6; k >= 0; k--) acc = ((acc * u + 256) >> 9) + a[b][k][p];
        const int64_t rounded = (acc + 8) >> 4;
        value[p] = sat16(rounded);
        saturated = saturated || value[p] != rounded;
      }
      tables.word[size_t(b)][size_t(i)] = (uint32_t(uint16_t(value[1])) << 16) | uint16_t(value[0]);
      tables.saturated += saturated;
    }
  }
  return tables;
}

AdaptEngineModel::AdaptEngineModel(const Sizes &sizes)
    : sizes_(sizes), tx_buf_(CAP_SAMPLES), obs_buf_(CAP_SAMPLES) {
  reset();
}

void AdaptEngineModel::reset() {
  regs_ = Regs{};
  const uint32_t basis[8] = {0x100, 0x110, 0x120, 0x101, 0x111, 0x102, 0x112, 0x103};
  for (int j = 0; j < 8; j++)
    regs_.basis[j] = int(basis[j] & 0xfu) < sizes_.branches ? basis[j] : 0u;
  for (int b = 0; b < 4 && b < sizes_.branches; b++) regs_.tap[b] = uint32_t(b);
  reset_r_ = false;
  write_pending_ = false;
  start_pulse_ = false;
  release_pulse_ = false;
  state_ = SeqState::IDLE;
  check_ = CheckKind::NONE;
  chain_ = 0;
  last_chain_ = sizes_.chains - 1;
  capture_only_ = false;
  clock_ = 0;
  switch_chain_ = 0;
  synth_stop_ = false;
  for (int c = 0; c < NUM_CHAINS_MAX; c++) {
    own_[c] = false;
    releasing_[c] = false;
    outstanding_[c] = false;
    withdraw_next_[c] = false;
    swap_req_next_[c] = false;
    for (int b = 0; b < NUM_BRANCHES_MAX; b++) lut_tap_[c][b] = DpdTap{};
  }
  cap_busy_ = false;
  cap_meas_ = CaptureFigures{};
  prev_select_ = 0;
  solver_start_ = -1;
  solver_done_ = -1;
  store_ = {};
  irq_status_ = 0;
  irq_enable_ = 0;
  for (int c = 0; c < NUM_CHAINS_MAX; c++) {
    cnt_done_[c] = 0;
    for (int r = 0; r < REJECT_REASONS; r++) cnt_reject_[c][r] = 0;
  }
  last_result_ = 0;
  last_capture_ = 0;
  capture_fig_ = CaptureFigures{};
  align_res_ = AlignResult{};
  last_ill_ = 0;
  last_sat_ = 0;
  last_clocks_ = 0;
  obs_ready_ = false;
  unit_busy_until_ = -1;
  unit_done_ = -1;
  for (int c = 0; c < NUM_CHAINS_MAX; c++) flush_r_[c] = false;
}

std::vector<std::pair<uint16_t, std::string>> AdaptEngineModel::register_list() const {
  std::vector<std::pair<uint16_t, std::string>> list = {
      {0x8000, "ADAPT_CTRL"},          {0x8004, "ADAPT_ENABLE"},        {0x8008, "ADAPT_START"},
      {0x800c, "ADAPT_STATUS"},        {0x8010, "ADAPT_IRQ_STATUS"},    {0x8014, "ADAPT_IRQ_ENABLE"},
      {0x8020, "ADAPT_HOLDOFF"},       {0x8024, "ADAPT_LEAD_IN"},       {0x8028, "ADAPT_OBS_DELAY"},
      {0x802c, "ADAPT_CLIP"},          {0x8030, "ADAPT_TX_POWER_MIN"},  {0x8034, "ADAPT_OBS_POWER_MIN"},
      {0x8038, "ADAPT_PEAK_MIN"},      {0x803c, "ADAPT_RHO"},           {0x8040, "ADAPT_SAT_LIMIT"},
      {0x8044, "ADAPT_LEAD_IN_TIMEOUT"},
      {0x8050, "ADAPT_LAMBDA"},        {0x8054, "ADAPT_DAMP_FLOOR"},    {0x8058, "ADAPT_DIAG_FLOOR"},
      {0x805c, "ADAPT_CROSS_FLOOR"},   {0x8060, "ADAPT_EPSILON"},       {0x8080, "ADAPT_LAST_RESULT"},
      {0x8084, "ADAPT_LAST_CAPTURE"},  {0x8088, "ADAPT_LAST_TX_POWER"}, {0x808c, "ADAPT_LAST_OBS_POWER"},
      {0x8090, "ADAPT_LAST_OBS_PEAK"}, {0x8094, "ADAPT_LAST_ALIGN"},    {0x8098, "ADAPT_LAST_GAIN_I"},
      {0x809c, "ADAPT_LAST_GAIN_Q"},   {0x80a0, "ADAPT_LAST_V_PEAK"},   {0x80a4, "ADAPT_LAST_ILL"},
      {0x80a8, "ADAPT_LAST_SAT"},      {0x80ac, "ADAPT_LAST_CLOCKS"},
  };
  for (int c = 0; c < sizes_.chains; c++) {
    list.push_back({uint16_t(0x8100 + 0x40 * c), "ADAPT_CNT_DONE" + std::to_string(c)});
    for (int r = 0; r < REJECT_REASONS; r++)
      list.push_back({uint16_t(0x8104 + 0x40 * c + 4 * r), "ADAPT_CNT_REJECT" + std::to_string(c) + "_" + std::to_string(r)});
  }
  for (int j = 0; j < BASIS_MAX; j++) list.push_back({uint16_t(0x9000 + 4 * j), "ADAPT_BASIS" + std::to_string(j)});
  for (int b = 0; b < sizes_.branches; b++) list.push_back({uint16_t(0x9080 + 4 * b), "ADAPT_TAP" + std::to_string(b)});
  for (int j = 0; j < BASIS_MAX; j++) {
    list.push_back({uint16_t(0x9100 + 8 * j), "ADAPT_COEF_RE" + std::to_string(j)});
    list.push_back({uint16_t(0x9104 + 8 * j), "ADAPT_COEF_IM" + std::to_string(j)});
  }
  return list;
}

FitConfig AdaptEngineModel::fit_config() const {
  FitConfig cfg;
  for (int j = 0; j < BASIS_MAX; j++) {
    const uint32_t word = regs_.basis[j];
    cfg.basis[size_t(j)].used = word & 0x100u;
    cfg.basis[size_t(j)].branch = int(word & 0xfu);
    cfg.basis[size_t(j)].power = int((word >> 4) & 7u);
  }
  for (int b = 0; b < NUM_BRANCHES_MAX; b++) {
    cfg.tap[size_t(b)] = decode_tap(b < sizes_.branches ? regs_.tap[b] : 0u);
  }
  return cfg;
}

bool AdaptEngineModel::buffers_owned() const {
  switch (state_) {
    case SeqState::ALIGN:
    case SeqState::ACCUM: return true;
    case SeqState::DRAIN: return !cap_busy_ && !capture_only_;
    case SeqState::CHECK:
      return (check_ == CheckKind::CAPTURE && !capture_only_) || check_ == CheckKind::ALIGN ||
             check_ == CheckKind::ACCUM;
    default: return false;
  }
}

bool AdaptEngineModel::drives_switch() const {
  return (state_ != SeqState::IDLE || regs_.enable != 0) && !obs_override();
}

bool AdaptEngineModel::unit_busy() const { return clock_ <= unit_busy_until_; }

uint32_t AdaptEngineModel::status_word() const {
  uint32_t word = reset_bit() ? 0u : uint32_t(state_) | uint32_t(chain_ & 3) << 4;
  if (reset_bit()) word |= 1u << 8;
  if (buffers_owned()) word |= 1u << 9;
  for (int c = 0; c < sizes_.chains; c++)
    if (!own_[c]) word |= 1u << (16 + c);
  return word;
}

EngineOutputs AdaptEngineModel::outputs(int sw_obs_chain_sel, const bool *swap_done_now) const {
  EngineOutputs out;
  for (int c = 0; c < sizes_.chains; c++) {
    out.lut_own[c] = own_[c];
    out.swap_req[c] = swap_req_next_[c];
    out.swap_withdraw[c] = withdraw_next_[c] && !swap_done_now[c];
    for (int b = 0; b < NUM_BRANCHES_MAX; b++) out.lut_tap[c][b] = lut_tap_[c][b];
  }
  if (state_ == SeqState::SYNTH) {
    const int64_t offset = clock_ - synth_start_ - SYNTH_OFFSET;
    if (offset > 0 && offset % sizes_.branches == 0 && offset / sizes_.branches <= 256) {
      const int entry = int(offset / sizes_.branches) - 1;
      out.lut_wr_valid = true;
      out.lut_wr_chain = chain_;
      out.lut_wr_entry = entry;
      for (int b = 0; b < NUM_BRANCHES_MAX; b++) out.lut_wr_data[b] = tables_.word[size_t(b)][size_t(entry)];
    }
  }
  out.obs_tready = obs_ready_;
  out.obs_chain_sel = drives_switch() ? switch_chain_ : sw_obs_chain_sel;
  out.irq = irq();
  return out;
}

MemRsp AdaptEngineModel::cap_access(bool obs, int sample, bool write) const {
  MemRsp rsp;
  rsp.valid = true;
  // called ahead of step(), so the reset of this clock is the register itself and not reset_r_
  if (write || buffers_owned() || cap_busy_ || reset_bit()) {
    rsp.err = true;
    return rsp;
  }
  rsp.rdata = pack_iq((obs ? obs_buf_ : tx_buf_)[size_t(sample & (CAP_SAMPLES - 1))]);
  return rsp;
}

ApbRsp AdaptEngineModel::reg_access(int block, const ApbReq &req) {
  ApbRsp rsp;
  const uint16_t offset = req.addr & 0xffcu;
  uint32_t byte_mask = 0;
  for (int lane = 0; lane < 4; lane++)
    if (req.strb & (1u << lane)) byte_mask |= 0xffu << (8 * lane);

  // read value and writable bits of the offset, or unmapped
  bool mapped = true;
  uint32_t value = 0;
  uint32_t mask = 0;
  bool refused = false;
  const int chains = sizes_.chains;
  if (block == 0) {
    switch (offset) {
      case 0x000: value = regs_.ctrl; mask = 0x133u; break;
      case 0x004: value = regs_.enable; mask = (1u << chains) - 1u; break;
      case 0x008: value = 0; mask = 0x131u; break;
      case 0x00c: value = status_word(); break;
      case 0x010: value = irq_status_; mask = 0xfu; break;
      case 0x014: value = irq_enable_; mask = 0xfu; break;
      case 0x020: value = regs_.holdoff; mask = 0xffffu; break;
      case 0x024: value = regs_.lead_in; mask = 0xffffu; break;
      case 0x028: value = regs_.obs_delay; mask = 0x3ffu; break;
      case 0x02c: value = regs_.clip; mask = 0x7fff7fffu; break;
      case 0x030: value = regs_.tx_power_min; mask = 0xffffffffu; break;
      case 0x034: value = regs_.obs_power_min; mask = 0xffffffffu; break;
      case 0x038: value = regs_.peak_min; mask = 0xffffu; break;
      case 0x03c: value = regs_.rho; mask = 0xffffu; break;
      case 0x040: value = regs_.sat_limit; mask = 0xfffu; break;
      case 0x044: value = regs_.lead_in_timeout; mask = 0xffffffu; break;
      case 0x050:
      case 0x054:
      case 0x058:
      case 0x05c:
      case 0x060: value = regs_.solver[(offset - 0x050) / 4]; mask = 0xffffffffu; break;
      case 0x080: value = last_result_; break;
      case 0x084: value = last_capture_; break;
      case 0x088: value = capture_fig_.tx_power; break;
      case 0x08c: value = capture_fig_.obs_power; break;
      case 0x090: value = capture_fig_.obs_peak; break;
      case 0x094:
        value = uint32_t(align_res_.lag & 0xff) | uint32_t(align_res_.frac & 0x3f) << 8 |
                uint32_t(align_res_.gain_sat) << 16 | uint32_t(align_res_.quality_low) << 17 |
                uint32_t(align_res_.lag_edge) << 18;
        break;
      case 0x098: value = uint32_t(align_res_.gain_i); break;
      case 0x09c: value = uint32_t(align_res_.gain_q); break;
      case 0x0a0: value = uint32_t(align_res_.v_peak); break;
      case 0x0a4: value = last_ill_; break;
      case 0x0a8: value = last_sat_; break;
      case 0x0ac: value = last_clocks_; break;
      default: {
        const int c = (offset - 0x100) / 0x40;
        const int slot = ((offset - 0x100) % 0x40) / 4;
        if (offset >= 0x100 && c < chains && slot <= REJECT_REASONS) {
          value = slot == 0 ? cnt_done_[c] : cnt_reject_[c][slot - 1];
          mask = 0;
        } else {
          mapped = false;
        }
      }
    }
  } else {
    if (offset < 0x060) {
      value = regs_.basis[offset / 4];
      mask = 0x17fu;
    } else if (offset >= 0x080 && offset < 0x080 + 4 * sizes_.branches) {
      value = regs_.tap[(offset - 0x080) / 4];
      mask = TAP_WRITE_MASK;
    } else if (offset >= 0x100 && offset < 0x100 + 8 * BASIS_MAX) {
      const SComplex &c = store_[size_t((offset - 0x100) / 8)];
      value = sfloat_to_bits((offset & 4u) ? c.im : c.re);
    } else {
      mapped = false;
    }
  }

  if (!mapped || (req.addr & 3u)) {
    rsp.slverr = true;
    rsp.rmask = 0xffffffffu;
    return rsp;
  }
  if (!req.write) {
    rsp.rdata = value;
    return rsp;
  }

  // refusals on the merged field
  const uint32_t merged = merge(value, req.wdata, mask & byte_mask);
  if (block == 0) {
    if (offset == 0x000 && (merged & 3u) == 3u) refused = true;
    if (offset == 0x044 && (merged & 0xffffffu) == 0) refused = true;
    if (offset == 0x008) {
      const bool start = req.wdata & byte_mask & 1u;
      const bool release = req.wdata & byte_mask & 0x100u;
      const int chain = int((req.wdata & byte_mask) >> 4) & 3;
      if (start && (mode() == 0 || state_ != SeqState::IDLE || reset_bit() || chain >= chains)) refused = true;
      if (release && state_ != SeqState::HOLD) refused = true;
    }
  } else {
    if (offset < 0x060 && int(merged & 0xfu) >= sizes_.branches) refused = true;
    if (offset >= 0x080 && offset < 0x0c0 && tap_refused(merged)) refused = true;
  }
  rsp.slverr = refused;
  if (!refused) {
    write_pending_ = true;
    write_block_ = block;
    write_offset_ = offset;
    write_data_ = req.wdata;
    write_mask_ = byte_mask;
  }
  return rsp;
}

void AdaptEngineModel::write_register(int block, uint16_t offset, uint32_t data, uint32_t byte_mask) {
  auto set = [&](uint32_t &reg, uint32_t mask) { reg = merge(reg, data, mask & byte_mask); };
  if (block == 1) {
    if (offset < 0x060) set(regs_.basis[offset / 4], 0x17fu);
    else if (offset >= 0x080 && offset < 0x0c0) set(regs_.tap[(offset - 0x080) / 4], TAP_WRITE_MASK);
    return;
  }
  switch (offset) {
    case 0x000: set(regs_.ctrl, 0x133u); return;
    case 0x004: set(regs_.enable, (1u << sizes_.chains) - 1u); return;
    case 0x008:
      if (data & byte_mask & 1u) {
        start_pulse_ = true;
        start_chain_ = int((data & byte_mask) >> 4) & 3;
      }
      if (data & byte_mask & 0x100u) release_pulse_ = true;
      return;
    case 0x010: irq_status_ &= ~(data & byte_mask & 0xfu); return;
    case 0x014: set(irq_enable_, 0xfu); return;
    case 0x020: set(regs_.holdoff, 0xffffu); return;
    case 0x024: set(regs_.lead_in, 0xffffu); return;
    case 0x028: set(regs_.obs_delay, 0x3ffu); return;
    case 0x02c: set(regs_.clip, 0x7fff7fffu); return;
    case 0x030: set(regs_.tx_power_min, 0xffffffffu); return;
    case 0x034: set(regs_.obs_power_min, 0xffffffffu); return;
    case 0x038: set(regs_.peak_min, 0xffffu); return;
    case 0x03c: set(regs_.rho, 0xffffu); return;
    case 0x040: set(regs_.sat_limit, 0xfffu); return;
    case 0x044: set(regs_.lead_in_timeout, 0xffffffu); return;
    case 0x050:
    case 0x054:
    case 0x058:
    case 0x05c:
    case 0x060: {
      uint32_t &reg = regs_.solver[(offset - 0x050) / 4];
      set(reg, 0xffffffffu);
      reg = solver_image(reg);
      return;
    }
    default: break;
  }
  if (offset >= 0x100) {
    const int c = (offset - 0x100) / 0x40;
    const int slot = ((offset - 0x100) % 0x40) / 4;
    if (slot == 0)
      cnt_done_[c] = 0;
    else
      cnt_reject_[c][slot - 1] = 0;
  }
}

void AdaptEngineModel::start_iteration(int c, bool capture_only) {
  chain_ = c;
  capture_only_ = capture_only;
  holdoff_ = regs_.holdoff;
  lead_in_ = regs_.lead_in;
  lead_timeout_ = regs_.lead_in_timeout;
  state_ = SeqState::SETTLE;
  timer_ = clock_ + 1 + int64_t(holdoff_);
  switch_chain_ = c;
}

void AdaptEngineModel::write_capture_figures() {
  capture_fig_ = cap_meas_;
  last_capture_ = uint32_t(cap_meas_.clip_count & 0x7fff) | uint32_t(cap_meas_.uplink) << 16 |
                  uint32_t(cap_meas_.switch_moved) << 17 | uint32_t(cap_meas_.gap) << 18 |
                  uint32_t(cap_meas_.gate_closed) << 19;
}

// figures of a check clock, written whether the iteration goes on, is rejected or is aborted there
void AdaptEngineModel::write_check_figures(CheckKind kind) {
  switch (kind) {
    case CheckKind::CAPTURE: write_capture_figures(); break;
    case CheckKind::ALIGN: align_res_ = align_new_; break;
    case CheckKind::SOLVE:
      all_zero_ = true;
      for (const SComplex &value : store_) all_zero_ = all_zero_ && value.re.exp == 0 && value.im.exp == 0;
      last_ill_ = uint32_t(solver_.ill.pivot) | uint32_t(solver_.ill.no_cross) << 1 |
                  uint32_t(solver_.ill.no_signal) << 2 | uint32_t(all_zero_) << 3;
      break;
    case CheckKind::SYNTH: last_sat_ = uint32_t(tables_.saturated) & 0xfffu; break;
    default: break;
  }
}

void AdaptEngineModel::go_end(bool swapped, int reason) {
  state_ = SeqState::END;
  end_swapped_ = swapped;
  end_rejected_ = reason >= 0;
  end_reason_ = reason < 0 ? 0 : reason;
  end_captured_ = capture_only_ && reason < 0;
}

void AdaptEngineModel::capture_clock(const EngineInputs &in, int select) {
  const int64_t t = clock_;
  const int64_t t0 = cap_t0_;
  const int64_t obs_first = t0 + cap_delay_;
  const int c = cap_chain_;
  if (t >= cap_s_ + 1 && t <= obs_first + CAP_WORDS - 1 && select != prev_select_) cap_meas_.switch_moved = true;
  if (t >= t0 && t < t0 + CAP_WORDS) {
    const int64_t k = t - t0;
    tx_buf_[size_t(2 * k)] = in.dpd_out[c].sample[0];
    tx_buf_[size_t(2 * k + 1)] = in.dpd_out[c].sample[1];
    tx_known_[size_t(k)] = true;
    if (!in.dpd_out[c].dl) cap_meas_.uplink = true;
  }
  if (t >= obs_first && t < obs_first + CAP_WORDS) {
    const int64_t k = t - obs_first;
    Beat beat;
    if (in.obs_tvalid) {
      beat.sample[0] = unpack_iq(uint32_t(in.obs_tdata));
      beat.sample[1] = unpack_iq(uint32_t(in.obs_tdata >> 32));
    } else {
      cap_meas_.gap = true;
    }
    obs_buf_[size_t(2 * k)] = beat.sample[0];
    obs_buf_[size_t(2 * k + 1)] = beat.sample[1];
    obs_known_[size_t(k)] = true;
  }
  if (t >= t0 && t <= obs_first + CAP_WORDS - 1 && !in.gate_open[c]) cap_meas_.gate_closed = true;
  if (t == obs_first + CAP_WORDS + 4) finish_capture();
}

void AdaptEngineModel::finish_capture() {
  int64_t tx_sum = 0, obs_sum = 0, peak = 0;
  int clips = 0;
  for (int m = 0; m < CAP_SAMPLES; m++) {
    const Iq &a = tx_buf_[size_t(m)];
    const Iq &b = obs_buf_[size_t(m)];
    tx_sum += int64_t(a.i) * a.i + int64_t(a.q) * a.q;
    const int64_t p = int64_t(b.i) * b.i + int64_t(b.q) * b.q;
    obs_sum += p;
    peak = std::max(peak, p);
    if (std::abs(int(b.i)) >= cap_clip_level_ || std::abs(int(b.q)) >= cap_clip_level_) clips++;
  }
  cap_meas_.clip_count = clips;
  cap_meas_.tx_power = uint32_t(tx_sum >> 14);
  cap_meas_.obs_power = uint32_t(obs_sum >> 14);
  cap_meas_.obs_peak = uint32_t(peak);
  cap_busy_ = false;
}

void AdaptEngineModel::step(const EngineInputs &in) {
  const int64_t t = clock_;
  reset_r_ = reset_bit();
  const int select = drives_switch() ? switch_chain_ : in.sw_obs_chain_sel;
  const bool start_pulse = start_pulse_;
  const bool release_pulse = release_pulse_;
  start_pulse_ = false;
  release_pulse_ = false;

  // swap requests on the port in this clock
  for (int c = 0; c < sizes_.chains; c++) {
    if (swap_req_next_[c]) outstanding_[c] = true;
    if (withdraw_next_[c] && !in.swap_done[c]) outstanding_[c] = false;
    if (in.swap_done[c]) outstanding_[c] = false;
  }
  bool swap_req_now[NUM_CHAINS_MAX] = {};
  for (int c = 0; c < NUM_CHAINS_MAX; c++) {
    swap_req_now[c] = swap_req_next_[c];
    swap_req_next_[c] = false;
    withdraw_next_[c] = false;
  }

  // capture unit; the words around a reset edge may or may not be written
  if (cap_busy_ && reset_r_) {
    for (int64_t k = t - cap_t0_ - 2; k <= t - cap_t0_ + 2; k++)
      if (k >= 0 && k < CAP_WORDS) tx_known_[size_t(k)] = false;
    for (int64_t k = t - cap_t0_ - cap_delay_ - 2; k <= t - cap_t0_ - cap_delay_ + 2; k++)
      if (k >= 0 && k < CAP_WORDS) obs_known_[size_t(k)] = false;
  } else if (cap_busy_) {
    capture_clock(in, select);
  }

  // The solver has no abort, so it also finishes in DRAIN. Its store reads zero from the clock after
  // the start pulse and holds the solution from the clock of the done pulse on.
  if (!reset_r_) {
    if (t == solver_start_) store_ = {};
    if (t + 1 == solver_done_) store_ = solver_.ill.any() ? std::array<SComplex, BASIS_MAX>{} : solver_.coef;
  }

  // sequencer
  const SeqState state = state_;
  bool abort = false;
  if (!reset_r_ && state != SeqState::IDLE && state != SeqState::END && state != SeqState::HOLD &&
      state != SeqState::DRAIN) {
    const int c = chain_;
    abort = in.chain_flush[c] || (!capture_only_ && !(held(c) && own_[c]));
    if (abort && state == SeqState::SWAP && in.swap_done[c]) {
      abort = false;
      go_end(true, -1);
    } else if (abort) {
      if (outstanding_[c] || swap_req_now[c]) withdraw_next_[c] = true;
      if (state == SeqState::SYNTH_WAIT || state == SeqState::SYNTH || state == SeqState::SWAP ||
          check_ == CheckKind::SYNTH)
        unit_busy_until_ = -1;
      if (state == SeqState::CHECK) write_check_figures(check_);
      check_ = CheckKind::NONE;
      state_ = SeqState::DRAIN;
      last_chain_ = c;
    }
  }

  if (!abort && !reset_r_ && state_ == state) {
    const int c = chain_;
    const bool checks = !check_off() && !capture_only_;
    switch (state) {
      case SeqState::IDLE: {
        if (mode() == 0) {
          for (int n = 1; n <= sizes_.chains; n++) {
            const int candidate = (last_chain_ + n) % sizes_.chains;
            if (eligible(candidate, in)) {
              start_iteration(candidate, false);
              break;
            }
          }
        } else if (start_pulse && mode() == 1) {
          if (eligible(start_chain_, in)) start_iteration(start_chain_, false);
        } else if (start_pulse && mode() == 2) {
          if (!in.chain_flush[start_chain_]) start_iteration(start_chain_, true);
        }
        break;
      }
      case SeqState::SETTLE:
        if (checks && select != c) {
          go_end(false, 1);
        } else if (t == timer_) {
          state_ = SeqState::LEAD_IN;
          lead_start_ = t + 1;
          lead_count_ = 0;
        }
        break;
      case SeqState::LEAD_IN: {
        if (checks && select != c) {
          go_end(false, 1);
          break;
        }
        bool ready = check_off();
        if (!ready) {
          lead_count_ = in.dpd_out[c].dl ? lead_count_ + 1 : 0;
          ready = lead_count_ >= int64_t(lead_in_) + 1;
        }
        if (ready) {
          // the configuration copy holds the registers of this clock
          fit_ = fit_config();
          state_ = SeqState::CAPTURE;
          capture_start_ = t + 1;
          cap_s_ = t + 1;
          cap_t0_ = t + 3;
          cap_delay_ = int(regs_.obs_delay & 0x3ffu);
          cap_chain_ = c;
          cap_clip_level_ = int(regs_.clip & 0x7fffu);
          unit_busy_until_ = cap_t0_ + cap_delay_ + CAP_WORDS + 4;
          unit_done_ = unit_busy_until_ + 1;
        } else if (t == lead_start_ + int64_t(lead_timeout_) - 1) {
          go_end(false, 0);
        }
        break;
      }
      case SeqState::CAPTURE:
        if (t == cap_s_) {
          cap_busy_ = true;
          cap_meas_ = CaptureFigures{};
        } else if (t == unit_done_) {
          state_ = SeqState::CHECK;
          check_ = CheckKind::CAPTURE;
        }
        break;
      case SeqState::CHECK: {
        const CheckKind kind = check_;
        check_ = CheckKind::NONE;
        write_check_figures(kind);
        if (kind == CheckKind::CAPTURE) {
          if (capture_only_) {
            go_end(false, -1);
            break;
          }
          int reason = -1;
          if (checks) {
            const int clip_limit = int((regs_.clip >> 16) & 0x7fffu);
            if (cap_meas_.uplink) reason = 0;
            else if (cap_meas_.switch_moved) reason = 1;
            else if (cap_meas_.gap) reason = 2;
            else if (cap_meas_.clip_count > clip_limit) reason = 3;
            else if (cap_meas_.tx_power < regs_.tx_power_min || cap_meas_.obs_power < regs_.obs_power_min)
              reason = 4;
            else if (cap_meas_.gate_closed) reason = 6;
          }
          if (reason >= 0) {
            go_end(false, reason);
          } else {
            state_ = SeqState::ALIGN;
            unit_start_ = t + 1;
            align_new_ = align_estimate(tx_buf_, obs_buf_, int(regs_.rho & 0xffffu));
            unit_done_ = unit_start_ + ALIGN_DURATION;
            unit_busy_until_ = unit_done_;
          }
        } else if (kind == CheckKind::ALIGN) {
          int reason = -1;
          if (checks) {
            if (uint32_t(align_res_.v_peak) < (regs_.peak_min & 0xffffu)) reason = 5;
            else if (align_res_.quality_low || align_res_.lag_edge) reason = 7;
          }
          if (reason >= 0) {
            go_end(false, reason);
          } else {
            state_ = SeqState::ACCUM;
            unit_start_ = t + 1;
            accum_ = CorrAccumModel::run(fit_, uint16_t(align_res_.v_peak), align_pairs(tx_buf_, obs_buf_, align_res_));
            unit_done_ = unit_start_ + CorrAccumModel::duration(ALIGN_ANSWER_LATENCY);
            unit_busy_until_ = unit_done_ - 1;
          }
        } else if (kind == CheckKind::ACCUM) {
          state_ = SeqState::SOLVE;
          unit_start_ = t + 1;
          solver_start_ = unit_start_;
          SolverConfig cfg;
          cfg.lambda = sfloat_from_bits(regs_.solver[0]);
          cfg.damp_floor = sfloat_from_bits(regs_.solver[1]);
          cfg.diag_floor = sfloat_from_bits(regs_.solver[2]);
          cfg.cross_floor = sfloat_from_bits(regs_.solver[3]);
          cfg.epsilon = sfloat_from_bits(regs_.solver[4]);
          uint32_t used = 0;
          for (int j = 0; j < BASIS_MAX; j++)
            if (fit_.basis[size_t(j)].used) used |= 1u << j;
          solver_ = SolverModel::run(used, cfg, accum_.entry);
          unit_done_ = unit_start_ + SolverModel::duration();
          unit_busy_until_ = unit_done_ - 1;
          solver_done_ = unit_done_;
        } else if (kind == CheckKind::SOLVE) {
          if (solver_.ill.any() || all_zero_) {
            go_end(false, 8);
          } else {
            state_ = SeqState::SYNTH_WAIT;
          }
        } else if (kind == CheckKind::SYNTH) {
          if (uint32_t(tables_.saturated) > (regs_.sat_limit & 0xfffu)) {
            go_end(false, 9);
          } else {
            state_ = SeqState::SWAP;
            swap_req_next_[c] = true;
          }
        }
        break;
      }
      case SeqState::ALIGN:
        if (t == unit_done_) {
          state_ = SeqState::CHECK;
          check_ = CheckKind::ALIGN;
        }
        break;
      case SeqState::ACCUM:
        if (t == unit_done_) {
          state_ = SeqState::CHECK;
          check_ = CheckKind::ACCUM;
        }
        break;
      case SeqState::SOLVE:
        if (t == unit_done_) {
          state_ = SeqState::CHECK;
          check_ = CheckKind::SOLVE;
        }
        break;
      case SeqState::SYNTH_WAIT:
        if (!in.swap_pending[c]) {
          state_ = SeqState::SYNTH;
          synth_start_ = t + 1;
          unit_done_ = synth_start_ + SYNTH_TAIL + 256 * sizes_.branches;
          unit_busy_until_ = unit_done_;
        }
        break;
      case SeqState::SYNTH:
        if (t == synth_start_) {
          tables_ = synthesize(fit_, store_, accum_.block_exp, align_res_.v_peak, sizes_.branches);
          for (int b = 0; b < NUM_BRANCHES_MAX; b++) lut_tap_[c][b] = fit_.tap[size_t(b)];
        }
        if (t == unit_done_) {
          state_ = SeqState::CHECK;
          check_ = CheckKind::SYNTH;
        }
        break;
      case SeqState::SWAP:
        if (in.swap_done[c]) go_end(true, -1);
        break;
      default: break;
    }
  }

  if (!reset_r_ && state_ == state) {
    switch (state) {
      case SeqState::END:
        state_ = end_captured_ ? SeqState::HOLD : SeqState::IDLE;
        break;
      case SeqState::HOLD:
        if (release_pulse) state_ = SeqState::IDLE;
        break;
      case SeqState::DRAIN:
        if (!unit_busy() && !cap_busy_) state_ = SeqState::IDLE;
        break;
      default: break;
    }
  }
  const bool end_now = state == SeqState::END && !reset_r_;

  // ownership per chain
  for (int c = 0; c < sizes_.chains; c++) {
    const bool hold = held(c);
    if (releasing_[c]) {
      own_next_[c] = false;
      releasing_[c] = false;
    } else if (own_[c] && !hold) {
      own_next_[c] = true;
      releasing_[c] = true;
      if (outstanding_[c]) withdraw_next_[c] = true;
    } else {
      own_next_[c] = own_[c] || hold;
    }
  }

  // flush of a chain withdraws an outstanding request
  for (int c = 0; c < sizes_.chains; c++) {
    if (in.chain_flush[c] && !flush_r_[c] && (outstanding_[c] || swap_req_now[c])) withdraw_next_[c] = true;
    flush_r_[c] = in.chain_flush[c];
  }

  // register write at the end of the apply clock, then the counts and flags of END
  if (write_pending_) {
    write_register(write_block_, write_offset_, write_data_, write_mask_);
    write_pending_ = false;
  }
  if (end_now) {
    const int c = chain_;
    if (end_captured_) {
      irq_status_ |= 8u;
      last_result_ = uint32_t(c);
    } else {
      last_result_ = uint32_t(c) | uint32_t(end_swapped_) << 4 | uint32_t(end_rejected_) << 5 |
                     uint32_t(end_reason_) << 8;
      if (end_swapped_) {
        cnt_done_[c] = cnt_done_[c] == 0xffffffffu ? cnt_done_[c] : cnt_done_[c] + 1;
        irq_status_ |= 1u;
        const uint64_t span = uint64_t(t - 1 - capture_start_);
        last_clocks_ = uint32_t(std::min<uint64_t>(span, 0xffffffffu));
        iterations_done_++;
      }
      if (end_rejected_) {
        uint32_t &count = cnt_reject_[c][end_reason_];
        if (count != 0xffffffffu) count++;
        irq_status_ |= 2u;
        if (end_reason_ == 8) irq_status_ |= 4u;
      }
    }
    last_chain_ = c;
    iterations_ended_++;
  }

  // units and sequencer held in reset
  if (reset_r_) {
    state_ = SeqState::IDLE;
    check_ = CheckKind::NONE;
    cap_busy_ = false;
    cap_meas_ = CaptureFigures{};
    unit_busy_until_ = -1;
    unit_done_ = -1;
    solver_start_ = -1;
    solver_done_ = -1;
    store_ = {};
    switch_chain_ = 0;
    chain_ = 0;
    last_chain_ = sizes_.chains - 1;
    prev_select_ = 0;
  }

  for (int c = 0; c < sizes_.chains; c++) own_[c] = own_next_[c];
  obs_ready_ = !reset_r_;
  prev_select_ = reset_r_ ? 0 : select;
  clock_++;
}

}  // namespace crb
