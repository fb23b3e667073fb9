// Transaction model of the calibration engine, written from doc/interface.rst.
#pragma once

#include <array>
#include <cstdint>
#include <memory>

namespace bdl {

constexpr int kLanes = 16;

// One input cycle at the converter pins
struct InBeat {
  std::array<int16_t, kLanes> code{};  // -2048 to 2047
  uint16_t ovr = 0;
  bool sysref = false;
};

// The output beat of one input cycle, as sampled by the consumer
struct OutBeat {
  std::array<int16_t, kLanes> sample{};
  uint32_t tuser = 0;
};

// The DTC port as sampled on the rising edge of one input cycle
struct DtcDrive {
  uint16_t update = 0;
  std::array<int8_t, kLanes> code{};
};

struct ApbAccess {
  bool write = false;
  uint16_t addr = 0;
  uint32_t wdata = 0;
  uint8_t strb = 0xF;
};

struct ApbResult {
  uint32_t rdata = 0;
  uint32_t rdata_mask = 0xFFFFFFFFu;  // bits whose value the specification fixes
  bool slverr = false;
  int wait_states = 0;
};

// SOLVER REPORT
// Figures of the out-of-band solver for the study driver, never reached
// through the registers
struct SolverReport {
  uint64_t windows = 0;    // windows solved
  uint64_t frozen = 0;     // windows with gain and skew frozen
  uint64_t saturated = 0;  // windows with a saturated solver sum
  uint16_t fell_back = 0;  // patterns 1 to 8 in bits 1 to 8, last window
  uint16_t held = 0;       // lanes holding a correction after the last window
  double energy = 0.0;     // mean u^2 of the last window in LSB^2
  double det_ratio[9] = {};    // det(M) / (p0 p2) of the averaged moments
  double sigma_ratio[9] = {};  // det(M) / (p2 sigma_m), which the resolution test bounds
  double p2_share[9] = {};
  double p0_share[9] = {};   // averaged P0_m over S0
  bool bands_filled = false; // every averaged P0_m at least S0 >> 7
  bool conditioned = false;  // every pattern passes the conditioning test
  int averaged = 0;          // windows in the moment average
  int8_t gain_sign[9][2] = {};  // signs of the last window, Re and Im
  int8_t skew_sign[9][2] = {};
  double gradient_error = -1.0;  // worst relative error of the gradient check
  double hessian_error = -1.0;   // worst relative error of M times a pattern step
  double newton_residual = -1.0; // gradient left after a full Newton step, relative
};

class ModelState;

class Model {
 public:
  explicit Model(bool trim_only);
  ~Model();

  // Hardware reset. The next cycle() call is input cycle 0.
  void reset();

  // An APB access that completes on the rising edge sampling the next input
  // cycle passed to cycle(). Accesses complete at least two edges apart, as
  // APB allows, so a read never depends on an access acting on the cycle
  // before its own.
  ApbResult apb(const ApbAccess& access);

  // Level of irq at the edge that samples the next input cycle: 0, 1, or -1
  // while an enabled status bit may or may not be set
  int irq() const;

  // Advance by one input cycle. Returns the output beat of that input cycle
  // and fills the DTC port as sampled on the same rising edge as the input.
  OutBeat cycle(const InBeat& in, DtcDrive* dtc);

  int latency() const;
  uint64_t cycle_count() const;  // input cycles since reset

  // Study hooks, never reached through the registers
  SolverReport solver_report() const;
  void keep_solver_window(bool keep);  // keep y and d of each window for check_gradient()
  void check_gradient();

 private:
  std::unique_ptr<ModelState> state_;
};

}  // namespace bdl
