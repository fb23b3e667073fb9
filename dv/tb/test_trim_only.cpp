#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <string>

#include "test_skew.h"
#include "tests.h"

namespace tb {

// A stationary tone with every lane between two DTC codes, 0.3 to 0.4 of a
// step from the nearer one. The trim must bracket each lane, keep the nearer
// code and then leave every code alone. The gain loop is off, so the skew loop
// starts on the first window.
namespace {

void between_codes(Bench& bench) {
  bench.check(bench.trim_only(), bench.options().test + " runs on trim-only");
  for (int k = 0; k < kLanes; ++k) {
    LaneErrors& lane = bench.adc.lane[k];
    const double side = (k % 2 != 0) ? 1.0 : -1.0;
    const double steps = k == 0 ? 0.0 : side * (k / 2 + 0.3 + 0.05 * (k % 3));
    lane.skew_fs = steps * kDtcStep * 1e15;
    lane.noise_rms = 0.3;
  }
  bench.adc.tones = {{coherent(1.3e9), -1.0, 0.0}};
}

// Codes against lane 0
std::array<int, kLanes> relative_codes(const ActiveCoefficients& active) {
  std::array<int, kLanes> codes{};
  for (int k = 0; k < kLanes; ++k) codes[k] = active.code[k] - active.code[0];
  return codes;
}

// Checks that no DTC moves over the given number of updates
void expect_held(Bench& bench, UpdateWatch& watch, int updates, const std::string& phase) {
  const uint64_t strobes = bench.dtc.strobes();
  const ActiveCoefficients held = read_trim(bench, kResetQ);
  for (int w = 0; w < updates; ++w) {
    watch.next_update();
    const ActiveCoefficients active = read_trim(bench, kResetQ);
    for (int k = 0; k < kLanes; ++k) {
      bench.check(active.code[k] == held.code[k], "lane " + std::to_string(k) + " moved from " +
                                                      std::to_string(held.code[k]) + " to " +
                                                      std::to_string(active.code[k]) + " " + phase);
    }
  }
  bench.check(bench.dtc.strobes() == strobes, "DTC strobed " + phase);
}

}  // namespace

TB_TEST(trim_settle) {
  between_codes(bench);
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

// A committed DTC code returns its lane to seek, and the lane walks back one
// code an update to the code it held, passing it by one at most. Calibration restart keeps every code,
// strobes nothing, and the lanes settle again on the same codes.
TB_TEST(trim_events) {
  between_codes(bench);
  UpdateWatch watch(bench);
  bench.hardware_reset();
  commit_config(bench, reg::kCalCtrl, 0x0C0Du);
  for (int w = 0; w < 24; ++w) watch.next_update();
  const ActiveCoefficients settled = read_trim(bench, kResetQ);
  const std::array<int, kLanes> wanted = relative_codes(settled);
  expect_held(bench, watch, 8, "after settling");

  // Lane 5 three codes down
  const int lane = 5;
  bench.write(reg::shadow_dtc(lane), static_cast<uint32_t>(settled.code[lane] - 3) & 0x7Fu);
  const CommitTicket ticket = commit_now(bench);
  bench.check(ticket.accepted, "DTC commit refused");
  finish_commit(bench, ticket);
  const ActiveCoefficients committed = read_trim(bench, kResetQ);
  bench.check(committed.code[lane] == settled.code[lane] - 3, "committed code not in the DTC");
  // Seek may pass the code by one and come back once the sign reverses
  std::string path;
  int previous = committed.code[lane] - committed.code[0];
  int back = -1;
  for (int w = 1; w <= 8; ++w) {
    watch.next_update();
    const int code = relative_codes(read_trim(bench, kResetQ))[lane];
    path += " " + std::to_string(code);
    bench.check(std::abs(code - previous) <= 1, "lane 5 moved by more than one code:" + path);
    if (back < 0 && code == wanted[lane]) back = w;
    previous = code;
  }
  bench.figure("commit_return_updates", std::to_string(back));
  bench.check(back == 3, "lane 5 reached its code after " + std::to_string(back) +
                             " updates, not one code an update:" + path);
  bench.check(relative_codes(read_trim(bench, kResetQ)) == wanted,
              "codes not back 8 updates after the commit:" + path);
  expect_held(bench, watch, 8, "after the DTC commit");

  // Calibration restart
  const uint64_t strobes = bench.dtc.strobes();
  const ApbRecord restart = bench.apb({true, reg::kCtrl, 1u << 0, 0xF});
  bench.check(!restart.result.slverr, "CAL_RESTART refused");
  bench.step(1024);
  bench.check(bench.dtc.strobes() == strobes, "DTC strobed by the restart");
  const ActiveCoefficients kept = read_trim(bench, kResetQ);
  bench.check(relative_codes(kept) == wanted, "codes moved by the restart");
  for (int w = 0; w < 8; ++w) watch.next_update();
  bench.check(relative_codes(read_trim(bench, kResetQ)) == wanted,
              "codes not back 8 updates after the restart");
  expect_held(bench, watch, 8, "after the restart");
  bench.figure("restart_strobes", std::to_string(bench.dtc.strobes() - strobes));
}

}  // namespace tb
