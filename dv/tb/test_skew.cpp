#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <deque>

#include "test_skew.h"
#include "tests.h"

namespace tb {

// MISMATCH

void inject(Bench& bench, const Mismatch& limits) {
  Random& random = bench.random();
  auto draw = [&](double limit) {
    if (!limits.at_limits) return random.uniform(-limit, limit);
    return random.chance(0.5) ? limit : -limit;
  };
  for (int k = 0; k < kLanes; ++k) {
    LaneErrors& lane = bench.adc.lane[k];
    lane.offset_lsb = draw(limits.offset_lsb);
    lane.gain = draw(limits.gain);
    lane.skew_fs = draw(limits.skew_fs);
    lane.dtc_step_error = random.uniform(-limits.step_error, limits.step_error);
    lane.noise_rms = 0.3;
  }
  bench.adc.lane[0].gain = limits.gain;
  bench.adc.lane[9].gain = -limits.gain;
  bench.adc.lane[0].skew_fs = limits.skew_fs;
  bench.adc.lane[6].skew_fs = -limits.skew_fs;
}

// GEARS

uint32_t step_register(int start, int final_exp) {
  return (static_cast<uint32_t>(final_exp) << 8) | static_cast<uint32_t>(start);
}

// Gain gears of six windows reach the final gain gear, and with it the start
// of the skew loop, after 72 windows instead of 96
void set_gears(Bench& bench, Gears gears) {
  const Options& options = bench.options();
  gears.skew_start = static_cast<int>(options.integer("skew_start", gears.skew_start));
  gears.skew_final = static_cast<int>(options.integer("skew_final", gears.skew_final));
  gears.skew_gear = static_cast<int>(options.integer("skew_gear", gears.skew_gear));

  bench.write(reg::kOfsStep, step_register(18, 8));
  bench.write(reg::kOfsGear, 6);
  bench.write(reg::kGainStep, step_register(24, 12));
  bench.write(reg::kGainGear, 6);
  bench.write(reg::kSkewStep, step_register(gears.skew_start, gears.skew_final));
  bench.write(reg::kSkewGear, static_cast<uint32_t>(gears.skew_gear));
  if (gears.statistics_only) {
    bench.write(reg::kCalCtrl, (reg::kCalCtrlReset & ~reg::kModeMask) | reg::kModeStatistics);
  }
  const CommitTicket ticket = commit_now(bench);
  bench.check(ticket.accepted, "gear commit refused");
  finish_commit(bench, ticket);

  char text[64];
  std::snprintf(text, sizeof text, "w12/%d-%d/g%d", gears.skew_start, gears.skew_final,
                gears.skew_gear);
  bench.figure("skew_gears", text);
  bench.figure("cal_mode", gears.statistics_only ? "statistics" : "hybrid");
}

// UPDATE WATCH

UpdateWatch::UpdateWatch(Bench& bench) : bench_(bench) {
  bench.observer = [this](const Observed& beat) {
    history_.push_back(beat);
    if (history_.size() > kKeep) history_.pop_front();
    if ((beat.tuser >> reg::kTuserUpdate) & 1u) {
      last_update_ = beat.cycle;
      ++updates_;
    }
  };
}

uint64_t UpdateWatch::next_update() {
  const uint64_t seen = updates_;
  uint64_t guard = 0;
  while (updates_ == seen) {
    bench_.step(16);
    bench_.check(++guard < 200000, "no update beat");
  }
  return last_update_;
}

void UpdateWatch::wait_beat(uint64_t cycle) {
  while (history_.empty() || history_.back().cycle < cycle) bench_.step(16);
}

const Observed* UpdateWatch::beat(uint64_t cycle) const {
  if (history_.empty() || cycle < history_.front().cycle || cycle > history_.back().cycle) {
    return nullptr;
  }
  const Observed& found = history_[cycle - history_.front().cycle];
  return found.cycle == cycle ? &found : nullptr;
}

// TRIM STATE

ActiveCoefficients read_trim(Bench& bench, int q_step) {
  const ActiveCoefficients active = read_active(bench);
  for (int k = 0; k < kLanes; ++k) {
    const std::string lane = "lane " + std::to_string(k);
    bench.check(active.code[k] == bench.dtc.code(k),
                lane + " code read back " + std::to_string(active.code[k]) + ", DTC holds " +
                    std::to_string(bench.dtc.code(k)));
    bench.check(active.total[k] == active.code[k] * q_step + active.digital[k],
                lane + " ACT_SKEW " + std::to_string(active.total[k]) + " is not q Q + c = " +
                    std::to_string(active.code[k] * q_step + active.digital[k]));
  }
  return active;
}

std::array<double, kLanes> skew_residual(Bench& bench, const ActiveCoefficients& active) {
  std::array<double, kLanes> residual{};
  double mean = 0.0;
  for (int k = 0; k < kLanes; ++k) {
    const double late = bench.adc.timing_error(k, bench.dtc.code(k));
    const double fine = bench.trim_only() ? 0.0 : active.digital[k] * kSkewUnit;
    residual[k] = (late - fine) * 1e15;
    mean += residual[k] / kLanes;
  }
  for (auto& value : residual) value -= mean;
  return residual;
}

double rms(const std::array<double, kLanes>& values) {
  double sum = 0.0;
  for (const double value : values) sum += value * value;
  return std::sqrt(sum / kLanes);
}

double peak(const std::array<double, kLanes>& values) {
  double worst = 0.0;
  for (const double value : values) worst = std::max(worst, std::fabs(value));
  return worst;
}
// CONVERGENCE

Convergence converge_skew(Bench& bench, UpdateWatch& watch, int windows) {
  Convergence result;
  for (int w = 1; w <= windows; ++w) {
    watch.next_update();
    if (w % 4 != 0 && w != windows) continue;
    const ActiveCoefficients active = read_trim(bench, kResetQ);
    const auto residual = skew_residual(bench, active);
    result.rms_fs = rms(residual);
    result.peak_fs = peak(residual);
    result.windows = w;
    if (bench.options().has("trace")) {
      std::printf("update %d skew residual %.2f fs rms, %.2f fs peak\n", w, result.rms_fs,
                  result.peak_fs);
      for (int k = 0; k < kLanes; ++k) {
        std::printf("  lane %2d injected %8.1f fs, q %3d, c %6d, residual %8.2f fs\n", k,
                    bench.adc.lane[k].skew_fs, active.code[k], active.digital[k], residual[k]);
      }
    }
    if (result.rms_fs < kSkewTarget) {
      if (result.below_target_at < 0) result.below_target_at = w;
    } else {
      result.below_target_at = -1;
    }
  }
  return result;
}

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr int kResetTrimWin = 1000;
constexpr int kSkewLog = 8192;        // input cycles of skew history
constexpr int kDiffTap[7] = {32210, -15289, 9333, -6174, 4228, -3383, 1648};

double step_units(int exponent) { return std::ldexp(1.0, exponent - 12); }

// Largest difference between the steps of two lanes in one update, in steps.
// The statistics loop moves every lane by one step at most, and lane 0 not at
// all. The solver steps each lane by the inverse transform of its signs, so
// the worst pair takes every sign against the other lane's twiddles.
double lane_step_spread(bool solver) {
  if (!solver) return 2.0;
  constexpr int kCos[8] = {16384, 15137, 11585, 6270, 0, -6270, -11585, -15137};
  auto cosine = [&](int n) { return n % 16 < 8 ? kCos[n % 8] : -kCos[n % 8]; };
  auto sine = [&](int n) { return cosine((n + 12) % 16); };
  int worst = 0;
  for (int i = 0; i < kLanes; ++i) {
    for (int j = 0; j < kLanes; ++j) {
      int sum = 0;
      for (int m = 1; m <= 8; ++m) {
        sum += std::abs(cosine(m * i) - cosine(m * j));
        if (m < 8) sum += std::abs(sine(m * i) - sine(m * j));
      }
      worst = std::max(worst, sum);
    }
  }
  return worst / 16384.0;
}

// SKEW DRIFT

// Moves each lane's skew toward its target at its own rate, once per input
// cycle, and keeps the skew of recent cycles for the ideal signal
class Drift {
 public:
  explicit Drift(Bench& bench) : bench_(bench), log_(kSkewLog) {
    for (int k = 0; k < kLanes; ++k) target_[k] = bench.adc.lane[k].skew_fs;
    bench.source = [this](uint64_t cycle, bdl::InBeat& in) {
      for (int k = 0; k < kLanes; ++k) {
        double& skew = bench_.adc.lane[k].skew_fs;
        skew = skew < target_[k] ? std::min(target_[k], skew + rate_[k])
                                 : std::max(target_[k], skew - rate_[k]);
        log_[cycle % kSkewLog][k] = skew;
      }
      bench_.adc.sample(cycle, bench_.dtc, in);
    };
  }

