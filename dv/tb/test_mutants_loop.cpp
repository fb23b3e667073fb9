#include <cstdio>

#include "ops.h"
#include "spectrum.h"
#include "tests.h"

namespace tb {

namespace {

bool status_bit(Bench& bench, int bit) { return (read_status(bench) >> bit) & 1u; }

void quiet_lanes(Bench& bench) {
  for (int k = 0; k < kLanes; ++k) {
    bench.adc.lane[k].offset_lsb = 0.0;
    bench.adc.lane[k].gain = 0.0;
    bench.adc.lane[k].noise_rms = 1.0;
  }
}

// Runs windows until INT_LIMIT is set, and returns the number of windows
int windows_to_limit(Bench& bench, int max_windows) {
  for (int windows = 2; windows <= max_windows; windows += 2) {
    wait_windows(bench, 2);
    if (bench.options().has("trace")) {
      const ActiveCoefficients active = read_active(bench);
      std::printf("window %d status %s offset %d %d gain %d %d %d\n", windows,
                  hex(read_status(bench)).c_str(), active.offset[0], active.offset[4],
                  active.gain[0], active.gain[1], active.gain[4]);
    }
    if (status_bit(bench, reg::kStIntLimit)) return windows;
  }
  return -1;
}

}  // namespace

// One lane 150 LSB away from the others, beyond the 128 LSB offset range, so
// its offset integrator saturates and sets INT_LIMIT while the gain loop keeps
// running on its 2 % gain error. MEAN_SPREAD is opened up because the default
// of 64 LSB would freeze both loops.
TB_TEST(mutants_ofs_limit) {
  quiet_lanes(bench);
  bench.adc.lane[4].offset_lsb = 150.4;
  bench.adc.lane[4].gain = 0.02;
  bench.adc.tones = {{coherent(1.3e9), -3.0, 0.0}};
  bench.hardware_reset();
  bench.write(reg::kOfsStep, (8u << 8) | 20u);
  bench.write(reg::kOfsGear, 0);
  bench.write(reg::kMeanSpread, 0xFFFF);
  const CommitTicket ticket = commit_now(bench);
  bench.check(ticket.accepted, "step commit refused");
  finish_commit(bench, ticket);

  const int windows = windows_to_limit(bench, 60);
  bench.check(windows > 0, "INT_LIMIT not set with lane 4 beyond the offset range");
  bench.figure("limit_windows", std::to_string(windows));

  // The clamped value lands with the next window
  wait_windows(bench, 1);
  const ActiveCoefficients active = read_active(bench);
  bench.figure("gain_4", std::to_string(active.gain[4]));
  bench.figure("status", hex(read_status(bench)));
  bench.check(active.offset[4] == 2047, "lane 4 offset " + std::to_string(active.offset[4]) +
                                            " is not at the top of its range");

  // The bit is sticky and set again on the next clamped update
  clear_status(bench);
  bench.check(!status_bit(bench, reg::kStIntLimit), "INT_LIMIT did not clear");
  wait_windows(bench, 2);
  bench.step(1100);
  bench.check(status_bit(bench, reg::kStIntLimit), "INT_LIMIT not set again");
}

// A DC level near full scale on every lane over windows of 2^20 beats gives
// window sums above 2^34, so the top limb of the mean square is used. Lane 4
// has a 2 % gain error and must be stepped down in both windows.
TB_TEST(mutants_wide_mean) {
  quiet_lanes(bench);
  bench.adc.dc_lsb = 1800.0;
  bench.adc.lane[4].gain = 0.02;
  bench.adc.tones = {{coherent(1.3e9), -24.0, 0.0}};
  bench.hardware_reset();
  commit_config(bench, reg::kCalCtrl, (reg::kCalCtrlReset & ~0x1F00u) | reg::win_log2(20));
  wait_windows(bench, 2);
  bench.step(1100);

  const uint32_t status = read_status(bench);
  bench.figure("status", hex(status));
  bench.check(!((status >> reg::kStFrzPower) & 1u) && !((status >> reg::kStFrzPwrSpread) & 1u) &&
                  !((status >> reg::kStFrzOvr) & 1u),
              "the gain loop froze, status " + hex(status));
  const ActiveCoefficients active = read_active(bench);
  bench.figure("gain_0", std::to_string(active.gain[0]));
  bench.figure("gain_4", std::to_string(active.gain[4]));
  bench.check(active.gain[4] < active.gain[0], "lane 4 gain not stepped below lane 0");
  for (int k = 1; k < kLanes; ++k) {
    bench.check(active.gain[4] <= active.gain[k], "lane 4 gain above lane " + std::to_string(k));
  }
}

}  // namespace tb

