#ifndef CRB_MODEL_CHAIN_H
#define CRB_MODEL_CHAIN_H

#include <cstdint>
#include <deque>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "crb_model_regs.h"
#include "crb_model_stream.h"

namespace crb {

// timing block outputs and the chain's own ports during one clock
struct ChainInputs {
  bool slot_start = false;
  bool slot_sym = false;
  bool slot_dl = false;
  bool car_tvalid[NUM_CARRIERS_MAX] = {};
  uint32_t car_tdata[NUM_CARRIERS_MAX] = {};
  bool dac_tready = true;
};

// chain ports and internal streams during one clock
struct ChainPorts {
  bool car_tready[NUM_CARRIERS_MAX] = {};
  uint64_t dac_tdata = 0;
  bool dac_tvalid = false;
  bool gate_open = false;

  Beat duc_out;
  Beat cfr_out[NUM_STAGES_MAX];
  // actuator input u, the band splitter's delayed copy of the last CFR stage output
  Beat dpd_in;
  Beat dpd_out;
  Beat oc_out;
};

// a unit runs as a stand-in while its model is not in the tree
class ModelIncomplete : public std::runtime_error {
public:
  explicit ModelIncomplete(const std::string &what) : std::runtime_error(what) {}
};

struct ChainUnits;

class ChainModel {
public:
  ChainModel(int num_carriers, int num_stages, int num_generators, int num_branches);
  ~ChainModel();
  ChainModel(const ChainModel &) = delete;
  ChainModel &operator=(const ChainModel &) = delete;
  ChainModel(ChainModel &&) noexcept;
  ChainModel &operator=(ChainModel &&) noexcept;

  // state after a clock with i_rst_n low
  void reset();

  // control inputs of the current clock, needed before a memory access of that clock
  void apply_control(const ChainControl &control);

  // memory access in the current clock, after apply_control() and before step(),
  // answered by the unit at once
  MemRsp lut_access(const MemReq &req);
  MemRsp pulse_access(const MemReq &req);

  void step(const ChainControl &control, const ChainInputs &in);
  const ChainStatus &status() const { return status_; }
  // o_swap_done of the actuator in the coming clock
  bool swap_done_next() const;
  // word of the active LUT bank
  uint32_t lut_word(int branch, int entry) const;
  const ChainPorts &ports() const { return ports_; }

  // latency from the DUC output to the DAC port
  int back_end_latency() const;
  std::vector<std::string> stand_ins() const;

  // a stand-in normally throws while its unit is active, this lets structural tests run
  void allow_stand_ins(bool allow) { allow_stand_ins_ = allow; }

  int num_carriers() const { return num_carriers_; }
  int num_stages() const { return num_stages_; }
  int num_branches() const { return num_branches_; }

private:
  int num_carriers_;
  int num_stages_;
  int num_generators_;
  int num_branches_;
  bool allow_stand_ins_ = false;
  std::unique_ptr<ChainUnits> units_;
  ChainStatus status_;
  ChainPorts ports_;
};

}  // namespace crb

#endif
