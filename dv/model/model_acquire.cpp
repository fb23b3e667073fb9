// The testbench build compiles every source in this folder, so this driver is
// only built when model.mk defines BDL_MODEL_ACQUIRE.
#ifdef BDL_MODEL_ACQUIRE

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <string>
#include <vector>

#include <sys/stat.h>

#include "adc.h"
#include "bdl_model.h"
#include "bdl_model_lag.h"

namespace {

constexpr double kSkewUnit = tb::kSamplePeriod / 4194304.0;  // seconds per c LSB
constexpr uint32_t kTuUpdate = 1u << 18;
constexpr uint16_t kCommitCtrl = 0x058;
constexpr uint16_t kSolverStatus = 0x078;
constexpr double kOffsetDone = 0.25;  // LSB spread
constexpr double kGainDone = 2e-4;    // relative spread
constexpr double kSkewDone = 10.0;    // fs rms

double coherent(double freq_hz) {
  long bin = std::lround(freq_hz / tb::kSampleRate * 65536);
  if (bin % 2 == 0) bin += 1;
  return static_cast<double>(bin) * tb::kSampleRate / 65536;
}

int32_t sign_extend(uint32_t value, int width) {
  const uint32_t sign = 1u << (width - 1);
  return static_cast<int32_t>(((value & ((1u << width) - 1)) ^ sign) - sign);
}

struct Options {
  bool trim_only = false;
  uint64_t seed = 1;
  int windows = 400;
  double freq_hz = 1.3e9;
  bool at_limits = false;
  bool bowed = false;
  bool trace = false;
  bool spurs = false;  // sweep tones after the run as the skew spur test does
  std::string out_dir = "build/model/spurs";
  std::vector<std::pair<uint16_t, uint32_t>> writes;  // committed before the run
};

// DRIVER
// Runs the model on the sub-ADC and DTC models of the testbench. A strobe
// that the model drives for input cycle c reaches the DTC model from c + 1
// on when L_apply is 0, one beat late, because the model takes the input of
// a cycle before it gives its strobes.
class Driver {
 public:
  explicit Driver(const Options& options)
      : options_(options), adc_(options.seed), model_(options.trim_only), random_(options.seed) {
    dtc_.reset(random_);
  }

  tb::AdcBank& adc() { return adc_; }

  void step() {
    dtc_.advance(cycle_);
    bdl::InBeat in;
    adc_.sample(cycle_, dtc_, in);
    bdl::DtcDrive drive;
    const bdl::OutBeat out = model_.cycle(in, &drive);
    for (int k = 0; k < tb::kLanes; ++k) {
      if ((drive.update >> k) & 1u) dtc_.strobe(k, drive.code[k], cycle_, std::max(l_apply_, 1));
    }
    if ((out.tuser & kTuUpdate) && cycle_ >= 16) ++updates_;
    if (capture_wanted_ != 0 && (out.tuser & kTuUpdate) && captured_.empty()) capturing_ = true;
    if (capturing_) {
      captured_.push_back(out.sample);
      if (captured_.size() == capture_wanted_) capturing_ = false;
    }
    ++cycle_;
  }

  // Output beats from the next update beat on, read while the record runs
  void start_capture(size_t beats, size_t first_part) {
    captured_.clear();
    capture_wanted_ = beats;
    capturing_ = false;
    while (captured_.size() < first_part) step();
  }

  const std::vector<std::array<int16_t, tb::kLanes>>& finish_capture() {
    while (captured_.size() < capture_wanted_) step();
    capture_wanted_ = 0;
    return captured_;
  }

  uint32_t access(bool write, uint16_t addr, uint32_t data = 0) {
    bdl::ApbAccess request;
    request.write = write;
    request.addr = addr;
    request.wdata = data;
    const bdl::ApbResult result = model_.apb(request);
    if (result.slverr) {
      std::fprintf(stderr, "PSLVERR at 0x%03x\n", addr);
      std::exit(2);
    }
    step();
    return result.rdata;
  }

  void commit_now() {
    access(true, kCommitCtrl, 2);
    for (int i = 0; i < 1024 + l_apply_ + 8 + 64; ++i) step();
  }

  void next_update() {
    const uint64_t seen = updates_;
    while (updates_ == seen) step();
    for (int i = 0; i < 24; ++i) step();
  }