namespace tb {

// Lanes 1 and 2 at +3.6 % and -3.6 % gain. After re-centering each needs
// about 3.6 % of correction against a 3.125 % range, so their gain integrators
// saturate and set INT_LIMIT. Offsets are zero and the skew loop waits for a
// final gain gear, so no other integrator can set the bit. PWR_SPREAD_SHIFT is
// opened to 1/4, because the 7 % power spread would freeze the gain loop.
TB_TEST(mutants_gain_limit) {
  for (int k = 0; k < kLanes; ++k) {
    bench.adc.lane[k].offset_lsb = 0.0;
    bench.adc.lane[k].gain = 0.0;
    bench.adc.lane[k].noise_rms = 1.0;
  }
  bench.adc.lane[1].gain = 0.036;
  bench.adc.lane[2].gain = -0.036;
  bench.adc.tones = {{coherent(1.3e9), -3.0, 0.0}};
  bench.hardware_reset();

  // The lane-wise gain loop and its clamp run in statistics-only mode
  bench.write(reg::kCalCtrl, 0x0C0F);
  bench.write(reg::kGainStep, (20u << 8) | 24u);
  bench.write(reg::kGainGear, 0);
  bench.write(reg::kQualShift, (2u << 8) | 6u);
  const CommitTicket ticket = commit_now(bench);
  bench.check(ticket.accepted, "step commit refused");
  finish_commit(bench, ticket);

  int windows = -1;
  for (int done = 2; done <= 60 && windows < 0; done += 2) {
    wait_windows(bench, 2);
    if ((read_status(bench) >> reg::kStIntLimit) & 1u) windows = done;
  }
  bench.check(windows > 0, "INT_LIMIT not set with lanes 1 and 2 beyond the gain range");
  bench.figure("limit_windows", std::to_string(windows));

  wait_windows(bench, 1);
  const ActiveCoefficients active = read_active(bench);
  bench.figure("gain_1", std::to_string(active.gain[1]));
  bench.figure("gain_2", std::to_string(active.gain[2]));
  bench.check(active.gain[1] == -32768 || active.gain[2] == 32767,
              "neither lane 1 nor lane 2 sits at the end of the gain range");
}

}  // namespace tb

namespace tb {

// Skew steps finer than one coefficient LSB and a skew leak, so the fraction
// of c below the coefficient takes part. Re-centering alone would take a common
// fraction out again, but the leak of each lane depends on its own fraction.
// The gain gear is final from the start, so the skew loop runs at once. Every
// beat is compared with the model.
TB_TEST(mutants_skew_fraction) {
  for (int k = 0; k < kLanes; ++k) {
    bench.adc.lane[k].offset_lsb = 0.0;
    bench.adc.lane[k].gain = 0.0;
    bench.adc.lane[k].noise_rms = 1.0;
    bench.adc.lane[k].skew_fs = (k % 2 == 0) ? 40.0 : -40.0;
  }
  bench.adc.tones = {{coherent(1.3e9), -3.0, 0.0}};
  bench.hardware_reset();
  bench.write(reg::kGainStep, (12u << 8) | 12u);
  bench.write(reg::kSkewStep, (10u << 16) | (6u << 8) | 14u);
  bench.write(reg::kSkewGear, 2);
  const CommitTicket ticket = commit_now(bench);
  bench.check(ticket.accepted, "step commit refused");
  finish_commit(bench, ticket);
  wait_windows(bench, 24);

  const ActiveCoefficients active = read_active(bench);
  int moved = 0;
  for (int k = 1; k < kLanes; ++k) moved += active.digital[k] != 0 || active.code[k] != 0;
  bench.figure("lanes_moved", std::to_string(moved));
  bench.check(moved > 0, "no skew coefficient moved");
}

// Lane 0 alone is skewed, so lanes 1 to 15 all step the same way on the
// first skew update, with a leak, while lane 0 keeps its reset value. The
// fraction of c from reset then no longer cancels in the re-centering. The
// step of 2^20 makes c large enough that a change of one LSB moves the
// rounding of c d on some samples, so a wrong reset fraction shows at the
// output as well as in ACT_TRIM.
TB_TEST(mutants_skew_fraction_lane0) {
  quiet_lanes(bench);
  bench.adc.lane[0].skew_fs = 300.0;
  bench.adc.tones = {{coherent(1.3e9), -3.0, 0.0}};
  bench.hardware_reset();
  bench.write(reg::kCalCtrl, 0x0C0F);
  bench.write(reg::kGainStep, (12u << 8) | 12u);
  bench.write(reg::kSkewStep, (4u << 16) | (20u << 8) | 20u);
  bench.write(reg::kSkewGear, 0);
  const CommitTicket ticket = commit_now(bench);
  bench.check(ticket.accepted, "step commit refused");
  finish_commit(bench, ticket);

  int moved = 0;
  for (int window = 0; window < 4; ++window) {
    wait_windows(bench, 1);
    const ActiveCoefficients active = read_active(bench);
    moved = 0;
    for (int k = 1; k < kLanes; ++k) moved += active.digital[k] != 0 || active.code[k] != 0;
  }
  bench.figure("lanes_moved", std::to_string(moved));
  bench.check(moved > 0, "no skew coefficient moved");
}

}  // namespace tb