  // rate in fs per 2^16 cycles
  void move(int lane, double target_fs, double rate) {
    target_[lane] = target_fs;
    rate_[lane] = rate / 65536.0;
  }
  bool settled(int lane) const { return bench_.adc.lane[lane].skew_fs == target_[lane]; }
  double skew(uint64_t cycle, int lane) const { return log_[cycle % kSkewLog][lane]; }

 private:
  Bench& bench_;
  std::array<double, kLanes> target_{};
  std::array<double, kLanes> rate_{};
  std::vector<std::array<double, kLanes>> log_;
};

// IDEAL CORRECTED SIGNAL

std::complex<double> differentiator(double freq_hz) {
  double sum = 0.0;
  for (int i = 1; i <= 7; ++i) {
    sum += 2.0 * kDiffTap[i - 1] * std::sin(2 * kPi * freq_hz / kSampleRate * i);
  }
  return {0.0, sum / 32768.0};
}

struct Fit {
  double sine = 0.0, cosine = 0.0, level = 0.0;
};

// Least squares of error = a sin + b cos + level at the tone
Fit fit_error(const std::vector<double>& phase, const std::vector<double>& error) {
  double m[3][4] = {};
  for (size_t i = 0; i < phase.size(); ++i) {
    const double basis[3] = {std::sin(phase[i]), std::cos(phase[i]), 1.0};
    for (int r = 0; r < 3; ++r) {
      for (int c = 0; c < 3; ++c) m[r][c] += basis[r] * basis[c];
      m[r][3] += basis[r] * error[i];
    }
  }
  for (int p = 0; p < 3; ++p) {
    for (int r = p + 1; r < 3; ++r) {
      const double factor = m[r][p] / m[p][p];
      for (int c = p; c < 4; ++c) m[r][c] -= factor * m[p][c];
    }
  }
  double x[3];
  for (int r = 2; r >= 0; --r) {
    double sum = m[r][3];
    for (int c = r + 1; c < 3; ++c) sum -= m[r][c] * x[c];
    x[r] = sum / m[r][r];
  }
  return {x[0], x[1], x[2]};
}

struct Jump {
  double lsb = 0.0;       // worst step of the error over the tone's phase
  double before = 0.0;    // error amplitude before the event, LSB
};

// Output of one lane around beat `event` against the corrected tone that the
// lane would give if its state before the event had held on. The ideal is
// computed from the harness: tone, lane errors, DTC code with its step error,
// and the coefficients read back before the event.
Jump discontinuity(Bench& bench, const UpdateWatch& watch, const Drift& drift, int lane,
                   uint64_t event, const ActiveCoefficients& before, int span) {
  bench.check(bench.adc.tones.size() == 1, "discontinuity needs a single tone");
  const Tone& tone = bench.adc.tones[0];
  const LaneErrors& errors = bench.adc.lane[lane];
  const double omega = 2 * kPi * tone.freq_hz;
  const double amplitude = dbfs_to_lsb(tone.dbfs);
  const double gain = 1.0 + before.gain[lane] * 0x1.0p-20;
  const std::complex<double> filter =
      1.0 - before.digital[lane] * 0x1.0p-22 * differentiator(tone.freq_hz);
  const double step = kDtcStep * (1.0 + errors.dtc_step_error);

  std::vector<double> phase[2], error[2];
  for (uint64_t cycle = event - span; cycle < event + span; ++cycle) {
    const Observed* beat = watch.beat(cycle);
    bench.check(beat != nullptr, "beat " + std::to_string(cycle) + " not kept");
    const double late = drift.skew(cycle, lane) * 1e-15 - before.code[lane] * step;
    const double t = (static_cast<double>(cycle) * kLanes + lane) * kSamplePeriod;
    const double cycles = tone.freq_hz * t;
    const double theta = 2 * kPi * (cycles - std::floor(cycles)) + tone.phase;
    const std::complex<double> response =
        (1.0 + errors.gain) * std::polar(1.0, omega * late) * filter;
    const double ideal =
        gain * (amplitude * std::imag(response * std::polar(1.0, theta)) + errors.offset_lsb -
                before.offset[lane] / 16.0);
    const int side = cycle < event ? 0 : 1;
    phase[side].push_back(theta);
    error[side].push_back(beat->sample[lane] / 16.0 - ideal);
  }
  const Fit early = fit_error(phase[0], error[0]);
  const Fit late = fit_error(phase[1], error[1]);
  Jump jump;
  jump.lsb = std::hypot(late.sine - early.sine, late.cosine - early.cosine) +
             std::fabs(late.level - early.level);
  jump.before = std::hypot(early.sine, early.cosine) + std::fabs(early.level);
  return jump;
}

// HANDOVER CHECKS

struct HandoverLog {
  int count = 0;
  double worst_jump_lsb = 0.0;
  double worst_ideal_lsb = 0.0;
  double worst_total_units = 0.0;  // change of q Q + c at a handover
  double worst_physical_fs = 0.0;  // change of the corrected instant
};

struct HandoverCheck {
  int q_step = kResetQ;
  double total_bound = 0.0;  // units, 0 skips the total check
  int span = 512;            // beats either side of the handover
  bool jumps = true;
};

// Compares two trim states read after consecutive updates, the second of
// which landed on `update`, and checks every handover between them
void check_handovers(Bench& bench, UpdateWatch& watch, const Drift& drift,
                     const ActiveCoefficients& before, const ActiveCoefficients& after,
                     uint64_t update, const HandoverCheck& rules, HandoverLog& log) {
  for (int k = 0; k < kLanes; ++k) {
    const int step = after.code[k] - before.code[k];
    if (step == 0) continue;
    const std::string lane = "lane " + std::to_string(k) + " at update " + std::to_string(update);
    bench.check(std::abs(step) == 1, lane + " code moved by " + std::to_string(step));
    ++log.count;

    // Strobe ahead of the landing by L_apply
    const uint64_t due = update - static_cast<uint64_t>(bench.l_apply);
    bool strobed = false;
    for (const auto& strobe : bench.dtc.log) {
      if (strobe.lane == k && strobe.code == after.code[k]) strobed |= strobe.cycle == due;
    }
    bench.check(strobed, lane + ": no strobe of code " + std::to_string(after.code[k]) +
                             " at input cycle " + std::to_string(due));

    // Analog plus digital skew in design units and at the sampling instant
    const double total = (after.code[k] - before.code[k]) * rules.q_step +
                         (after.digital[k] - before.digital[k]);
    log.worst_total_units = std::max(log.worst_total_units, std::fabs(total));
    if (rules.total_bound > 0.0) {
      bench.check(std::fabs(total) <= rules.total_bound,
                  lane + ": q Q + c moved by " + std::to_string(total) + " units");
    }
    const double dtc_step = kDtcStep * (1.0 + bench.adc.lane[k].dtc_step_error);
    const double physical =
        (-step * dtc_step - (after.digital[k] - before.digital[k]) * kSkewUnit) * 1e15;
    log.worst_physical_fs = std::max(log.worst_physical_fs, std::fabs(physical));

    if (rules.jumps) {
      watch.wait_beat(update + rules.span);
      const Jump jump = discontinuity(bench, watch, drift, k, update, before, rules.span);
      log.worst_jump_lsb = std::max(log.worst_jump_lsb, jump.lsb);
      log.worst_ideal_lsb = std::max(log.worst_ideal_lsb, jump.before);
      if (bench.options().has("trace")) {
        std::printf("handover %s code %d -> %d, c %d -> %d, jump %.3f LSB\n", lane.c_str(),
                    before.code[k], after.code[k], before.digital[k], after.digital[k], jump.lsb);
      }
      bench.check(jump.lsb < 1.0, lane + ": output step of " + std::to_string(jump.lsb) +
                                      " LSB at the handover");
    }
  }
}

void report_handovers(Bench& bench, const HandoverLog& log, bool jumps) {
  bench.figure("handovers", std::to_string(log.count));
  bench.figure("handover_total_units", log.worst_total_units, 0);
  bench.figure("handover_physical_fs", log.worst_physical_fs, 2);
  if (jumps) {
    bench.figure("handover_jump_lsb", log.worst_jump_lsb, 3);
    bench.figure("lane_error_lsb", log.worst_ideal_lsb, 3);
  }
}
// Acquisition and drift of the handover tests, then a run of updates with a
// check of every handover
void handover_run(Bench& bench, int l_apply) {
  Mismatch limits;
  limits.skew_fs = 300.0;
  inject(bench, limits);
  bench.adc.tones = {{coherent(1.3e9), -1.0, 0.0}};
  Drift drift(bench);
  UpdateWatch watch(bench);
  bench.hardware_reset();
  set_l_apply(bench, l_apply);
  const bool hybrid = bench.options().has("mode") && bench.options().args.at("mode") == "hybrid";
  Gears gears;
  gears.skew_start = 22;
  gears.skew_final = 18;
  gears.skew_gear = 8;
  gears.statistics_only = !hybrid;
  set_gears(bench, gears);
  bench.figure("l_apply", std::to_string(l_apply));

  // The skew loop waits for the final gain gear after 72 windows, and its own
  // gear is final 32 windows later. Handovers are checked only after that,
  // because a coarse skew step lands on the same beat as a handover.
  const Convergence start =
      converge_skew(bench, watch, static_cast<int>(bench.options().integer("acquire", 112)));
  bench.figure("acquired_rms_fs", start.rms_fs, 2);

  // Lane 5 drifts late and lane 12 early, the others hold
  const double rate = bench.options().real("drift", 16.0);
  bench.figure("drift_fs_per_2e16", rate, 1);
  bench.adc.tones = {{coherent(3.2e9), -1.0, 0.0}};
  bench.adc.prepare();
  drift.move(5, bench.adc.lane[5].skew_fs + 1e6, rate);
  drift.move(12, bench.adc.lane[12].skew_fs - 1e6, rate);

  // A handover keeps q Q + c, so the total moves only by the update's own
  // steps and the midrange, which lies between the smallest and largest step
  HandoverCheck rules;
  rules.total_bound = lane_step_spread(hybrid) * step_units(gears.skew_final) + 2.0;
  bench.figure("handover_bound_units", rules.total_bound, 0);
  HandoverLog log;
  double worst_rms = 0.0, final_rms = 0.0;
  const int windows = static_cast<int>(bench.options().integer("windows", 128));
  watch.next_update();
  ActiveCoefficients before = read_trim(bench, kResetQ);
  for (int w = 0; w < windows; ++w) {
    const uint64_t update = watch.next_update();
    const ActiveCoefficients after = read_trim(bench, kResetQ);
    check_handovers(bench, watch, drift, before, after, update, rules, log);
    final_rms = rms(skew_residual(bench, after));
    worst_rms = std::max(worst_rms, final_rms);
    before = after;
  }
  report_handovers(bench, log, true);
  bench.figure("drift_rms_fs", worst_rms, 2);
  bench.figure("drift_final_rms_fs", final_rms, 2);
  const int expected = static_cast<int>(bench.options().integer("handovers", 4));
  bench.check(log.count >= expected, "only " + std::to_string(log.count) +
                                         " handovers under the drift, expected at least " +
                                         std::to_string(expected));
}

}  // namespace

