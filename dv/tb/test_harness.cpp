#include <cmath>
#include <complex>

#include "ops.h"
#include "tests.h"

namespace tb {

namespace {

constexpr double kPi = 3.14159265358979323846;

void fft(std::vector<std::complex<double>>& data) {
  const size_t n = data.size();
  for (size_t i = 1, j = 0; i < n; ++i) {
    size_t bit = n >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) std::swap(data[i], data[j]);
  }
  for (size_t length = 2; length <= n; length <<= 1) {
    const std::complex<double> root = std::polar(1.0, -2.0 * kPi / static_cast<double>(length));
    for (size_t i = 0; i < n; i += length) {
      std::complex<double> w = 1.0;
      for (size_t j = 0; j < length / 2; ++j) {
        const auto u = data[i + j];
        const auto v = data[i + j + length / 2] * w;
        data[i + j] = u + v;
        data[i + j + length / 2] = u - v;
        w *= root;
      }
    }
  }
}

double db(double ratio) { return 10.0 * std::log10(ratio); }

}  // namespace

// Accuracy of the stimulus itself: the interpolator against exact tones, the
// single-pole kernel against its analytic response, and the noise stopband.
TB_TEST(harness_selfcheck) {
  Random& random = bench.random();

  // Fractional delay on a sum of in-band tones
  std::vector<double> freq, phase;
  for (int i = 0; i < 6; ++i) {
    freq.push_back(random.uniform(0.01, 3.2e9 / kSampleRate));
    phase.push_back(random.uniform(0.0, 2.0 * kPi));
  }
  std::vector<double> base(4096);
  for (size_t n = 0; n < base.size(); ++n) {
    double v = 0.0;
    for (size_t i = 0; i < freq.size(); ++i) v += std::sin(2 * kPi * freq[i] * n + phase[i]);
    base[n] = v;
  }
  for (const double cutoff_hz : {0.0, 9.0e9}) {
    double error = 0.0, power = 0.0;
    for (int trial = 0; trial < 400; ++trial) {
      const double mu = random.uniform();
      DelayKernel kernel;
      kernel.design(mu, cutoff_hz / kSampleRate);
      const int64_t n = random.range(100, 3900);
      const double got = kernel.apply(&base[n]);
      double want = 0.0;
      for (size_t i = 0; i < freq.size(); ++i) {
        double gain = 1.0, shift = 0.0;
        if (cutoff_hz > 0.0) {
          const double ratio = freq[i] * kSampleRate / cutoff_hz;
          gain = 1.0 / std::sqrt(1.0 + ratio * ratio);
          shift = -std::atan(ratio);
        }
        want += gain * std::sin(2 * kPi * freq[i] * (n + mu) + phase[i] + shift);
      }
      error += (got - want) * (got - want);
      power += want * want;
    }
    const double level = db(error / power);
    bench.figure(cutoff_hz > 0.0 ? "interp_pole_dbc" : "interp_dbc", level, 1);
    bench.check(level < -95.0, "interpolation error " + std::to_string(level) + " dBc");
  }

  // Noise: power above 3.2 GHz against the in-band power
  BandNoise noise(random.next(), 100.0);
  constexpr size_t kPoints = 1 << 16;
  std::vector<std::complex<double>> spectrum(kPoints);
  for (size_t n = 0; n < kPoints; ++n) {
    const double x = static_cast<double>(n) / kPoints;
    const double window = 0.35875 - 0.48829 * std::cos(2 * kPi * x) +
                          0.14128 * std::cos(4 * kPi * x) - 0.01168 * std::cos(6 * kPi * x);
    spectrum[n] = *noise.window(static_cast<int64_t>(n)) * window;
  }
  fft(spectrum);
  double inband = 0.0, outband = 0.0;
  for (size_t k = 1; k < kPoints / 2; ++k) {
    const double f = static_cast<double>(k) / kPoints * kSampleRate;
    const double p = std::norm(spectrum[k]);
    if (f < 3.0e9) inband += p;
    if (f > 3.25e9) outband += p;
  }
  const double leak = db(outband / inband);
  bench.figure("noise_stopband_dbc", leak, 1);
  bench.check(leak < -90.0, "noise above 3.2 GHz at " + std::to_string(leak) + " dBc");

  // Sub-ADC rms against the request
  double sum = 0.0;
  for (int64_t n = 0; n < 200000; ++n) {
    const double v = *noise.window(n + 70000);
    sum += v * v;
  }
  const double rms = std::sqrt(sum / 200000);
  bench.figure("noise_rms_lsb", rms, 2);
  bench.check(std::fabs(rms / 100.0 - 1.0) < 0.02, "noise rms " + std::to_string(rms));
}

}  // namespace tb
