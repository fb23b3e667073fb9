#include <algorithm>
#include <cmath>
#include <cstdio>

#include "ops.h"
#include "spectrum.h"
#include "test_skew.h"
#include "tests.h"

namespace tb {

namespace {

// Offsets up to 20 LSB and gains up to 2 %, lane 0 at +2 % and lane 9 at -2 %
void inject_mismatch(Bench& bench) {
  Random& random = bench.random();
  for (int k = 0; k < kLanes; ++k) {
    LaneErrors& lane = bench.adc.lane[k];
    lane.offset_lsb = random.uniform(-20.0, 20.0);
    lane.gain = random.uniform(-0.02, 0.02);
    lane.noise_rms = 0.3;
  }
  bench.adc.lane[3].offset_lsb = 20.0;
  bench.adc.lane[11].offset_lsb = -20.0;
  bench.adc.lane[0].gain = 0.02;
  bench.adc.lane[9].gain = -0.02;
}

struct Residual {
  double offset_spread;  // LSB, max minus min after correction
  double gain_spread;    // relative
  double offset_rms;
  double gain_rms;
};

Residual residual(Bench& bench, const ActiveCoefficients& active) {
  std::array<double, kLanes> offset{}, gain{};
  for (int k = 0; k < kLanes; ++k) {
    const LaneErrors& lane = bench.adc.lane[k];
    const double corrected = 1.0 + active.gain[k] * 0x1.0p-20;
    offset[k] = (lane.offset_lsb - active.offset[k] / 16.0) * corrected;
    gain[k] = (1.0 + lane.gain) * corrected;
  }
  Residual r{};
  r.offset_spread = *std::max_element(offset.begin(), offset.end()) -
                    *std::min_element(offset.begin(), offset.end());
  r.gain_spread = (*std::max_element(gain.begin(), gain.end()) -
                   *std::min_element(gain.begin(), gain.end())) / gain[0];
  double mean_offset = 0.0, mean_gain = 0.0;
  for (int k = 0; k < kLanes; ++k) {
    mean_offset += offset[k] / kLanes;
    mean_gain += gain[k] / kLanes;
  }
  for (int k = 0; k < kLanes; ++k) {
    r.offset_rms += (offset[k] - mean_offset) * (offset[k] - mean_offset) / kLanes;
    r.gain_rms += (gain[k] / mean_gain - 1.0) * (gain[k] / mean_gain - 1.0) / kLanes;
  }
  r.offset_rms = std::sqrt(r.offset_rms);
  r.gain_rms = std::sqrt(r.gain_rms);
  return r;
}

// The reset steps reach only about 16 LSB and 1.6 % before their gears run
// out, so acquisition from 20 LSB and 2 % starts four times coarser
void acquisition_gears(Bench& bench) {
  bench.write(reg::kOfsStep, (8u << 8) | 18u);
  bench.write(reg::kOfsGear, 6);
  bench.write(reg::kGainStep, (12u << 8) | 24u);
  bench.write(reg::kGainGear, 6);
  const CommitTicket ticket = commit_now(bench);
  bench.check(ticket.accepted, "gear commit refused");
  finish_commit(bench, ticket);
}

constexpr double kOffsetDone = 0.25;  // LSB spread
constexpr double kGainDone = 2e-4;    // relative spread

// Runs windows until both loops are inside their bounds, and returns the
// number of windows it took
int converge(Bench& bench, int max_windows) {
  int windows = 0;
  int offset_at = -1, gain_at = -1;
  while (windows < max_windows) {
    wait_windows(bench, 4);
    windows += 4;
    const ActiveCoefficients active = read_active(bench);
    const Residual r = residual(bench, active);
    if (bench.options().has("trace")) {
      std::printf("window %d offset spread %.3f LSB, gain spread %.6f, lane 1 offset %d, status %s\n",
                  windows, r.offset_spread, r.gain_spread, active.offset[1],
                  hex(read_status(bench)).c_str());
    }
    if (offset_at < 0 && r.offset_spread < kOffsetDone) offset_at = windows;
    if (gain_at < 0 && r.gain_spread < kGainDone) gain_at = windows;
    if (offset_at >= 0 && gain_at >= 0) break;
  }
  bench.check(offset_at >= 0, "offset loop did not converge in " + std::to_string(max_windows) +
                                  " windows");
  bench.check(gain_at >= 0, "gain loop did not converge in " + std::to_string(max_windows) +
                                " windows");
  bench.figure("offset_windows", std::to_string(offset_at));
  bench.figure("gain_windows", std::to_string(gain_at));
  return std::max(offset_at, gain_at);
}

// ONE TONE

// Eight tones from 100 MHz to 3.2 GHz, the last two bins below 3.2 GHz
double sweep_tone(Bench& bench) {
  const long long index = bench.options().integer("tone", -1);
  bench.check(index >= 0 && index < 8, bench.options().test + " needs +tone=0 to 7");
  if (index == 7) return 3.2e9 - 2 * kSampleRate / 65536;
  return 100e6 + (3.2e9 - 100e6) / 7 * static_cast<double>(index);
}

// Captures 4096 beats of the tone already applied, from an update beat, so
// that the record sees one set of offsets, gains, skews and DTC codes
SpurReport measure_converged(Bench& bench) {
  bench.capture_after_update(4096);
  uint64_t guard = 0;
  while (bench.captured().size() < 64) {
    bench.step(64);
    bench.check(++guard < 100000, "no update beat to start the capture on");
  }
  const ActiveCoefficients active = read_trim(bench, kResetQ);
  while (!bench.capture_done()) bench.step(64);

  // ACT_TRIM leads the landed c once the window ends, so the record is
  // checked for update beats and DTC changes instead
  const ActiveCoefficients after = read_active(bench);
  bench.check(after.offset == active.offset && after.gain == active.gain,
              "offsets or gains moved during a capture shorter than a window");
  for (int k = 0; k < kLanes; ++k) {
    bench.check(bench.dtc.code(k) == active.code[k], "DTC code moved during a capture");
  }
  const auto& beats = bench.captured();
  for (size_t i = 1; i < beats.size(); ++i) {
    bench.check(!((beats[i].tuser >> reg::kTuserUpdate) & 1u), "update beat inside a capture");
  }
  return check_spurs(bench, "tone", beats, active);
}

std::string one_decimal(double value) {
  char text[32];
  std::snprintf(text, sizeof text, "%.1f", value);
  return text;
}

void report_tone(Bench& bench, const SpurReport& report) {
  std::printf("%s", report.text.c_str());
  bench.figure("tone_mhz", bench.adc.tones.at(0).freq_hz / 1e6, 1);
  bench.figure("worst_spur_dbfs", report.worst_dbfs, 1);
  bench.figure("worst_spur_mhz", report.worst_mhz, 1);
  bench.figure("target_miss", std::to_string(report.target_miss));
}

// A target miss is checked last and names its tone, so that an excused
// miss can hide no other failure
void check_tone(Bench& bench, const SpurReport& report) {
  const std::string tone = one_decimal(bench.adc.tones.at(0).freq_hz / 1e6) + " MHz";
  bench.check(report.bound_miss == 0, std::to_string(report.bound_miss) + " spurs above the analytic bound on the " +
                                          tone + " tone");
  bench.check(report.target_miss == 0, "spur target miss on the " + tone + " tone: " +
                                           std::to_string(report.target_miss) + " spurs above -78 dBFS, worst " +
                                           one_decimal(report.worst_dbfs) + " dBFS at " +
                                           one_decimal(report.worst_mhz) + " MHz");
}

// From reset on one tone with offsets, gains and skews injected, in hybrid
// mode with no register write. SOLVER_STATUS is read after every update,
// and every pattern must have fallen back on every solve from the window
// that ends the warm-up. The spurs are then measured on the same tone.
void converge_on_tone(Bench& bench, const Mismatch& limits, double freq_hz, double dbfs, int windows) {
  inject(bench, limits);
  bench.adc.tones = {{coherent(freq_hz), dbfs, 0.3}};
  UpdateWatch watch(bench);
  bench.hardware_reset();

  const int warm_up = static_cast<int>((reg::kSolverCfgReset >> 24) & 0xFFu);
  const int every = static_cast<int>(bench.options().integer("report", 64));
  int solved = 0, first_solved = -1;
  uint32_t first_status = 0, status = 0;
  for (int w = 1; w <= windows; ++w) {
    watch.next_update();
    status = bench.read(reg::kSolverStatus);
    if (w >= warm_up && reg::fallback_of(status) != reg::kFallbackAll) {
      if (solved++ == 0) {
        first_solved = w;
        first_status = status;
      }
    }
    if (w % every == 0 || w == windows) {
      const ActiveCoefficients active = read_trim(bench, kResetQ);
      std::printf("update %d skew residual %.2f fs rms, gain %.1f ppm rms, SOLVER_STATUS %s\n", w,
                  rms(skew_residual(bench, active)), residual(bench, active).gain_rms * 1e6,
                  hex(status).c_str());
    }
  }
  const ActiveCoefficients active = read_trim(bench, kResetQ);
  bench.figure("windows", std::to_string(windows));
  bench.figure("skew_rms_fs", rms(skew_residual(bench, active)), 2);
  bench.figure("gain_rms_ppm", residual(bench, active).gain_rms * 1e6, 1);
  bench.figure("solver_status", hex(status));
  bench.figure("solved_windows", std::to_string(solved));
  bench.observer = nullptr;

  const SpurReport report = measure_converged(bench);
  report_tone(bench, report);
  bench.check(solved == 0, "a pattern solved on a single tone: SOLVER_STATUS " + hex(first_status) + " on update " +
                               std::to_string(first_solved) + ", " + std::to_string(solved) + " of " +
                               std::to_string(windows - warm_up + 1) + " updates after the warm-up, worst spur " +
                               one_decimal(report.worst_dbfs) + " dBFS");
  check_tone(bench, report);
}

}  // namespace

// Offset and gain loops from the injected mismatch to their final gear, from
// the reset configuration with no register write
TB_TEST(cal_converge) {
  inject_mismatch(bench);
  bench.adc.tones = {{coherent(1.3e9), -1.0, 0.0}};
  bench.hardware_reset();
  converge(bench, static_cast<int>(bench.options().integer("windows", 160)));

  // Hold for a while on the final gears, then check the residual
  wait_windows(bench, 16);
  const Residual r = residual(bench, read_active(bench));
  bench.figure("offset_rms_lsb", r.offset_rms, 3);
  bench.figure("gain_rms_ppm", r.gain_rms * 1e6, 1);
  bench.check(r.offset_spread < kOffsetDone, "offset left the bound after convergence");
  bench.check(r.gain_spread < kGainDone, "gain left the bound after convergence");
}

// Offset and gain mismatch only, with the acquisition gears. In hybrid mode
// the skew steps start once the gain gear is within GEAR_SLACK of final,
// while the gain is still coarse, so the totals walk off zero. The run
// therefore waits until the reset skew gear has made its seven steps of 32
// windows before it measures.
TB_TEST(spur_sweep) {
  const double freq = sweep_tone(bench);
  inject_mismatch(bench);
  bench.adc.tones = {{coherent(freq), -1.0, 0.3}};
  bench.hardware_reset();
  acquisition_gears(bench);
  converge(bench, static_cast<int>(bench.options().integer("windows", 160)));
  wait_windows(bench, static_cast<uint32_t>(bench.options().integer("settle", 224)));
  const SpurReport report = measure_converged(bench);
  report_tone(bench, report);
  check_tone(bench, report);
}

// Offsets, gains and skews at their limits, from the reset configuration.
// Every run converges on its own tone. With every lane at 2 ps the residual
// falls by only about 0.2 fs rms a window at the final skew step, and on
// seed 1 the 3.2 GHz tone is still at 243 fs rms after 240 windows.
TB_TEST(spur_sweep_skew) {
  const double freq = sweep_tone(bench);
  Mismatch limits;
  limits.at_limits = true;
  converge_on_tone(bench, limits, freq, -1.0, static_cast<int>(bench.options().integer("windows", 1400)));
}

// Offsets up to 20 LSB, gains up to 2 % and skews up to 2 ps drawn per lane,
// on one coherent tone given by its bin of a 65,536-point record. The tone
// is -1 dBFS less 2 % and 20 LSB, so that a lane at +2 % and +20 LSB peaks
// at -1 dBFS. In the transaction model the corrector is under 10 fs rms
// from about window 200, and trim-only, which follows its codes more slowly,
// near 15 to 20 fs rms after 600.
TB_TEST(solver_tone_fallback) {
  const long long bin = bench.options().integer("bin", 0);
  bench.check(bin > 0 && bin < 32768 && bin % 2 == 1, "solver_tone_fallback needs an odd +bin below 32768");
  const double level = 20.0 * std::log10((dbfs_to_lsb(-1.0) * 0.98 - 20.0) / kFullScale);
  const int windows = static_cast<int>(bench.options().integer("windows", bench.trim_only() ? 600 : 240));
  converge_on_tone(bench, Mismatch{}, static_cast<double>(bin) * kSampleRate / 65536, level, windows);
}

}  // namespace tb

