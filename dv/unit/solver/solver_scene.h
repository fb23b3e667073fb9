#pragma once

#include <array>
#include <cmath>
#include <random>

#include "solver_ref.h"

namespace solver {

// SYNTHETIC STATISTICS
// Lane parts u_k and v_k are built from their transforms across lanes, so
// each pattern's spectrum is set directly: Z_m with its own scale, and
// W_m = coupling Z_m + independent noise. The sum of the lane parts (Z_0)
// is the converter noise alone, as it is for a band-limited input. Lane
// gain and skew errors a_k and t_k then add a_k u_k + t_k v_k to u.

struct Scene {
  std::array<double, kPatterns + 1> z_scale{};
  std::array<Complex, kPatterns + 1> coupling{};
  std::array<double, kPatterns + 1> independent{};
  double noise = 10.0;  // rms of u at zero error
  std::array<double, kLanes> gain_error{};  // a_k, relative
  std::array<double, kLanes> skew_error{};  // t_k, relative to the scale of v

  static Scene broadband() {
    Scene scene;
    for (int m = 1; m <= kPatterns; ++m) {
      scene.z_scale[m] = 3000.0;
      scene.coupling[m] = std::polar(0.6, 0.3 * m);
      scene.independent[m] = 2000.0;
    }
    return scene;
  }
};

class Generator {
 public:
  explicit Generator(uint64_t seed) : random_(seed) {
    for (int i = 0; i < 16; ++i) turn_[i] = std::polar(1.0, 2.0 * kPi * i / kLanes);
  }

  double gauss() { return normal_(random_); }
  double uniform(double low, double high) { return std::uniform_real_distribution<double>(low, high)(random_); }
  uint64_t bits() { return random_(); }

  // One window of N instants as the statistics would sum them
  Bank window(const Scene& scene, int count) {
    Bank bank;
    bank.count = count;
    for (int i = 0; i < count; ++i) {
      std::array<Complex, 16> z{}, w{};
      z[0] = scene.noise * gauss();
      w[0] = 500.0 * gauss();
      for (int m = 1; m <= kPatterns; ++m) {
        const double root = m == kPatterns ? 1.0 : std::sqrt(0.5);
        const Complex draw = m == kPatterns ? Complex(gauss(), 0.0) : Complex(gauss(), gauss()) * root;
        const Complex other = m == kPatterns ? Complex(gauss(), 0.0) : Complex(gauss(), gauss()) * root;
        Complex coupling = scene.coupling[m];
        if (m == kPatterns) coupling = coupling.real();
        z[m] = scene.z_scale[m] * draw;
        w[m] = coupling * z[m] + scene.independent[m] * other;
        if (m != kPatterns) {
          z[16 - m] = std::conj(z[m]);
          w[16 - m] = std::conj(w[m]);
        }
      }

      std::array<i64, kLanes> u{}, v{};
      double total = 0.0;
      for (int k = 0; k < kLanes; ++k) {
        double u_sum = z[0].real() + (k % 2 ? -z[8].real() : z[8].real());
        double v_sum = w[0].real() + (k % 2 ? -w[8].real() : w[8].real());
        for (int m = 1; m < kPatterns; ++m) {
          const Complex turn = turn_[(m * k) & 15];
          u_sum += 2.0 * (z[m].real() * turn.real() - z[m].imag() * turn.imag());
          v_sum += 2.0 * (w[m].real() * turn.real() - w[m].imag() * turn.imag());
        }
        u[k] = std::llround(u_sum / kLanes);
        v[k] = std::llround(v_sum / kLanes);
        total += static_cast<double>(u[k]) * (1.0 + scene.gain_error[k]) +
                 static_cast<double>(v[k]) * scene.skew_error[k];
      }
      const i64 residual = std::llround(total);

      // Instants at lanes p and p + 8, p turning one lane a beat
      const int phase = (((i / 2) & 15) + 8 * (i % 2)) & 15;
      const i64 sign = (phase & 1) ? -1 : 1;
      bank.alt_u += sign * residual;
      for (int k = 0; k < kLanes; ++k) {
        bank.b[k] += residual * u[k];
        bank.c[k] += residual * v[k];
        bank.alt_b[k] += sign * u[k];
        bank.alt_c[k] += sign * v[k];
      }

      if (((i >> 4) % 16) != (i % 16)) continue;
      for (int m = 1; m <= kPatterns; ++m) {
        i64 z_re = 0, z_im = 0, w_re = 0, w_im = 0;
        for (int k = 0; k < kLanes; ++k) {
          z_re += u[k] * kCos[(m * k) & 15];
          z_im -= u[k] * kSin[(m * k) & 15];
          w_re += v[k] * kCos[(m * k) & 15];
          w_im -= v[k] * kSin[(m * k) & 15];
        }
        auto round14 = [](i64 value) { return (value + (i64{1} << 13)) >> 14; };
        z_re = round14(z_re);
        z_im = round14(z_im);
        w_re = round14(w_re);
        w_im = round14(w_im);
        bank.p0[m] += z_re * z_re + z_im * z_im;
        bank.p1_re[m] += z_re * w_re + z_im * w_im;
        bank.p1_im[m] += z_im * w_re - z_re * w_im;
        bank.p2[m] += w_re * w_re + w_im * w_im;
      }
    }
    return bank;
  }

 private:
  std::mt19937_64 random_;
  std::normal_distribution<double> normal_;
  std::array<Complex, 16> turn_{};
};

// Pattern m across lanes, cos or sin of 2 pi m k / 16
inline std::array<double, kLanes> pattern(int m, bool sine, double amplitude) {
  std::array<double, kLanes> profile{};
  for (int k = 0; k < kLanes; ++k) {
    const double angle = 2.0 * kPi * m * k / kLanes;
    profile[k] = amplitude * (sine ? std::sin(angle) : std::cos(angle));
  }
  return profile;
}

}  // namespace solver
