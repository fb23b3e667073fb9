#include <algorithm>
#include <cmath>
#include <cstdio>

#include "test_skew.h"
#include "tests.h"

namespace tb {

// A stationary tone with every lane between two DTC codes, 0.3 to 0.4 of a
// step from the nearer one. The trim must bracket each lane, keep the nearer
// code and then leave every code alone. The gain loop is off, so the skew loop
// starts on the first window.
TB_TEST(trim_settle) {
  bench.check(bench.trim_only(), "trim_settle runs on trim-only");
  for (int k = 0; k < kLanes; ++k) {
    LaneErrors& lane = bench.adc.lane[k];
    const double side = (k % 2 != 0) ? 1.0 : -1.0;
    const double steps = k == 0 ? 0.0 : side * (k / 2 + 0.3 + 0.05 * (k % 3));
    lane.skew_fs = steps * kDtcStep * 1e15;
    lane.noise_rms = 0.3;
  }
  bench.adc.tones = {{coherent(1.3e9), -1.0, 0.0}};
  UpdateWatch watch(bench);
  bench.hardware_reset();
  commit_config(bench, reg::kCalCtrl, 0x0C0Du);

  // Acquisition, at most eight codes away
  const int acquire = static_cast<int>(bench.options().integer("acquire", 24));
  int last_move = 0;
  uint64_t strobes = bench.dtc.strobes();
  for (int w = 1; w <= acquire; ++w) {
    watch.next_update();
    read_trim(bench, kResetQ);
    if (bench.dtc.strobes() != strobes) last_move = w;
    strobes = bench.dtc.strobes();
  }
  bench.figure("last_move_window", std::to_string(last_move));

  // Every lane at its nearer code against lane 0
  const ActiveCoefficients settled = read_trim(bench, kResetQ);
  const auto residual = skew_residual(bench, settled);
  double worst = 0.0;
  for (int k = 1; k < kLanes; ++k) worst = std::max(worst, std::fabs(residual[k] - residual[0]));
  bench.figure("worst_against_lane0_fs", worst, 2);
  bench.figure("skew_rms_fs", rms(residual), 2);
  bench.check(worst < 0.5 * kDtcStep * 1e15,
              "a lane is " + std::to_string(worst) + " fs from lane 0, not at its nearer code");

  // Then no code moves
  const int hold = static_cast<int>(bench.options().integer("hold", 40));
  for (int w = 0; w < hold; ++w) {
    watch.next_update();
    const ActiveCoefficients active = read_trim(bench, kResetQ);
    for (int k = 0; k < kLanes; ++k) {
      bench.check(active.code[k] == settled.code[k],
                  "lane " + std::to_string(k) + " left code " + std::to_string(settled.code[k]) +
                      " after settling, update " + std::to_string(acquire + w + 1));
    }
  }
  bench.check(bench.dtc.strobes() == strobes, "DTC strobed after settling");
  bench.figure("held_windows", std::to_string(hold));
}

}  // namespace tb