namespace tb {

namespace {

void inject_skew(Bench& bench, double limit_fs) {
  Random& random = bench.random();
  for (int k = 0; k < kLanes; ++k) bench.adc.lane[k].skew_fs = random.uniform(-limit_fs, limit_fs);
}

}  // namespace

// Loops off: the measured spurs of an uncorrected mismatch must match the
// prediction from the injected values in both directions
TB_TEST(spur_open_loop) {
  inject_mismatch(bench);
  inject_skew(bench, 2000.0);
  bench.hardware_reset();
  commit_config(bench, reg::kCalCtrl, reg::win_log2(12));

  for (const double freq : {310e6, 1.7e9, 3.1e9}) {
    bench.adc.tones = {{coherent(freq), -1.0, 0.7}};
    bench.adc.prepare();
    bench.capture(bench.cycle() + 8, 4096);
    while (!bench.capture_done()) bench.step(64);
    const SpurReport report =
        check_spurs(bench, "open" + std::to_string(static_cast<int>(freq / 1e6)),
                    bench.captured(), read_active(bench), true, true);
    std::printf("%s", report.text.c_str());
    bench.check(report.bound_miss == 0, "spurs differ from the prediction");
  }
}

// Committed total skew and DTC codes: the skew filter and the DTC remove an
// injected skew, and the spurs follow the prediction from what is left
TB_TEST(skew_commit) {
  inject_skew(bench, 2500.0);
  Random& random = bench.random();
  for (int k = 0; k < kLanes; ++k) {
    bench.adc.lane[k].dtc_step_error = random.uniform(-0.03, 0.03);
    bench.adc.lane[k].noise_rms = 0.3;
  }
  bench.hardware_reset();
  commit_config(bench, reg::kCalCtrl, reg::win_log2(12));

  // Coarse part through the DTC, the rest as digital skew
  for (int k = 0; k < kLanes; ++k) {
    const double late = bench.adc.lane[k].skew_fs * 1e-15;
    const int code = static_cast<int>(std::lround(late / kDtcStep));
    const long total = std::lround(late / kSamplePeriod * 4194304.0);
    bench.write(reg::shadow_dtc(k), static_cast<uint32_t>(code) & 0x7Fu);
    bench.write(reg::shadow_skew(k), static_cast<uint32_t>(total) & 0xFFFFFu);
  }
  const CommitTicket ticket = commit_now(bench);
  bench.check(ticket.accepted, "commit refused");
  finish_commit(bench, ticket);

  for (const double freq : {900e6, 2.9e9}) {
    bench.adc.tones = {{coherent(freq), -1.0, 0.2}};
    bench.adc.prepare();
    bench.capture(bench.cycle() + 8, 4096);
    while (!bench.capture_done()) bench.step(64);
    const SpurReport report =
        check_spurs(bench, "skew" + std::to_string(static_cast<int>(freq / 1e6)),
                    bench.captured(), read_active(bench), true, true);
    std::printf("%s", report.text.c_str());
    bench.check(report.bound_miss == 0, "spurs differ from the prediction");
    bench.figure("worst_dbfs_" + std::to_string(static_cast<int>(freq / 1e6)), report.worst_dbfs, 1);
  }

  // A full-scale tone at the top of the band drives d and the output to
  // their clamps, compared bit by bit
  bench.adc.tones = {{3.2e9, -0.05, 0.0}};
  bench.adc.prepare();
  bench.step(20000);
}

}  // namespace tb

