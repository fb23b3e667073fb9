// Residual-skew runs of the transaction model alone on band-limited noise.
// The testbench build compiles every source in this folder, so this main is
// only built when model.mk defines BDL_MODEL_STUDY.
#ifdef BDL_MODEL_STUDY

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "adc.h"
#include "bdl_model.h"

namespace {

constexpr double kSkewUnit = tb::kSamplePeriod / 4194304.0;  // seconds per c LSB
constexpr uint16_t kCalCtrl = 0x080;
constexpr uint16_t kCommitCtrl = 0x058;

struct Options {
  uint64_t seed = 1;
  bool statistics = false;
  uint64_t cycles = 1ull << 21;
  double drift = 0.0;  // fs per 2^16 cycles
  uint64_t drift_cycles = 0;
  double noise_rms = 350.0;
  int report = 32;  // windows between printed lines
  double gain = 0.02;
  double skew = 2000.0;
  double offset = 20.0;
  uint32_t cal_ctrl = 0;  // committed after reset when nonzero
  uint32_t skew_step = 0;
  uint32_t skew_gear = ~0u;
  uint32_t gain_step = 0;
  uint32_t gain_gear = ~0u;
  double tone_hz = 0.0;  // a -1 dBFS tone instead of noise
};

struct Run {
  bdl::Model model{false};
  tb::AdcBank adc;
  tb::DtcModel dtc;
  uint64_t cycle = 0;
  int windows = 0;
  double pattern[9] = {};

  explicit Run(uint64_t seed) : adc(seed) {}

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

  // Residual against the injected skews, mean over the lanes removed
  double residual_rms(double* peak) {
    double residual[tb::kLanes];
    double mean = 0.0;
    for (int k = 0; k < tb::kLanes; ++k) {
      const uint32_t trim = apb(static_cast<uint16_t>(0x20C + 16 * k));
      const int code = static_cast<int16_t>(trim & 0xFFFFu);
      const int digital = static_cast<int16_t>(trim >> 16);
      residual[k] = (adc.timing_error(k, code) - digital * kSkewUnit) * 1e15;
      mean += residual[k] / tb::kLanes;
    }
    double sum = 0.0;
    *peak = 0.0;
    for (double& value : residual) {
      value -= mean;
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
    }
    return std::sqrt(sum / tb::kLanes);
  }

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
}

Options parse(int argc, char** argv) {
  Options options;
  for (int i = 1; i < argc; ++i) {
    const char* arg = argv[i];
    auto value = [&](const char* key) -> const char* {
      const size_t length = std::strlen(key);
      return std::strncmp(arg, key, length) == 0 ? arg + length : nullptr;
    };
    if (const char* v = value("--seed=")) options.seed = std::strtoull(v, nullptr, 0);
    if (const char* v = value("--cycles=")) options.cycles = std::strtoull(v, nullptr, 0);
    if (const char* v = value("--drift=")) options.drift = std::atof(v);
    if (const char* v = value("--drift-cycles=")) options.drift_cycles = std::strtoull(v, nullptr, 0);
    if (const char* v = value("--noise=")) options.noise_rms = std::atof(v);
    if (const char* v = value("--report=")) options.report = std::atoi(v);
    if (const char* v = value("--gain=")) options.gain = std::atof(v);
    if (const char* v = value("--skew=")) options.skew = std::atof(v);
    if (const char* v = value("--offset=")) options.offset = std::atof(v);
    if (const char* v = value("--ctrl=")) options.cal_ctrl = static_cast<uint32_t>(std::strtoul(v, nullptr, 0));
    if (const char* v = value("--skew-step=")) options.skew_step = static_cast<uint32_t>(std::strtoul(v, nullptr, 0));
    if (const char* v = value("--skew-gear=")) options.skew_gear = static_cast<uint32_t>(std::strtoul(v, nullptr, 0));
    if (const char* v = value("--gain-step=")) options.gain_step = static_cast<uint32_t>(std::strtoul(v, nullptr, 0));
    if (const char* v = value("--gain-gear=")) options.gain_gear = static_cast<uint32_t>(std::strtoul(v, nullptr, 0));
    if (const char* v = value("--tone=")) options.tone_hz = std::atof(v);
    if (std::strcmp(arg, "--statistics") == 0) options.statistics = true;
  }
  return options;
}

}  // namespace

int main(int argc, char** argv) {
  const Options options = parse(argc, argv);
  tb::Random random(options.seed * 7919 + 13);
  Run run(options.seed);
  inject(run, random, options);
  if (options.tone_hz > 0.0) {
    run.adc.tones = {{options.tone_hz, -1.0, 0.0}};
    run.adc.prepare();
  } else {
    run.adc.set_noise(options.noise_rms, options.seed * 31 + 5);
  }
  run.dtc.reset(random);
  run.model.reset();

  // Statistics mode needs a commit of CAL_CTRL with OOB_MODE clear
  bool commit = false;
  if (options.statistics || options.cal_ctrl != 0) {
    run.apb(kCalCtrl, true, options.cal_ctrl != 0 ? options.cal_ctrl : 0x0C0F);
    commit = true;
  }
  if (options.skew_step != 0) run.apb(0x094, true, options.skew_step), commit = true;
  if (options.skew_gear != ~0u) run.apb(0x098, true, options.skew_gear), commit = true;
  if (options.gain_step != 0) run.apb(0x08C, true, options.gain_step), commit = true;
  if (options.gain_gear != ~0u) run.apb(0x090, true, options.gain_gear), commit = true;
  if (commit) run.apb(kCommitCtrl, true, 2);

  std::printf("mode %s seed %llu noise %.0f LSB rms\n", options.cal_ctrl & 0x20u ? "out-of-band" : "statistics",
              static_cast<unsigned long long>(options.seed), options.noise_rms);
  double peak = 0.0;
  int last_report = 0;
  while (run.cycle < options.cycles) {
    run.step();
    if (run.windows >= last_report + options.report) {
      last_report = run.windows;
      const double rms = run.residual_rms(&peak);
      std::printf("window %4d cycle %8llu residual %8.2f fs rms %8.2f fs peak gain %.2e rms  m:",
                  run.windows, static_cast<unsigned long long>(run.cycle), rms, peak, run.gain_rms());
      for (int m = 1; m <= 8; ++m) std::printf(" %.0f", run.pattern[m]);
      double offset_spread = 0.0, gain_spread = 0.0;
      run.spreads(&offset_spread, &gain_spread);
      std::printf("  spread %.3f LSB %.2e\n", offset_spread, gain_spread);
    }
  }
  const double rms = run.residual_rms(&peak);
  std::printf("freeze counters");
  for (int i = 0; i < 7; ++i) std::printf(" %u", run.apb(static_cast<uint16_t>(0x0C0 + 4 * i)));
  std::printf("\n");
  std::printf("residual_rms_fs %.2f\nresidual_peak_fs %.2f\ngain_rms_ppm %.1f\nwindows %d\n", rms, peak,
              run.gain_rms() * 1e6, run.windows);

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