  // Sampling instant of each lane after the DTC and c, mean removed, fs
  double skew_rms(std::array<double, tb::kLanes>* out) {
    std::array<double, tb::kLanes> residual{};
    double mean = 0.0;
    for (int k = 0; k < tb::kLanes; ++k) {
      const uint32_t trim = access(false, static_cast<uint16_t>(0x20C + 16 * k));
      const int c = options_.trim_only ? 0 : sign_extend(trim >> 16, 16);
      residual[k] = (adc_.timing_error(k, dtc_.code(k)) - c * kSkewUnit) * 1e15;
      mean += residual[k] / tb::kLanes;
    }
    double sum = 0.0;
    for (double& value : residual) {
      value -= mean;
      sum += value * value;
    }
    if (out != nullptr) *out = residual;
    return std::sqrt(sum / tb::kLanes);
  }

  // Offset spread in LSB and gain spread, relative
  void offset_gain(double* offset_spread, double* gain_spread) {
    std::array<double, tb::kLanes> offset{}, gain{};
    for (int k = 0; k < tb::kLanes; ++k) {
      const int ofs = sign_extend(access(false, static_cast<uint16_t>(0x200 + 16 * k)), 12);
      const int g = sign_extend(access(false, static_cast<uint16_t>(0x204 + 16 * k)), 16);
      const double corrected = 1.0 + g * 0x1.0p-20;
      offset[k] = (adc_.lane[k].offset_lsb - ofs / 16.0) * corrected;
      gain[k] = (1.0 + adc_.lane[k].gain) * corrected;
    }
    *offset_spread = *std::max_element(offset.begin(), offset.end()) -
                     *std::min_element(offset.begin(), offset.end());
    *gain_spread = (*std::max_element(gain.begin(), gain.end()) -
                    *std::min_element(gain.begin(), gain.end())) / gain[0];
  }

  uint64_t cycle() const { return cycle_; }
  int code(int lane) const { return dtc_.code(lane); }

