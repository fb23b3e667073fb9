// Residual-skew runs of the transaction model alone on band-limited noise.
// The testbench build compiles every source in this folder, so this main is
// only built when model.mk defines BDL_MODEL_STUDY.
#ifdef BDL_MODEL_STUDY

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <utility>
#include <vector>

#include "adc.h"
#include "bdl_model.h"
#include "model_solver.h"

namespace {

constexpr double kSkewUnit = tb::kSamplePeriod / 4194304.0;  // seconds per c LSB
constexpr uint16_t kCalCtrl = 0x080;
constexpr uint16_t kCommitCtrl = 0x058;
constexpr uint16_t kSolverStatus = 0x078;
constexpr uint32_t kCalCtrlReset = 0x0C2F;
constexpr uint16_t kSolverCfg = 0x0B8;
constexpr uint32_t kSolverCfgReset = 0x08660A0F;

struct Options {
  uint64_t seed = 1;
  uint64_t cycles = 1ull << 21;
  double drift = 0.0;  // fs per 2^16 cycles
  uint64_t drift_cycles = 0;
  double noise_rms = 350.0;
  double noise_edge_hz = 3.2e9;
  int report = 32;  // windows between printed lines
  double gain = 0.02;
  double skew = 2000.0;
  double offset = 20.0;
  int mode = -1;          // CAL_CTRL MODE committed after reset, -1 keeps the reset value
  uint32_t cal_ctrl = 0;  // committed after reset when nonzero
  uint32_t skew_step = 0;
  uint32_t skew_gear = ~0u;
  uint32_t gain_step = 0;
  uint32_t gain_gear = ~0u;
  uint32_t solver_cfg = 0;
  double tone_hz = 0.0;  // a -1 dBFS tone instead of noise
  std::vector<double> tone_bins;  // coherent tones of a 65,536-point record instead
  double tone_dbfs = -1.0;
  bool tone_headroom = false;  // tone amplitude lowered by the gain limit and then the offset limit
  int windows = 0;             // stop after this many updates instead of --cycles
  bool shares = false;         // print each pattern's share of the averaged P0
  bool spurs = false;          // worst interleaving spur of the output after the run
  bool dets = false;           // log2 det/(p0 p2), det/(p2 sigma) and P0 shares on every report line
  bool tone_and_noise = false;
  bool trim_only = false;
  int check_window = 0;   // run the gradient check on this window
  int switch_window = 0;  // commit a new MODE on this window
  int switch_mode = 1;
  int trace_pattern = 0;  // print one pattern's errors and signs every window
  std::vector<std::pair<int, double>> set_skew;  // lane and skew in fs after the draw
  int exclude = -1;  // lane left out of the residual
  std::pair<int, double> set_pattern{0, 0.0};  // every lane's skew a cosine of this pattern, amplitude in fs
  int keep_pattern = 0;  // keep only this pattern of the injected gains and skews
  int drop_pattern = 0;  // remove this pattern from them
};

// A ratio of zero or below prints as -inf
double log2_ratio(double ratio) { return ratio > 0.0 ? std::log2(ratio) : -INFINITY; }

int mode_number(const char* name) {
  if (std::strcmp(name, "statistics") == 0) return 0;
  if (std::strcmp(name, "hybrid") == 0) return 1;
  if (std::strcmp(name, "oob") == 0) return 2;
  std::fprintf(stderr, "mode is statistics, hybrid or oob\n");
  std::exit(2);
}

const char* mode_name(uint32_t cal_ctrl) {
  switch ((cal_ctrl >> 5) & 3u) {
    case 0:
      return "statistics-only";
    case 2:
      return "out-of-band-only";
    default:
      return "hybrid";
  }
}

struct Run {
  bool trim_only;
  bdl::Model model;
  tb::AdcBank adc;
  tb::DtcModel dtc;
  uint64_t cycle = 0;
  int windows = 0;
  bdl::OutBeat last{};
  std::vector<std::array<int16_t, tb::kLanes>>* capture = nullptr;
  double pattern[9] = {};
  std::complex<double> skew_pattern[9] = {};

  Run(uint64_t seed, bool trim_only_variant)
      : trim_only(trim_only_variant), model(trim_only_variant), adc(seed) {}