namespace tb {

// No gain error is injected, so any gain pattern the loop settles on under a
// tone that is not coherent with the windows is false
static void false_gain(Bench& bench, double freq_hz) {
  for (int k = 0; k < kLanes; ++k) bench.adc.lane[k].noise_rms = 0.3;
  bench.adc.tones = {{freq_hz, -1.0, 0.0}};
  bench.hardware_reset();
  acquisition_gears(bench);
  wait_windows(bench, 96);
  double worst = 0.0;
  for (int i = 0; i < 4; ++i) {
    const Residual r = residual(bench, read_active(bench));
    worst = std::max(worst, r.gain_spread);
    wait_windows(bench, 2);
  }
  bench.figure("false_gain_spread_ppm", worst * 1e6, 1);
  bench.check(worst < kGainDone, "false gain pattern of " + std::to_string(worst * 1e6) + " ppm");
}

TB_TEST(gap_dither) { false_gain(bench, 1.2345e9); }

// The lane alias of this tone repeats every W + 512 beats, the undithered
// window period, and leaves a few percent of power bias in each window
TB_TEST(gap_dither_slow_alias) { false_gain(bench, 1.35e9 + 3 * 450e6 / 4608); }

// Lane aliases with 10 and 20 periods in a 4096-beat window, where the lane
// means spread less and the power bias per window is smaller
TB_TEST(gap_dither_alias_10) { false_gain(bench, 1.35e9 + 10 * 450e6 / 4096); }
TB_TEST(gap_dither_alias_20) { false_gain(bench, 1.35e9 + 20 * 450e6 / 4096); }

// After the offset loop reaches its final gear, a weak tone at 900 MHz folds
// onto a constant in every lane. The offset-delta rule must freeze the loop
// instead of cancelling the tone as an offset pattern.
TB_TEST(weak_tone_900) {
  inject_mismatch(bench);
  bench.adc.tones = {{coherent(1.3e9), -1.0, 0.0}};
  bench.hardware_reset();
  acquisition_gears(bench);
  const uint32_t start = bench.read(reg::kWindowCount);
  converge(bench, 160);
  // Ten gear steps of six windows bring the offset step to its final value
  while (bench.read(reg::kWindowCount) - start < 72) bench.step(1024);
  const ActiveCoefficients before = read_active(bench);

  const double weak_dbfs = -60.0;
  bench.adc.tones.push_back({900e6, weak_dbfs, 0.9});
  bench.adc.prepare();
  wait_windows(bench, 12);
  const ActiveCoefficients after = read_active(bench);
  int moved = 0;
  for (int k = 0; k < kLanes; ++k) moved += std::abs(after.offset[k] - before.offset[k]) > 1;
  bench.check((read_status(bench) >> reg::kStFrzOfsDelta) & 1u, "FRZ_OFS_DELTA not set");
  bench.check(moved == 0, std::to_string(moved) + " lane offsets moved by more than one step");

  // The tone's level at the output, by correlation over whole tone periods
  bench.capture(bench.cycle() + 4, 4096);
  while (!bench.capture_done()) bench.step(64);
  double re = 0.0, im = 0.0;
  for (const Observed& beat : bench.captured()) {
    for (int k = 0; k < kLanes; ++k) {
      const double phase = 2 * 3.14159265358979323846 * 900e6 / kSampleRate * (beat.cycle * 16.0 + k);
      re += beat.sample[k] / 16.0 * std::cos(phase);
      im += beat.sample[k] / 16.0 * std::sin(phase);
    }
  }
  const double amplitude = 2.0 * std::sqrt(re * re + im * im) / (4096.0 * kLanes);
  const double level = 20.0 * std::log10(amplitude / kFullScale);
  bench.figure("weak_tone_dbfs", level, 2);
  bench.check(std::fabs(level - weak_dbfs) < 0.5, "weak tone at " + std::to_string(level) + " dBFS");
}

}  // namespace tb

