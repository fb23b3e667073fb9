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

 private:
  std::unique_ptr<ModelState> state_;
};

}  // namespace bdl