  void step() {
    bdl::InBeat in{};
    dtc.advance(cycle);
    adc.sample(cycle, dtc, in);
    bdl::DtcDrive drive;
    const bdl::OutBeat out = model.cycle(in, &drive);
    for (int k = 0; k < tb::kLanes; ++k) {
      if ((drive.update >> k) & 1u) dtc.strobe(k, drive.code[k], cycle, 0);
    }
    if (out.tuser & (1u << 18)) ++windows;
    if (capture != nullptr) capture->push_back(out.sample);
    last = out;
    ++cycle;
  }

  uint32_t apb(uint16_t addr, bool write = false, uint32_t data = 0) {
    bdl::ApbAccess access;
    access.write = write;
    access.addr = addr;
    access.wdata = data;
    const uint32_t value = model.apb(access).rdata;
    step();
    return value;
  }

  int exclude = -1;

  // Residual against the injected skews, mean over the lanes removed
  double residual_rms(double* peak) {
    double residual[tb::kLanes];
    double mean = 0.0;
    for (int k = 0; k < tb::kLanes; ++k) {
      const uint32_t trim = apb(static_cast<uint16_t>(0x20C + 16 * k));
      const int code = static_cast<int16_t>(trim & 0xFFFFu);
      // Trim-only keeps c off the output path
      const int digital = trim_only ? 0 : static_cast<int16_t>(trim >> 16);
      residual[k] = (adc.timing_error(k, code) - digital * kSkewUnit) * 1e15;
      mean += residual[k] / tb::kLanes;
    }
    double sum = 0.0;
    *peak = 0.0;
    for (int k = 0; k < tb::kLanes; ++k) {
      double& value = residual[k];
      value -= mean;
      if (k == exclude) continue;
      sum += value * value;
      *peak = std::max(*peak, std::fabs(value));
    }
    // Lane patterns m = 1 to 8, rms contribution of each
    for (int m = 1; m <= 8; ++m) {
      double re = 0.0, im = 0.0;
      for (int k = 0; k < tb::kLanes; ++k) {
        re += residual[k] * std::cos(2.0 * M_PI * m * k / tb::kLanes);
        im += residual[k] * std::sin(2.0 * M_PI * m * k / tb::kLanes);
      }
      const double scale = (m == 8) ? 1.0 : 2.0;
      pattern[m] = std::sqrt(scale * (re * re + im * im)) / tb::kLanes;
      skew_pattern[m] = std::complex<double>(re, -im) / static_cast<double>(tb::kLanes);
    }
    if (exclude >= 0) held_residual = residual[exclude];
    return std::sqrt(sum / (exclude >= 0 ? tb::kLanes - 1 : tb::kLanes));
  }
  double held_residual = 0.0;

  // Spreads as in the offset and gain acquisition test
  void spreads(double* offset_spread, double* gain_spread) {
    double offset[tb::kLanes], gain[tb::kLanes];
    for (int k = 0; k < tb::kLanes; ++k) {
      const int o = static_cast<int32_t>(apb(static_cast<uint16_t>(0x200 + 16 * k)));
      const int g = static_cast<int32_t>(apb(static_cast<uint16_t>(0x204 + 16 * k)));
      const double corrected = 1.0 + g * 0x1.0p-20;
      offset[k] = (adc.lane[k].offset_lsb - o / 16.0) * corrected;
      gain[k] = (1.0 + adc.lane[k].gain) * corrected;
    }
    *offset_spread = *std::max_element(offset, offset + tb::kLanes) -
                     *std::min_element(offset, offset + tb::kLanes);
    *gain_spread = (*std::max_element(gain, gain + tb::kLanes) -
                    *std::min_element(gain, gain + tb::kLanes)) / gain[0];
  }

  // Pattern m of the gain error in ppm, sum over lanes of e_k exp(-2 pi i m k / 16) / 16
  std::complex<double> gain_pattern(int m) {
    std::complex<double> sum = 0.0;
    double mean = 0.0;
    double gain[tb::kLanes];
    for (int k = 0; k < tb::kLanes; ++k) {
      const int g = static_cast<int32_t>(apb(static_cast<uint16_t>(0x204 + 16 * k)));
      gain[k] = (1.0 + adc.lane[k].gain) * (1.0 + g * 0x1.0p-20);
      mean += gain[k] / tb::kLanes;
    }
    for (int k = 0; k < tb::kLanes; ++k) {
      sum += (gain[k] / mean - 1.0) * 1e6 * std::polar(1.0, -2.0 * M_PI * m * k / tb::kLanes);
    }
    return sum / static_cast<double>(tb::kLanes);
  }