namespace tb {

// After convergence a commit of one configuration register must leave every
// coefficient where the loops put it
TB_TEST(commit_one_register) {
  inject_mismatch(bench);
  bench.adc.tones = {{coherent(1.3e9), -1.0, 0.0}};
  bench.hardware_reset();
  acquisition_gears(bench);
  converge(bench, 160);
  wait_windows(bench, 4);

  // A threshold, because a STEP or GEAR commit restarts that loop's gear
  bench.write(reg::kMeanSpread, 2000);
  bench.check(bench.read(reg::kDirtyCfg) == (1u << ((reg::kMeanSpread - reg::kCalCtrl) / 4)),
              "DIRTY_CFG after one write");
  const CommitTicket ticket = commit_now(bench);
  bench.check(ticket.accepted, "commit refused");

  // Between firing and landing no update can land any more
  while (bench.cycle() < ticket.first_landing - 200) bench.step(16);
  const ActiveCoefficients before = read_active(bench);
  finish_commit(bench, ticket);
  const ActiveCoefficients after = read_active(bench);
  for (int k = 0; k < kLanes; ++k) {
    bench.check(after.offset[k] == before.offset[k] && after.gain[k] == before.gain[k] &&
                    after.total[k] == before.total[k] && after.code[k] == before.code[k],
                "lane " + std::to_string(k) + " coefficients moved by a configuration commit");
  }
  bench.check(bench.read(reg::kDirtyCfg) == 0, "DIRTY_CFG not cleared");
  bench.check(bench.read(reg::kMeanSpread) == 2000, "MEAN_SPREAD shadow");

  // The loops carry on from where they were
  wait_windows(bench, 4);
  const Residual r = residual(bench, read_active(bench));
  bench.check(r.offset_spread < kOffsetDone && r.gain_spread < kGainDone,
              "residual grew after the configuration commit");
}

}  // namespace tb