// Skew acquisition from the reset configuration, with no register write, from
// 2 ps with offsets, gains and DTC step errors on a -1 dBFS tone. Trim-only
// resolves one DTC step, so it is expected to miss 10 fs.
TB_TEST(skew_converge) {
  Mismatch limits;
  inject(bench, limits);
  bench.adc.tones = {{coherent(1.3e9), -1.0, 0.0}};
  UpdateWatch watch(bench);
  bench.hardware_reset();

  const int windows = static_cast<int>(bench.options().integer("windows", 240));
  const Convergence result = converge_skew(bench, watch, windows);
  bench.figure("skew_rms_fs", result.rms_fs, 2);
  bench.figure("skew_peak_fs", result.peak_fs, 2);
  bench.figure("skew_windows", std::to_string(result.below_target_at));
  bench.check(result.rms_fs < kSkewTarget, "residual skew target miss: " +
                                               std::to_string(result.rms_fs) + " fs rms after " +
                                               std::to_string(windows) + " windows");
}

// Bowed profile t_k = 20 k (16 - k) fs with no other mismatch and the gain
// loop off, so that the skew loop starts on the first window. The running-sum
// error sees every lane against lane 0, so the lanes far from lane 0 settle
// as fast as the others. Trim-only must bring every lane within one DTC step
// of lane 0.
TB_TEST(skew_bowed) {
  for (int k = 0; k < kLanes; ++k) {
    LaneErrors& lane = bench.adc.lane[k];
    lane.skew_fs = 20.0 * k * (16 - k);
    lane.dtc_step_error = bench.random().uniform(-0.03, 0.03);
    lane.noise_rms = 0.3;
  }
  bench.adc.tones = {{coherent(1.3e9), -1.0, 0.0}};
  UpdateWatch watch(bench);
  bench.hardware_reset();
  commit_config(bench, reg::kCalCtrl, 0x0C0Du);

  const int windows = static_cast<int>(bench.options().integer("windows", 120));
  const Convergence result = converge_skew(bench, watch, windows);
  bench.figure("skew_rms_fs", result.rms_fs, 2);
  bench.figure("skew_peak_fs", result.peak_fs, 2);
  bench.figure("skew_windows", std::to_string(result.below_target_at));
  if (!bench.trim_only()) {
    bench.check(result.rms_fs < kSkewTarget, "residual skew " + std::to_string(result.rms_fs) +
                                                 " fs rms after " + std::to_string(windows) +
                                                 " windows");
    return;
  }
  const ActiveCoefficients active = read_trim(bench, kResetQ);
  const auto residual = skew_residual(bench, active);
  double worst = 0.0;
  for (int k = 1; k < kLanes; ++k) worst = std::max(worst, std::fabs(residual[k] - residual[0]));
  bench.figure("worst_against_lane0_fs", worst, 2);
  bench.check(worst <= kDtcStep * 1.03e15, "a lane is " + std::to_string(worst) +
                                               " fs from lane 0, more than one DTC step");
}

