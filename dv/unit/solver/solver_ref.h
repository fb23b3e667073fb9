#pragma once

#include <algorithm>
#include <array>
#include <cmath>
#include <complex>
#include <cstdint>
#include <vector>

namespace solver {

using i64 = int64_t;
using i128 = __int128;
using Complex = std::complex<double>;

constexpr int kLanes = 16;
constexpr int kPatterns = 8;
constexpr int kWantedWidth = 36;
constexpr int kGainWidth = 28;
constexpr int kTotalWidth = 32;
constexpr int kStatWidth = 24;
constexpr int kMomentWidth = 24;
constexpr int kGradientWidth = 70;
constexpr int kHeldWidth = 16;
constexpr double kPi = 3.14159265358979323846;
constexpr int kAccWidth = 56;
constexpr int kBandShift = 7;
constexpr int kCapShift = 3;
constexpr i64 kSigmaLimit = (i64{1} << 31) - 1;

// R[m], taken off DET_SHIFT for the resolution threshold of pattern m
constexpr std::array<int, kPatterns + 1> kResolutionMargin = {0, 0, 2, 2, 3, 4, 5, 7, 9};

// Twiddles at 2^14, as the RTL package holds them
constexpr std::array<i64, 16> kCos = {16384, 15137, 11585, 6270,   0,      -6270,  -11585, -15137,
                                      -16384, -15137, -11585, -6270, 0,     6270,   11585,  15137};
constexpr std::array<i64, 16> kSin = {0,      6270,  11585,  15137,  16384,  15137,  11585,  6270,
                                      0,      -6270, -11585, -15137, -16384, -15137, -11585, -6270};

enum Mode { kStatistics = 0, kHybrid = 1, kOutOfBand = 2, kHybridAlias = 3 };

inline int sign_of(double value) { return (value > 0) - (value < 0); }

inline i64 saturate(i128 value, int width, bool* clamped) {
  const i128 high = (i128{1} << (width - 1)) - 1;
  const i128 low = -high - 1;
  if (value > high) {
    *clamped = true;
    return static_cast<i64>(high);
  }
  if (value < low) {
    *clamped = true;
    return static_cast<i64>(low);
  }
  return static_cast<i64>(value);
}

inline int bit_length(i128 value) {
  if (value < 0) value = -value;
  int length = 0;
  while (value != 0) {
    ++length;
    value >>= 1;
  }
  return length;
}

// Shift that brings the largest magnitude within width signed bits
inline int normalizing_shift(const i128* values, int count, int width) {
  int length = 0;
  for (int i = 0; i < count; ++i) length = std::max(length, bit_length(values[i]));
  return std::max(0, length - (width - 1));
}

// DOUBLE-PRECISION TRANSFORM

inline Complex dft(const std::array<double, kLanes>& x, int m) {
  Complex sum = 0.0;
  for (int k = 0; k < kLanes; ++k) sum += x[k] * std::polar(1.0, -2.0 * kPi * m * k / kLanes);
  return sum;
}

// Worst error of the fixed-point transform of x against dft(x), when x is
// first shifted right by shift (floor) and the transform rounds its
// 2^14 twiddle sum by 14 bits. Holds for the real and the imaginary part.
inline double dft_error(const std::array<double, kLanes>& x, int shift) {
  const double unit = std::ldexp(1.0, shift);
  double sum = 0.0;
  for (double value : x) sum += std::fabs(value) / unit;
  if (sum == 0.0) return 0.0;
  return unit * (0.5 + (shift > 0 ? kLanes : 0) + sum * std::ldexp(1.0, -15));
}

// WINDOW INPUTS

struct Bank {
  std::array<i64, kLanes> b{}, c{}, alt_b{}, alt_c{};
  i64 alt_u = 0;
  i64 count = 0;
  std::array<i64, kPatterns + 1> p0{}, p1_re{}, p1_im{}, p2{};
};

struct Settings {
  int mode = kHybrid;
  bool gain_enable = true;
  bool skew_enable = true;
  bool trim_enable = true;
  bool trim_only = false;
  int gain_leak = 0;
  int skew_leak = 0;
  int det_shift = 15;
  int p2_shift = 10;
  int moment_leak = 6;
  int gear_slack = 6;
  int warm_up = 8;
};

struct Window {
  Bank bank;
  bool valid = true;
  int sat = 0;  // {moment, B or C}
  bool discard = false;
  bool gain_frozen = false;
  bool skew_frozen = false;
  bool overrange = false;
  bool gain_final = true;
  std::array<i64, kLanes> variance{};
  std::array<i64, kLanes> msd{};
  int gain_exp = 21;
  int skew_exp = 22;
};

// One degree of freedom: a sign the RTL must take, or one that the double
// precision cannot decide
struct Sign {
  int value = 0;
  bool decided = true;
};

using Signs = std::array<std::array<Sign, 2>, kPatterns + 1>;  // [m][re, im]

// FALLBACK TESTS
// The tests are integer arithmetic in the specification and the average is
// exact, so they are computed exactly. Each averaged P0 and P2 enters the
// 59-bit sums as its 56-bit word read unsigned.

struct Tests {
  uint64_t band_total = 0, band_capped = 0;    // S0, C0
  uint64_t power_total = 0, power_capped = 0;  // S2, C2
  std::array<int, kPatterns + 1> shift{};      // s_m
  std::array<i64, kPatterns + 1> sigma{}, det{}, threshold{};
  uint32_t band_short = 0;  // bits 1 to 8, patterns whose band fails the common test
  uint32_t unresolved = 0;  // bits 1 to 8, patterns that fail their own resolution test
  uint32_t blind = 0;       // bits 1 to 8, patterns that fail the P2 share test
};

inline uint64_t unsigned_word(i64 value) { return static_cast<uint64_t>(value) & ((uint64_t{1} << kAccWidth) - 1); }

// Sum of the eight words, and the same sum with each term capped at an
// eighth of it
inline uint64_t capped_sum(const std::array<i64, kPatterns + 1>& values, uint64_t* total) {
  *total = 0;
  for (int m = 1; m <= kPatterns; ++m) *total += unsigned_word(values[m]);
  const uint64_t cap = *total >> kCapShift;
  uint64_t capped = 0;
  for (int m = 1; m <= kPatterns; ++m) capped += std::min(unsigned_word(values[m]), cap);
  return capped;
}

inline Tests fallback_tests(const std::array<i64, kPatterns + 1>& p0, const std::array<i64, kPatterns + 1>& p1_re,
                            const std::array<i64, kPatterns + 1>& p1_im, const std::array<i64, kPatterns + 1>& p2,
                            int det_shift, int p2_shift) {
  Tests tests;
  tests.band_capped = capped_sum(p0, &tests.band_total);
  tests.power_capped = capped_sum(p2, &tests.power_total);
  for (int m = 1; m <= kPatterns; ++m) {
    const uint32_t bit = 1u << m;
    if (unsigned_word(p0[m]) < tests.band_total >> kBandShift) tests.band_short |= bit;
    if (unsigned_word(p2[m]) < tests.power_capped >> p2_shift) tests.blind |= bit;

    const i128 values[4] = {p0[m], p1_re[m], p1_im[m], p2[m]};
    const int shift = normalizing_shift(values, 4, kMomentWidth);
    const i128 a = values[0] >> shift, re = values[1] >> shift, im = values[2] >> shift, d = values[3] >> shift;
    const i64 sigma = static_cast<i64>(std::min<uint64_t>(tests.band_capped >> shift, kSigmaLimit));
    const i128 det = a * d - re * re - im * im;
    const i128 threshold = (d * sigma) >> std::max(0, det_shift - kResolutionMargin[m]);
    tests.shift[m] = shift;
    tests.sigma[m] = sigma;
    tests.det[m] = static_cast<i64>(det);
    tests.threshold[m] = static_cast<i64>(threshold);
    if (!(d > 0 && det >= threshold)) tests.unresolved |= bit;
  }
  return tests;
}

struct Expectation {
  bool active = false;  // the solver acts in this mode
  bool gain_update = false;
  bool skew_update = false;
  uint32_t fallback = 0;  // bits 1 to 8
  Signs gain{}, skew{};
  int compared_gain = 0;  // signs of solved patterns that the double precision decides
  int compared_skew = 0;
  int undecided = 0;
  bool frozen_by_gradient = false;
  bool warm = false;
  Tests tests;
};

// LOOP STATE
// The moment average is integer arithmetic in the specification, so it is
// kept exactly. Everything that decides a sign is computed in double.

struct State {
  std::array<i64, kPatterns + 1> p0{}, p1_re{}, p1_im{}, p2{};
  bool loaded = false;
  int averaged = 0;
  std::array<i64, kLanes> wanted_gain{}, wanted_skew{};
  std::array<i64, kLanes> written_gain{}, written_skew{};
  bool wanted_valid = false;

