#include "adc.h"

#include <algorithm>
#include <cmath>
#include <complex>

namespace tb {

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr double kKaiserBeta = 10.06;  // about 100 dB of stopband

double bessel_i0(double x) {
  double sum = 1.0;
  double term = 1.0;
  const double quarter = 0.25 * x * x;
  for (int k = 1; k < 200; ++k) {
    term *= quarter / (static_cast<double>(k) * k);
    sum += term;
    if (term < 1e-17 * sum) break;
  }
  return sum;
}

double kaiser(double x, double beta) {
  if (x <= -1.0 || x >= 1.0) return 0.0;
  return bessel_i0(beta * std::sqrt(1.0 - x * x)) / bessel_i0(beta);
}

double sinc(double x) {
  if (std::fabs(x) < 1e-12) return 1.0;
  return std::sin(kPi * x) / (kPi * x);
}

}  // namespace

double dbfs_to_lsb(double dbfs) { return kFullScale * std::pow(10.0, dbfs / 20.0); }

// DELAY KERNEL

void DelayKernel::design(double mu, double cutoff_norm) {
  constexpr int kSteps = 1024;
  static thread_local std::vector<std::complex<double>> weight;
  const bool pole = cutoff_norm > 0.0;
  if (pole) {
    // The window's curvature near its centre, w(tau) = 1 - c tau^2, adds
    // c H''(f) / (4 pi^2) to any response that is not a pure delay. Designing
    // for H - c H'' / (4 pi^2) cancels it to second order.
    const double probe = 1e-3;
    const double curvature =
        (1.0 - kaiser(probe, kKaiserBeta)) / (probe * kInterpHalf * probe * kInterpHalf);
    const double h = 0.5 / kSteps;
    weight.assign(kSteps + 1, 0.0);
    for (int j = 0; j <= kSteps; ++j) {
      const double simpson = (j == 0 || j == kSteps) ? 1.0 : (j % 2 ? 4.0 : 2.0);
      const std::complex<double> denominator(1.0, j * h / cutoff_norm);
      const std::complex<double> response = 1.0 / denominator;
      const std::complex<double> second =
          -2.0 / (cutoff_norm * cutoff_norm) / (denominator * denominator * denominator);
      weight[j] = simpson * h / 3.0 * (response - curvature / (4.0 * kPi * kPi) * second);
    }
  }

  for (int i = -kInterpHalf + 1; i <= kInterpHalf; ++i) {
    const double tau = mu - i;
    double impulse;
    if (!pole) {
      impulse = sinc(tau);
    } else {
      // Rotate instead of calling sin and cos per frequency point
      const double step = 2.0 * kPi * (0.5 / kSteps) * tau;
      const std::complex<double> rotation(std::cos(step), std::sin(step));
      std::complex<double> phasor = 1.0;
      double sum = 0.0;
      for (int j = 0; j <= kSteps; ++j) {
        sum += (weight[j] * phasor).real();
        phasor *= rotation;
      }
      impulse = 2.0 * sum;
    }
    tap_[i + kInterpHalf - 1] = impulse * kaiser(tau / kInterpHalf, kKaiserBeta);
  }
}

namespace {

// Four partial sums, so that the compiler can overlap the adds without
// reordering one floating-point sum
double dot(const double* a, const double* b, int count) {
  double s0 = 0.0, s1 = 0.0, s2 = 0.0, s3 = 0.0;
  int i = 0;
  for (; i + 4 <= count; i += 4) {
    s0 += a[i] * b[i];
    s1 += a[i + 1] * b[i + 1];
    s2 += a[i + 2] * b[i + 2];
    s3 += a[i + 3] * b[i + 3];
  }
  for (; i < count; ++i) s0 += a[i] * b[i];
  return (s0 + s1) + (s2 + s3);
}

}  // namespace

double DelayKernel::apply(const double* base_at_n) const {
  return dot(tap_.data(), base_at_n - (kInterpHalf - 1), kInterpTaps);
}

// BAND-LIMITED NOISE

BandNoise::BandNoise(uint64_t seed, double rms_lsb, double edge_hz) : random_(seed), rms_(rms_lsb) {
  const double pass = (edge_hz - 0.2e9) / kSampleRate;
  const double stop = edge_hz / kSampleRate;
  const double cutoff = 0.5 * (pass + stop);
  const int half = kTaps / 2;
  filter_.resize(kTaps);
  double energy = 0.0;
  for (int j = 0; j < kTaps; ++j) {
    const double x = j - half;
    filter_[j] = 2.0 * cutoff * sinc(2.0 * cutoff * x) * kaiser(x / (half + 1), kKaiserBeta);
    energy += filter_[j] * filter_[j];
  }
  const double scale = rms_lsb / std::sqrt(energy);
  for (auto& tap : filter_) tap *= scale;
  white_.assign(2 * kRing, 0.0);
  base_.assign(2 * kRing, 0.0);
}

