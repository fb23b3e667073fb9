#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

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

Residual residual(const std::array<LaneErrors, kLanes>& lanes, const ActiveCoefficients& active) {
  std::array<double, kLanes> offset{}, gain{};
  for (int k = 0; k < kLanes; ++k) {
    const LaneErrors& lane = lanes[k];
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

Residual residual(Bench& bench, const ActiveCoefficients& active) { return residual(bench.adc.lane, active); }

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

// STATISTICS-ONLY REFERENCE

// The transaction model alone in statistics-only mode, committed right after
// reset, on its own sub-ADC bank and DTC model. The bank takes the bench's
// seed, injected errors and tones, so its thermal noise repeats the bench's
// sample for sample.
class Reference {
 public:
  explicit Reference(Bench& bench)
      : adc(bench.options().seed * 7919 + 17), dtc(bench.dtc), bench_(bench), model_(bench.trim_only()) {
    adc.lane = bench.adc.lane;
    adc.tones = bench.adc.tones;
    adc.prepare();
    model_.reset();
    write(reg::kCalCtrl, (reg::kCalCtrlReset & ~reg::kModeMask) | reg::kModeStatistics);
    write(reg::kCommitCtrl, reg::kNow);
  }

  AdcBank adc;
  DtcModel dtc;

  // A strobe of cycle c is applied from cycle c + 1, one cycle late for
  // L_apply = 0, because the model gives the port only with the output of c
  void step() {
    bdl::InBeat in{};
    dtc.advance(cycle_);
    adc.sample(cycle_, dtc, in);
    bdl::DtcDrive drive;
    const bdl::OutBeat out = model_.cycle(in, &drive);
    for (int k = 0; k < kLanes; ++k) {
      if ((drive.update >> k) & 1u) dtc.strobe(k, drive.code[k], cycle_, 0);
    }
    if ((out.tuser >> reg::kTuserUpdate) & 1u) ++updates_;
    if (capture_ != nullptr && (capture_->size() > 0 || ((out.tuser >> reg::kTuserUpdate) & 1u))) {
      if (capture_->size() < capture_count_) capture_->push_back({cycle_, out.sample, out.tuser});
    }
    ++cycle_;
  }

  void run_to_update(int update) {
    while (updates_ < update) {
      step();
      bench_.check(cycle_ < 100000000, "reference reached no update " + std::to_string(update));
    }
  }

  uint32_t read(uint16_t addr) {
    bdl::ApbAccess access;
    access.addr = addr;
    access.strb = 0;
    const uint32_t value = model_.apb(access).rdata;
    step();
    return value;
  }

  void write(uint16_t addr, uint32_t data) {
    bdl::ApbAccess access;
    access.write = true;
    access.addr = addr;
    access.wdata = data;
    bench_.check(!model_.apb(access).slverr, "reference refused the write of " + hex(addr, 4));
    step();
  }

  ActiveCoefficients active() {
    ActiveCoefficients result;
    for (int k = 0; k < kLanes; ++k) {
      result.offset[k] = static_cast<int32_t>(read(reg::active_ofs(k)));
      result.gain[k] = static_cast<int32_t>(read(reg::active_gain(k)));
      result.total[k] = static_cast<int32_t>(read(reg::active_skew(k)));
      const uint32_t trim = read(reg::active_trim(k));
      result.code[k] = sign_extend(trim & 0xFFFFu, 16);
      result.digital[k] = sign_extend(trim >> 16, 16);
    }
    return result;
  }

  // 4096 beats from the next update beat, measured as the bench's own
  SpurReport measure() {
    std::vector<Observed> beats;
    capture_ = &beats;
    capture_count_ = 4096;
    while (beats.size() < 64) step();
    const ActiveCoefficients coefficients = active();
    while (beats.size() < capture_count_) step();
    capture_ = nullptr;
    for (int k = 0; k < kLanes; ++k) {
      bench_.check(dtc.code(k) == coefficients.code[k], "reference DTC code moved during a capture");
    }
    for (size_t i = 1; i < beats.size(); ++i) {
      bench_.check(!((beats[i].tuser >> reg::kTuserUpdate) & 1u), "update beat inside the reference capture");
    }
    gain_ppm = residual(adc.lane, coefficients).gain_rms * 1e6;
    skew_fs = skew_rms(coefficients);
    return check_spurs(bench_, adc, dtc, "reference", beats, coefficients);
  }

  double gain_ppm = 0.0;
  double skew_fs = 0.0;

 private:
  double skew_rms(const ActiveCoefficients& active) {
    std::array<double, kLanes> late{};
    double mean = 0.0;
    for (int k = 0; k < kLanes; ++k) {
      const double fine = bench_.trim_only() ? 0.0 : active.digital[k] * kSkewUnit;
      late[k] = (adc.timing_error(k, dtc.code(k)) - fine) * 1e15;
      mean += late[k] / kLanes;
    }
    for (auto& value : late) value -= mean;
    return rms(late);
  }

  Bench& bench_;
  bdl::Model model_;
  uint64_t cycle_ = 0;
  int updates_ = 0;
  std::vector<Observed>* capture_ = nullptr;
  size_t capture_count_ = 0;
};

// Odd bins of a 65,536-point record, comma separated
std::vector<long long> bin_list(Bench& bench, const std::string& key, const std::vector<long long>& fallback) {
  if (!bench.options().has(key)) return fallback;
  std::vector<long long> bins;
  const std::string& text = bench.options().args.at(key);
  size_t start = 0;
  while (start <= text.size()) {
    const size_t comma = std::min(text.find(',', start), text.size());
    bins.push_back(std::stoll(text.substr(start, comma - start)));
    start = comma + 1;
  }
  return bins;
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

// A few tones that fill the band of every pattern, each at one level so
// that their sum peaks at -1 dBFS less 2 % and 20 LSB, with offsets, gains
// and skews injected, from reset in hybrid mode. A band that holds one tone
// either fails the common conditioning test, and every pattern falls back,
// or keeps its own pattern unresolved, while a band that holds two tones
// can be solved. The four- and six-tone sets leave every pattern in
// FALLBACK, and on the eight-tone set only pattern 1 falls back (FALLBACK
// 0x002). Neither rms error may grow after the warm-up, and the worst spur
// at the end must be no worse than statistics-only mode gives on the same
// input after as many windows.
TB_TEST(solver_few_tones) {
  constexpr double kGrowth = 0.05;   // of the value at the end of the warm-up
  constexpr double kSpurSlack = 3.0;  // dB over the statistics-only reference

  const std::vector<long long> bins = bin_list(bench, "bins", {1911, 10285, 18113, 26123});
  for (const long long bin : bins) {
    bench.check(bin > 0 && bin < 32768 && bin % 2 == 1, "solver_few_tones needs odd +bins below 32768");
  }
  const double amplitude = (dbfs_to_lsb(-1.0) * 0.98 - 20.0) / static_cast<double>(bins.size());
  const double level = 20.0 * std::log10(amplitude / kFullScale);
  const int warm_up = static_cast<int>((reg::kSolverCfgReset >> 24) & 0xFFu);
  const int windows = static_cast<int>(bench.options().integer("windows", 48));
  bench.check(windows > warm_up, "solver_few_tones needs more +windows than the warm-up");

  inject(bench, Mismatch{});
  bench.adc.tones.clear();
  for (size_t i = 0; i < bins.size(); ++i) {
    bench.adc.tones.push_back({static_cast<double>(bins[i]) * kSampleRate / 65536, level, 0.3 + 1.7 * i});
  }
  UpdateWatch watch(bench);
  bench.hardware_reset();
  Reference reference(bench);

  const int every = static_cast<int>(bench.options().integer("report", 8));
  double gain_start = 0.0, skew_start = 0.0, gain_worst = 0.0, skew_worst = 0.0, gain = 0.0, skew = 0.0;
  int gain_worst_at = 0, skew_worst_at = 0, solved = 0, first_solved = -1;
  uint32_t status = 0, first_status = 0;
  for (int w = 1; w <= windows; ++w) {
    watch.next_update();
    status = bench.read(reg::kSolverStatus);
    const ActiveCoefficients active = read_trim(bench, kResetQ);
    gain = residual(bench, active).gain_rms * 1e6;
    skew = rms(skew_residual(bench, active));
    // The window that brings the average to WARM_UP windows is the first
    // that can solve, so the warm-up ends with the update before it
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
      if (reg::fallback_of(status) != reg::kFallbackAll && solved++ == 0) {
        first_solved = w;
        first_status = status;
      }
    }
    if (w % every == 0 || w == windows) {
      std::printf("update %d gain %.1f ppm rms, skew %.2f fs rms, SOLVER_STATUS %s\n", w, gain, skew,
                  hex(status).c_str());
    }
  }
  bench.observer = nullptr;
  const SpurReport report = measure_converged(bench);
  std::printf("%s", report.text.c_str());

  reference.run_to_update(windows);
  const SpurReport statistics = reference.measure();
  std::printf("statistics-only reference\n%s", statistics.text.c_str());
  std::printf("worst spur %.1f dBFS at %.1f MHz, statistics-only %.1f dBFS at %.1f MHz\n", report.worst_dbfs,
              report.worst_mhz, statistics.worst_dbfs, statistics.worst_mhz);

  bench.figure("tones", std::to_string(bins.size()));
  bench.figure("tone_dbfs", level, 2);
  bench.figure("windows", std::to_string(windows));
  bench.figure("gain_rms_ppm_warm_up", gain_start, 1);
  bench.figure("skew_rms_fs_warm_up", skew_start, 2);
  bench.figure("gain_rms_ppm", gain, 1);
  bench.figure("skew_rms_fs", skew, 2);
  bench.figure("gain_rms_ppm_worst", gain_worst, 1);
  bench.figure("skew_rms_fs_worst", skew_worst, 2);
  bench.figure("solver_status", hex(status));
  bench.figure("solved_windows", std::to_string(solved));
  bench.figure("worst_spur_dbfs", report.worst_dbfs, 1);
  bench.figure("worst_spur_mhz", report.worst_mhz, 1);
  bench.figure("statistics_worst_spur_dbfs", statistics.worst_dbfs, 1);
  bench.figure("statistics_worst_spur_mhz", statistics.worst_mhz, 1);
  bench.figure("statistics_gain_rms_ppm", reference.gain_ppm, 1);
  bench.figure("statistics_skew_rms_fs", reference.skew_fs, 2);

  const std::string solves = solved == 0 ? std::string(", no pattern solved")
                                         : ", first solve on update " + std::to_string(first_solved) +
                                               " with SOLVER_STATUS " + hex(first_status);
  bench.check(gain_worst <= gain_start * (1.0 + kGrowth),
              "gain error grew after the warm-up from " + one_decimal(gain_start) + " to " +
                  one_decimal(gain_worst) + " ppm rms on update " + std::to_string(gain_worst_at) + solves);
  bench.check(skew_worst <= skew_start * (1.0 + kGrowth),
              "skew error grew after the warm-up from " + one_decimal(skew_start) + " to " +
                  one_decimal(skew_worst) + " fs rms on update " + std::to_string(skew_worst_at) + solves);
  bench.check(report.bound_miss == 0, std::to_string(report.bound_miss) + " spurs above the analytic bound");
  bench.check(statistics.bound_miss == 0,
              std::to_string(statistics.bound_miss) + " spurs of the reference above the analytic bound");
  bench.check(report.worst_dbfs <= statistics.worst_dbfs + kSpurSlack,
              "worst spur " + one_decimal(report.worst_dbfs) + " dBFS at " + one_decimal(report.worst_mhz) +
                  " MHz against " + one_decimal(statistics.worst_dbfs) + " dBFS in statistics-only mode" + solves);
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
