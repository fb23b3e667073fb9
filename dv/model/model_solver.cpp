#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>

#include "model_solver_taps.h"
#include "model_state.h"

namespace bdl {

namespace {

// Skew filter taps a_1 to a_7 over 2^15, trim-only's statistics path
constexpr std::array<int64_t, 7> kDiffTap = {32210, -15289, 9333, -6174, 4228, -3383, 1648};
// Corrector statistics' own differentiator, taps a_1 to a_16 over 2^15,
// least squares on the relative error to 3.25 GHz
constexpr std::array<int64_t, 16> kStatDiffTap = {32473, -15801, 10064, -7076, 5203, -3903, 2946, -2215,
                                                  1648,  -1204,  859,   -591,  389,  -239,  130,  -42};

constexpr int64_t kAccMax = (int64_t{1} << 55) - 1;
constexpr int64_t kAccMin = -(int64_t{1} << 55);
constexpr int kGainIntegratorWidth = 28;
constexpr int kSkewIntegratorWidth = 32;
constexpr int kSkewFineWidth = 28;
constexpr double kPi = 3.14159265358979323846;

int64_t saturate(int64_t value, int width, bool* clamped) {
  const int64_t high = (int64_t{1} << (width - 1)) - 1;
  const int64_t low = -high - 1;
  if (value > high) {
    *clamped = true;
    return high;
  }
  if (value < low) {
    *clamped = true;
    return low;
  }
  return value;
}

int64_t saturate(int64_t value, int width) {
  bool clamped = false;
  return saturate(value, width, &clamped);
}

int64_t round_shift(int64_t value, int shift) {
  return (value + (int64_t{1} << (shift - 1))) >> shift;
}

// The widths of u and the lane parts hold for any input, by the sum of the
// magnitudes of the taps, so a value outside them is a model fault
void check_width(int64_t value, int width, const char* what) {
  if (value >= (int64_t{1} << (width - 1)) || value < -(int64_t{1} << (width - 1))) {
    std::fprintf(stderr, "model fault: %s = %lld outside %d bits\n", what, static_cast<long long>(value), width);
    std::abort();
  }
}

// Canonic signed digits of a tap, as +-(1 + position) from the lowest
struct TapDigits {
  std::array<int8_t, 8> digit{};
  int count = 0;
};

using DigitTable = std::array<TapDigits, 2 * kSolverHalf + 1>;

DigitTable signed_digits() {
  DigitTable result{};
  for (size_t t = 0; t < kSolverTap.size(); ++t) {
    int64_t value = kSolverTap[t];
    for (int position = 0; value != 0; ++position, value >>= 1) {
      if ((value & 1) == 0) continue;
      const int sign = (value & 2) ? -1 : 1;
      value -= sign;
      result[t].digit[static_cast<size_t>(result[t].count++)] = static_cast<int8_t>(sign * (position + 1));
    }
  }
  return result;
}

const DigitTable kTapDigits = signed_digits();

// Term y' 2^position of one signed digit, rounded to the guard bits below
// the lane part
int64_t rounded_term(int64_t operand, int digit) {
  const int position = std::abs(digit) - 1;
  const int64_t term = (digit > 0 ? operand : -operand) * (int64_t{1} << position);
  return round_shift(term, kSolverUShift - kSolverOperandDrop - kSolverGuard);
}

void add_stopping(int64_t& acc, int64_t value, bool& stopped, bool& sat) {
  if (stopped) return;
  acc += value;
  if (acc > kAccMax || acc < kAccMin) {
    acc = acc > kAccMax ? kAccMax : kAccMin;
    stopped = true;
    sat = true;
  }
}

int bit_length(int64_t value) {
  uint64_t magnitude = static_cast<uint64_t>(value < 0 ? -value : value);
  int length = 0;
  while (magnitude != 0) {
    ++length;
    magnitude >>= 1;
  }
  return length;
}

template <typename T>
int sign_of(T value) {
  return (value > 0) - (value < 0);
}

// Shift that brings the largest magnitude of a set within width signed bits
int normalizing_shift(const int64_t* values, int count, int width) {
  int length = 0;
  for (int i = 0; i < count; ++i) length = std::max(length, bit_length(values[i]));
  return std::max(0, length - (width - 1));
}

// 16-point DFT of a real lane vector at pattern m, X_m = sum x_k exp(-2 pi i m k / 16)
void dft(const std::array<int64_t, kLanes>& x, int m, int64_t* re, int64_t* im) {
  int64_t sum_re = 0, sum_im = 0;
  for (int k = 0; k < kLanes; ++k) {
    sum_re += x[k] * kTwiddleCos[(m * k) & 15];
    sum_im -= x[k] * kTwiddleSin[(m * k) & 15];
  }
  *re = round_shift(sum_re, kTwiddleShift);
  *im = round_shift(sum_im, kTwiddleShift);
}

std::complex<double> dft_double(const std::array<double, kLanes>& x, int m) {
  std::complex<double> sum = 0.0;
  for (int k = 0; k < kLanes; ++k) sum += x[k] * std::polar(1.0, -2.0 * kPi * m * k / kLanes);
  return sum;
}

// Inverse transform of one sign step per real degree of freedom, in units of
// 2^e, re-referenced to lane 0
std::array<int64_t, kLanes> inverse_steps(const std::array<int, kPatterns + 1>& re,
                                          const std::array<int, kPatterns + 1>& im, int e) {
  std::array<int64_t, kLanes> step{};
  for (int k = 0; k < kLanes; ++k) {
    int64_t sum = 0;
    for (int m = 1; m <= kPatterns; ++m) {
      sum += re[m] * kTwiddleCos[(m * k) & 15] - im[m] * kTwiddleSin[(m * k) & 15];
    }
    step[k] = (sum * (int64_t{1} << e)) >> kTwiddleShift;
  }
  const int64_t reference = step[0];
  for (int64_t& value : step) value -= reference;
  return step;
}

int instant_count(int log2) {
  const int usable = ((1 << log2) - 2 * kSolverMargin) * kSolverPerBeat;
  return usable / 256 * 256;
}

// Instant i sits on beat margin + i / 2 of the window, on lane p and then on
// lane p + 8, and p turns by one lane every beat
int instant_phase(int i) {
  const int turn = (i / kSolverPerBeat) & 15;
  return (turn + kLanes / kSolverPerBeat * (i % kSolverPerBeat)) & 15;
}

// Differentiator output of lane k of the middle beat of y, three beats
int64_t derivative(const std::array<int64_t, 3 * kLanes>& y, int k, const int64_t* taps, int half) {
  const int n = kLanes + k;
  int64_t a = 0;
  for (int i = 1; i <= half; ++i) a += taps[i - 1] * (y[n + i] - y[n - i]);
  return saturate((a + (int64_t{1} << 14)) >> 15, 18);
}

}  // namespace

// PATTERN TESTS

// The averaged sums are never negative and stay below 2^55
static_assert(kPatterns * ((uint64_t{1} << 55) - 1) < (uint64_t{1} << kBandSumWidth), "band sum width");

bool every_band_filled(const std::array<int64_t, kPatterns + 1>& p0) {
  uint64_t total = 0;
  for (int m = 1; m <= kPatterns; ++m) total += static_cast<uint64_t>(p0[m]);
  for (int m = 1; m <= kPatterns; ++m) {
    if (static_cast<uint64_t>(p0[m]) < (total >> kBandShift)) return false;
  }
  return true;
}

BandSums band_sums(const Moments& average) {
  BandSums sums;
  for (int m = 1; m <= kPatterns; ++m) {
    sums.p0 += static_cast<uint64_t>(average.p0[m]);
    sums.p2 += static_cast<uint64_t>(average.p2[m]);
  }
  const uint64_t cap_p0 = sums.p0 >> kBandCapShift;
  const uint64_t cap_p2 = sums.p2 >> kBandCapShift;
  for (int m = 1; m <= kPatterns; ++m) {
    sums.capped_p0 += std::min(static_cast<uint64_t>(average.p0[m]), cap_p0);
    sums.capped_p2 += std::min(static_cast<uint64_t>(average.p2[m]), cap_p2);
  }
  return sums;
}

PatternMoments normalized_moments(const Moments& average, int m) {
  const int64_t values[4] = {average.p0[m], average.p1_re[m], average.p1_im[m], average.p2[m]};
  const int shift = normalizing_shift(values, 4, kSolverMomentWidth);
  return {values[0] >> shift, values[1] >> shift, values[2] >> shift, values[3] >> shift, shift};
}

PatternTest pattern_test(const Moments& average, uint64_t capped_p0, int m, int det_shift) {
  PatternTest test;
  test.moments = normalized_moments(average, m);
  const PatternMoments& p = test.moments;
  test.sigma = static_cast<int64_t>(std::min(capped_p0 >> p.shift, static_cast<uint64_t>(kSigmaMax)));
  test.det = p.p0 * p.p2 - p.p1_re * p.p1_re - p.p1_im * p.p1_im;
  test.product = p.p0 * p.p2;
  test.condition = test.product >> std::max(0, det_shift - kConditionDrop[m]);
  test.conditioned = test.product > 0 && test.det >= test.condition;
  test.bound = (p.p2 * test.sigma) >> std::max(0, det_shift - kResolutionDrop[m]);
  test.resolved = p.p2 > 0 && test.det >= test.bound;
  return test;
}

uint16_t fallback_bits(const Moments& average, bool warm, int det_shift, int p2_shift) {
  const BandSums sums = band_sums(average);
  std::array<PatternTest, kPatterns + 1> tests{};
  bool conditioned = true;
  for (int m = 1; m <= kPatterns; ++m) {
    tests[m] = pattern_test(average, sums.capped_p0, m, det_shift);
    conditioned = conditioned && tests[m].conditioned;
  }
  const bool common = warm && conditioned && every_band_filled(average.p0);

  uint16_t bits = 0;
  for (int m = 1; m <= kPatterns; ++m) {
    const bool seen = static_cast<uint64_t>(average.p2[m]) >= (sums.capped_p2 >> p2_shift);
    if (!(common && tests[m].resolved && seen)) bits |= static_cast<uint16_t>(1u << m);
  }
  return bits;
}

// STUDY HOOKS

const int64_t* statistics_derivative_taps(int* half) {
  *half = static_cast<int>(kStatDiffTap.size());
  return kStatDiffTap.data();
}

SolverReport Model::solver_report() const { return state_->solver_report(); }

void Model::keep_solver_window(bool keep) { state_->keep_solver_window(keep); }

void Model::check_gradient() { state_->check_gradient(); }

int ModelState::calibration_mode() const { return static_cast<int>(config_field(kCalCtrl, 5, 2)); }

bool ModelState::solver_active() const { return calibration_mode() != kModeStatistics; }

// Restart, or a commit that lands CAL_CTRL. The wanted values are reloaded
// from the applied ones on the next solve, so nothing is held until then.
void ModelState::solver_clear() {
  solver_.loaded = false;
  solver_.averaged = 0;
  solver_.wanted_valid = false;
  solver_.held_gain.fill(0);
  solver_.held_skew.fill(0);
}

// STATISTICS

// Takes one corrected beat into the statistics ring and evaluates the
// instants whose filter span it completes
void ModelState::solver_feed(uint64_t index) {
  SolverStats& stats = solver_stats_;
  const CorrectedBeat& beat = corrected_[index & 7];
  SolverBeat& slot = stats.ring[index % kSolverRing];
  slot.window = beat.window;
  slot.first = beat.window_first;
  if (trim_only) {
    // The statistics path forms d itself and applies c off the output path,
    // one beat behind, because d needs lanes of the next beat
    slot.raw = beat.out;
    slot.skew = front_[index & 3].skew;
    if (index >= 1) {
      const SolverBeat& before = stats.ring[(index - 2) % kSolverRing];
      SolverBeat& middle = stats.ring[(index - 1) % kSolverRing];
      std::array<int64_t, 3 * kLanes> y{};
      for (int k = 0; k < kLanes; ++k) {
        y[k] = index >= 2 ? before.raw[k] : 0;
        y[kLanes + k] = middle.raw[k];
        y[2 * kLanes + k] = slot.raw[k];
      }
      for (int k = 0; k < kLanes; ++k) {
        const int64_t d = derivative(y, k, kDiffTap.data(), static_cast<int>(kDiffTap.size()));
        const int64_t c = middle.skew[k];
        middle.d[k] = static_cast<int32_t>(d);
        middle.y[k] = static_cast<int32_t>(saturate(y[kLanes + k] - ((c * d + (int64_t{1} << 21)) >> 22), 16));
      }
    }
  } else {
    slot.y = beat.out;
    slot.d = beat.deriv;
  }

  // Held corrections, off the output path, with the values of the last solve
  // taken on the window's first beat
  if (index >= 1) {
    SolverBeat& target = stats.ring[(trim_only ? index - 1 : index) % kSolverRing];
    if (target.first) {
      stats.held_gain = solver_.held_gain;
      stats.held_skew = solver_.held_skew;
    }
    for (int k = 0; k < kLanes; ++k) {
      const int64_t y = target.y[k];
      const int64_t value = y + ((y * stats.held_gain[k] + (int64_t{1} << 19)) >> 20) -
                            ((stats.held_skew[k] * target.d[k] + (int64_t{1} << 21)) >> 22);
      target.y[k] = static_cast<int32_t>(saturate(value, 16));
    }
  }

  // Statistics' own differentiator, one beat behind the corrected y, which
  // trim-only completes a beat late
  const uint64_t late = trim_only ? 2 : 1;
  if (index >= late + 1) {
    std::array<int64_t, 3 * kLanes> y{};
    for (uint64_t b = 0; b < 3; ++b) {
      const SolverBeat& source = stats.ring[(index - late - 1 + b) % kSolverRing];
      for (int k = 0; k < kLanes; ++k) y[static_cast<size_t>(b * kLanes + k)] = source.y[k];
    }
    SolverBeat& target = stats.ring[(index - late) % kSolverRing];
    for (int k = 0; k < kLanes; ++k) {
      target.d[k] = static_cast<int32_t>(derivative(y, k, kStatDiffTap.data(), static_cast<int>(kStatDiffTap.size())));
    }
  }

  if (beat.window_first) {
    stats.window = beat.window;
    stats.first = index;
    stats.instants = instant_count(window_log2_);
    stats.counted = 0;
    stats.b.fill(0);
    stats.c.fill(0);
    stats.energy = 0;
    stats.alternating_u = 0;
    stats.alternating_b.fill(0);
    stats.alternating_c.fill(0);
    stats.saturated = false;
    stats.moment_saturated = false;
    stats.b_beat.fill(0);
    stats.c_beat.fill(0);
    stats.b_stopped.fill(false);
    stats.c_stopped.fill(false);
    stats.moment_stopped = {};
    stats.moments = Moments{};
    stats.moment_count = 0;
    stats.filling.clear();
  }

  // The corrector completes a beat's y and d one beat late, trim-only two
  if (stats.keep && stats.window != 0 && index >= late && index - late >= stats.first &&
      index - late < stats.first + (uint64_t{1} << window_log2_) + kSolverReach) {
    stats.filling.push_back(stats.ring[(index - late) % kSolverRing]);
  }

  const uint64_t reach = kSolverReach + late - 1;
  if (index < reach) return;
  const uint64_t at = index - reach;
  const SolverBeat& target = stats.ring[at % kSolverRing];
  if (target.window == 0 || target.window != stats.window) return;
  if (at < stats.first + kSolverMargin) return;
  const uint64_t offset = at - stats.first - kSolverMargin;
  for (int part = 0; part < kSolverPerBeat; ++part) {
    const int i = static_cast<int>(offset) * kSolverPerBeat + part;
    if (i >= stats.instants) break;
    const bool moment = ((i >> 4) % kSolverMomentEvery) == (i % kSolverMomentEvery);
    solver_instant(at, instant_phase(i), moment);
    ++stats.counted;
  }
  for (int k = 0; k < kLanes; ++k) {
    add_stopping(stats.b[k], stats.b_beat[k], stats.b_stopped[k], stats.saturated);
    add_stopping(stats.c[k], stats.c_beat[k], stats.c_stopped[k], stats.saturated);
    stats.b_beat[k] = 0;
    stats.c_beat[k] = 0;
  }
}

void ModelState::solver_instant(uint64_t beat, int phase, bool moment) {
  SolverStats& stats = solver_stats_;
  const int64_t j = static_cast<int64_t>(beat) * kLanes + phase;

  // Lane parts of u = G * y and v = G * d at sample j
  std::array<int64_t, kLanes> u{}, v{};
  for (int t = -kSolverHalf; t <= kSolverHalf; ++t) {
    const int64_t n = j + t;
    if (n < 0) continue;
    const SolverBeat& source = stats.ring[(n / kLanes) % kSolverRing];
    const int lane = static_cast<int>(n % kLanes);
    const int64_t y = round_shift(source.y[lane], kSolverOperandDrop);
    const int64_t d = round_shift(source.d[lane], kSolverOperandDrop);
    const TapDigits& digits = kTapDigits[static_cast<size_t>(t + kSolverHalf)];
    for (int i = 0; i < digits.count; ++i) {
      u[lane] += rounded_term(y, digits.digit[i]);
      v[lane] += rounded_term(d, digits.digit[i]);
    }
  }
  int64_t total = 0;
  for (int k = 0; k < kLanes; ++k) {
    u[k] = round_shift(u[k], kSolverGuard);
    v[k] = round_shift(v[k], kSolverGuard);
    total += u[k];
  }
  check_width(total, kSolverSumWidth, "u");

  // The total keeps the full lane parts, so the rounding of the parts is not
  // correlated with u and adds no bias to B and C
  for (int k = 0; k < kLanes; ++k) {
    const int64_t lane_u = round_shift(u[k], kSolverLaneDrop);
    const int64_t lane_v = round_shift(v[k], kSolverLaneDrop);
    check_width(lane_u, kSolverLaneUWidth, "u_k");
    check_width(lane_v, kSolverLaneVWidth, "v_k");
    u[k] = lane_u * (int64_t{1} << kSolverLaneDrop);
    v[k] = lane_v * (int64_t{1} << kSolverLaneDrop);
  }

  stats.energy += total * total;
  const int64_t sign = (phase & 1) ? -1 : 1;
  stats.alternating_u += sign * total;
  for (int k = 0; k < kLanes; ++k) {
    stats.b_beat[k] += total * u[k];
    stats.c_beat[k] += total * v[k];
    stats.alternating_b[k] += sign * u[k];
    stats.alternating_c[k] += sign * v[k];
  }

  if (!moment) return;
  Moments& sums = stats.moments;
  for (int m = 1; m <= kPatterns; ++m) {
    int64_t z_re, z_im, w_re, w_im;
    dft(u, m, &z_re, &z_im);
    dft(v, m, &w_re, &w_im);
    auto& stopped = stats.moment_stopped[static_cast<size_t>(m)];
    add_stopping(sums.p0[m], z_re * z_re + z_im * z_im, stopped[0], stats.moment_saturated);
    add_stopping(sums.p1_re[m], z_re * w_re + z_im * w_im, stopped[1], stats.moment_saturated);
    add_stopping(sums.p1_im[m], z_im * w_re - z_re * w_im, stopped[2], stats.moment_saturated);
    add_stopping(sums.p2[m], w_re * w_re + w_im * w_im, stopped[3], stats.moment_saturated);
  }
  ++stats.moment_count;
}

// Solver sums of the completed window into the readout bank
void ModelState::post_solver_stats(uint32_t seq) {
  const SolverStats& stats = solver_stats_;
  const bool own = stats.window == seq;
  uint8_t flags = 0;
  if (own && stats.saturated) flags |= kSatSolver;
  if (own && stats.moment_saturated) flags |= kSatMoment;
  for (int k = 0; k < kLanes; ++k) {
    bank_[k].oob_b = own ? stats.b[k] : 0;
    bank_[k].oob_c = own ? stats.c[k] : 0;
    bank_[k].sat |= flags;
  }
}

// SOLVER

bool ModelState::run_solver(const CompletingWindow& window, const std::array<int64_t, kLanes>& power,
                            bool gain_frozen, bool skew_frozen, bool gain_final, bool overrange,
                            uint64_t first, uint64_t deadline) {
  SolverStats& stats = solver_stats_;
  SolverLoop& loop = solver_;
  SolverReport& report = loop.report;
  const bool valid = stats.window == window.seq && stats.counted == stats.instants && stats.instants > 0;
  const bool saturated = stats.saturated || stats.moment_saturated;
  ++report.windows;
  if (stats.instants > 0) report.energy = static_cast<double>(stats.energy) / stats.instants / 65536.0;
  if (saturated) ++report.saturated;
  if (!valid || saturated) {
    gain_frozen = true;
    skew_frozen = true;
  }
  if (stats.keep && valid) {
    loop.checked = stats.filling;
    loop.checked_instants = stats.instants;
    loop.checked_b = stats.b;
    loop.checked_c = stats.c;
  }

  // Average of the moments. The shift grows with the windows since a clear
  // up to MOMENT_LEAK, so the first windows are averaged about evenly.
  // Windows with an overrange or a saturated sum are left out.
  const int moment_leak = static_cast<int>(config_field(kSolverCfg, 16, 3));
  if (valid && !saturated && !overrange) {
    for (int m = 1; m <= kPatterns; ++m) {
      const int shift = std::min(moment_leak, bit_length(loop.averaged));
      auto blend = [&](int64_t& average, int64_t value) {
        average = loop.loaded ? average + ((value - average) >> shift) : value;
      };
      blend(loop.average.p0[m], stats.moments.p0[m]);
      blend(loop.average.p1_re[m], stats.moments.p1_re[m]);
      blend(loop.average.p1_im[m], stats.moments.p1_im[m]);
      blend(loop.average.p2[m], stats.moments.p2[m]);
    }
    loop.loaded = true;
    if (loop.averaged < 255) ++loop.averaged;
  }

  // Pattern tests on the averaged moments
  const int det_shift = static_cast<int>(config_field(kSolverCfg, 0, 6));
  const int p2_shift = static_cast<int>(config_field(kSolverCfg, 8, 6));
  const int warm_up = static_cast<int>(config_field(kSolverCfg, 24, 8));
  const bool warm = loop.loaded && loop.averaged >= warm_up;
  const uint16_t fell_back = fallback_bits(loop.average, warm, det_shift, p2_shift);
  const BandSums sums = band_sums(loop.average);
  report.bands_filled = every_band_filled(loop.average.p0);
  report.averaged = loop.averaged;

  // Normalized moments and report figures
  std::array<bool, kPatterns + 1> solved{};
  std::array<int64_t, kPatterns + 1> p0{}, p1_re{}, p1_im{}, p2{};
  report.conditioned = true;
  for (int m = 1; m <= kPatterns; ++m) {
    const PatternTest test = pattern_test(loop.average, sums.capped_p0, m, det_shift);
    report.conditioned = report.conditioned && test.conditioned;
    p0[m] = test.moments.p0;
    p1_re[m] = test.moments.p1_re;
    p1_im[m] = test.moments.p1_im;
    p2[m] = test.moments.p2;
    solved[m] = ((fell_back >> m) & 1u) == 0;
    const int64_t product = p0[m] * p2[m];
    const int64_t scale = p2[m] * test.sigma;
    report.det_ratio[m] = product > 0 ? static_cast<double>(test.det) / static_cast<double>(product) : 0.0;
    report.sigma_ratio[m] = scale > 0 ? static_cast<double>(test.det) / static_cast<double>(scale) : 0.0;
    report.p2_share[m] = sums.p2 > 0 ? static_cast<double>(loop.average.p2[m]) / static_cast<double>(sums.p2) : 0.0;
    report.p0_share[m] = sums.p0 > 0 ? static_cast<double>(loop.average.p0[m]) / static_cast<double>(sums.p0) : 0.0;
  }
  report.fell_back = fell_back;

  // Gradient of the energy of u less its Nyquist component, times the
  // instant count N: N B_k - (sum (-1)^j u)(sum (-1)^j u_k). A lane offset
  // pattern m = 8 is a tone at Nyquist that G passes, and on noise the
  // offset loop leaves more of it than the converter noise in the guard band.
  std::array<int64_t, 2 * kLanes> joint{};
  const int stat_pre = stats.instants > 0 ? bit_length(stats.instants) + 1 : 0;
  for (int k = 0; k < kLanes; ++k) {
    const __int128 n = stats.instants;
    const __int128 b = n * stats.b[k] - static_cast<__int128>(stats.alternating_u) * stats.alternating_b[k];
    const __int128 c = n * stats.c[k] - static_cast<__int128>(stats.alternating_u) * stats.alternating_c[k];
    const __int128 limit = static_cast<__int128>(1) << (kSolverGradientWidth - 1);
    if (b >= limit || b < -limit || c >= limit || c < -limit) {
      gain_frozen = true;
      skew_frozen = true;
    }
    joint[k] = static_cast<int64_t>(b >> stat_pre);
    joint[kLanes + k] = static_cast<int64_t>(c >> stat_pre);
  }
  const int stat_shift = normalizing_shift(joint.data(), 2 * kLanes, kSolverStatWidth);
  std::array<int64_t, kLanes> b_lanes{}, c_lanes{};
  for (int k = 0; k < kLanes; ++k) {
    b_lanes[k] = joint[k] >> stat_shift;
    c_lanes[k] = joint[kLanes + k] >> stat_shift;
  }

  // Wanted values, reloaded where a commit or restart moved the applied one
  for (int k = 0; k < kLanes; ++k) {
    if (!loop.wanted_valid || loop.written_gain[k] != gain_integrator_[k]) {
      loop.wanted_gain[k] = gain_integrator_[k];
    }
    if (!loop.wanted_valid || loop.written_skew[k] != trim_total(k)) loop.wanted_skew[k] = trim_total(k);
  }
  loop.wanted_valid = true;

  // In-band errors for the patterns that fall back
  std::array<int64_t, kLanes> variance{};
  for (int k = 0; k < kLanes; ++k) variance[k] = power[k] - power[0];
  const int variance_shift = normalizing_shift(variance.data(), kLanes, kSolverStatWidth);
  for (int64_t& value : variance) value >>= variance_shift;
  std::array<int64_t, kLanes> msd = skew_errors();
  const int msd_shift = normalizing_shift(msd.data(), kLanes, kSolverStatWidth);
  for (int64_t& value : msd) value >>= msd_shift;

  // Signs of the Newton step, or of the in-band errors
  std::array<int, kPatterns + 1> gain_re{}, gain_im{}, skew_re{}, skew_im{};
  bool gain_moved = false, skew_moved = false;
  const bool hybrid = calibration_mode() != kModeOutOfBand;
  for (int m = 1; m <= kPatterns; ++m) {
    if (solved[m]) {
      int64_t b_re, b_im, c_re, c_im;
      dft(b_lanes, m, &b_re, &b_im);
      dft(c_lanes, m, &c_re, &c_im);
      b_re = saturate(b_re, kSolverDftWidth);
      b_im = saturate(b_im, kSolverDftWidth);
      c_re = saturate(c_re, kSolverDftWidth);
      c_im = saturate(c_im, kSolverDftWidth);
      const int64_t eg_re = saturate(p2[m] * b_re - (p1_re[m] * c_re - p1_im[m] * c_im), kSolverErrorWidth);
      const int64_t eg_im = saturate(p2[m] * b_im - (p1_re[m] * c_im + p1_im[m] * c_re), kSolverErrorWidth);
      const int64_t et_re = saturate(p0[m] * c_re - (p1_re[m] * b_re + p1_im[m] * b_im), kSolverErrorWidth);
      const int64_t et_im = saturate(p0[m] * c_im - (p1_re[m] * b_im - p1_im[m] * b_re), kSolverErrorWidth);
      gain_re[m] = sign_of(eg_re);
      gain_im[m] = m == kPatterns ? 0 : sign_of(eg_im);
      skew_re[m] = sign_of(et_re);
      skew_im[m] = m == kPatterns ? 0 : sign_of(et_im);
      gain_moved = true;
      skew_moved = true;
    } else if (hybrid) {
      int64_t re, im;
      dft(variance, m, &re, &im);
      gain_re[m] = sign_of(re);
      gain_im[m] = m == kPatterns ? 0 : sign_of(im);
      gain_moved = true;
      if (gain_final) {
        dft(msd, m, &re, &im);
        skew_re[m] = sign_of(re);
        skew_im[m] = m == kPatterns ? 0 : sign_of(im);
        skew_moved = true;
      }
    }
  }
  for (int m = 1; m <= kPatterns; ++m) {
    report.gain_sign[m][0] = static_cast<int8_t>(gain_re[m]);
    report.gain_sign[m][1] = static_cast<int8_t>(gain_im[m]);
    report.skew_sign[m][0] = static_cast<int8_t>(skew_re[m]);
    report.skew_sign[m][1] = static_cast<int8_t>(skew_im[m]);
  }

  bool limit = false;
  const uint32_t cal_ctrl = config_[kCalCtrl];

  // Gain integrators, g -= inverse transform. The loop keeps what it wants
  // and applies it within the coefficient range.
  if (!gain_frozen && gain_moved) {
    const std::array<int64_t, kLanes> step = inverse_steps(gain_re, gain_im, gain_gear_.exp);
    const int gain_leak = static_cast<int>(config_field(kGainStep, 16, 5));
    std::array<int64_t, kLanes>& wanted = loop.wanted_gain;
    for (int k = 1; k < kLanes; ++k) {
      const int64_t leak = gain_leak == 0 ? 0 : wanted[k] >> gain_leak;
      wanted[k] = saturate(wanted[k] - leak - step[k], kWantedWidth, &limit);
    }
    const auto [low, high] = std::minmax_element(wanted.begin(), wanted.end());
    const int64_t midrange = (*low + *high) >> 1;
    for (int k = 0; k < kLanes; ++k) {
      wanted[k] = saturate(wanted[k] - midrange, kWantedWidth, &limit);
      gain_integrator_[k] = saturate(wanted[k], kGainIntegratorWidth, &limit);
    }
    const uint32_t gear_windows = config_field(kGainGear, 0, 16);
    const int gain_final_exp = static_cast<int>(config_field(kGainStep, 8, 5));
    if (gear_windows != 0 && ++gain_gear_.count >= gear_windows) {
      gain_gear_.count = 0;
      if (gain_gear_.exp > gain_final_exp) --gain_gear_.exp;
    }
  }

  // Total skew integrators, T += inverse transform, then the trim clamps
  const bool skew_enable = (cal_ctrl & 4u) != 0 && (!trim_only || (cal_ctrl & 8u) != 0);
  if (skew_enable && !skew_frozen && skew_moved) {
    const std::array<int64_t, kLanes> step = inverse_steps(skew_re, skew_im, skew_gear_.exp);
    const int leak_shift = static_cast<int>(config_field(kSkewStep, 16, 5));
    std::array<int64_t, kLanes>& wanted = loop.wanted_skew;
    for (int k = 1; k < kLanes; ++k) {
      const int64_t leak = leak_shift == 0 ? 0 : wanted[k] >> leak_shift;
      wanted[k] = saturate(wanted[k] - leak + step[k], kWantedWidth, &limit);
    }
    const auto [low, high] = std::minmax_element(wanted.begin(), wanted.end());
    const int64_t midrange = (*low + *high) >> 1;
    for (int k = 0; k < kLanes; ++k) {
      wanted[k] = saturate(wanted[k] - midrange, kWantedWidth, &limit);
      const int64_t total = saturate(wanted[k], kSkewIntegratorWidth, &limit);
      const int64_t code_part = int64_t{trim_q_[k]} * q_step_ * kIntegratorOne;
      const int64_t fine = saturate(total - code_part, kSkewFineWidth, &limit);
      move_trim(k, trim_q_[k], fine, window.last_beat + kTrimSettle, window.next_start);
    }
    const uint32_t gear_windows = config_field(kSkewGear, 0, 16);
    const int final_exp = static_cast<int>(config_field(kSkewStep, 8, 5));
    if (gear_windows != 0 && ++skew_gear_.count >= gear_windows) {
      skew_gear_.count = 0;
      if (skew_gear_.exp > final_exp) --skew_gear_.exp;
    }
  }

  // Held corrections for the next window's statistics
  uint16_t held = 0;
  for (int k = 0; k < kLanes; ++k) {
    loop.written_gain[k] = gain_integrator_[k];
    loop.written_skew[k] = trim_total(k);
    const int64_t gain = loop.wanted_gain[k] - gain_integrator_[k];
    const int64_t skew = loop.wanted_skew[k] - trim_total(k);
    loop.held_gain[k] = saturate(gain >> 12, kSolverHeldWidth);
    loop.held_skew[k] = saturate(skew >> 12, kSolverHeldWidth);
    if (gain != 0 || skew != 0) held |= static_cast<uint16_t>(1u << k);
  }
  report.held = held;
  if (gain_frozen && skew_frozen) ++report.frozen;

  const uint32_t status = fell_back | (uint32_t{held} << 16);
  solver_status_ambiguity_.note(solver_status_, status, first, deadline);
  solver_status_ = status;
  return limit;
}

// GRADIENT CHECK
// Recomputes the residual energy of the kept window in double precision with
// one lane or one pattern perturbed, and compares its change with B, C and
// with M times the perturbation.
void ModelState::check_gradient() {
  SolverLoop& loop = solver_;
  const std::vector<SolverBeat>& beats = loop.checked;
  if (beats.empty()) return;
  const int instants = loop.checked_instants;
  const int64_t count = static_cast<int64_t>(beats.size());

  // Lane parts of u and v at every instant, in double precision from the
  // kept y and d. With y' = y (1 + a_k) + t_k d on lane k's samples, u is
  // exactly u + sum of a_k u_k + t_k v_k, so the energy is one quadratic.
  std::vector<std::array<double, kLanes>> lane_u(instants), lane_v(instants);
  for (int i = 0; i < instants; ++i) {
    const int64_t beat = kSolverMargin + static_cast<int64_t>(i / kSolverPerBeat);
    const int64_t j = beat * kLanes + instant_phase(i);
    std::array<double, kLanes> u{}, v{};
    for (int s = -kSolverHalf; s <= kSolverHalf; ++s) {
      const int64_t n = j + s;
      if (n < 0 || n / kLanes >= count) continue;
      const SolverBeat& source = beats[static_cast<size_t>(n / kLanes)];
      const int lane = static_cast<int>(n % kLanes);
      const double tap = static_cast<double>(kSolverTap[s + kSolverHalf]) / (1 << kSolverUShift);
      u[lane] += tap * source.y[lane];
      v[lane] += tap * source.d[lane];
    }
    lane_u[i] = u;
    lane_v[i] = v;
  }

  // Gradient of the energy against the lane gains and skews, and the moments
  struct Result {
    std::array<double, kLanes> b{}, c{};
    double energy = 0.0;
    std::array<std::complex<double>, kPatterns + 1> p0{}, p1{}, p2{};
  };
  auto evaluate = [&](const std::array<double, kLanes>& a, const std::array<double, kLanes>& t) {
    Result result;
    for (int i = 0; i < instants; ++i) {
      const std::array<double, kLanes>& u = lane_u[i];
      const std::array<double, kLanes>& v = lane_v[i];
      double total = 0.0;
      for (int k = 0; k < kLanes; ++k) total += (1.0 + a[k]) * u[k] + t[k] * v[k];
      result.energy += total * total;
      for (int k = 0; k < kLanes; ++k) {
        result.b[k] += total * u[k];
        result.c[k] += total * v[k];
      }
      for (int m = 1; m <= kPatterns; ++m) {
        const std::complex<double> z = dft_double(u, m);
        const std::complex<double> w = dft_double(v, m);
        result.p0[m] += std::norm(z) / instants;
        result.p1[m] += z * std::conj(w) / static_cast<double>(instants);
        result.p2[m] += std::norm(w) / instants;
      }
    }
    return result;
  };

  const std::array<double, kLanes> zero{};
  const Result base = evaluate(zero, zero);
  SolverReport& report = loop.report;

  // Finite differences of the energy against 2 B and 2 C, double and the
  // model's own fixed point
  double scale_b = 0.0, scale_c = 0.0;
  for (int k = 0; k < kLanes; ++k) {
    scale_b = std::max(scale_b, std::fabs(base.b[k]));
    scale_c = std::max(scale_c, std::fabs(base.c[k]));
  }
  double worst = 0.0;
  const double delta = 1e-4;
  std::printf("gradient check on %d instants\n", instants);
  std::printf("lane  dE/da/2        B (double)     B (model)      dE/dt/2        C (double)     C (model)\n");
  for (int k = 0; k < kLanes; ++k) {
    std::array<double, kLanes> a{}, t{};
    a[k] = delta;
    const double up = evaluate(a, zero).energy;
    a[k] = -delta;
    const double down = evaluate(a, zero).energy;
    const double gain_gradient = (up - down) / (4.0 * delta);
    const double skew_step = delta;
    t[k] = skew_step;
    const double t_up = evaluate(zero, t).energy;
    t[k] = -skew_step;
    const double t_down = evaluate(zero, t).energy;
    const double skew_gradient = (t_up - t_down) / (4.0 * skew_step);
    const double model_b = static_cast<double>(loop.checked_b[k]);
    const double model_c = static_cast<double>(loop.checked_c[k]);
    std::printf("%4d %14.6e %14.6e %14.6e %14.6e %14.6e %14.6e\n", k, gain_gradient, base.b[k], model_b,
                skew_gradient, base.c[k], model_c);
    worst = std::max(worst, std::fabs(gain_gradient - model_b) / scale_b);
    worst = std::max(worst, std::fabs(skew_gradient - model_c) / scale_c);
  }
  report.gradient_error = worst;
  std::printf("worst difference of the model's B and C from the finite-difference gradient: %.2e of the largest\n",
              worst);

  // M times a pattern step against the change of b and c
  const double factor = instants / 16.0;
  double hessian = 0.0;
  std::printf("pattern  db/(M dG)      dc/(M dG)      db/(M dT)      dc/(M dT)\n");
  for (int m = 1; m <= kPatterns; ++m) {
    const double amplitude = 1e-3;
    std::array<double, kLanes> a{}, t{};
    for (int k = 0; k < kLanes; ++k) a[k] = amplitude * std::cos(2.0 * kPi * m * k / kLanes);
    const Result gained = evaluate(a, zero);
    for (int k = 0; k < kLanes; ++k) t[k] = amplitude * std::cos(2.0 * kPi * m * k / kLanes);
    const Result skewed = evaluate(zero, t);
    const double weight = m == kPatterns ? 16.0 : 8.0;
    std::array<double, kLanes> db{}, dc{}, eb{}, ec{};
    for (int k = 0; k < kLanes; ++k) {
      db[k] = gained.b[k] - base.b[k];
      dc[k] = gained.c[k] - base.c[k];
      eb[k] = skewed.b[k] - base.b[k];
      ec[k] = skewed.c[k] - base.c[k];
    }
    const std::complex<double> gain_b = dft_double(db, m) / (factor * weight * amplitude * base.p0[m]);
    const std::complex<double> gain_c =
        dft_double(dc, m) / (factor * weight * amplitude * std::conj(base.p1[m]));
    const std::complex<double> skew_b =
        dft_double(eb, m) / (factor * weight * amplitude * base.p1[m]);
    const std::complex<double> skew_c = dft_double(ec, m) / (factor * weight * amplitude * base.p2[m]);
    std::printf("%7d %6.4f%+.4fi %6.4f%+.4fi %6.4f%+.4fi %6.4f%+.4fi\n", m, gain_b.real(), gain_b.imag(),
                gain_c.real(), gain_c.imag(), skew_b.real(), skew_b.imag(), skew_c.real(), skew_c.imag());
    // Relative to the whole predicted change of (b, c), so a small P1 does
    // not dominate
    const double gain_scale = std::hypot(std::abs(base.p0[m]), std::abs(base.p1[m]));
    const double skew_scale = std::hypot(std::abs(base.p1[m]), std::abs(base.p2[m]));
    const double gain_miss = std::hypot(std::abs((gain_b - 1.0) * base.p0[m]),
                                        std::abs((gain_c - 1.0) * base.p1[m])) / gain_scale;
    const double skew_miss = std::hypot(std::abs((skew_b - 1.0) * base.p1[m]),
                                        std::abs((skew_c - 1.0) * base.p2[m])) / skew_scale;
    hessian = std::max({hessian, gain_miss, skew_miss});
  }
  report.hessian_error = hessian;
  std::printf("worst difference of M times a pattern step from the change of (b, c), relative to its size: %.2e\n",
              hessian);

  // Full Newton step from this window's b, c and moments
  std::array<double, kLanes> a{}, t{};
  double before = 0.0;
  for (int m = 1; m <= kPatterns; ++m) {
    const std::complex<double> b = dft_double(base.b, m);
    const std::complex<double> c = dft_double(base.c, m);
    const std::complex<double> det = base.p0[m] * base.p2[m] - std::norm(base.p1[m]);
    const std::complex<double> gain = (base.p2[m] * b - base.p1[m] * c) / (det * factor);
    const std::complex<double> skew = (base.p0[m] * c - std::conj(base.p1[m]) * b) / (det * factor);
    const double weight = m == kPatterns ? 1.0 : 2.0;
    for (int k = 0; k < kLanes; ++k) {
      const std::complex<double> turn = std::polar(1.0, 2.0 * kPi * m * k / kLanes);
      a[k] -= weight * (gain * turn).real() / kLanes;
      t[k] -= weight * (skew * turn).real() / kLanes;
    }
    before += std::norm(b) * base.p2[m].real() + std::norm(c) * base.p0[m].real();
  }
  const Result after = evaluate(a, t);
  double left = 0.0;
  for (int m = 1; m <= kPatterns; ++m) {
    left += std::norm(dft_double(after.b, m)) * base.p2[m].real() +
            std::norm(dft_double(after.c, m)) * base.p0[m].real();
  }
  report.newton_residual = std::sqrt(left / before);
  std::printf("gradient left after one full Newton step: %.2e of its value before (energy %.4e to %.4e)\n",
              report.newton_residual, base.energy, after.energy);
}

}  // namespace bdl