  double gain_rms() {
    double gain[tb::kLanes];
    double mean = 0.0;
    for (int k = 0; k < tb::kLanes; ++k) {
      const int g = static_cast<int32_t>(apb(static_cast<uint16_t>(0x204 + 16 * k)));
      gain[k] = (1.0 + adc.lane[k].gain) * (1.0 + g * 0x1.0p-20);
      mean += gain[k] / tb::kLanes;
    }
    double sum = 0.0;
    for (double value : gain) sum += (value / mean - 1.0) * (value / mean - 1.0);
    return std::sqrt(sum / tb::kLanes);
  }
};

void inject(Run& run, tb::Random& random, const Options& options) {
  for (int k = 0; k < tb::kLanes; ++k) {
    tb::LaneErrors& lane = run.adc.lane[k];
    lane.offset_lsb = random.uniform(-options.offset, options.offset);
    lane.gain = random.uniform(-options.gain, options.gain);
    lane.skew_fs = random.uniform(-options.skew, options.skew);
    lane.dtc_step_error = random.uniform(-0.03, 0.03);
    lane.noise_rms = 0.3;
  }
  run.adc.lane[0].gain = options.gain;
  run.adc.lane[0].skew_fs = options.skew;
  run.adc.lane[6].gain = -options.gain;
  run.adc.lane[6].skew_fs = -options.skew;
  for (const auto& [lane, skew] : options.set_skew) run.adc.lane[lane].skew_fs = skew;

  if (options.set_pattern.first > 0) {
    for (int k = 0; k < tb::kLanes; ++k) {
      run.adc.lane[k].skew_fs =
          options.set_pattern.second * std::cos(2.0 * M_PI * options.set_pattern.first * k / tb::kLanes);
    }
  }

  // Pattern projections of the draw, for tracing one pattern alone
  const int m = options.keep_pattern > 0 ? options.keep_pattern : options.drop_pattern;
  if (m > 0) {
    auto project = [&](auto field) {
      std::complex<double> sum = 0.0;
      for (int k = 0; k < tb::kLanes; ++k) sum += field(k) * std::polar(1.0, -2.0 * M_PI * m * k / tb::kLanes);
      const double weight = m == 8 ? 1.0 : 2.0;
      for (int k = 0; k < tb::kLanes; ++k) {
        const double part = weight * (sum * std::polar(1.0, 2.0 * M_PI * m * k / tb::kLanes)).real() / tb::kLanes;
        field(k) = options.keep_pattern > 0 ? part : field(k) - part;
      }
    };
    project([&](int k) -> double& { return run.adc.lane[k].gain; });
    project([&](int k) -> double& { return run.adc.lane[k].skew_fs; });
  }
}

// Power gain of G, which is the response of H = G * G, from the model's own
// taps and against its gain at Nyquist
double power_gain(double freq_hz) {
  const auto& taps = bdl::kSolverTap;
  double sum = 0.0;
  double nyquist = 0.0;
  for (int t = -bdl::kSolverHalf; t <= bdl::kSolverHalf; ++t) {
    const double tap = static_cast<double>(taps[t + bdl::kSolverHalf]);
    sum += tap * std::cos(2.0 * M_PI * freq_hz / tb::kSampleRate * t);
    nyquist += (t & 1) ? -tap : tap;
  }
  const double g = sum / nyquist;
  return g * g;
}

// Leakage budget of the signal band, checked on the taps the model uses
int filter_report(bool trim_only) {
  constexpr double kBudgetDb = -55.0;
  std::printf("G: %d taps, H = G * G\n", 2 * bdl::kSolverHalf + 1);
  for (double ghz : {0.5, 1.0, 2.0, 2.8, 3.0, 3.1, 3.2, 3.25, 3.3, 3.35, 3.4, 3.5, 3.6}) {
    std::printf("  %.2f GHz  H %7.1f dB\n", ghz, 10.0 * std::log10(std::max(power_gain(ghz * 1e9), 1e-30)));
  }
  double worst = 0.0;
  for (int i = 0; i <= 32000; ++i) worst = std::max(worst, power_gain(3.2e9 * i / 32000));
  const double worst_db = 10.0 * std::log10(std::max(worst, 1e-30));
  std::printf("worst H below 3.2 GHz %.1f dB, budget %.0f dB: %s\n", worst_db, kBudgetDb,
              worst_db <= kBudgetDb ? "met" : "MISSED");
  std::printf("aliasing none, every output of G is a full-rate convolution at its instant\n");

  // Skew regressor against j w, which is what a delay puts into the data
  int half = 0;
  const int64_t* taps = bdl::statistics_derivative_taps(&half);
  double band_low = 1.0, band_high = 1.0, all_low = 1.0, all_high = 1.0;
  for (int i = 1; i <= 640; ++i) {
    const double freq = 3.2e9 * i / 640;
    const double w = 2.0 * M_PI * freq / tb::kSampleRate;
    double response = 0.0;
    for (int t = 1; t <= half; ++t) response += 2.0 * static_cast<double>(taps[t - 1]) * std::sin(t * w);
    const double ratio = response / 32768.0 / w;
    all_low = std::min(all_low, ratio);
    all_high = std::max(all_high, ratio);
    if (freq >= 2.8e9) {
      band_low = std::min(band_low, ratio);
      band_high = std::max(band_high, ratio);
    }
  }
  std::printf("d of the %s statistics: %d taps, D / j w %.4f to %.4f to 3.2 GHz, %.4f to %.4f from 2.8 GHz\n",
              trim_only ? "trim-only" : "corrector", 2 * half + 1, all_low, all_high, band_low, band_high);
  return worst_db <= kBudgetDb ? 0 : 1;
}

// Whether pattern m's band holds one of the tones: the tone moved by m fs/16
// either way lands between 3.2 GHz and Nyquist
bool holds_tone(const std::vector<double>& tones_hz, int m) {
  for (const double freq_hz : tones_hz) {
    for (const double sign : {1.0, -1.0}) {
      double shifted = std::fmod(freq_hz + sign * m * tb::kSampleRate / 16.0, tb::kSampleRate);
      if (shifted < 0.0) shifted += tb::kSampleRate;
      const double folded = std::min(shifted, tb::kSampleRate - shifted);
      if (folded >= 3.2e9) return true;
    }
  }
  return false;
}

// Shares of the averaged P0 once the average is warm, and with tones the
// largest share among the patterns whose band holds only images
void print_shares(const bdl::SolverReport& report, int window, const std::vector<double>& tones_hz) {
  const bool tones = !tones_hz.empty();
  int low = 1, image = 0;
  for (int m = 1; m <= 8; ++m) {
    if (report.p0_share[m] < report.p0_share[low]) low = m;
    if (tones && !holds_tone(tones_hz, m) && (image == 0 || report.p0_share[m] > report.p0_share[image])) {
      image = m;
    }
  }
  std::printf("shares window %4d n %3d min %.3e (m %d)", window, report.averaged, report.p0_share[low], low);
  if (image > 0) std::printf(" images max %.3e (m %d)", report.p0_share[image], image);
  std::printf(" bands %s :", report.bands_filled ? "filled" : "SHORT");
  for (int m = 1; m <= 8; ++m) {
    std::printf(" %d%s%.3e", m, tones && holds_tone(tones_hz, m) ? "*" : ":", report.p0_share[m]);
  }
  std::printf("\n");
}

// Amplitude in LSB of the component at freq_hz of 4-term Blackman-Harris
// windowed samples
double component(const std::vector<double>& x, const std::vector<double>& w, double freq_hz) {
  const double step = 2.0 * M_PI * freq_hz / tb::kSampleRate;
  double re = 0.0, im = 0.0, weight = 0.0;
  for (size_t n = 0; n < x.size(); ++n) {
    re += w[n] * x[n] * std::cos(step * static_cast<double>(n));
    im -= w[n] * x[n] * std::sin(step * static_cast<double>(n));
    weight += w[n];
  }
  const bool edge = freq_hz < 1.0 || std::fabs(freq_hz - tb::kSampleRate / 2) < 1.0;
  return (edge ? 1.0 : 2.0) * std::hypot(re, im) / weight;
}

// Worst interleaving spur of 4096 beats: offset spurs at m fs/16 and the
// gain and skew images at m fs/16 +- f of every tone
void print_spurs(const std::vector<std::array<int16_t, tb::kLanes>>& beats, const std::vector<double>& tones_hz) {
  std::vector<double> x, w;
  for (const auto& beat : beats) {
    for (int16_t sample : beat) x.push_back(sample / 16.0);
  }
  const double size = static_cast<double>(x.size());
  for (size_t n = 0; n < x.size(); ++n) {
    const double phase = 2.0 * M_PI * static_cast<double>(n) / size;
    w.push_back(0.35875 - 0.48829 * std::cos(phase) + 0.14128 * std::cos(2 * phase) - 0.01168 * std::cos(3 * phase));
  }
  double worst = -400.0, worst_hz = 0.0;
  const char* kind = "";
  auto consider = [&](double freq, const char* what) {
    freq = std::fmod(freq, tb::kSampleRate);
    if (freq < 0.0) freq += tb::kSampleRate;
    if (freq > tb::kSampleRate / 2) freq = tb::kSampleRate - freq;
    for (const double tone_hz : tones_hz) {
      if (std::fabs(freq - tone_hz) < 1e6) return;
    }
    const double dbfs = 20.0 * std::log10(std::max(component(x, w, freq), 1e-12) / tb::kFullScale);
    if (dbfs > worst) {
      worst = dbfs;
      worst_hz = freq;
      kind = what;
    }
  };
  for (int m = 1; m <= 8; ++m) consider(m * tb::kSampleRate / 16.0, "offset");
  for (const double tone_hz : tones_hz) {
    for (int m = 1; m <= 15; ++m) {
      consider(m * tb::kSampleRate / 16.0 + tone_hz, "image");
      consider(m * tb::kSampleRate / 16.0 - tone_hz, "image");
    }
  }
  std::printf("tone_dbfs");
  for (const double tone_hz : tones_hz) {
    std::printf(" %.2f", 20.0 * std::log10(component(x, w, tone_hz) / tb::kFullScale));
  }
  std::printf("\nworst_spur_dbfs %.1f\nworst_spur_mhz %.1f %s\n", worst, worst_hz / 1e6, kind);
}

Options parse(int argc, char** argv) {
  Options options;
  for (int i = 1; i < argc; ++i) {
    const char* arg = argv[i];
    auto value = [&](const char* key) -> const char* {
      const size_t length = std::strlen(key);
      return std::strncmp(arg, key, length) == 0 ? arg + length : nullptr;
    };
    auto hex = [](const char* v) { return static_cast<uint32_t>(std::strtoul(v, nullptr, 0)); };
    if (const char* v = value("--seed=")) options.seed = std::strtoull(v, nullptr, 0);
    if (const char* v = value("--cycles=")) options.cycles = std::strtoull(v, nullptr, 0);
    if (const char* v = value("--drift=")) options.drift = std::atof(v);
    if (const char* v = value("--drift-cycles=")) options.drift_cycles = std::strtoull(v, nullptr, 0);
    if (const char* v = value("--noise=")) options.noise_rms = std::atof(v);
    if (const char* v = value("--edge=")) options.noise_edge_hz = std::atof(v) * 1e9;
    if (const char* v = value("--report=")) options.report = std::atoi(v);
    if (const char* v = value("--gain=")) options.gain = std::atof(v);
    if (const char* v = value("--skew=")) options.skew = std::atof(v);
    if (const char* v = value("--offset=")) options.offset = std::atof(v);
    if (const char* v = value("--mode=")) options.mode = mode_number(v);
    if (const char* v = value("--ctrl=")) options.cal_ctrl = hex(v);
    if (const char* v = value("--skew-step=")) options.skew_step = hex(v);
    if (const char* v = value("--skew-gear=")) options.skew_gear = hex(v);
    if (const char* v = value("--gain-step=")) options.gain_step = hex(v);
    if (const char* v = value("--gain-gear=")) options.gain_gear = hex(v);
    if (const char* v = value("--solver-cfg=")) options.solver_cfg = hex(v);
    if (const char* v = value("--tone=")) options.tone_hz = std::atof(v);
    if (const char* v = value("--tone-dbfs=")) options.tone_dbfs = std::atof(v);
    if (const char* v = value("--tone-bin=")) options.tone_hz = std::atof(v) * tb::kSampleRate / 65536.0;
    if (const char* v = value("--tones=")) {
      for (const char* bin = v; bin != nullptr;) {
        options.tone_bins.push_back(std::atof(bin));
        bin = std::strchr(bin, ',');
        if (bin != nullptr) ++bin;
      }
    }
    if (const char* v = value("--windows=")) options.windows = std::atoi(v);
    if (const char* v = value("--trace=")) options.trace_pattern = std::atoi(v);
    if (const char* v = value("--set-skew=")) {
      options.set_skew.emplace_back(std::atoi(v), std::atof(std::strchr(v, ':') + 1));
    }
    if (const char* v = value("--exclude=")) options.exclude = std::atoi(v);
    if (const char* v = value("--keep-pattern=")) options.keep_pattern = std::atoi(v);
    if (const char* v = value("--set-pattern=")) {
      options.set_pattern = {std::atoi(v), std::atof(std::strchr(v, ':') + 1)};
    }
    if (const char* v = value("--drop-pattern=")) options.drop_pattern = std::atoi(v);
    if (const char* v = value("--check=")) options.check_window = std::atoi(v);
    if (const char* v = value("--switch=")) options.switch_window = std::atoi(v);
    if (const char* v = value("--switch-to=")) options.switch_mode = mode_number(v);
    if (std::strcmp(arg, "--trim-only") == 0) options.trim_only = true;
    if (std::strcmp(arg, "--tone-and-noise") == 0) options.tone_and_noise = true;
    if (std::strcmp(arg, "--tone-headroom") == 0) options.tone_headroom = true;
    if (std::strcmp(arg, "--shares") == 0) options.shares = true;
    if (std::strcmp(arg, "--spurs") == 0) options.spurs = true;
    if (std::strcmp(arg, "--dets") == 0) options.dets = true;
  }
  return options;
}

}  // namespace

