#include "crb_model_top.h"

namespace crb {

DfeModel::DfeModel(const Sizes &sizes) : sizes_(sizes), regs_(sizes) {
  if (sizes.chains < 1 || sizes.chains > NUM_CHAINS_MAX)
    throw std::invalid_argument("chain count out of range");
  for (int c = 0; c < sizes.chains; ++c)
    chains_.emplace_back(sizes.carriers, sizes.stages, sizes.generators, sizes.branches);
  reset();
}

void DfeModel::reset() {
  regs_.reset();
  timing_.reset();
  for (auto &chain : chains_) chain.reset();
  in_reset_ = true;
}

void DfeModel::allow_stand_ins(bool allow) {
  for (auto &chain : chains_) chain.allow_stand_ins(allow);
}

int DfeModel::axi_access(uint32_t addr, bool write, uint32_t wdata, uint8_t strb, uint8_t size,
                         uint32_t *rdata) {
  if (rdata) *rdata = 0;
  const AxiDecode target = regs_.axi_decode(addr, write, strb, size);
  if (!target.forward) return target.resp;

  MemReq req;
  req.valid = true;
  req.write = write;
  req.addr = target.addr;
  req.wdata = wdata;
  ChainModel &chain = chains_[target.chain];
  chain.apply_control(regs_.control(target.chain));
  const MemRsp rsp = target.bus == MemBus::LUT ? chain.lut_access(req) : chain.pulse_access(req);
  if (!rsp.valid) return AXI_DECERR;
  if (rsp.err) return AXI_SLVERR;
  if (!write && rdata) *rdata = rsp.rdata;
  return AXI_OKAY;
}

DfeOutputs DfeModel::step(const DfeInputs &in) {
  DfeOutputs out;
  out.irq = regs_.irq();
  out.obs_chain_sel = regs_.obs_chain_sel();
  out.obs_tready = !in_reset_;
  in_reset_ = false;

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
    chain.step(regs_.control(int(c)), chain_in);
    status[c] = chain.status();
    const ChainPorts &ports = chain.ports();
    for (int k = 0; k < sizes_.carriers; ++k) out.car_tready[c][k] = ports.car_tready[k];
    out.dac_tdata[c] = ports.dac_tdata;
    out.dac_tvalid[c] = ports.dac_tvalid;
  }

  out.apb = regs_.step(slot.started, slot.strobe_err, status.data(), in.apb);
  return out;
}

}  // namespace crb