  // The wanted values reload from the applied ones on the next solve
  void clear() {
    loaded = false;
    averaged = 0;
    wanted_valid = false;
  }
};

inline bool hybrid(int mode) { return mode == kHybrid || mode == kHybridAlias; }

// Signs of the real and imaginary part of a transform, decided only where
// the value is clear of the fixed-point error
inline void transform_signs(const std::array<double, kLanes>& x, int shift, int m, Sign* re,
                            Sign* im) {
  const Complex value = dft(x, m);
  const double error = 1.5 * dft_error(x, shift);
  auto decide = [error](double part) { return Sign{sign_of(part), error == 0.0 || std::fabs(part) > error}; };
  *re = decide(value.real());
  *im = m == kPatterns ? Sign{0, true} : decide(value.imag());
}

// Runs the solve of one window and fills the expectation. The gradient,
// the transforms and the 2x2 solve are in double precision.
inline Expectation solve(State& state, const Settings& settings, const Window& window) {
  Expectation result;
  result.active = settings.mode != kStatistics;
  if (!result.active || window.discard) return result;

  const Bank& bank = window.bank;
  bool gain_frozen = window.gain_frozen;
  bool skew_frozen = window.skew_frozen;
  const bool usable = window.valid && bank.count > 0;
  if (!usable || window.sat != 0) gain_frozen = skew_frozen = true;

  // Moment average
  if (usable && window.sat == 0 && !window.overrange) {
    const int shift = std::min(settings.moment_leak, bit_length(state.averaged));
    auto blend = [&](i64& average, i64 value) {
      average = state.loaded ? average + ((value - average) >> shift) : value;
    };
    for (int m = 1; m <= kPatterns; ++m) {
      blend(state.p0[m], bank.p0[m]);
      blend(state.p1_re[m], bank.p1_re[m]);
      blend(state.p1_im[m], bank.p1_im[m]);
      blend(state.p2[m], bank.p2[m]);
    }
    state.loaded = true;
    state.averaged = std::min(state.averaged + 1, 255);
  }

  // Fallback tests
  result.tests = fallback_tests(state.p0, state.p1_re, state.p1_im, state.p2, settings.det_shift,
                                settings.p2_shift);
  result.warm = state.loaded && state.averaged >= settings.warm_up;
  std::array<bool, kPatterns + 1> solved{};
  for (int m = 1; m <= kPatterns; ++m) {
    const uint32_t bit = 1u << m;
    const uint32_t own = (result.tests.unresolved | result.tests.blind) & bit;
    solved[m] = result.warm && result.tests.band_short == 0 && own == 0;
    if (!solved[m]) result.fallback |= bit;
  }

  // Gradient without the Nyquist component, N B - (sum (-1)^j u)(sum (-1)^j u_k)
  std::array<double, kLanes> b{}, c{};
  std::array<i128, 2 * kLanes> exact{};
  for (int k = 0; k < kLanes; ++k) {
    exact[k] = i128{bank.count} * bank.b[k] - i128{bank.alt_u} * bank.alt_b[k];
    exact[kLanes + k] = i128{bank.count} * bank.c[k] - i128{bank.alt_u} * bank.alt_c[k];
    b[k] = static_cast<double>(exact[k]);
    c[k] = static_cast<double>(exact[kLanes + k]);
    const i128 limit = i128{1} << (kGradientWidth - 1);
    for (const i128 value : {exact[k], exact[kLanes + k]}) {
      if (value >= limit || value < -limit) result.frozen_by_gradient = true;
    }
  }
  if (result.frozen_by_gradient) gain_frozen = skew_frozen = true;
  const int pre = bank.count > 0 ? bit_length(bank.count) + 1 : 0;
  std::array<i128, 2 * kLanes> shifted{};
  for (int i = 0; i < 2 * kLanes; ++i) shifted[i] = exact[i] >> pre;
  const int gradient_shift = pre + normalizing_shift(shifted.data(), 2 * kLanes, kStatWidth);

  // In-band errors
  std::array<double, kLanes> variance{}, msd{};
  std::array<i128, kLanes> variance_wide{}, msd_wide{};
  for (int k = 0; k < kLanes; ++k) {
    variance[k] = static_cast<double>(window.variance[k]);
    msd[k] = static_cast<double>(window.msd[k]);
    variance_wide[k] = window.variance[k];
    msd_wide[k] = window.msd[k];
  }
  const int variance_shift = normalizing_shift(variance_wide.data(), kLanes, kStatWidth);
  const int msd_shift = normalizing_shift(msd_wide.data(), kLanes, kStatWidth);

  bool gain_moved = false, skew_moved = false;
  for (int m = 1; m <= kPatterns; ++m) {
    Sign* gain = result.gain[m].data();
    Sign* skew = result.skew[m].data();
    if (solved[m]) {
      const Complex bm = dft(b, m), cm = dft(c, m);
      const double db = 1.5 * dft_error(b, gradient_shift);
      const double dc = 1.5 * dft_error(c, gradient_shift);
      const double p0 = static_cast<double>(state.p0[m]);
      const double p2 = static_cast<double>(state.p2[m]);
      const Complex p1(static_cast<double>(state.p1_re[m]), static_cast<double>(state.p1_im[m]));
      const double dp = std::ldexp(1.0, result.tests.shift[m]);
      const Complex eg = p2 * bm - p1 * cm;
      const Complex et = p0 * cm - std::conj(p1) * bm;
      const double eg_error = (p2 + dp) * db + dp * (std::abs(bm) + db) +
                              (std::abs(p1) + 2.0 * dp) * dc + 2.0 * dp * (std::abs(cm) + dc);
      const double et_error = (p0 + dp) * dc + dp * (std::abs(cm) + dc) +
                              (std::abs(p1) + 2.0 * dp) * db + 2.0 * dp * (std::abs(bm) + db);
      auto decide = [&](double value, double error, int* compared) {
        const Sign sign{sign_of(value), std::fabs(value) > 1.5 * error};
        sign.decided ? ++*compared : ++result.undecided;
        return sign;
      };
      gain[0] = decide(eg.real(), eg_error, &result.compared_gain);
      skew[0] = decide(et.real(), et_error, &result.compared_skew);
      if (m == kPatterns) {
        gain[1] = skew[1] = {0, true};
      } else {
        gain[1] = decide(eg.imag(), eg_error, &result.compared_gain);
        skew[1] = decide(et.imag(), et_error, &result.compared_skew);
      }
      gain_moved = skew_moved = true;
      continue;
    }
    if (!hybrid(settings.mode)) continue;
    transform_signs(variance, variance_shift, m, &gain[0], &gain[1]);
    gain_moved = true;
    if (window.gain_final) {
      transform_signs(msd, msd_shift, m, &skew[0], &skew[1]);
      skew_moved = true;
    } else {
      skew[0] = skew[1] = {0, true};
    }
  }

  const bool skew_enable = settings.skew_enable && (!settings.trim_only || settings.trim_enable);
  result.gain_update = !gain_frozen && gain_moved;
  result.skew_update = skew_enable && !skew_frozen && skew_moved;
  return result;
}

// INVERSE TRANSFORM
// Integer arithmetic on the signs, exact: (sum of sign x twiddle) 2^e >>> 14,
// less the increment of lane 0

using SignValues = std::array<std::array<int, 2>, kPatterns + 1>;

inline std::array<i64, kLanes> inverse_steps(const SignValues& signs, int exponent) {
  std::array<i64, kLanes> step{};
  for (int k = 0; k < kLanes; ++k) {
    i128 sum = 0;
    for (int m = 1; m <= kPatterns; ++m) {
      sum += signs[m][0] * kCos[(m * k) & 15] - signs[m][1] * kSin[(m * k) & 15];
    }
    step[k] = static_cast<i64>((sum * (i128{1} << exponent)) >> 14);
  }
  const i64 reference = step[0];
  for (i64& value : step) value -= reference;
  return step;
}

// Wanted and applied values after one update
struct Update {
  std::array<i64, kLanes> wanted{};
  std::array<i64, kLanes> applied{};
  bool limit = false;
};

// Gain: g -= step. Skew: T += step. Lane 0 takes neither step nor leak.
inline Update integrate(const std::array<i64, kLanes>& wanted, const SignValues& signs, int exponent,
                        int leak_shift, int direction, int applied_width) {
  const std::array<i64, kLanes> step = inverse_steps(signs, exponent);
  Update result;
  result.wanted = wanted;
  for (int k = 1; k < kLanes; ++k) {
    const i64 leak = leak_shift == 0 ? 0 : wanted[k] >> leak_shift;
    result.wanted[k] = saturate(i128{wanted[k]} - leak + direction * i128{step[k]}, kWantedWidth,
                                &result.limit);
  }
  const auto [low, high] = std::minmax_element(result.wanted.begin(), result.wanted.end());
  const i64 midrange = (*low + *high) >> 1;
  for (int k = 0; k < kLanes; ++k) {
    result.wanted[k] = saturate(i128{result.wanted[k]} - midrange, kWantedWidth, &result.limit);
    result.applied[k] = saturate(result.wanted[k], applied_width, &result.limit);
  }
  return result;
}

// Every combination of the undecided signs, with the decided ones fixed
inline std::vector<SignValues> sign_choices(const Signs& signs, int limit) {
  std::vector<std::pair<int, int>> open;
  SignValues base{};
  for (int m = 1; m <= kPatterns; ++m) {
    for (int part = 0; part < 2; ++part) {
      base[m][part] = signs[m][part].value;
      if (!signs[m][part].decided) open.emplace_back(m, part);
    }
  }
  std::vector<SignValues> choices;
  if (static_cast<int>(open.size()) > limit) return choices;
  int total = 1;
  for (size_t i = 0; i < open.size(); ++i) total *= 3;
  for (int index = 0; index < total; ++index) {
    SignValues choice = base;
    int rest = index;
    for (const auto& [m, part] : open) {
      choice[m][part] = rest % 3 - 1;
      rest /= 3;
    }
    choices.push_back(choice);
  }
  return choices;
}

}  // namespace solver
