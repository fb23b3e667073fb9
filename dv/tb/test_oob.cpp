#include <algorithm>
#include <cmath>
#include <cstdio>
#include <deque>
#include <string>

#include "ops.h"
#include "tests.h"

namespace tb {

namespace {

constexpr double kSkewUnit = kSamplePeriod / 4194304.0;  // seconds per c LSB
constexpr double kNoiseRms = 350.0;                      // LSB, about -15 dBFS
constexpr double kSkewTarget = 10.0;                     // fs rms
constexpr double kDriftTarget = 15.0;                    // fs rms
constexpr uint32_t kStatisticsMode = 0x0C0F;
constexpr uint32_t kOutOfBandMode = 0x0C2F;
constexpr int kWindow = 4096;  // beats at the reset WIN_LOG2

// Residual filter and differentiator taps from the interface specification
constexpr int64_t kResidualTap[21] = {891, -880, 850, -804, 745, -676, 600, -520, 439, -360, 286,
                                      -220, 165, -120, 84,   -56,  35,  -20,  10,   -4,   1};
constexpr int64_t kDiffTap[8] = {0, 32210, -15289, 9333, -6174, 4228, -3383, 1648};

int64_t clamp64(int64_t value, int64_t low, int64_t high) {
  return std::min(high, std::max(low, value));
}

// MISMATCH AND INPUT

// Offsets up to 20 LSB, gains up to 2 % and skews up to 2 ps, with lane 0 at
// +2 % and +2 ps and lane 6 at -2 % and -2 ps
void inject(Bench& bench) {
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
  bench.adc.set_noise(kNoiseRms, bench.random().next());
}

// The calibration mode from the test's arguments, committed when it is not
// the reset default
void select_mode(Bench& bench, const std::string& fallback) {
  const std::string mode =
      bench.options().has("mode") ? bench.options().args.at("mode") : fallback;
  bench.check(mode == "oob" || mode == "statistics", "unknown +mode=" + mode);
  bench.figure("cal_mode", mode);
  if (mode == "oob") commit_config(bench, reg::kCalCtrl, kOutOfBandMode);
}

// RESIDUAL SKEW

// Sampling instant of each lane after the DTC and the digital correction,
// against the mean of all lanes, fs
std::array<double, kLanes> skew_residual(Bench& bench) {
  const ActiveCoefficients active = read_active(bench);
  std::array<double, kLanes> residual{};
  double mean = 0.0;
  for (int k = 0; k < kLanes; ++k) {
    bench.check(active.code[k] == bench.dtc.code(k),
                "lane " + std::to_string(k) + " code " + std::to_string(active.code[k]) +
                    " is not the DTC's " + std::to_string(bench.dtc.code(k)));
    const double late = bench.adc.timing_error(k, bench.dtc.code(k));
    residual[k] = (late - active.digital[k] * kSkewUnit) * 1e15;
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

double gain_rms(Bench& bench) {
  const ActiveCoefficients active = read_active(bench);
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

// Runs until the given cycle, printing the residual every report windows
double run_residual(Bench& bench, uint64_t until, int report, double* worst) {
  double value = rms(skew_residual(bench));
  uint32_t windows = bench.read(reg::kWindowCount);
  while (bench.cycle() < until) {
    bench.step(std::min<uint64_t>(256, until - bench.cycle()));
    const uint32_t now = bench.read(reg::kWindowCount);
    if (now == windows) continue;
    windows = now;

    // The trim may show a handover from the window's end, and the DTC takes
    // it on the update beat, so the residual is read after the update
    bench.step(1100);
    value = rms(skew_residual(bench));
    if (worst != nullptr) *worst = std::max(*worst, value);
    if (report > 0 && windows % report == 0) {
      std::printf("cycle %llu window %u residual %.2f fs rms, gain %.1f ppm rms\n",
                  static_cast<unsigned long long>(bench.cycle()), windows, value,
                  gain_rms(bench) * 1e6);
    }
  }
  return value;
}

// OUT-OF-BAND CORRELATIONS FROM THE OUTPUT

// Computes OOB_B and OOB_C of the first window that starts after arming,
// from the output beats alone
class Correlator {
 public:
  explicit Correlator(Bench& bench) {
    bench.observer = [this](const Observed& beat) { take(beat); };
  }

  void arm() {
    armed_ = true;
    done_ = false;
    b_.fill(0);
    c_.fill(0);
  }
  bool done() const { return done_; }
  uint64_t start() const { return start_; }
  int64_t b(int lane) const { return b_[lane]; }
  int64_t c(int lane) const { return c_[lane]; }

 private:
  void take(const Observed& beat) {
    beats_.push_back(beat);
    if (beats_.size() > 5) beats_.pop_front();
    if (armed_ && (beat.tuser & (1u << 20)) != 0) {
      armed_ = false;
      counting_ = true;
      start_ = beat.cycle;
    }
    if (!counting_ || beats_.size() < 5) return;

    // The middle of five consecutive beats
    const uint64_t middle = beats_[2].cycle;
    if (beats_[4].cycle != middle + 2 || beats_[0].cycle != middle - 2) return;
    if (middle < start_ + 2 || (middle - start_) % 4 != 2) return;
    if (middle >= start_ + kWindow) {
      counting_ = false;
      done_ = true;
      return;
    }
    auto y = [&](int n) -> int64_t { return beats_[n / kLanes].sample[n % kLanes]; };
    for (int k = 0; k < kLanes; ++k) {
      const int n = 2 * kLanes + k;
      int64_t u = kResidualTap[0] * y(n);
      for (int j = 1; j <= 20; ++j) u += kResidualTap[j] * (y(n - j) + y(n + j));
      const int64_t r = clamp64((u + 8192) >> 14, -32768, 32767);
      int64_t a = 0;
      for (int i = 1; i <= 7; ++i) a += kDiffTap[i] * (y(n + i) - y(n - i));
      const int64_t d = clamp64((a + 16384) >> 15, -131072, 131071);
      b_[k] += r * y(n);
      c_[k] += r * d;
    }
  }

  std::deque<Observed> beats_;
  bool armed_ = false;
  bool counting_ = false;
  bool done_ = false;
  uint64_t start_ = 0;
  std::array<int64_t, kLanes> b_{};
  std::array<int64_t, kLanes> c_{};
};

int64_t read_stat(Bench& bench, int lane, int field) {
  return static_cast<int64_t>(
      bench.read64(static_cast<uint16_t>(0x400 + 64 * lane + 8 * field)));
}

// Reads OOB_B and OOB_C of the window the correlator measured once it is in
// the readout bank, and checks them against the correlator
void check_correlations(Bench& bench, const Correlator& correlator, const std::string& tag) {
  while (!correlator.done()) bench.step(64);
  const uint64_t posted = correlator.start() + kWindow + bench.latency() + 80;
  while (bench.cycle() < posted) bench.step();
  for (int k = 0; k < kLanes; ++k) {
    const int64_t want_b = bench.trim_only() ? 0 : correlator.b(k);
    const int64_t want_c = bench.trim_only() ? 0 : correlator.c(k);
    const int64_t got_b = read_stat(bench, k, 4);
    const int64_t got_c = read_stat(bench, k, 5);
    bench.check(got_b == want_b, tag + " OOB_B lane " + std::to_string(k) + " read " +
                                     std::to_string(got_b) + ", expected " +
                                     std::to_string(want_b));
    bench.check(got_c == want_c, tag + " OOB_C lane " + std::to_string(k) + " read " +
                                     std::to_string(got_c) + ", expected " +
                                     std::to_string(want_c));
  }
  const uint32_t flags = bench.read(0x434);
  bench.check((flags & 0x30u) == 0, tag + " OOB saturation flag on lane 0");
}

}  // namespace

// OOB_B and OOB_C of whole windows against a calculation from the output
// beats, in both modes and on both variants. The skew loop is off in
// out-of-band mode, because the calculation takes d from the output, which
// equals the input of the skew filter only while c is zero.
TB_TEST(oob_readback) {
  inject(bench);
  Correlator correlator(bench);
  bench.hardware_reset();

  correlator.arm();
  check_correlations(bench, correlator, "statistics mode");

  bench.write(reg::kCalCtrl, kOutOfBandMode & ~0xCu);
  const CommitTicket ticket = commit_now(bench);
  bench.check(ticket.accepted, "mode commit refused");
  correlator.arm();
  finish_commit(bench, ticket);
  check_correlations(bench, correlator, "out-of-band mode");
  bench.figure("windows_checked", "2");
}

// OOB_MODE switched by commits. After a commit that restarts the gain gear,
// the first update moves every lane by one start step in the direction that
// the mode's error gives. The skew loop stays off, so that c stays zero for
// the calculation of C.
TB_TEST(oob_mode_commit) {
  inject(bench);
  Correlator correlator(bench);
  bench.hardware_reset();
  wait_windows(bench, 4);

  int checked = 0;
  for (const uint32_t mode : {kOutOfBandMode, kStatisticsMode, kOutOfBandMode}) {
    const bool oob = mode == kOutOfBandMode && !bench.trim_only();

    // An update dropped by the commit's stop would be carried by the next
    // one, so the pending update lands first
    bench.step(1100);
    bench.write(reg::kCalCtrl, mode & ~0xCu);
    bench.write(reg::kGainStep, bench.read(reg::kGainStep));
    const CommitTicket ticket = commit_now(bench);
    bench.check(ticket.accepted, "mode commit refused");
    correlator.arm();
    finish_commit(bench, ticket);
    const ActiveCoefficients before = read_active(bench);
    clear_status(bench);
    check_correlations(bench, correlator, oob ? "out-of-band" : "statistics");

    // Errors of the window from the readout bank
    std::array<int64_t, kLanes> error{};
    for (int k = 0; k < kLanes; ++k) {
      if (oob) {
        error[k] = read_stat(bench, k, 4);
      } else {
        const __int128 sum = read_stat(bench, k, 0);
        error[k] = read_stat(bench, k, 1) - static_cast<int64_t>((sum * sum) >> 12);
      }
    }
    const uint32_t status = read_status(bench);
    wait_windows(bench, 1);
    const ActiveCoefficients after = read_active(bench);
    constexpr uint32_t kGainFreezes = (1u << 0) | (1u << 3) | (1u << 4) | (1u << 5) | (1u << 7) |
                                      (1u << 8);
    if ((status & kGainFreezes) != 0) {
      std::printf("gain frozen, status %s, update not checked\n", hex(status).c_str());
      continue;
    }

    // G moves by -sgn(e_k - e_0) 2^24 before the common midrange, so lane
    // differences move by whole 4096 coefficient steps within one LSB
    const int move0 = after.gain[0] - before.gain[0];
    for (int k = 1; k < kLanes; ++k) {
      const int sign = (error[k] > error[0]) - (error[k] < error[0]);
      const int moved = (after.gain[k] - before.gain[k]) - move0;
      bench.check(std::abs(moved + sign * 4096) <= 1,
                  std::string(oob ? "out-of-band" : "statistics") + " gain of lane " +
                      std::to_string(k) + " moved " + std::to_string(moved) +
                      " against lane 0, error sign " + std::to_string(sign));
    }
    ++checked;
  }
  bench.figure("updates_checked", std::to_string(checked));
  bench.check(checked >= 2, "fewer than two of the three updates were free of gain freezes");
}

// Residual skew on band-limited noise with offsets, gains and skews. The
// default run is 2^21 cycles. A shorter run (+cycles) checks that the
// residual falls.
TB_TEST(oob_residual) {
  inject(bench);
  bench.hardware_reset();
  select_mode(bench, "oob");
  const double initial = rms(skew_residual(bench));
  const uint64_t cycles = static_cast<uint64_t>(bench.options().integer("cycles", 1 << 21));
  const bool full = cycles >= (1u << 21);

  const double final_rms = run_residual(bench, cycles, 32, nullptr);
  bench.figure("initial_rms_fs", initial);
  bench.figure("residual_rms_fs", final_rms);
  bench.figure("gain_rms_ppm", gain_rms(bench) * 1e6, 1);
  bench.figure("cycles", std::to_string(cycles));
  bench.check(final_rms < initial, "residual skew did not fall");
  if (full) {
    bench.check(final_rms < kSkewTarget,
                "residual skew " + std::to_string(final_rms) + " fs rms after 2^21 cycles");
  }
}

// The residual under a drift of 1 fs per 2^16 cycles after 2^21 cycles of
// acquisition
TB_TEST(oob_drift) {
  inject(bench);
  bench.hardware_reset();
  select_mode(bench, "oob");
  const uint64_t acquire = static_cast<uint64_t>(bench.options().integer("cycles", 1 << 21));
  const double acquired = run_residual(bench, acquire, 64, nullptr);

  start_drift(bench, bench.options().real("drift", 1.0));
  double worst = 0.0;
  const uint64_t drift = static_cast<uint64_t>(bench.options().integer("drift_cycles", 1 << 21));
  const double final_rms = run_residual(bench, acquire + drift, 64, &worst);
  bench.figure("residual_rms_fs", acquired);
  bench.figure("drift_rms_fs", worst);
  bench.figure("drift_final_rms_fs", final_rms);
  bench.check(worst < kDriftTarget,
              "residual under drift reached " + std::to_string(worst) + " fs rms");
}

}  // namespace tb