// Acquisition from 2 ps with the largest start step, 2^31 integrator LSBs.
// Every update pushes c against its clamp and hands over one code until the
// gear brings the step inside the digital range. Each update must keep the
// code read back equal to the DTC, move a code by at most one, and strobe it
// L_apply ahead, and the loop must still converge. The test runs in
// statistics-only mode, because the solver in hybrid mode multiplies the step
// through its inverse transform.
TB_TEST(skew_large_step) {
  Mismatch limits;
  inject(bench, limits);
  bench.adc.tones = {{coherent(1.3e9), -1.0, 0.0}};
  Drift drift(bench);
  UpdateWatch watch(bench);
  bench.hardware_reset();
  Gears gears;
  gears.skew_start = 31;
  gears.skew_final = 12;
  gears.skew_gear = 8;
  gears.statistics_only = true;
  set_gears(bench, gears);
  clear_status(bench);

  HandoverCheck rules;
  rules.jumps = false;
  HandoverLog log;
  const int windows = static_cast<int>(bench.options().integer("windows", 280));
  watch.next_update();
  ActiveCoefficients before = read_trim(bench, kResetQ);
  double worst_fine = 0.0;
  for (int w = 1; w < windows; ++w) {
    const uint64_t update = watch.next_update();
    const ActiveCoefficients after = read_trim(bench, kResetQ);
    check_handovers(bench, watch, drift, before, after, update, rules, log);
    for (int k = 0; k < kLanes; ++k) {
      worst_fine = std::max(worst_fine, std::fabs(static_cast<double>(after.digital[k])));
    }
    before = after;
  }
  report_handovers(bench, log, false);
  const auto residual = skew_residual(bench, before);
  const double final_rms = rms(residual);
  bench.figure("worst_abs_c", worst_fine, 0);
  bench.figure("skew_rms_fs", final_rms, 2);
  bench.check((read_status(bench) >> reg::kStIntLimit) & 1u, "INT_LIMIT never set by the clamp");
  bench.check(final_rms < kSkewTarget, "residual skew " + std::to_string(final_rms) +
                                           " fs rms after " + std::to_string(windows) +
                                           " windows");
}