void BandNoise::generate_next() {
  while (white_count_ < generated_ + kTaps) {
    const double w = random_.gauss();
    const int64_t slot = white_count_ % kRing;
    white_[slot] = w;
    white_[slot + kRing] = w;
    ++white_count_;
  }
  const double sum = dot(filter_.data(), &white_[generated_ % kRing], kTaps);
  const int64_t slot = generated_ % kRing;
  base_[slot] = sum;
  base_[slot + kRing] = sum;
  ++generated_;
}

const double* BandNoise::window(int64_t n) {
  // Shift so that the earliest tap of sample 0 has a nonnegative index
  const int64_t index = n + 2 * kInterpHalf;
  while (generated_ <= index + kInterpHalf) generate_next();
  const int64_t first = index - (kInterpHalf - 1);
  return &base_[first % kRing] + (kInterpHalf - 1);
}

// DTC MODEL

void DtcModel::reset(Random& random) {
  for (auto& code : code_) code = static_cast<int>(random.range(-64, 63));
  pending_.clear();
  log.clear();
  strobes_ = 0;
}

void DtcModel::strobe(int lane, int code, uint64_t cycle, int l_apply) {
  pending_.push_back({cycle + static_cast<uint64_t>(l_apply), lane, code});
  log.push_back({cycle, lane, code});
  if (log.size() > 100000) log.erase(log.begin(), log.begin() + 50000);
  ++strobes_;
}

bool DtcModel::advance(uint64_t cycle) {
  bool changed = false;
  for (auto it = pending_.begin(); it != pending_.end();) {
    if (it->cycle <= cycle) {
      if (code_[it->lane] != it->code) changed = true;
      code_[it->lane] = it->code;
      it = pending_.erase(it);
    } else {
      ++it;
    }
  }
  return changed;
}

// SUB-ADC BANK

AdcBank::AdcBank(uint64_t seed) : random_(seed) {}

void AdcBank::set_noise(double rms_lsb, uint64_t seed, double edge_hz) {
  noise_ = std::make_unique<BandNoise>(seed, rms_lsb, edge_hz);
  kernel_valid_.fill(false);
}

void AdcBank::prepare() {
  kernel_valid_.fill(false);
  tone_response_.assign(tones.size(), {});
  for (size_t i = 0; i < tones.size(); ++i) {
    for (int k = 0; k < kLanes; ++k) {
      const double cutoff = lane[k].cutoff_hz;
      const double ratio = cutoff > 0.0 ? tones[i].freq_hz / cutoff : 0.0;
      tone_response_[i][k] = {dbfs_to_lsb(tones[i].dbfs) / std::sqrt(1.0 + ratio * ratio),
                              -std::atan(ratio)};
    }
  }
}

double AdcBank::timing_error(int k, int dtc_code) const {
  return lane[k].skew_fs * 1e-15 - dtc_code * kDtcStep * (1.0 + lane[k].dtc_step_error);
}

void AdcBank::sample(uint64_t cycle, const DtcModel& dtc, bdl::InBeat& in) {
  if (tone_response_.size() != tones.size()) prepare();
  in.ovr = 0;
  for (int k = 0; k < kLanes; ++k) {
    const LaneErrors& errors = lane[k];
    const int code = dtc.code(k);
    const double delta = timing_error(k, code) / kSamplePeriod;
    const int64_t index = static_cast<int64_t>(cycle) * kLanes + k;

    double v = dc_lsb;
    for (size_t i = 0; i < tones.size(); ++i) {
      const Tone& tone = tones[i];
      const double norm = tone.freq_hz / kSampleRate;
      double cycles = norm * static_cast<double>(index);
      cycles -= std::floor(cycles);
      const Response& r = tone_response_[i][k];
      const double phase = 2.0 * kPi * (cycles + norm * delta) + tone.phase + r.phase;
      v += r.amplitude * std::sin(phase);
    }

    if (noise_) {
      const double whole = std::floor(delta);
      if (!kernel_valid_[k] || kernel_code_[k] != code) {
        kernel_[k].design(delta - whole, errors.cutoff_hz / kSampleRate);
        kernel_code_[k] = code;
        kernel_shift_[k] = static_cast<int64_t>(whole);
        kernel_valid_[k] = true;
      }
      v += kernel_[k].apply(noise_->window(index + kernel_shift_[k]));
    }

    if (square_lsb != 0.0) {
      const double t = static_cast<double>(index) + delta;
      const double cycles = t / square_period - std::floor(t / square_period);
      v += cycles < 0.5 ? square_lsb : -square_lsb;
    }

    v = v * (1.0 + errors.gain) + errors.offset_lsb;
    if (errors.noise_rms > 0.0) v += errors.noise_rms * random_.gauss();

    const double rounded = std::floor(v + 0.5);
    int q;
    if (rounded > kCodeMax) {
      q = kCodeMax;
      in.ovr |= static_cast<uint16_t>(1u << k);
    } else if (rounded < kCodeMin) {
      q = kCodeMin;
      in.ovr |= static_cast<uint16_t>(1u << k);
    } else {
      q = static_cast<int>(rounded);
    }
    in.code[k] = static_cast<int16_t>(q);
  }
}

}  // namespace tb