 private:
  const Options& options_;
  tb::AdcBank adc_;
  tb::DtcModel dtc_;
  bdl::Model model_;
  tb::Random random_;
  uint64_t cycle_ = 0;
  uint64_t updates_ = 0;
  int l_apply_ = 0;
  size_t capture_wanted_ = 0;
  bool capturing_ = false;
  std::vector<std::array<int16_t, tb::kLanes>> captured_;
};

// MISMATCH
// As the skew tests of the testbench: offsets to 20 LSB, gains to 2 % with
// lane 0 at +2 % and lane 9 at -2 %, skews to 2 ps with lane 0 at +2 ps and
// lane 6 at -2 ps, DTC steps off by up to 3 %. The bowed profile has skews
// only.
void inject(tb::AdcBank& adc, const Options& options) {
  tb::Random random(options.seed * 7919 + 17);
  auto draw = [&](double limit) {
    if (!options.at_limits) return random.uniform(-limit, limit);
    return random.chance(0.5) ? limit : -limit;
  };
  for (int k = 0; k < tb::kLanes; ++k) {
    tb::LaneErrors& lane = adc.lane[k];
    lane.offset_lsb = draw(20.0);
    lane.gain = draw(0.02);
    lane.skew_fs = options.bowed ? 20.0 * k * (16 - k) : draw(2000.0);
    lane.dtc_step_error = random.uniform(-0.03, 0.03);
    lane.noise_rms = 0.3;
  }
  if (options.bowed) {
    for (tb::LaneErrors& lane : adc.lane) lane.offset_lsb = lane.gain = 0.0;
  } else {
    adc.lane[0].gain = 0.02;
    adc.lane[9].gain = -0.02;
    adc.lane[0].skew_fs = 2000.0;
    adc.lane[6].skew_fs = -2000.0;
  }
  adc.tones = {{coherent(options.freq_hz), -1.0, 0.0}};
  adc.prepare();
}

// SPURS
// One record of 4096 beats after an update per tone, written with the
// mismatch left after calibration for dv/scripts/spurs.py, as the
// testbench's spur tests do
constexpr int kDiffTap[7] = {32210, -15289, 9333, -6174, 4228, -3383, 1648};

std::complex<double> differentiator(double freq_hz) {
  double sum = 0.0;
  for (int i = 1; i <= 7; ++i) sum += 2.0 * kDiffTap[i - 1] * std::sin(2 * M_PI * freq_hz / tb::kSampleRate * i);
  return {0.0, sum / 32768.0};
}

int measure_spurs(Driver& driver, const Options& options, double freq_hz, const std::string& tag,
                  double* worst_dbfs) {
  tb::AdcBank& adc = driver.adc();
  adc.tones = {{coherent(freq_hz), -1.0, 0.3}};
  adc.prepare();
  driver.start_capture(4096, 64);
  std::array<int, tb::kLanes> offset{}, gain{}, digital{}, code{};
  for (int k = 0; k < tb::kLanes; ++k) {
    offset[k] = sign_extend(driver.access(false, static_cast<uint16_t>(0x200 + 16 * k)), 12);
    gain[k] = sign_extend(driver.access(false, static_cast<uint16_t>(0x204 + 16 * k)), 16);
    digital[k] = sign_extend(driver.access(false, static_cast<uint16_t>(0x20C + 16 * k)) >> 16, 16);
    code[k] = driver.code(k);
  }
  const auto& beats = driver.finish_capture();

  const std::string samples = options.out_dir + "/" + tag + ".bin";
  const std::string meta = options.out_dir + "/" + tag + ".json";
  {
    std::ofstream out(samples, std::ios::binary);
    for (const auto& beat : beats) out.write(reinterpret_cast<const char*>(beat.data()), sizeof beat);
  }
  std::ofstream json(meta);
  json.precision(12);
  json << "{\"samples\": \"" << samples << "\", \"sample_rate\": " << tb::kSampleRate
       << ", \"target_dbfs\": -78, \"coherent\": true, \"two_sided\": false, \"offset_lsb\": [";
  for (int k = 0; k < tb::kLanes; ++k) {
    const double corrected = 1.0 + gain[k] * 0x1.0p-20;
    const double value = adc.lane[k].offset_lsb + adc.dc_lsb * (1.0 + adc.lane[k].gain) - offset[k] / 16.0;
    json << (k ? ", " : "") << value * corrected;
  }
  const tb::Tone& tone = adc.tones[0];
  std::array<std::complex<double>, tb::kLanes> pattern{};
  for (int k = 0; k < tb::kLanes; ++k) {
    std::complex<double> response = (1.0 + adc.lane[k].gain) * (1.0 + gain[k] * 0x1.0p-20);
    if (adc.lane[k].cutoff_hz > 0.0) response /= std::complex<double>(1.0, tone.freq_hz / adc.lane[k].cutoff_hz);
    response *= std::polar(1.0, 2 * M_PI * tone.freq_hz * adc.timing_error(k, code[k]));
    if (!options.trim_only) response *= 1.0 - digital[k] * 0x1.0p-22 * differentiator(tone.freq_hz);
    pattern[k] = response;
  }
  json << "], \"tones\": [{\"freq_hz\": " << tone.freq_hz << ", \"dbfs\": " << tone.dbfs << ", \"pattern_re\": [";
  for (int k = 0; k < tb::kLanes; ++k) json << (k ? ", " : "") << pattern[k].real();
  json << "], \"pattern_im\": [";
  for (int k = 0; k < tb::kLanes; ++k) json << (k ? ", " : "") << pattern[k].imag();
  json << "]}]}\n";
  json.close();

  const std::string command = "python3 dv/scripts/spurs.py " + meta + " 2>&1";
  FILE* pipe = popen(command.c_str(), "r");
  if (pipe == nullptr) {
    std::fprintf(stderr, "cannot run the spur script\n");
    std::exit(2);
  }
  std::string text;
  char line[512];
  while (std::fgets(line, sizeof line, pipe)) text += line;
  pclose(pipe);
  const size_t at = text.rfind("SPURS ");
  int bound_miss = 0, target_miss = 0;
  double worst_mhz = 0.0;
  if (at == std::string::npos ||
      std::sscanf(text.c_str() + at, "SPURS worst_dbfs=%lf worst_mhz=%lf floor_dbfs=%*f bound_miss=%d target_miss=%d",
                  worst_dbfs, &worst_mhz, &bound_miss, &target_miss) != 4) {
    std::fprintf(stderr, "spur script failed: %s\n", text.c_str());
    std::exit(2);
  }
  std::printf("tone %.1f MHz: worst spur %.1f dBFS at %.1f MHz, %d above the bound, %d above -78 dBFS\n",
              freq_hz / 1e6, *worst_dbfs, worst_mhz, bound_miss, target_miss);
  return bound_miss + target_miss;
}

Options parse(int argc, char** argv) {
  Options options;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    const size_t equals = arg.find('=');
    const std::string key = arg.substr(0, equals);
    const std::string value = equals == std::string::npos ? "" : arg.substr(equals + 1);
    if (key == "trim_only") {
      options.trim_only = true;
    } else if (key == "seed") {
      options.seed = std::stoull(value);
    } else if (key == "windows") {
      options.windows = std::stoi(value);
    } else if (key == "freq") {
      options.freq_hz = std::stod(value);
    } else if (key == "limits") {
      options.at_limits = true;
    } else if (key == "bowed") {
      options.bowed = true;
    } else if (key == "trace") {
      options.trace = true;
    } else if (key == "spurs") {
      options.spurs = true;
    } else if (key == "out") {
      options.out_dir = value;
    } else if (key == "write") {
      // write=ADDR:VALUE, both in C notation
      const size_t colon = value.find(':');
      options.writes.emplace_back(static_cast<uint16_t>(std::stoul(value.substr(0, colon), nullptr, 0)),
                                  static_cast<uint32_t>(std::stoul(value.substr(colon + 1), nullptr, 0)));
    } else {
      std::fprintf(stderr, "unknown argument %s\n", arg.c_str());
      std::exit(2);
    }
  }
  return options;
}

}  // namespace