// Drift faster than specified, so that a short run sees several handovers.
// The handover tests run in statistics-only mode, or in hybrid mode with
// +mode=hybrid, where each update moves the totals by more.
TB_TEST(handover_drift) { handover_run(bench, 0); }

// The longest apply latency with the shortest window
TB_TEST(handover_lapply127) { handover_run(bench, 127); }

// Lane 4 is driven past code +63 with lane 12 past -64, so that the midrange
// keeps both at their limits, and then the two skews swap faster than one
// code per update. The midrange settles with max T = -min T, so only the lane
// at +63 ends with c clamped, because 63 Q + 32767 is the smaller limit.
TB_TEST(handover_limits) {
  for (int k = 0; k < kLanes; ++k) {
    bench.adc.lane[k].skew_fs = bench.random().uniform(-200.0, 200.0);
    bench.adc.lane[k].noise_rms = 0.3;
  }
  const double limit = bench.options().real("limit_fs", 6000.0);
  bench.adc.lane[4].skew_fs = limit;
  bench.adc.lane[12].skew_fs = -limit;
  bench.adc.tones = {{coherent(1.3e9), -1.0, 0.0}};
  Drift drift(bench);
  UpdateWatch watch(bench);
  bench.hardware_reset();

  // A fixed step of 2048 units outruns one code per update
  Gears gears;
  gears.skew_start = 23;
  gears.skew_final = 23;
  gears.skew_gear = 0;
  set_gears(bench, gears);

  HandoverCheck rules;
  rules.jumps = false;
  HandoverLog log;
  watch.next_update();
  ActiveCoefficients before = read_trim(bench, kResetQ);
  auto run = [&](int windows, auto done) {
    for (int w = 0; w < windows; ++w) {
      const uint64_t update = watch.next_update();
      const ActiveCoefficients after = read_trim(bench, kResetQ);
      check_handovers(bench, watch, drift, before, after, update, rules, log);
      before = after;
      if (bench.options().has("trace")) {
        std::printf("update %d lane 4 q %d c %d, lane 12 q %d c %d, lane 0 q %d c %d\n", w,
                    after.code[4], after.digital[4], after.code[12], after.digital[12],
                    after.code[0], after.digital[0]);
      }
      if (done(after)) return w + 1;
    }
    return -1;
  };
  auto at_limits = [](int high, int low) {
    return [high, low](const ActiveCoefficients& active) {
      return active.code[high] == 63 && active.digital[high] == 32767 &&
             active.code[low] == -64 && active.digital[low] < -kResetTrimWin;
    };
  };
  auto expect_limits = [&](int high, int low, const std::string& phase) {
    const uint32_t status = read_status(bench);
    bench.check((status >> reg::kStTrimLimit) & 1u, "TRIM_LIMIT not set " + phase);
    bench.check((status >> reg::kStIntLimit) & 1u, "INT_LIMIT not set " + phase);
    const ActiveCoefficients active = read_trim(bench, kResetQ);
    bench.check(active.code[high] == 63 && active.digital[high] == 32767,
                "lane " + std::to_string(high) + " at q " + std::to_string(active.code[high]) +
                    ", c " + std::to_string(active.digital[high]) + " " + phase);
    bench.check(active.code[low] == -64 && active.digital[low] < -kResetTrimWin,
                "lane " + std::to_string(low) + " at q " + std::to_string(active.code[low]) +
                    ", c " + std::to_string(active.digital[low]) + " " + phase);
  };

  // Out to the limits
  const int first = run(200, at_limits(4, 12));
  bench.check(first > 0, "lanes 4 and 12 did not reach codes +63 and -64 in 200 updates");
  bench.figure("limit_updates", std::to_string(first));
  watch.next_update();
  expect_limits(4, 12, "at the first limits");

  // No handover may be taken at a limit
  clear_status(bench);
  const ActiveCoefficients held = read_trim(bench, kResetQ);
  watch.next_update();
  watch.next_update();
  const ActiveCoefficients still = read_trim(bench, kResetQ);
  bench.check(still.code[4] == 63 && still.code[12] == -64, "a code left its limit while held");
  bench.check((read_status(bench) >> reg::kStTrimLimit) & 1u, "TRIM_LIMIT not set again");
  bench.check(held.digital[4] == 32767 && still.digital[4] == 32767, "lane 4 c left its clamp");

  // Reverse: lane 4 comes back through zero to -64, lane 12 to +63
  const double rate = bench.options().real("drift", 1240.0);
  bench.figure("drift_fs_per_2e16", rate, 1);
  drift.move(4, -limit, rate);
  drift.move(12, limit, rate);
  clear_status(bench);
  watch.next_update();
  before = read_trim(bench, kResetQ);
  bool crossed = false;
  const int second = run(400, [&](const ActiveCoefficients& active) {
    if (active.code[4] == 0) crossed = true;
    return drift.settled(4) && at_limits(12, 4)(active);
  });
  bench.check(crossed, "lane 4 never came back to code 0");
  bench.check(second > 0, "lanes 4 and 12 did not reach codes -64 and +63 after the reversal");
  bench.figure("return_updates", std::to_string(second));
  watch.next_update();
  expect_limits(12, 4, "after the reversal");
  report_handovers(bench, log, false);
}