int main(int argc, char** argv) {
  Options options = parse(argc, argv);
  if (options.tone_headroom) {
    const double amplitude = tb::dbfs_to_lsb(options.tone_dbfs) * (1.0 - options.gain) - options.offset;
    options.tone_dbfs = 20.0 * std::log10(amplitude / tb::kFullScale);
  }
  for (int i = 1; i < argc; ++i) {
    if (std::strcmp(argv[i], "--filter") == 0) return filter_report(options.trim_only);
  }
  tb::Random random(options.seed * 7919 + 13);
  Run run(options.seed, options.trim_only);
  inject(run, random, options);

  // Input
  if (options.tone_hz > 0.0) run.adc.tones = {{options.tone_hz, options.tone_dbfs, 0.0}};
  if (!options.tone_bins.empty()) {
    run.adc.tones.clear();
    for (size_t i = 0; i < options.tone_bins.size(); ++i) {
      const double freq_hz = options.tone_bins[i] * tb::kSampleRate / 65536.0;
      run.adc.tones.push_back({freq_hz, options.tone_dbfs, 0.7 + 1.3 * static_cast<double>(i)});
    }
  }
  std::vector<double> tones_hz;
  for (const tb::Tone& tone : run.adc.tones) tones_hz.push_back(tone.freq_hz);
  const bool tones = !tones_hz.empty();
  if (tones) run.adc.prepare();
  if (!tones || options.tone_and_noise) {
    run.adc.set_noise(options.noise_rms, options.seed * 31 + 5, options.noise_edge_hz);
  }
  run.dtc.reset(random);
  run.model.reset();
  run.model.keep_solver_window(options.check_window > 0);
  run.exclude = options.exclude;

  // Register writes beyond the reset values, committed together
  bool commit = false;
  uint32_t cal_ctrl = kCalCtrlReset;
  if (options.cal_ctrl != 0 || options.mode >= 0) {
    if (options.cal_ctrl != 0) cal_ctrl = options.cal_ctrl;
    if (options.mode >= 0) cal_ctrl = (cal_ctrl & ~0x60u) | (static_cast<uint32_t>(options.mode) << 5);
    run.apb(kCalCtrl, true, cal_ctrl);
    commit = true;
  }
  if (options.skew_step != 0) run.apb(0x094, true, options.skew_step), commit = true;
  if (options.skew_gear != ~0u) run.apb(0x098, true, options.skew_gear), commit = true;
  if (options.gain_step != 0) run.apb(0x08C, true, options.gain_step), commit = true;
  if (options.gain_gear != ~0u) run.apb(0x090, true, options.gain_gear), commit = true;
  if (options.solver_cfg != 0) run.apb(kSolverCfg, true, options.solver_cfg), commit = true;
  if (commit) run.apb(kCommitCtrl, true, 2);

  const bool solver_on = ((cal_ctrl >> 5) & 3u) != 0 || options.switch_window > 0;
  std::printf("%s, mode %s, seed %llu, ", options.trim_only ? "trim-only" : "corrector", mode_name(cal_ctrl),
              static_cast<unsigned long long>(options.seed));
  if (tones) {
    std::printf("%s", tones_hz.size() > 1 ? "tones" : "tone");
    for (const double freq_hz : tones_hz) std::printf(" %.7g", freq_hz);
    std::printf(" Hz at %.2f dBFS, ", options.tone_dbfs);
  }
  if (!tones || options.tone_and_noise) {
    std::printf("noise %.0f LSB rms to %.2f GHz, ", options.noise_rms, options.noise_edge_hz / 1e9);
  }
  if (options.windows > 0) {
    std::printf("%d windows\n", options.windows);
  } else {
    std::printf("%llu cycles\n", static_cast<unsigned long long>(options.cycles));
  }

  double peak = 0.0;
  int last_report = 0;
  int last_window = 0;
  int reached_window = -1;
  uint64_t reached_cycle = 0;
  const int settled_window =
      options.windows > 0 ? options.windows / 2 : static_cast<int>(options.cycles / 2 / 4864);
  uint64_t settled_strobes = 0;
  // Solves from the end of the warm-up on, and the extremes of the P0 shares
  int warm_solves = 0, all_fell_back = 0, any_fell_back = 0;
  double lowest_share = 1.0, highest_image = 0.0;
  const int warm_up = static_cast<int>((options.solver_cfg != 0 ? options.solver_cfg : kSolverCfgReset) >> 24);
  while (options.windows > 0 ? run.windows < options.windows : run.cycle < options.cycles) {
    run.step();
    if (run.windows == last_window) continue;
    last_window = run.windows;
    if (solver_on) {
      const bdl::SolverReport report = run.model.solver_report();
      if (report.averaged >= warm_up) {
        ++warm_solves;
        if (report.fell_back == 0x1FE) ++all_fell_back;
        if (report.fell_back != 0) ++any_fell_back;
        for (int m = 1; m <= 8; ++m) {
          lowest_share = std::min(lowest_share, report.p0_share[m]);
          if (tones && !holds_tone(tones_hz, m)) {
            highest_image = std::max(highest_image, report.p0_share[m]);
          }
        }
      }
    }
    if (options.switch_window > 0 && run.windows == options.switch_window) {
      cal_ctrl = (cal_ctrl & ~0x60u) | (static_cast<uint32_t>(options.switch_mode) << 5);
      run.apb(kCalCtrl, true, cal_ctrl);
      run.apb(kCommitCtrl, true, 2);
      std::printf("window %4d: %s committed\n", run.windows, mode_name(cal_ctrl));
    }
    if (options.check_window > 0 && run.windows == options.check_window + 1) run.model.check_gradient();
    if (run.windows == settled_window) settled_strobes = run.dtc.strobes();
    const double rms = run.residual_rms(&peak);
    if (options.trace_pattern > 0) {
      const int m = options.trace_pattern;
      const bdl::SolverReport report = run.model.solver_report();
      const std::complex<double> gain = run.gain_pattern(m);
      std::printf("trace %4d skew %8.1f%+8.1fi fs gain %8.1f%+8.1fi ppm  signs G %+d%+d T %+d%+d  "
                  "fallback 0x%03x sig %.2f%s\n",
                  run.windows, run.skew_pattern[m].real(), run.skew_pattern[m].imag(), gain.real(), gain.imag(),
                  report.gain_sign[m][0], report.gain_sign[m][1], report.skew_sign[m][0],
                  report.skew_sign[m][1], report.fell_back, log2_ratio(report.sigma_ratio[m]),
                  report.held ? " held" : "");
    }
    if (rms < 10.0 && reached_window < 0) {
      reached_window = run.windows;
      reached_cycle = run.cycle;
    }
    if (run.windows >= last_report + options.report) {
      last_report = run.windows;
      std::printf("window %4d cycle %8llu residual %8.2f fs rms %8.2f fs peak gain %.2e rms  m:",
                  run.windows, static_cast<unsigned long long>(run.cycle), rms, peak, run.gain_rms());
      for (int m = 1; m <= 8; ++m) std::printf(" %.1f", run.pattern[m]);
      if (solver_on) {
        const uint32_t status = run.apb(kSolverStatus);
        std::printf("  fallback 0x%03x u^2 %.4f", status & 0x1FEu, run.model.solver_report().energy);
        if ((status >> 16) != 0) std::printf(" held 0x%04x", status >> 16);
      }
      if (options.exclude >= 0) std::printf(" lane %d residual %.1f fs", options.exclude, run.held_residual);
      const bdl::SolverReport report = run.model.solver_report();
      if (options.dets) {
        std::printf("  cond");
        for (int m = 1; m <= 8; ++m) std::printf(" %.2f", log2_ratio(report.det_ratio[m]));
        std::printf("  sig");
        for (int m = 1; m <= 8; ++m) std::printf(" %.2f", log2_ratio(report.sigma_ratio[m]));
        std::printf("  p0");
        for (int m = 1; m <= 8; ++m) std::printf(" %.2e", report.p0_share[m]);
      }
      std::printf("\n");
      if (options.shares && report.averaged >= warm_up) print_shares(report, run.windows, tones_hz);
    }
  }
  const double rms = run.residual_rms(&peak);
  std::printf("freeze counters");
  for (int i = 0; i < 7; ++i) std::printf(" %u", run.apb(static_cast<uint16_t>(0x0C0 + 4 * i)));
  std::printf("\n");
  if (solver_on) {
    const bdl::SolverReport report = run.model.solver_report();
    std::printf("solver windows %llu, frozen %llu, saturated %llu, fallback 0x%03x\n",
                static_cast<unsigned long long>(report.windows), static_cast<unsigned long long>(report.frozen),
                static_cast<unsigned long long>(report.saturated), report.fell_back);
    std::printf("warm solves %d, every pattern fell back on %d, some pattern on %d\n", warm_solves, all_fell_back,
                any_fell_back);
    std::printf("lowest P0 share %.3e", lowest_share);
    if (tones) std::printf(", highest share of an image-only pattern %.3e", highest_image);
    std::printf("\n");
    std::printf("pattern log2 det/(p2 sigma) and P2 share:");
    for (int m = 1; m <= 8; ++m) std::printf(" %d:%.2f/%.2e", m, log2_ratio(report.sigma_ratio[m]), report.p2_share[m]);
    std::printf("\n");
    std::printf("pattern log2 det/(p0 p2):");
    for (int m = 1; m <= 8; ++m) std::printf(" %d:%.2f", m, log2_ratio(report.det_ratio[m]));
    std::printf("%s\n", report.conditioned ? "" : ", not every pattern conditioned");
  }
  std::printf("residual_rms_fs %.2f\nresidual_peak_fs %.2f\ngain_rms_ppm %.1f\nwindows %d\n", rms, peak,
              run.gain_rms() * 1e6, run.windows);
  std::printf("first_under_10fs window %d cycle %llu\n", reached_window,
              static_cast<unsigned long long>(reached_cycle));

  // 4096 beats between two updates, from two beats after the next one
  if (options.spurs && tones) {
    std::vector<std::array<int16_t, tb::kLanes>> beats;
    while ((run.last.tuser & (1u << 18)) == 0) run.step();
    run.step();
    run.step();
    run.capture = &beats;
    while (beats.size() < 4096) run.step();
    run.capture = nullptr;
    print_spurs(beats, tones_hz);
  }
  std::printf("dtc_code_changes %llu from window %d to %d\n",
              static_cast<unsigned long long>(run.dtc.strobes() - settled_strobes), settled_window, run.windows);

  if (options.drift > 0.0) {
    double direction[tb::kLanes];
    for (double& d : direction) d = random.chance(0.5) ? 1.0 : -1.0;
    double worst = 0.0;
    const uint64_t end = run.cycle + options.drift_cycles;
    last_report = run.windows;
    while (run.cycle < end) {
      for (int k = 0; k < tb::kLanes; ++k) {
        run.adc.lane[k].skew_fs += direction[k] * options.drift / 65536.0;
      }
      if ((run.cycle & 255) == 0) run.adc.prepare();
      run.step();
      if (run.windows >= last_report + 4) {
        last_report = run.windows;
        const double value = run.residual_rms(&peak);
        worst = std::max(worst, value);
        if (run.windows % options.report == 0) {
          std::printf("drift window %4d residual %8.2f fs rms\n", run.windows, value);
        }
      }
    }
    std::printf("drift_rms_fs %.2f\ndrift_final_rms_fs %.2f\n", worst, run.residual_rms(&peak));
  }
  return 0;
}

#endif
