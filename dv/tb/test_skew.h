#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <string>

#include "ops.h"
#include "spectrum.h"

namespace tb {

constexpr double kSkewUnit = kSamplePeriod / 4194304.0;  // seconds per c LSB
constexpr int kResetQ = 1510;
constexpr double kSkewTarget = 10.0;  // fs rms

// MISMATCH

struct Mismatch {
  double offset_lsb = 20.0;
  double gain = 0.02;
  double skew_fs = 2000.0;
  double step_error = 0.03;
  bool at_limits = false;  // every lane at plus or minus its limit
};

// Lane 0 at +2 % and +2 ps, lane 9 at -2 % and lane 6 at -2 ps
void inject(Bench& bench, const Mismatch& limits);

// GEARS

struct Gears {
  int skew_start = 24;
  int skew_final = 12;
  int skew_gear = 16;
  bool statistics_only = false;  // MODE 0 in the same commit
};

uint32_t step_register(int start, int final_exp);

// Commits the skew gears with the acquisition gears of offset and gain
void set_gears(Bench& bench, Gears gears);

// UPDATE WATCH

class UpdateWatch {
 public:
  explicit UpdateWatch(Bench& bench);

  // Steps until the next update beat has left the block, and returns its cycle
  uint64_t next_update();
  void wait_beat(uint64_t cycle);
  const Observed* beat(uint64_t cycle) const;

 private:
  static constexpr size_t kKeep = 4096;
  Bench& bench_;
  std::deque<Observed> history_;
  uint64_t last_update_ = 0;
  uint64_t updates_ = 0;
};

// TRIM STATE

// Reads every lane's coefficients and checks the trim against the harness:
// the DTC model holds the code read back, and ACT_SKEW is q Q + c
ActiveCoefficients read_trim(Bench& bench, int q_step);

// Sampling instant of each lane after the DTC and, in the corrector, the
// digital correction, against the mean of all lanes, fs
std::array<double, kLanes> skew_residual(Bench& bench, const ActiveCoefficients& active);

double rms(const std::array<double, kLanes>& values);
double peak(const std::array<double, kLanes>& values);

// CONVERGENCE

struct Convergence {
  int windows = 0;
  int below_target_at = -1;
  double rms_fs = 0.0;
  double peak_fs = 0.0;
};

// Runs updates and measures the residual skew every fourth one
Convergence converge_skew(Bench& bench, UpdateWatch& watch, int windows);

}  // namespace tb