// A committed total skew far from its code clamps c, and the handovers then
// walk the code to it with T held. A later Q commit moves neither q nor c.
TB_TEST(commit_skew_far) {
  UpdateWatch watch(bench);
  Drift drift(bench);
  bench.hardware_reset();

  // Lane, committed T, committed code or none
  struct Far {
    int lane;
    int total;
    int code;  // -100 for a code that is not written
  };
  const Far far[] = {{5, 50000, -100}, {6, -60000, 10}, {7, 20000, -20}, {8, 3000, 2}};
  std::array<int, kLanes> code{}, digital{};
  for (const Far& entry : far) {
    bench.write(reg::shadow_skew(entry.lane), static_cast<uint32_t>(entry.total) & 0xFFFFFu);
    int q = 0;
    if (entry.code != -100) {
      bench.write(reg::shadow_dtc(entry.lane), static_cast<uint32_t>(entry.code) & 0x7Fu);
      q = entry.code;
    }
    code[entry.lane] = q;
    digital[entry.lane] = std::clamp(entry.total - q * kResetQ, -32768, 32767);
  }
  clear_status(bench);
  const CommitTicket ticket = commit_now(bench);
  bench.check(ticket.accepted, "commit refused");
  finish_commit(bench, ticket);
  bench.check((read_status(bench) >> reg::kStIntLimit) & 1u, "INT_LIMIT not set by the clamp");

  ActiveCoefficients before = read_trim(bench, kResetQ);
  for (int k = 0; k < kLanes; ++k) {
    bench.check(before.code[k] == code[k] && before.digital[k] == digital[k],
                "lane " + std::to_string(k) + " landed at q " + std::to_string(before.code[k]) +
                    ", c " + std::to_string(before.digital[k]) + ", expected " +
                    std::to_string(code[k]) + ", " + std::to_string(digital[k]));
  }

  // Zero input freezes the skew loop, so every handover must keep T exactly
  HandoverCheck rules;
  rules.jumps = false;
  rules.total_bound = 0.5;
  HandoverLog log;
  for (int w = 0; w < 26; ++w) {
    const uint64_t update = watch.next_update();
    const ActiveCoefficients after = read_trim(bench, kResetQ);
    check_handovers(bench, watch, drift, before, after, update, rules, log);
    before = after;
  }
  for (int k = 0; k < kLanes; ++k) {
    int q = code[k], c = digital[k];
    while (std::abs(c) > kResetTrimWin) {
      const int s = c > 0 ? 1 : -1;
      q += s;
      c -= s * kResetQ;
    }
    bench.check(before.code[k] == q && before.digital[k] == c,
                "lane " + std::to_string(k) + " settled at q " + std::to_string(before.code[k]) +
                    ", c " + std::to_string(before.digital[k]) + ", expected " +
                    std::to_string(q) + ", " + std::to_string(c));
  }
  bench.check(!((read_status(bench) >> reg::kStTrimLimit) & 1u), "TRIM_LIMIT set");
  bench.figure("far_handovers", std::to_string(log.count));

  // Q commit on a full-scale-ish tone with the loops and the trim off
  commit_config(bench, reg::kCalCtrl, reg::win_log2(12));
  bench.adc.tones = {{coherent(3.2e9), -1.0, 0.4}};
  bench.adc.prepare();
  watch.next_update();
  const ActiveCoefficients held = read_trim(bench, kResetQ);
  const uint64_t strobes = bench.dtc.strobes();
  const int new_q = 1560;
  bench.write(reg::kTrimQ, static_cast<uint32_t>(new_q));
  const CommitTicket q_commit = commit_now(bench);
  bench.check(q_commit.accepted, "Q commit refused");
  finish_commit(bench, q_commit);
  watch.wait_beat(q_commit.first_landing + 512);
  const ActiveCoefficients moved = read_trim(bench, new_q);
  bench.check(bench.dtc.strobes() == strobes, "DTC strobed by a Q commit");
  double worst = 0.0;
  for (int k = 0; k < kLanes; ++k) {
    bench.check(moved.code[k] == held.code[k] && moved.digital[k] == held.digital[k],
                "lane " + std::to_string(k) + " q or c moved by the Q commit");
    const Jump jump = discontinuity(bench, watch, drift, k, q_commit.first_landing, held, 512);
    worst = std::max(worst, jump.lsb);
  }
  bench.figure("q_commit_jump_lsb", worst, 3);
  bench.check(worst < 1.0, "output step of " + std::to_string(worst) + " LSB at the Q commit");
}

}  // namespace tb
