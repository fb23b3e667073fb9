#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <memory>
#include <vector>

#include "bdl_model.h"
#include "random.h"

namespace tb {

constexpr int kLanes = bdl::kLanes;
constexpr double kSampleRate = 7.2e9;
constexpr double kSamplePeriod = 1.0 / kSampleRate;
constexpr double kFullScale = 2048.0;  // sine peak at 0 dBFS, LSB
constexpr double kDtcStep = 50e-15;
constexpr int kCodeMax = 2047;
constexpr int kCodeMin = -2048;

double dbfs_to_lsb(double dbfs);

// Windowed-sinc kernels work in units of the aggregate sample period
constexpr int kInterpHalf = 32;
constexpr int kInterpTaps = 2 * kInterpHalf;

// FRACTIONAL DELAY KERNEL
// Interpolates a sequence band-limited below 0.4444 of the sample rate at
// n + mu, optionally through a single-pole low-pass with cutoff fc.
class DelayKernel {
 public:
  void design(double mu, double cutoff_norm);
  double apply(const double* base_at_n) const;  // base_at_n[i], i = -31..32

 private:
  std::array<double, kInterpTaps> tap_{};
};

// BAND-LIMITED NOISE
// White Gaussian noise at the aggregate rate through a linear-phase low-pass
// that passes to 200 MHz below its edge and is at least 100 dB down from it.
class BandNoise {
 public:
  BandNoise(uint64_t seed, double rms_lsb, double edge_hz = 3.2e9);

  // Base samples are generated on demand, so n must never fall more than
  // the ring depth behind the newest request.
  const double* window(int64_t n);
  double rms() const { return rms_; }

 private:
  void generate_next();

  static constexpr int kRing = 8192;
  static constexpr int kTaps = 255;
  Random random_;
  double rms_;
  std::vector<double> filter_;
  std::vector<double> white_;  // doubled ring, contiguous windows
  std::vector<double> base_;
  int64_t generated_ = 0;      // base samples produced so far
  int64_t white_count_ = 0;
};

struct Tone {
  double freq_hz = 0.0;
  double dbfs = -1.0;
  double phase = 0.0;
};

// Per-lane imperfections of one sub-ADC
struct LaneErrors {
  double offset_lsb = 0.0;
  double gain = 0.0;        // relative, 0.01 = +1 %
  double skew_fs = 0.0;     // positive samples late
  double cutoff_hz = 0.0;   // single pole, 0 = no band limit
  double noise_rms = 0.0;   // thermal, LSB rms
  double dtc_step_error = 0.0;
};

// DTC MODEL
// A strobe sampled on the edge of input cycle c loads that lane's code for
// the samples of input cycle c + L_apply onward.
class DtcModel {
 public:
  void reset(Random& random);
  void strobe(int lane, int code, uint64_t cycle, int l_apply);
  bool advance(uint64_t cycle);  // apply due codes, true if one changed
  int code(int lane) const { return code_[lane]; }
  uint64_t strobes() const { return strobes_; }

  struct Strobe {
    uint64_t cycle;  // input cycle of the strobe edge
    int lane;
    int code;
  };
  std::vector<Strobe> log;  // cleared by the tests that read it

 private:
  struct Pending {
    uint64_t cycle;
    int lane;
    int code;
  };
  std::array<int, kLanes> code_{};
  std::deque<Pending> pending_;
  uint64_t strobes_ = 0;
};

// SUB-ADC BANK
class AdcBank {
 public:
  explicit AdcBank(uint64_t seed);

  std::array<LaneErrors, kLanes> lane;
  std::vector<Tone> tones;
  double dc_lsb = 0.0;
  double square_lsb = 0.0;      // square wave amplitude, 0 = off
  double square_period = 64.0;  // in aggregate samples

  void set_noise(double rms_lsb, uint64_t seed, double edge_hz = 3.2e9);
  void clear_noise() { noise_.reset(); }

  // Recompute kernels and tone responses after changing lane or tones
  void prepare();

  void sample(uint64_t cycle, const DtcModel& dtc, bdl::InBeat& in);

  // Sampling instant error of a lane against its nominal instant, seconds
  double timing_error(int k, int dtc_code) const;

  Random& random() { return random_; }

 private:
  Random random_;
  std::unique_ptr<BandNoise> noise_;
  std::array<DelayKernel, kLanes> kernel_{};
  std::array<int, kLanes> kernel_code_{};
  std::array<int64_t, kLanes> kernel_shift_{};
  std::array<bool, kLanes> kernel_valid_{};
  struct Response {
    double amplitude;
    double phase;
  };
  std::vector<std::array<Response, kLanes>> tone_response_;
};

}  // namespace tb
