#include "ops.h"
#include "tests.h"

namespace tb {

namespace {

void mismatch(Bench& bench, double offset, double gain) {
  Random& random = bench.random();
  for (int k = 0; k < kLanes; ++k) {
    bench.adc.lane[k].offset_lsb = random.uniform(-offset, offset);
    bench.adc.lane[k].gain = random.uniform(-gain, gain);
    bench.adc.lane[k].noise_rms = 0.3;
  }
}

bool all_zero(const std::array<int32_t, kLanes>& values) {
  for (const int32_t v : values) {
    if (v != 0) return false;
  }
  return true;
}

// Windows completed and a freeze counter, read back to back
void expect_counter(Bench& bench, int counter, const std::string& name, bool every_window) {
  const uint32_t windows = bench.read(reg::kWindowCount);
  const uint32_t count = read_counter(bench, counter);
  bench.figure(name, std::to_string(count) + "/" + std::to_string(windows));
  if (every_window) {
    bench.check(count + 1 >= windows && count <= windows,
                name + " counted " + std::to_string(count) + " of " + std::to_string(windows) +
                    " windows");
  } else {
    bench.check(count == 0, name + " counted " + std::to_string(count));
  }
}

}  // namespace

// A tone at an odd multiple of fs/32 alternates in every lane, so the power
// spread freezes gain. At an even multiple it is constant in every lane, so the
// mean spread freezes offset too.
TB_TEST(freeze_fs32) {
  mismatch(bench, 10.0, 0.01);
  bench.adc.tones = {{5 * kSampleRate / 32, -1.0, 0.4}};
  bench.hardware_reset();
  wait_windows(bench, 6);
  ActiveCoefficients active = read_active(bench);
  bench.check(all_zero(active.gain), "gain moved on a tone at 5 fs/32");
  bench.check(!all_zero(active.offset), "offset froze on a tone at 5 fs/32");
  bench.check((read_status(bench) >> reg::kStFrzPwrSpread) & 1u, "FRZ_PWR_SPREAD not set");
  expect_counter(bench, reg::kCntFrzPwrSpread, "pwr_spread", true);

  bench.hardware_reset();
  bench.adc.tones = {{4 * kSampleRate / 32, -1.0, 0.4}};
  bench.adc.prepare();
  wait_windows(bench, 6);
  active = read_active(bench);
  bench.check(all_zero(active.gain), "gain moved on a tone at fs/8");
  bench.check(all_zero(active.offset), "offset moved on a tone at fs/8");
  const uint32_t status = read_status(bench);
  bench.check((status >> reg::kStFrzMeanSpread) & 1u, "FRZ_MEAN_SPREAD not set");
  bench.check((status >> reg::kStFrzPwrSpread) & 1u, "FRZ_PWR_SPREAD not set");
  expect_counter(bench, reg::kCntFrzMeanSpread, "mean_spread", true);
}

// Zero input: the gain loop freezes on the power floor, the offset loop still
// matches the lane means
TB_TEST(freeze_zero) {
  mismatch(bench, 10.0, 0.01);
  bench.hardware_reset();
  wait_windows(bench, 8);
  const ActiveCoefficients active = read_active(bench);
  bench.check(all_zero(active.gain), "gain moved on zero input");
  bench.check(!all_zero(active.offset), "offset loop did not run on zero input");
  bench.check((read_status(bench) >> reg::kStFrzPower) & 1u, "FRZ_POWER not set");
  expect_counter(bench, reg::kCntFrzPower, "power", true);
  expect_counter(bench, reg::kCntFrzOvr, "ovr", false);

  // Clearing the bit leaves the counter, and the next window sets it again
  clear_status(bench);
  bench.check(!((read_status(bench) >> reg::kStFrzPower) & 1u), "FRZ_POWER did not clear");
  wait_windows(bench, 1);
  // Freeze reasons are flagged by the update's decision cycle, up to a gap later
  bench.step(1100);
  bench.check((read_status(bench) >> reg::kStFrzPower) & 1u, "FRZ_POWER not set again");
}

// A tone 20 MHz below Nyquist has almost no energy where the difference
// statistics see skew, so the sensitivity rule freezes the skew loop. The
// gain loop is disabled, so that the skew loop does not wait for its gear.
TB_TEST(freeze_nyquist) {
  mismatch(bench, 3.0, 0.0);
  for (int k = 0; k < kLanes; ++k) bench.adc.lane[k].skew_fs = (k % 3 - 1) * 400.0;
  bench.adc.tones = {{kSampleRate / 2 - 20e6, -1.0, 0.3}};
  bench.hardware_reset();
  commit_config(bench, reg::kCalCtrl, reg::kCalCtrlReset & ~0x2u);
  wait_windows(bench, 8);
  const ActiveCoefficients active = read_active(bench);
  bench.check(all_zero(active.total), "skew moved on a tone near Nyquist");
  bench.check(all_zero(active.code), "a DTC code moved on a tone near Nyquist");
  bench.check((read_status(bench) >> reg::kStFrzSens) & 1u, "FRZ_SENS not set");
  expect_counter(bench, reg::kCntFrzSens, "sens", true);

  // The same mismatch on a tone at 1.3 GHz moves the skew loop
  bench.adc.tones = {{1.3e9, -1.0, 0.3}};
  bench.adc.prepare();
  wait_windows(bench, 8);
  const ActiveCoefficients moved = read_active(bench);
  bench.check(!all_zero(moved.total), "skew did not move on a tone at 1.3 GHz");
}

// Sustained clipping of the peaks of one lane freezes that lane, or every
// lane for lane 0. The lane clips on every period but keeps its mean and
// stays inside the power spread, so that only the overrange rule acts.
static void overrange(Bench& bench, int stuck) {
  mismatch(bench, 3.0, 0.01);
  bench.adc.lane[stuck].gain = 0.04;
  bench.adc.tones = {{1.37e9, -0.2, 0.0}};
  bench.hardware_reset();
  wait_windows(bench, 10);
  const ActiveCoefficients active = read_active(bench);
  // Gain re-centering moves every integrator, frozen or not, so only the
  // offset of the lane itself is held
  bench.check(active.offset[stuck] == 0,
              "lane " + std::to_string(stuck) + " offset moved while in overrange");
  int moved = 0;
  for (int k = 1; k < kLanes; ++k) moved += active.offset[k] != 0;
  if (stuck == 0) {
    bench.check(moved == 0, std::to_string(moved) + " lanes moved with lane 0 in overrange");
    bench.check(active.gain == std::array<int32_t, kLanes>{}, "gain moved with lane 0 in overrange");
  } else {
    bench.check(moved >= 12, "only " + std::to_string(moved) + " lanes moved");
  }
  const uint32_t status = read_status(bench);
  bench.check((status >> reg::kStFrzOvr) & 1u, "FRZ_OVR not set");
  bench.check(!((status >> reg::kStFrzMeanSpread) & 1u) && !((status >> reg::kStFrzPwrSpread) & 1u),
              "a spread rule froze the loops, status " + hex(status));
  expect_counter(bench, reg::kCntFrzOvr, "ovr", true);
  const uint32_t samples = bench.read(reg::stat_ovr(stuck));
  bench.check(samples > 0, "STAT_OVR of lane " + std::to_string(stuck) + " is zero");
  for (int k = 0; k < kLanes; ++k) {
    if (k != stuck) bench.check(bench.read(reg::stat_ovr(k)) == 0, "overrange on another lane");
  }
  bench.figure("moved_lanes", std::to_string(moved));
  bench.figure("clipped_samples", std::to_string(samples));
}

TB_TEST(overrange_lane7) { overrange(bench, 7); }

TB_TEST(overrange_lane0) { overrange(bench, 0); }

// Full-scale alternation over the longest window saturates MSD
TB_TEST(acc_saturation) {
  bench.adc.square_lsb = 2100.0;
  bench.adc.square_period = 2.0;
  bench.hardware_reset();
  bench.set_watchdog(60000000);
  commit_config(bench, reg::kCalCtrl, (reg::kCalCtrlReset & ~0x1F00u) | reg::win_log2(24));
  wait_windows(bench, 1);
  bench.step(1100);
  const uint32_t status = read_status(bench);
  bench.check((status >> reg::kStAccSat) & 1u, "ACC_SAT not set");
  bench.check((status >> reg::kStFrzSat) & 1u, "FRZ_SAT not set");
  const uint32_t flags = bench.read(reg::stat_sat(3));
  bench.check(flags == 0x4, "saturation flags " + hex(flags) + ", expected MSD alone");
  const uint64_t msd = bench.read64(reg::stat(3, reg::kStatMsd));
  bench.check(msd == (1ull << 55) - 1, "MSD " + hex(msd, 16) + " is not the saturation value");
  bench.figure("sat_flags", hex(flags, 2));
}

}  // namespace tb