int main(int argc, char** argv) {
  const Options options = parse(argc, argv);
  Driver driver(options);
  inject(driver.adc(), options);
  for (int i = 0; i < 4; ++i) driver.step();
  if (!options.writes.empty()) {
    for (const auto& [addr, value] : options.writes) driver.access(true, addr, value);
    driver.commit_now();
  }

  int offset_at = -1, gain_at = -1, skew_at = -1;
  double skew = 0.0, offset_spread = 0.0, gain_spread = 0.0;
  std::array<double, tb::kLanes> residual{};
  for (int w = 1; w <= options.windows; ++w) {
    driver.next_update();
    skew = driver.skew_rms(&residual);
    driver.offset_gain(&offset_spread, &gain_spread);
    if (offset_at < 0 && offset_spread < kOffsetDone) offset_at = w;
    if (gain_at < 0 && gain_spread < kGainDone) gain_at = w;
    if (skew < kSkewDone) {
      if (skew_at < 0) skew_at = w;
    } else {
      skew_at = -1;
    }
    if (options.trace) {
      const uint32_t status = driver.access(false, kSolverStatus);
      std::printf("update %4d cycle %9llu skew %8.2f fs rms, offset spread %.3f LSB, gain spread %.6f, "
                  "fallback 0x%03x held 0x%04x\n",
                  w, static_cast<unsigned long long>(driver.cycle()), skew, offset_spread, gain_spread,
                  status & 0x1FEu, status >> 16);
    }
  }
  double peak = 0.0;
  for (const double value : residual) peak = std::max(peak, std::fabs(value));
  std::printf(
      "%s seed %llu: offset within %.2f LSB after %d windows, gain within %.0e after %d, "
      "skew %.2f fs rms (%.2f peak) after %d windows and %llu cycles, under %.0f fs from "
      "window %d\n",
      options.trim_only ? "trim-only" : "corrector", static_cast<unsigned long long>(options.seed),
      kOffsetDone, offset_at, kGainDone, gain_at, skew, peak, options.windows,
      static_cast<unsigned long long>(driver.cycle()), kSkewDone, skew_at);
  if (!options.spurs) return 0;

  std::string folder;
  for (size_t at = 0; at != std::string::npos;) {
    at = options.out_dir.find('/', at + 1);
    folder = options.out_dir.substr(0, at);
    mkdir(folder.c_str(), 0755);
  }
  const double step = (3.2e9 - 100e6) / 7;
  double worst = -200.0;
  int misses = 0;
  for (int i = 0; i < 8; ++i) {
    const double freq = i == 7 ? 3.2e9 - 2 * tb::kSampleRate / 65536 : 100e6 + step * i;
    double level = 0.0;
    misses += measure_spurs(driver, options, freq, "tone" + std::to_string(i), &level);
    worst = std::max(worst, level);
  }
  std::printf("worst spur %.1f dBFS, %d misses of the bound or of -78 dBFS\n", worst, misses);
  return 0;
}

#endif
