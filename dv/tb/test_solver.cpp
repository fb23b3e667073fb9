#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>

#include "test_skew.h"
#include "tests.h"

namespace tb {

namespace {

constexpr double kNoiseRms = 350.0;     // LSB, band-limited to 3.2 GHz
constexpr double kNoiseEdge = 3.2;      // GHz
constexpr double kDriftTarget = 15.0;   // fs rms
constexpr double kTrimOnlyFloor = 14.4;  // fs rms, one DTC step of 50 fs
constexpr uint64_t kTargetCycles = 1u << 21;

// MISMATCH AND INPUT

// Offsets up to 20 LSB, gains up to 2 % and skews up to 2 ps, with lane 0 at
// +2 % and +2 ps and lane 6 at -2 % and -2 ps
void inject_mismatch(Bench& bench) {
  Random& random = bench.random();
  for (int k = 0; k < kLanes; ++k) {
    LaneErrors& lane = bench.adc.lane[k];
    lane.offset_lsb = random.uniform(-20.0, 20.0);
    lane.gain = random.uniform(-0.02, 0.02);
    lane.skew_fs = random.uniform(-2000.0, 2000.0);
    lane.dtc_step_error = random.uniform(-0.03, 0.03);
    lane.noise_rms = 0.3;
  }
  bench.adc.lane[0].gain = 0.02;
  bench.adc.lane[0].skew_fs = 2000.0;
  bench.adc.lane[6].gain = -0.02;
  bench.adc.lane[6].skew_fs = -2000.0;
}

void noise_input(Bench& bench, double rms_lsb, double edge_ghz = kNoiseEdge) {
  bench.adc.set_noise(rms_lsb, bench.random().next(), edge_ghz * 1e9);
  bench.figure("noise_lsb", rms_lsb, 0);
  bench.figure("noise_edge_ghz", edge_ghz, 1);
}

// Noise edge of +edge, GHz
double edge_option(Bench& bench) { return bench.options().real("edge", kNoiseEdge); }

// Ends a target miss, so that a known failure can name its edge
std::string edge_text(double edge_ghz) {
  char text[48];
  std::snprintf(text, sizeof text, " with the noise edge at %.1f GHz", edge_ghz);
  return text;
}

// Every lane between two DTC codes, 0.3 to 0.4 of a step from the nearer one.
// The DTC steps are exact, because a step error of 3 % moves a lane seven
// codes out by a fifth of a step, close to the handover window.
void between_codes(Bench& bench) {
  for (int k = 0; k < kLanes; ++k) {
    LaneErrors& lane = bench.adc.lane[k];
    const double side = (k % 2 != 0) ? 1.0 : -1.0;
    const double steps = k == 0 ? 0.0 : side * (k / 2 + 0.3 + 0.05 * (k % 3));
    lane.skew_fs = steps * kDtcStep * 1e15;
    lane.noise_rms = 0.3;
  }
}

void commit_mode(Bench& bench, uint32_t mode) {
  commit_config(bench, reg::kCalCtrl, (reg::kCalCtrlReset & ~reg::kModeMask) | mode);
}

// RESIDUAL

double gain_rms(Bench& bench, const ActiveCoefficients& active) {
  std::array<double, kLanes> gain{};
  double mean = 0.0;
  for (int k = 0; k < kLanes; ++k) {
    gain[k] = (1.0 + bench.adc.lane[k].gain) * (1.0 + active.gain[k] * 0x1.0p-20);
    mean += gain[k] / kLanes;
  }
  double sum = 0.0;
  for (const double value : gain) sum += (value / mean - 1.0) * (value / mean - 1.0);
  return std::sqrt(sum / kLanes);
}

// Residual with one lane left out, against the mean of the others
double rms_without(const std::array<double, kLanes>& residual, int lane) {
  double mean = 0.0;
  for (int k = 0; k < kLanes; ++k) {
    if (k != lane) mean += residual[k] / (kLanes - 1);
  }
  double sum = 0.0;
  for (int k = 0; k < kLanes; ++k) {
    if (k != lane) sum += (residual[k] - mean) * (residual[k] - mean);
  }
  return std::sqrt(sum / (kLanes - 1));
}

struct Follow {
  double rms_fs = 0.0;
  double worst_fs = 0.0;
  double gain_ppm = 0.0;
  int windows = 0;
  int first_under = -1;  // first window under the target, counted from the start of the run
  uint32_t solver_status = 0;
  int code_changes = 0;
};

// Runs update by update until the given input cycle, or the given number of
// updates when that is not zero, and measures the residual after every update
Follow follow(Bench& bench, UpdateWatch& watch, uint64_t until, int exclude = -1, int updates = 0) {
  Follow result;
  const int report = static_cast<int>(bench.options().integer("report", 32));
  ActiveCoefficients before = read_trim(bench, kResetQ);
  while (bench.cycle() < until && (updates == 0 || result.windows < updates)) {
    watch.next_update();
    ++result.windows;
    const ActiveCoefficients active = read_trim(bench, kResetQ);
    const auto residual = skew_residual(bench, active);
    result.rms_fs = exclude < 0 ? rms(residual) : rms_without(residual, exclude);
    result.worst_fs = std::max(result.worst_fs, result.rms_fs);
    result.gain_ppm = gain_rms(bench, active) * 1e6;
    result.solver_status = bench.read(reg::kSolverStatus);
    for (int k = 0; k < kLanes; ++k) result.code_changes += active.code[k] != before.code[k];
    before = active;
    if (result.rms_fs < kSkewTarget) {
      if (result.first_under < 0) result.first_under = result.windows;
    } else {
      result.first_under = -1;
    }
    if (report > 0 && result.windows % report == 0) {
      std::printf("cycle %llu update %d residual %.2f fs rms, gain %.1f ppm rms, SOLVER_STATUS %s\n",
                  static_cast<unsigned long long>(bench.cycle()), result.windows, result.rms_fs,
                  result.gain_ppm, hex(result.solver_status).c_str());
      if (bench.options().has("trace")) {
        for (int k = 0; k < kLanes; ++k) {
          std::printf("  lane %2d injected %8.1f fs, q %3d, c %6d, T %7d, residual %7.2f fs\n", k,
                      bench.adc.lane[k].skew_fs, active.code[k], active.digital[k], active.total[k], residual[k]);
        }
      }
    }
  }
  return result;
}

// Moves every lane's skew by rate fs per 2^16 cycles in its own direction.
// The noise kernels follow the skew every 256 cycles.
void start_drift(Bench& bench, double rate) {
  std::array<double, kLanes> step{};
  for (auto& value : step) value = (bench.random().chance(0.5) ? rate : -rate) / 65536.0;
  bench.source = [&bench, step](uint64_t cycle, bdl::InBeat& in) {
    for (int k = 0; k < kLanes; ++k) bench.adc.lane[k].skew_fs += step[k];
    if ((cycle & 255) == 0) bench.adc.prepare();
    bench.adc.sample(cycle, bench.dtc, in);
  };
}

void report(Bench& bench, const Follow& run) {
  bench.figure("residual_rms_fs", run.rms_fs);
  bench.figure("gain_rms_ppm", run.gain_ppm, 1);
  bench.figure("first_under_window", std::to_string(run.first_under));
  bench.figure("windows", std::to_string(run.windows));
  bench.figure("solver_status", hex(run.solver_status));
}

// The residual target, with trim-only also reported against its floor
void check_residual(Bench& bench, const Follow& run, uint64_t cycles, double edge_ghz = kNoiseEdge) {
  if (bench.trim_only()) bench.figure("trim_only_floor_fs", kTrimOnlyFloor, 1);
  bench.check(run.rms_fs < kSkewTarget, "residual skew target miss: " + std::to_string(run.rms_fs) + " fs rms after " +
                                            std::to_string(cycles) + " cycles" + edge_text(edge_ghz));
}

// FREEZE CHECKS

// Steps through the given number of updates and checks that no gain and no
// total skew moved and that the freeze reason was counted on every window.
// A handover keeps T, so the DTC is checked only where no handover is due.
void expect_hold(Bench& bench, UpdateWatch& watch, int updates, int counter, const std::string& phase,
                 bool codes_held = true) {
  const ActiveCoefficients held = read_trim(bench, kResetQ);
  const uint64_t strobes = bench.dtc.strobes();
  const uint32_t count = read_counter(bench, counter);
  const uint32_t windows = bench.read(reg::kWindowCount);
  for (int w = 0; w < updates; ++w) {
    watch.next_update();
    const ActiveCoefficients active = read_trim(bench, kResetQ);
    for (int k = 0; k < kLanes; ++k) {
      bench.check(active.gain[k] == held.gain[k], "lane " + std::to_string(k) + " gain moved " + phase);
      bench.check(active.total[k] == held.total[k], "lane " + std::to_string(k) + " total skew moved " + phase);
    }
  }
  if (codes_held) bench.check(bench.dtc.strobes() == strobes, "DTC strobed " + phase);
  const uint32_t counted = read_counter(bench, counter) - count;
  const uint32_t completed = bench.read(reg::kWindowCount) - windows;
  bench.check(counted + 1 >= completed, "freeze counted on " + std::to_string(counted) + " of " +
                                            std::to_string(completed) + " windows " + phase);
}

void expect_all_fall_back(Bench& bench, const std::string& phase) {
  const uint32_t status = bench.read(reg::kSolverStatus);
  bench.figure("solver_status", hex(status));
  bench.check(reg::fallback_of(status) == reg::kFallbackAll,
              "SOLVER_STATUS " + hex(status) + ": not every pattern fell back " + phase);
}

// Sum over the lanes of OOB_B is the energy of the residual over the instants,
// so it must be positive whenever there is input
int64_t check_solver_sums(Bench& bench, const std::string& phase) {
  int64_t sum = 0;
  bool any_c = false;
  for (int k = 0; k < kLanes; ++k) {
    sum += static_cast<int64_t>(bench.read64(reg::stat(k, 4)));
    any_c |= bench.read64(reg::stat(k, 5)) != 0;
    bench.check((bench.read(reg::stat_sat(k)) & 0x30u) == 0, "solver saturation flag on lane " + std::to_string(k));
  }
  bench.check(sum > 0, "sum of OOB_B over the lanes is " + std::to_string(sum) + " " + phase);
  bench.check(any_c, "every OOB_C is zero " + phase);
  return sum;
}

}  // namespace

// RESIDUAL SKEW AND DRIFT

// Band-limited noise from the reset configuration (hybrid mode) with no
// register write. The target run is 2^21 cycles. A shorter run (+cycles)
// checks that the residual falls.
TB_TEST(solver_residual) {
  inject_mismatch(bench);
  const double edge = edge_option(bench);
  noise_input(bench, kNoiseRms, edge);
  UpdateWatch watch(bench);
  bench.hardware_reset();
  const double initial = rms(skew_residual(bench, read_trim(bench, kResetQ)));
  const uint64_t cycles = static_cast<uint64_t>(bench.options().integer("cycles", kTargetCycles));
  const Follow run = follow(bench, watch, cycles);
  bench.figure("initial_rms_fs", initial);
  report(bench, run);
  bench.check(run.rms_fs < initial, "residual skew did not fall");
  if (cycles >= kTargetCycles) check_residual(bench, run, cycles, edge);
}

// Acquisition for 2^21 cycles, then every lane drifts by 1 fs per 2^16 cycles
// for another 2^21, and the worst residual must stay under 15 fs
TB_TEST(solver_drift) {
  inject_mismatch(bench);
  const double edge = edge_option(bench);
  noise_input(bench, kNoiseRms, edge);
  UpdateWatch watch(bench);
  bench.hardware_reset();
  const uint64_t acquire = static_cast<uint64_t>(bench.options().integer("cycles", kTargetCycles));
  const Follow acquired = follow(bench, watch, acquire);
  start_drift(bench, bench.options().real("drift", 1.0));
  const uint64_t drift = static_cast<uint64_t>(bench.options().integer("drift_cycles", kTargetCycles));
  const Follow drifted = follow(bench, watch, acquire + drift);
  bench.figure("residual_rms_fs", acquired.rms_fs);
  bench.figure("drift_rms_fs", drifted.worst_fs);
  bench.figure("drift_final_rms_fs", drifted.rms_fs);
  bench.figure("gain_rms_ppm", drifted.gain_ppm, 1);
  if (bench.trim_only()) bench.figure("trim_only_floor_fs", kTrimOnlyFloor, 1);
  bench.check(drifted.worst_fs < kDriftTarget,
              "residual under drift reached " + std::to_string(drifted.worst_fs) + " fs rms" + edge_text(edge));
}

// A -10 dBFS tone at 1.3 GHz on noise at 300 LSB rms. The noise keeps every
// pattern solvable, and the tone's images must not bias the solve.
TB_TEST(solver_mixed) {
  inject_mismatch(bench);
  const double edge = edge_option(bench);
  noise_input(bench, 300.0, edge);
  bench.adc.tones = {{coherent(1.3e9), -10.0, 0.2}};
  UpdateWatch watch(bench);
  bench.hardware_reset();
  const uint64_t cycles = static_cast<uint64_t>(bench.options().integer("cycles", kTargetCycles));
  const Follow run = follow(bench, watch, cycles);
  report(bench, run);
  bench.figure("ovr_freezes", std::to_string(read_counter(bench, reg::kCntFrzOvr)));
  check_residual(bench, run, cycles, edge);
}

// TONE OVER NOISE AND NOISE EDGE

// Offsets up to 10 LSB, gains up to 1 % and skews up to 2 ps
constexpr Mismatch kCaseMismatch{10.0, 0.01, 2000.0, 0.03, false};

// A -10 dBFS tone at bin 11833 (1300.0 MHz) on noise at 300 LSB rms that
// reaches 3.2 GHz, from reset with no register write. Each band keeps its
// noise, so every pattern stays resolved, and the residual skew after 40
// updates must be at most half the injected one.
TB_TEST(solver_tone_noise) {
  inject(bench, kCaseMismatch);
  noise_input(bench, 300.0);
  bench.adc.tones = {{11833.0 * kSampleRate / 65536, -10.0, 0.2}};
  UpdateWatch watch(bench);
  bench.hardware_reset();
  const double initial = rms(skew_residual(bench, read_trim(bench, kResetQ)));
  const int updates = static_cast<int>(bench.options().integer("windows", 40));
  const Follow run = follow(bench, watch, UINT64_MAX, -1, updates);
  std::printf("update %d residual %.2f fs rms from %.2f, gain %.1f ppm rms, SOLVER_STATUS %s\n", run.windows,
              run.rms_fs, initial, run.gain_ppm, hex(run.solver_status).c_str());
  bench.figure("initial_rms_fs", initial);
  bench.figure("bound_fs", initial / 2);
  report(bench, run);
  bench.check(run.rms_fs <= initial / 2, "residual skew " + std::to_string(run.rms_fs) + " fs rms after " +
                                             std::to_string(run.windows) + " updates, above half of the injected " +
                                             std::to_string(initial) + " fs rms, SOLVER_STATUS " +
                                             hex(run.solver_status));
}

// The same mismatch on noise at 300 LSB rms whose edge is at 3.0 GHz, so that
// pattern 1 has almost no input of its own. From update WARM_UP on, neither
// the rms gain error nor the rms skew error may exceed its value after
// update WARM_UP - 1 by more than 5 %, as in solver_few_tones.
TB_TEST(solver_noise_edge) {
  constexpr double kGrowth = 0.05;  // of the value at the end of the warm-up

  const int warm_up = static_cast<int>((reg::kSolverCfgReset >> 24) & 0xFFu);
  const int windows = static_cast<int>(bench.options().integer("windows", 48));
  bench.check(windows > warm_up, "solver_noise_edge needs more +windows than the warm-up");
  inject(bench, kCaseMismatch);
  noise_input(bench, 300.0, bench.options().real("edge", 3.0));
  UpdateWatch watch(bench);
  bench.hardware_reset();

  const int every = static_cast<int>(bench.options().integer("report", 8));
  double gain_start = 0.0, skew_start = 0.0, gain_worst = 0.0, skew_worst = 0.0, gain = 0.0, skew = 0.0;
  int gain_worst_at = 0, skew_worst_at = 0, pattern1_fallback = 0, other_fallback = 0;
  uint32_t status = 0;
  for (int w = 1; w <= windows; ++w) {
    watch.next_update();
    status = bench.read(reg::kSolverStatus);
    const ActiveCoefficients active = read_trim(bench, kResetQ);
    gain = gain_rms(bench, active) * 1e6;
    skew = rms(skew_residual(bench, active));
    if (w == warm_up - 1) {
      gain_start = gain;
      skew_start = skew;
    }
    if (w >= warm_up) {
      if (gain > gain_worst) {
        gain_worst = gain;
        gain_worst_at = w;
      }
      if (skew > skew_worst) {
        skew_worst = skew;
        skew_worst_at = w;
      }
      pattern1_fallback += (reg::fallback_of(status) & 0x2u) != 0;
      other_fallback += (reg::fallback_of(status) & ~0x2u) != 0;
    }
    if (w % every == 0 || w == windows) {
      std::printf("update %d gain %.1f ppm rms, skew %.2f fs rms, SOLVER_STATUS %s\n", w, gain, skew,
                  hex(status).c_str());
    }
  }

  bench.figure("windows", std::to_string(windows));
  bench.figure("gain_rms_ppm_warm_up", gain_start, 1);
  bench.figure("skew_rms_fs_warm_up", skew_start, 2);
  bench.figure("gain_rms_ppm", gain, 1);
  bench.figure("skew_rms_fs", skew, 2);
  bench.figure("gain_rms_ppm_worst", gain_worst, 1);
  bench.figure("skew_rms_fs_worst", skew_worst, 2);
  bench.figure("solver_status", hex(status));
  bench.figure("pattern1_fallback_windows", std::to_string(pattern1_fallback));
  bench.figure("other_fallback_windows", std::to_string(other_fallback));

  const std::string tail = ", SOLVER_STATUS " + hex(status) + " at the end";
  bench.check(gain_worst <= gain_start * (1.0 + kGrowth),
              "gain error grew after the warm-up from " + std::to_string(gain_start) + " to " +
                  std::to_string(gain_worst) + " ppm rms on update " + std::to_string(gain_worst_at) + tail);
  bench.check(skew_worst <= skew_start * (1.0 + kGrowth),
              "skew error grew after the warm-up from " + std::to_string(skew_start) + " to " +
                  std::to_string(skew_worst) + " fs rms on update " + std::to_string(skew_worst_at) + tail);
}

// Lane 5 at +5.2 ps and lane 6 at -4 ps put lane 5 past the code range after
// re-centering. Lane 5 must show as held, and the other lanes must still
// meet the target.
TB_TEST(solver_held_lane) {
  inject_mismatch(bench);
  bench.adc.lane[5].skew_fs = bench.options().real("skew5", 5200.0);
  bench.adc.lane[6].skew_fs = -4000.0;
  noise_input(bench, kNoiseRms);
  UpdateWatch watch(bench);
  bench.hardware_reset();
  const uint64_t cycles = static_cast<uint64_t>(bench.options().integer("cycles", kTargetCycles));
  const Follow run = follow(bench, watch, cycles, 5);
  report(bench, run);
  const ActiveCoefficients active = read_trim(bench, kResetQ);
  bench.figure("lane5_code", std::to_string(active.code[5]));
  bench.check(reg::held_of(run.solver_status) & (1u << 5),
              "SOLVER_STATUS " + hex(run.solver_status) + " does not show lane 5 held");
  bench.check((read_status(bench) >> reg::kStTrimLimit) & 1u, "TRIM_LIMIT not set for lane 5");
  check_residual(bench, run, cycles);
}

// MODES

// CAL_CTRL, SOLVER_CFG and SOLVER_STATUS, then the solver sums in every mode.
// OOB_B and OOB_C read the solver's B_k and C_k, which the model checks read
// by read. The sum of B_k over the lanes must be positive on noise.
TB_TEST(solver_readback) {
  inject_mismatch(bench);
  noise_input(bench, kNoiseRms);
  bench.hardware_reset();
  bench.check(bench.read(reg::kCalCtrl) == reg::kCalCtrlReset, "CAL_CTRL reset value");
  bench.check(bench.read(reg::kSolverCfg) == reg::kSolverCfgReset, "SOLVER_CFG reset value");
  bench.check(bench.read(reg::kSolverStatus) == 0, "SOLVER_STATUS reset value");

  // Shadow, dirty bit 14 and commit of SOLVER_CFG, with every field changed
  const uint32_t config = reg::solver_cfg(13, 11, 5, 4, 6);
  bench.write(reg::kSolverCfg, config);
  bench.check(bench.read(reg::kSolverCfg) == config, "SOLVER_CFG shadow read back " + hex(bench.read(reg::kSolverCfg)));
  bench.check(bench.read(reg::kDirtyCfg) == (1u << 14), "DIRTY_CFG " + hex(bench.read(reg::kDirtyCfg)));
  const CommitTicket ticket = commit_now(bench);
  bench.check(ticket.accepted, "SOLVER_CFG commit refused");
  finish_commit(bench, ticket);
  bench.check(bench.read(reg::kDirtyCfg) == 0, "DIRTY_CFG not cleared by the commit");
  bench.write(reg::kSolverCfg, 0xFFFFFFFFu);
  bench.check(bench.read(reg::kSolverCfg) == 0xFFF73F3Fu, "SOLVER_CFG unused bits " + hex(bench.read(reg::kSolverCfg)));
  commit_config(bench, reg::kSolverCfg, reg::kSolverCfgReset);

  int windows = 0;
  for (const uint32_t mode : {reg::kModeStatistics, reg::kModeHybrid, reg::kModeOutOfBand, reg::kModeAlias}) {
    commit_mode(bench, mode);
    bench.check((bench.read(reg::kCalCtrl) & reg::kModeMask) == mode, "MODE read back " + hex(bench.read(reg::kCalCtrl)));
    wait_windows(bench, 2);
    check_solver_sums(bench, "in mode " + std::to_string(mode >> 5));
    windows += 2;
  }
  bench.figure("windows_checked", std::to_string(windows));
}

// MODE changed by commits on noise: statistics-only, hybrid, out-of-band-only
// and the alias 3. A commit that lands CAL_CTRL clears the moment average, so
// every pattern falls back until WARM_UP windows are averaged, and then none
// does on noise. During that warm-up out-of-band-only mode moves nothing.
TB_TEST(solver_mode_commit) {
  inject_mismatch(bench);
  noise_input(bench, kNoiseRms);
  UpdateWatch watch(bench);
  bench.hardware_reset();
  const int warm_up = static_cast<int>((reg::kSolverCfgReset >> 24) & 0xFFu);

  commit_mode(bench, reg::kModeStatistics);
  for (int w = 0; w < 6; ++w) watch.next_update();
  const uint32_t idle = bench.read(reg::kSolverStatus);
  bench.figure("statistics_only_status", hex(idle));

  int checked = 0;
  for (const uint32_t mode : {reg::kModeHybrid, reg::kModeOutOfBand, reg::kModeAlias}) {
    const std::string name = "mode " + std::to_string(mode >> 5);
    commit_mode(bench, mode);
    ActiveCoefficients before = read_trim(bench, kResetQ);

    // The window that brings the average to WARM_UP windows is the first solved
    for (int w = 1; w < warm_up; ++w) {
      watch.next_update();
      const uint32_t status = bench.read(reg::kSolverStatus);
      bench.check(reg::fallback_of(status) == reg::kFallbackAll,
                  name + " window " + std::to_string(w) + " after the commit: SOLVER_STATUS " + hex(status));
      const ActiveCoefficients active = read_trim(bench, kResetQ);
      if (mode == reg::kModeOutOfBand) {
        for (int k = 0; k < kLanes; ++k) {
          bench.check(active.gain[k] == before.gain[k] && active.total[k] == before.total[k],
                      name + ": lane " + std::to_string(k) + " moved during the warm-up");
        }
      }
      before = active;
      ++checked;
    }
    for (int w = 0; w < 4; ++w) {
      watch.next_update();
      const uint32_t status = bench.read(reg::kSolverStatus);
      bench.check(reg::fallback_of(status) == 0,
                  name + " after the warm-up: SOLVER_STATUS " + hex(status) + " shows a fallback on noise");
      ++checked;
    }
  }
  bench.figure("windows_checked", std::to_string(checked));
}

// FREEZES AND FALLBACK

// Overrange on lane 3 on every beat after an acquisition: gain and total skew
// hold on every lane, FRZ_OVR is set and counted on every window, and the
// loops move again once the overrange stops
TB_TEST(solver_overrange) {
  inject_mismatch(bench);
  noise_input(bench, kNoiseRms);
  UpdateWatch watch(bench);
  bench.hardware_reset();
  const int acquire = static_cast<int>(bench.options().integer("acquire", 24));
  for (int w = 0; w < acquire; ++w) watch.next_update();

  bool overrange = true;
  bench.source = [&bench, &overrange](uint64_t cycle, bdl::InBeat& in) {
    bench.adc.sample(cycle, bench.dtc, in);
    if (overrange) in.ovr = static_cast<uint16_t>(in.ovr | (1u << 3));
  };
  watch.next_update();
  watch.next_update();
  clear_status(bench);
  expect_hold(bench, watch, 12, reg::kCntFrzOvr, "with lane 3 in overrange", false);
  bench.check((read_status(bench) >> reg::kStFrzOvr) & 1u, "FRZ_OVR not set");

  overrange = false;
  const ActiveCoefficients held = read_trim(bench, kResetQ);
  bool moved = false;
  for (int w = 0; w < 6 && !moved; ++w) {
    watch.next_update();
    const ActiveCoefficients active = read_trim(bench, kResetQ);
    for (int k = 0; k < kLanes; ++k) moved |= active.gain[k] != held.gain[k] || active.total[k] != held.total[k];
  }
  bench.check(moved, "gain and skew still held six windows after the overrange stopped");
}

// Zero input: FRZ_POWER on every window, nothing moves, and every pattern
// falls back because its moments are zero
TB_TEST(solver_zero) {
  UpdateWatch watch(bench);
  bench.hardware_reset();
  bench.step(8);
  const uint64_t strobes = bench.dtc.strobes();
  for (int w = 0; w < 10; ++w) watch.next_update();
  expect_hold(bench, watch, 6, reg::kCntFrzPower, "on zero input");
  expect_all_fall_back(bench, "on zero input");
  bench.check(bench.dtc.strobes() == strobes, "DTC strobed on zero input");
  for (int k = 0; k < kLanes; ++k) {
    bench.check(bench.read64(reg::stat(k, 4)) == 0 && bench.read64(reg::stat(k, 5)) == 0,
                "solver sums of lane " + std::to_string(k) + " not zero on zero input");
  }
}

// A tone near Nyquist in hybrid mode. It lies in the guard band, so
// FRZ_GUARD freezes gain and skew on every window, and FRZ_SENS holds as
// well. No gain and no total skew may move.
TB_TEST(solver_nyquist) {
  inject_mismatch(bench);
  bench.adc.tones = {{coherent(3.55e9), -1.0, 0.1}};
  UpdateWatch watch(bench);
  bench.hardware_reset();
  const ActiveCoefficients start = read_trim(bench, kResetQ);
  const uint32_t sens = read_counter(bench, reg::kCntFrzSens);
  const uint32_t guard = bench.read(reg::kGuardCount);
  const int updates = static_cast<int>(bench.options().integer("updates", 40));
  for (int w = 0; w < updates; ++w) {
    watch.next_update();
    const ActiveCoefficients active = read_trim(bench, kResetQ);
    for (int k = 0; k < kLanes; ++k) {
      const std::string lane = "lane " + std::to_string(k);
      bench.check(active.total[k] == start.total[k], lane + " total skew moved");
      bench.check(active.gain[k] == start.gain[k], lane + " gain moved");
    }
  }
  const uint32_t guard_windows = bench.read(reg::kGuardCount) - guard;
  const uint32_t sens_windows = read_counter(bench, reg::kCntFrzSens) - sens;
  bench.figure("frz_guard_windows", std::to_string(guard_windows));
  bench.figure("frz_sens_windows", std::to_string(sens_windows));
  bench.check((read_status(bench) >> reg::kStFrzGuard) & 1u, "FRZ_GUARD not set");
  bench.check((read_status(bench) >> reg::kStFrzSens) & 1u, "FRZ_SENS not set");
  bench.check(guard_windows + 1 >= static_cast<uint32_t>(updates), "FRZ_GUARD not counted on every window");
  bench.check(sens_windows + 1 >= static_cast<uint32_t>(updates), "FRZ_SENS not counted on every window");
}

// A tone at 3.3 GHz in hybrid mode lies in the guard band but far enough
// from Nyquist for the skew sensitivity rule, so FRZ_GUARD alone freezes
// gain and skew. No gain and no total skew may move.
TB_TEST(solver_guard) {
  inject_mismatch(bench);
  bench.adc.tones = {{coherent(3.3e9), -1.0, 0.1}};
  UpdateWatch watch(bench);
  bench.hardware_reset();
  const ActiveCoefficients start = read_trim(bench, kResetQ);
  const uint32_t guard = bench.read(reg::kGuardCount);
  const uint32_t sens = read_counter(bench, reg::kCntFrzSens);
  const int updates = static_cast<int>(bench.options().integer("updates", 20));
  for (int w = 0; w < updates; ++w) {
    watch.next_update();
    const ActiveCoefficients active = read_trim(bench, kResetQ);
    for (int k = 0; k < kLanes; ++k) {
      const std::string lane = "lane " + std::to_string(k);
      bench.check(active.total[k] == start.total[k], lane + " total skew moved");
      bench.check(active.gain[k] == start.gain[k], lane + " gain moved");
    }
  }
  const uint32_t guard_windows = bench.read(reg::kGuardCount) - guard;
  bench.figure("frz_guard_windows", std::to_string(guard_windows));
  bench.figure("frz_sens_windows", std::to_string(read_counter(bench, reg::kCntFrzSens) - sens));
  bench.check((read_status(bench) >> reg::kStFrzGuard) & 1u, "FRZ_GUARD not set");
  bench.check(guard_windows + 1 >= static_cast<uint32_t>(updates), "FRZ_GUARD not counted on every window");
}

// A tone at 7 fs/32 in hybrid mode folds onto DC or Nyquist in every lane:
// the spread rules freeze gain and skew, and every pattern falls back
TB_TEST(solver_fs32) {
  inject_mismatch(bench);
  bench.adc.tones = {{7.0 * kSampleRate / 32.0, -1.0, 0.4}};
  UpdateWatch watch(bench);
  bench.hardware_reset();
  for (int w = 0; w < 10; ++w) watch.next_update();
  clear_status(bench);
  expect_hold(bench, watch, 8, reg::kCntFrzPwrSpread, "on a tone at 7 fs/32");
  const uint32_t status = read_status(bench);
  bench.check((status >> reg::kStFrzPwrSpread) & 1u, "FRZ_PWR_SPREAD not set, STATUS " + hex(status));
  expect_all_fall_back(bench, "on a tone at 7 fs/32");
}

// TRIM-ONLY

// Trim-only in hybrid mode with every lane between two codes. Once T has
// settled the codes follow it by the window rule, so no code may change.
void trim_between_codes(Bench& bench, bool noise) {
  bench.check(bench.trim_only(), bench.options().test + " runs on trim-only");
  between_codes(bench);
  if (noise) {
    noise_input(bench, kNoiseRms);
  } else {
    bench.adc.tones = {{coherent(1.3e9), -1.0, 0.0}};
  }
  UpdateWatch watch(bench);
  bench.hardware_reset();
  const uint64_t cycles = static_cast<uint64_t>(bench.options().integer("cycles", kTargetCycles));
  const Follow settled = follow(bench, watch, cycles);
  bench.figure("settled_rms_fs", settled.rms_fs);
  bench.figure("code_changes_acquiring", std::to_string(settled.code_changes));

  const int hold = static_cast<int>(bench.options().integer("hold", 40));
  const uint64_t strobes = bench.dtc.strobes();
  ActiveCoefficients before = read_trim(bench, kResetQ);
  int changes = 0;
  std::string first;
  for (int w = 0; w < hold; ++w) {
    watch.next_update();
    const ActiveCoefficients active = read_trim(bench, kResetQ);
    for (int k = 0; k < kLanes; ++k) {
      if (active.code[k] == before.code[k]) continue;
      if (changes++ == 0) {
        first = "lane " + std::to_string(k) + " from code " + std::to_string(before.code[k]) + " to " +
                std::to_string(active.code[k]) + " on update " + std::to_string(w + 1);
      }
    }
    before = active;
  }
  bench.figure("held_windows", std::to_string(hold));
  bench.figure("code_changes_after", std::to_string(changes));
  bench.check(changes == 0, std::to_string(changes) + " code changes in " + std::to_string(hold) +
                                " updates after settling, the first " + first);
  bench.check(bench.dtc.strobes() == strobes, "DTC strobed after settling");
}

TB_TEST(solver_trim_tone) { trim_between_codes(bench, false); }

TB_TEST(solver_trim_noise) { trim_between_codes(bench, true); }

// READINESS

// L_apply of 127 with windows of 2^12 beats on noise, so that the solve, the
// trim commands and the handovers run in the shortest gap. The readiness
// assertion of the loop checker fails the test if a value is late. The run
// goes on until it has passed a gap within 24 beats of the minimum after the
// warm-up, when the patterns are solved (window 48 from reset).
TB_TEST(solver_readiness) {
  inject_mismatch(bench);
  noise_input(bench, kNoiseRms);
  UpdateWatch watch(bench);
  bench.hardware_reset();
  set_l_apply(bench, 127);

  uint16_t lfsr = 0xACE1;
  int shortest_at = -1;
  for (int j = 0; j < 4096 && shortest_at < 0; ++j) {
    lfsr = lfsr_step(lfsr);
    if ((lfsr & 511) < 24 && j > 16) shortest_at = j;
  }
  bench.check(shortest_at > 0, "no gap within 24 beats of the minimum in 4096 windows");
  const int windows = static_cast<int>(bench.options().integer("windows", shortest_at + 2));
  const ActiveCoefficients start = read_trim(bench, kResetQ);
  int moved = 0;
  for (int w = 0; w < windows; ++w) {
    watch.next_update();
    const ActiveCoefficients active = read_trim(bench, kResetQ);
    for (int k = 0; k < kLanes; ++k) moved += active.total[k] != start.total[k];
  }
  bench.figure("windows", std::to_string(windows));
  bench.figure("shortest_gap_window", std::to_string(shortest_at));
  bench.check(moved > 0, "no total skew moved, so the solve never reached the trim");
  bench.check(reg::fallback_of(bench.read(reg::kSolverStatus)) == 0, "a pattern fell back, so the solve was not complete");
  bench.check(bench.read(reg::kWindowCount) >= static_cast<uint32_t>(shortest_at),
              "the run ended before the shortest gap");
}

}  // namespace tb
