#include "crb_model_top.h"

namespace crb {

DfeModel::DfeModel(const Sizes &sizes)
    : sizes_(sizes), regs_(sizes), engine_(sizes), stats_(sizes), protect_(sizes) {
  if (sizes.chains < 1 || sizes.chains > NUM_CHAINS_MAX)
    throw std::invalid_argument("chain count out of range");
  for (int c = 0; c < sizes.chains; ++c)
    chains_.emplace_back(sizes.carriers, sizes.stages, sizes.generators, sizes.branches);
  reset();
}

void DfeModel::reset() {
  regs_.reset();
  engine_.reset();
  stats_.reset();
  protect_.reset();
  lut_wr_valid_ = false;
  timing_.reset();
  for (auto &chain : chains_) chain.reset();
  in_reset_ = true;
}

void DfeModel::allow_stand_ins(bool allow) {
  for (auto &chain : chains_) chain.allow_stand_ins(allow);
}

ChainControl DfeModel::chain_control(int c) const {
  ChainControl control = regs_.control(c);
  bool done[NUM_CHAINS_MAX] = {};
  for (size_t n = 0; n < chains_.size(); ++n) done[n] = chains_[n].swap_done_next();
  const EngineOutputs eo = engine_.outputs(regs_.obs_chain_sel(), done);
  control.lut_own = eo.lut_own[c];
  control.engine_swap_req = eo.swap_req[c];
  control.swap_withdraw = eo.swap_withdraw[c];
  for (int b = 0; b < NUM_BRANCHES_MAX; ++b) control.engine_tap[b] = eo.lut_tap[c][b];
  control.lut_wr_valid = lut_wr_valid_ && lut_wr_chain_ == c;
  control.lut_wr_entry = lut_wr_entry_;
  for (int b = 0; b < NUM_BRANCHES_MAX; ++b) control.lut_wr_data[b] = lut_wr_data_[b];
  control.prot_trip = protect_.trip(c);
  control.prot_bypass = protect_.bypass(c);
  return control;
}

// blocks 0 and 1 are the engine, 4 the statistics and 5 the protection unit
ApbRsp DfeModel::external_access(const ApbReq &req) {
  ApbRsp rsp;
  const int block = (req.addr >> 12) - 8;
  if (req.addr & 3u) {
    rsp.slverr = true;
  } else if (block == 0 || block == 1) {
    rsp = engine_.reg_access(block, req);
  } else if (block == 4) {
    rsp = stats_.reg_access(req);
  } else if (block == 5) {
    rsp = protect_.reg_access(req);
  } else {
    rsp.slverr = true;
  }
  return rsp;
}

int DfeModel::axi_access(uint32_t addr, bool write, uint32_t wdata, uint8_t strb, uint8_t size,
                         uint32_t *rdata) {
  if (rdata) *rdata = 0;
  read_known_ = true;
  const AxiDecode target = regs_.axi_decode(addr, write, strb, size);
  if (!target.forward) return target.resp;

  if (target.bus == MemBus::CAPTURE) {
    const MemRsp rsp = engine_.cap_access(target.obs, int(target.addr), write);
    if (rsp.err) return AXI_SLVERR;
    read_known_ = engine_.sample_known(target.obs, int(target.addr));
    if (!write && rdata) *rdata = rsp.rdata;
    return AXI_OKAY;
  }

  MemReq req;
  req.valid = true;
  req.write = write;
  req.addr = target.addr;
  req.wdata = wdata;
  ChainModel &chain = chains_[target.chain];
  chain.apply_control(chain_control(target.chain));
  const MemRsp rsp = target.bus == MemBus::LUT ? chain.lut_access(req) : chain.pulse_access(req);
  if (!rsp.valid) return AXI_DECERR;
  if (rsp.err) return AXI_SLVERR;
  if (!write && rdata) *rdata = rsp.rdata;
  return AXI_OKAY;
}

DfeOutputs DfeModel::step(const DfeInputs &in) {
  DfeOutputs out;
  out.irq = regs_.irq();
  bool done[NUM_CHAINS_MAX] = {};
  for (size_t c = 0; c < chains_.size(); ++c) done[c] = chains_[c].swap_done_next();
  const EngineOutputs engine_out = engine_.outputs(regs_.obs_chain_sel(), done);
  out.obs_chain_sel = uint8_t(engine_out.obs_chain_sel);
  out.obs_tready = engine_out.obs_tready;
  in_reset_ = false;

  // transfers to the external blocks are answered there, the register file passes them on
  ApbReq apb = in.apb;
  bool external = false;
  if (apb.valid && apb.addr >= 0x8000u) {
    out.apb = external_access(apb);
    external = true;
    apb.valid = false;
  }

  const TimingOutputs slot = timing_.step(in.symbol_strobe, in.tdd_dl_en);

  std::vector<ChainStatus> status(chains_.size());
  for (size_t c = 0; c < chains_.size(); ++c) {
    ChainInputs chain_in;
    chain_in.slot_start = slot.slot_start;
    chain_in.slot_sym = slot.slot_sym;
    chain_in.slot_dl = slot.slot_dl;
    for (int k = 0; k < sizes_.carriers; ++k) {
      chain_in.car_tvalid[k] = in.car_tvalid[c][k];
      chain_in.car_tdata[k] = in.car_tdata[c][k];
    }
    chain_in.dac_tready = in.dac_tready[c];

    ChainModel &chain = chains_[c];
    chain.step(chain_control(int(c)), chain_in);
    status[c] = chain.status();
    const ChainPorts &ports = chain.ports();
    for (int k = 0; k < sizes_.carriers; ++k) out.car_tready[c][k] = ports.car_tready[k];
    out.dac_tdata[c] = ports.dac_tdata;
    out.dac_tvalid[c] = ports.dac_tvalid;
  }

  EngineInputs engine_in;
  for (size_t c = 0; c < chains_.size(); ++c) {
    const ChainPorts &ports = chains_[c].ports();
    engine_in.dpd_out[c] = ports.dpd_out;
    engine_in.gate_open[c] = ports.gate_open;
    engine_in.chain_flush[c] = regs_.control(int(c)).flush;
    engine_in.swap_pending[c] = status[c].swap_pending;
    engine_in.swap_done[c] = status[c].swap_done;
  }
  engine_in.obs_tvalid = in.obs_tvalid;
  engine_in.obs_tdata = in.obs_tdata;
  engine_in.sw_obs_chain_sel = regs_.obs_chain_sel();
  engine_.step(engine_in);

  // statistics and protection see the chain streams and events of this clock
  const uint32_t block_irq = (engine_out.irq ? 1u : 0u) | (stats_.irq() ? 1u << 4 : 0u) | (protect_.irq() ? 1u << 5 : 0u);
  MonitorInputs monitor;
  for (size_t c = 0; c < chains_.size(); ++c) {
    const ChainPorts &ports = chains_[c].ports();
    monitor.cfr_in[c] = ports.duc_out;
    monitor.dpd_in[c] = ports.dpd_in;
    monitor.dpd_out[c] = ports.dpd_out;
    monitor.chain_flush[c] = regs_.control(int(c)).flush;
    for (int s = 0; s < sizes_.stages; ++s) {
      monitor.peak_det[c][s] = status[c].peak_det[s];
      monitor.peak_drop[c][s] = status[c].peak_drop[s];
    }
    for (int k = 0; k < sizes_.carriers; ++k) {
      monitor.duc_sat[c][k].gain = status[c].duc_sat_gain[k];
      monitor.duc_sat[c][k].halfband = status[c].duc_sat_halfband[k];
      monitor.duc_sat[c][k].interp = status[c].duc_sat_interp[k];
    }
  }
  stats_.step(monitor);
  protect_.step(monitor);
  lut_wr_valid_ = engine_out.lut_wr_valid;
  lut_wr_chain_ = engine_out.lut_wr_chain;
  lut_wr_entry_ = engine_out.lut_wr_entry;
  for (int b = 0; b < NUM_BRANCHES_MAX; ++b) lut_wr_data_[b] = engine_out.lut_wr_data[b];

  const ApbRsp internal = regs_.step(slot.started, slot.strobe_err, status.data(), apb, block_irq);
  if (!external) out.apb = internal;
  return out;
}

}  // namespace crb
