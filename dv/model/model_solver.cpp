#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>

#include "model_solver_taps.h"
#include "model_state.h"

namespace bdl {

namespace {

// Statistics-path differentiator of trim-only, the taps of the skew filter
constexpr std::array<int64_t, 8> kDiffTap = {0, 32210, -15289, 9333, -6174, 4228, -3383, 1648};
// Differentiators of the statistics, least squares on the relative error to
// 3.25 GHz, taps 1 to L over 2^15
constexpr std::array<int64_t, 12> kStatDiffTap12 = {32384, -15626, 9810, -6753, 4825, -3483,
                                                    2500,  -1760,  1197, -770,  446,  -153};
constexpr std::array<int64_t, 16> kStatDiffTap16 = {32473, -15801, 10064, -7076, 5203, -3903, 2946, -2215,
                                                    1648,  -1204,  859,   -591,  389,  -239,  130,  -42};
constexpr std::array<int64_t, 20> kStatDiffTap20 = {32529, -15911, 10224, -7281, 5445, -4175, 3238,
                                                    -2519, 1954,   -1504, 1145,  -857, 629,   -451,
                                                    313,   -208,   131,   -77,   39,   -12};
constexpr std::array<int64_t, 24> kStatDiffTap24 = {32568, -15986, 10334, -7422, 5613, -4365, 3445, -2737,
                                                    2177,  -1727,  1362,  -1065, 823,  -627,  470,  -345,
                                                    247,   -172,   116,   -75,   45,   -25,   12,   -4};

constexpr int64_t kAccMax = (int64_t{1} << 55) - 1;
constexpr int64_t kAccMin = -(int64_t{1} << 55);
constexpr int kGainIntegratorWidth = 28;
constexpr int kSkewIntegratorWidth = 32;
constexpr int kSkewFineWidth = 28;
constexpr double kPi = 3.14159265358979323846;
constexpr double kSamplePeriodFs = 1e15 / 7.2e9;

using TapTable = std::array<int64_t, 2 * kSolverHalf + 1>;

SolverArithmetic arithmetic;
SolverTrace trace;

const TapTable& solver_taps() {
  return arithmetic.signed_digit_taps ? kSolverTapSignedDigit : kSolverTap;
}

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

int64_t round_shift(int64_t value, int shift) {
  if (shift <= 0) return value;
  return (value + (int64_t{1} << (shift - 1))) >> shift;
}

// Canonic signed digits of a tap, as +-(1 + position) from the lowest
struct TapDigits {
  std::array<int8_t, 8> digit{};
  int count = 0;
};

std::array<TapDigits, 2 * kSolverHalf + 1> signed_digits(const TapTable& taps) {
  std::array<TapDigits, 2 * kSolverHalf + 1> result{};
  for (size_t t = 0; t < taps.size(); ++t) {
    int64_t value = taps[t];
    for (int position = 0; value != 0; ++position, value >>= 1) {
      if ((value & 1) == 0) continue;
      const int sign = (value & 2) ? -1 : 1;
      value -= sign;
      result[t].digit[static_cast<size_t>(result[t].count++)] = static_cast<int8_t>(sign * (position + 1));
    }
  }
  return result;
}

// Signed-digit term rounded to guard bits below the lane part, so the
// adders need not carry the bits below them
int64_t rounded_term(int64_t operand, int digit, int shift, int guard) {
  const int position = std::abs(digit) - 1;
  const int64_t term = (digit > 0 ? operand : -operand) * (int64_t{1} << position);
  return round_shift(term, shift - guard);
}

void add_saturating(int64_t& acc, int64_t value, bool& sat) {
  acc += value;
  if (acc > kAccMax) {
    acc = kAccMax;
    sat = true;
  } else if (acc < kAccMin) {
    acc = kAccMin;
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

int instant_count(int log2, int decimation, int per_beat) {
  const int usable = ((1 << log2) - 2 * kSolverMargin) / decimation * per_beat;
  return usable / 256 * 256;
}

// Instant i sits on beat margin + (i / per_beat) decimation of the window,
// and the instants of one beat are spread evenly over its lanes. The phase
// turns by one lane every beat, so all sixteen phases are weighted equally.
int instant_phase(int i, int per_beat) {
  const int turn = (i / per_beat) & 15;
  return (turn + kLanes / per_beat * (i % per_beat)) & 15;
}

}  // namespace

// SETTINGS

const int64_t* statistics_derivative_taps(int* half) {
  switch (*half) {
    case 12:
      return kStatDiffTap12.data();
    case 16:
      return kStatDiffTap16.data();
    case 20:
      return kStatDiffTap20.data();
    case 24:
      return kStatDiffTap24.data();
    default:
      *half = 7;
      return kDiffTap.data() + 1;
  }
}

int statistics_derivative_lag() { return arithmetic.derivative_half > kLanes ? 1 : 0; }

void set_solver_arithmetic(const SolverArithmetic& value) { arithmetic = value; }

const SolverArithmetic& solver_arithmetic() { return arithmetic; }

const SolverTrace& solver_trace() { return trace; }

void ModelState::set_solver(const SolverSettings& settings) {
  solver_.settings = settings;
  solver_.loaded = false;
  solver_.averaged = 0;
  solver_.average = Moments{};
}

void Model::set_solver(const SolverSettings& settings) { state_->set_solver(settings); }

SolverReport Model::solver_report() const { return state_->solver_report(); }

void Model::check_gradient() { state_->check_gradient(); }

bool ModelState::solver_active() const {
  return solver_.settings.mode == SolverMode::kHybrid ||
         solver_.settings.mode == SolverMode::kOutOfBand;
}

// STATISTICS

// Takes one corrected beat into the statistics ring and evaluates the
// instant whose filter span it completes
void ModelState::solver_feed(uint64_t index) {
  const CorrectedBeat& beat = corrected_[index & 7];
  SolverBeat& slot = solver_stats_.ring[index % kSolverRing];
  slot.window = beat.window;
  slot.first = beat.window_first;
  if (trim_only) {
    // The statistics path forms d itself and applies c off the output path,
    // one beat behind, because d needs lanes of the next beat
    slot.raw = beat.out;
    slot.skew = front_[index & 3].skew;
    if (index >= 1) {
      const SolverBeat& before = solver_stats_.ring[(index - 2) % kSolverRing];
      SolverBeat& middle = solver_stats_.ring[(index - 1) % kSolverRing];
      std::array<int64_t, 3 * kLanes> y{};
      for (int k = 0; k < kLanes; ++k) {
        y[k] = index >= 2 ? before.raw[k] : 0;
        y[kLanes + k] = middle.raw[k];
        y[2 * kLanes + k] = slot.raw[k];
      }
      int half = arithmetic.derivative_half;
      const int64_t* taps = statistics_derivative_taps(&half);
      for (int k = 0; k < kLanes; ++k) {
        const int n = kLanes + k;
        int64_t a = 0;
        for (int i = 1; i <= half; ++i) a += taps[i - 1] * (y[n + i] - y[n - i]);
        bool clamped = false;
        const int64_t d = saturate((a + (int64_t{1} << 14)) >> 15, 18, &clamped);
        const int64_t c = middle.skew[k];
        const int64_t value = saturate(y[n] - ((c * d + (int64_t{1} << 21)) >> 22), 16, &clamped);
        middle.d[k] = static_cast<int32_t>(d);
        middle.y[k] = static_cast<int32_t>(value);
      }
    }
  } else {
    slot.y = beat.out;
    slot.d = beat.deriv;
  }

  // Held corrections, applied off the output path so that the statistics
  // see the corrections the loop wants
  if (solver_.settings.held_in_statistics) {
    const uint64_t ready = trim_only ? index - 1 : index;
    SolverBeat& target = solver_stats_.ring[ready % kSolverRing];
    for (int k = 0; k < kLanes && index >= 1; ++k) {
      const int64_t gain = solver_.statistics_gain[k];
      const int64_t skew = solver_.statistics_skew[k];
      if (gain == 0 && skew == 0) continue;
      const int64_t y = target.y[k];
      const int64_t value = y + ((y * gain + (int64_t{1} << 19)) >> 20) -
                            ((skew * target.d[k] + (int64_t{1} << 21)) >> 22);
      bool clamped = false;
      target.y[k] = static_cast<int32_t>(saturate(value, 16, &clamped));
    }
  }

  // Own differentiator of the statistics, one or two beats behind the output
  const int lag = statistics_derivative_lag();
  if (arithmetic.derivative_half > 0 && !trim_only && index >= static_cast<uint64_t>(2 + 2 * lag)) {
    int half = arithmetic.derivative_half;
    const int64_t* taps = statistics_derivative_taps(&half);
    const int span = 1 + lag;
    const uint64_t centre = index - span;
    std::array<int64_t, 5 * kLanes> y{};
    for (int b = -span; b <= span; ++b) {
      const SolverBeat& source = solver_stats_.ring[(centre + b) % kSolverRing];
      for (int k = 0; k < kLanes; ++k) y[static_cast<size_t>((b + span) * kLanes + k)] = source.y[k];
    }
    SolverBeat& target = solver_stats_.ring[centre % kSolverRing];
    for (int k = 0; k < kLanes; ++k) {
      const int n = span * kLanes + k;
      int64_t a = 0;
      for (int i = 1; i <= half; ++i) a += taps[i - 1] * (y[n + i] - y[n - i]);
      bool clamped = false;
      target.d[k] = static_cast<int32_t>(saturate((a + (int64_t{1} << 14)) >> 15, 18, &clamped));
    }
  }

  SolverStats& stats = solver_stats_;
  if (beat.window_first) {
    stats.window = beat.window;
    stats.first = index;
    stats.log2 = window_log2_;
    stats.instants = instant_count(window_log2_, solver_.settings.decimation, solver_.settings.per_beat);
    stats.counted = 0;
    stats.b.fill(0);
    stats.c.fill(0);
    stats.energy = 0;
    stats.alternating_u = 0;
    stats.alternating_b.fill(0);
    stats.alternating_c.fill(0);
    stats.saturated = false;
    stats.moments = Moments{};
    stats.moment_count = 0;
    stats.filling.clear();
  }
  // Trim-only beats are complete one beat later, and beats whose d the
  // statistics form themselves one or two beats later
  const uint64_t late = trim_only ? 1 : (arithmetic.derivative_half > 0 ? static_cast<uint64_t>(1 + lag) : 0);
  const uint64_t ready = index - std::min<uint64_t>(index, late);
  if (solver_.settings.keep_window && stats.window != 0 && index >= 1 && ready >= stats.first &&
      ready < stats.first + (uint64_t{1} << stats.log2) + kSolverReach) {
    stats.filling.push_back(stats.ring[ready % kSolverRing]);
  }

  const uint64_t reach = static_cast<uint64_t>(kSolverReach + lag);
  if (index < reach) return;
  const uint64_t at = index - reach;
  const SolverBeat& target = stats.ring[at % kSolverRing];
  if (target.window == 0 || target.window != stats.window) return;
  if (at < stats.first + kSolverMargin) return;
  const uint64_t offset = at - stats.first - kSolverMargin;
  const uint64_t decimation = static_cast<uint64_t>(solver_.settings.decimation);
  if (offset % decimation != 0) return;
  const int per_beat = solver_.settings.per_beat;
  const int every = solver_.settings.moment_every;
  for (int part = 0; part < per_beat; ++part) {
    const int i = static_cast<int>(offset / decimation) * per_beat + part;
    if (i >= stats.instants) return;
    const int phase = instant_phase(i, per_beat);

    // With two instants a beat the reference choice samples phases 0 to 7
    // only, so the moments keep terms of the images at odd multiples of
    // fs / 16. The other choice takes the phases that match the group of 16
    // instants, which turns through all sixteen.
    const bool moment = arithmetic.moment_phases ? ((phase - (i >> 4)) & (every - 1)) == 0
                                                 : ((i >> 4) % every) == (i % every);
    solver_instant(at, phase, moment);
    ++stats.counted;
  }
}

void ModelState::solver_instant(uint64_t beat, int phase, bool moment) {
  SolverStats& stats = solver_stats_;
  const int64_t j = static_cast<int64_t>(beat) * kLanes + phase;

  // Lane parts of u = G * y and v = G * d at sample j
  const TapTable& taps = solver_taps();
  const int drop = arithmetic.operand_drop;
  const int guard = arithmetic.term_guard;
  static const std::array<TapDigits, 2 * kSolverHalf + 1> reference_digits = signed_digits(kSolverTap);
  static const std::array<TapDigits, 2 * kSolverHalf + 1> rounded_digits = signed_digits(kSolverTapSignedDigit);
  const auto& tap_digits = arithmetic.signed_digit_taps ? rounded_digits : reference_digits;
  std::array<int64_t, kLanes> u{}, v{};
  for (int t = -kSolverHalf; t <= kSolverHalf; ++t) {
    const int64_t n = j + t;
    if (n < 0) continue;
    const SolverBeat& source = stats.ring[(n / kLanes) % kSolverRing];
    const int lane = static_cast<int>(n % kLanes);
    const int64_t y = round_shift(source.y[lane], drop);
    const int64_t d = round_shift(source.d[lane], drop);
    if (guard < 0) {
      u[lane] += taps[t + kSolverHalf] * y;
      v[lane] += taps[t + kSolverHalf] * d;
      continue;
    }
    const TapDigits& digits = tap_digits[t + kSolverHalf];
    for (int i = 0; i < digits.count; ++i) {
      u[lane] += rounded_term(y, digits.digit[i], kSolverUShift - drop, guard);
      v[lane] += rounded_term(d, digits.digit[i], kSolverUShift - drop, guard);
    }
  }
  const int shift = guard < 0 ? kSolverUShift - drop : guard;
  int64_t total = 0;
  for (int k = 0; k < kLanes; ++k) {
    u[k] = round_shift(u[k], shift);
    v[k] = round_shift(v[k], shift);
    total += u[k];
  }

  // The total keeps the full lane parts, so their rounding below is not
  // correlated with u and adds no bias to B and C
  if (arithmetic.lane_drop > 0) {
    for (int k = 0; k < kLanes; ++k) {
      u[k] = round_shift(u[k], arithmetic.lane_drop) * (int64_t{1} << arithmetic.lane_drop);
      v[k] = round_shift(v[k], arithmetic.lane_drop) * (int64_t{1} << arithmetic.lane_drop);
    }
  }

  stats.energy += total * total;
  const int64_t sign = (phase & 1) ? -1 : 1;
  stats.alternating_u += sign * total;
  for (int k = 0; k < kLanes; ++k) {
    add_saturating(stats.b[k], total * u[k], stats.saturated);
    add_saturating(stats.c[k], total * v[k], stats.saturated);
    stats.alternating_b[k] += sign * u[k];
    stats.alternating_c[k] += sign * v[k];
  }

  if (!moment) return;
  Moments& sums = stats.moments;
  for (int m = 1; m <= kPatterns; ++m) {
    int64_t z_re, z_im, w_re, w_im;
    dft(u, m, &z_re, &z_im);
    dft(v, m, &w_re, &w_im);
    add_saturating(sums.p0[m], z_re * z_re + z_im * z_im, stats.saturated);
    add_saturating(sums.p1_re[m], z_re * w_re + z_im * w_im, stats.saturated);
    add_saturating(sums.p1_im[m], z_im * w_re - z_re * w_im, stats.saturated);
    add_saturating(sums.p2[m], w_re * w_re + w_im * w_im, stats.saturated);
  }
  ++stats.moment_count;
}

// SOLVER

bool ModelState::run_solver(const std::array<int64_t, kLanes>& power, bool gain_frozen,
                            bool skew_frozen, bool gain_final, uint64_t first, uint64_t land) {
  SolverStats& stats = solver_stats_;
  SolverLoop& loop = solver_;
  SolverReport& report = loop.report;
  const SolverSettings& settings = loop.settings;
  const bool valid = stats.window == completing_.seq && stats.counted == stats.instants &&
                     stats.instants > 0;
  ++report.windows;
  if (stats.instants > 0) report.energy = static_cast<double>(stats.energy) / stats.instants / 65536.0;
  if (stats.saturated) ++report.saturated;
  if (!valid || stats.saturated) {
    gain_frozen = true;
    skew_frozen = true;
  }
  if (settings.keep_window && valid) {
    loop.checked = stats.filling;
    loop.checked_instants = stats.instants;
    loop.checked_b = stats.b;
    loop.checked_c = stats.c;
  }

  // Average of the moments. The shift grows with the windows since a clear
  // up to moment_leak, so the first windows are averaged about evenly.
  // Clipped windows are left out.
  if (settings.moment_restart > 0 && static_cast<int64_t>(report.windows) == settings.moment_restart) {
    loop.loaded = false;
    loop.averaged = 0;
  }
  bool overrange = false;
  for (const LaneStats& lane : bank_) overrange |= lane.ovr != 0;
  if (valid && !stats.saturated && !overrange) {
    for (int m = 1; m <= kPatterns; ++m) {
      const int shift = std::min(settings.moment_leak, bit_length(loop.averaged));
      auto blend = [&](int64_t& average, int64_t value) {
        average = loop.loaded ? average + ((value - average) >> shift) : value;
      };
      blend(loop.average.p0[m], stats.moments.p0[m]);
      blend(loop.average.p1_re[m], stats.moments.p1_re[m]);
      blend(loop.average.p1_im[m], stats.moments.p1_im[m]);
      blend(loop.average.p2[m], stats.moments.p2[m]);
    }
    loop.loaded = true;
    ++loop.averaged;
  }

  // Pattern tests on the averaged moments
  int64_t p2_total = 0;
  for (int m = 1; m <= kPatterns; ++m) p2_total += loop.average.p2[m];
  std::array<bool, kPatterns + 1> solved{};
  std::array<int64_t, kPatterns + 1> p0{}, p1_re{}, p1_im{}, p2{};
  uint16_t fell_back = 0;
  for (int m = 1; m <= kPatterns; ++m) {
    const int64_t values[4] = {loop.average.p0[m], loop.average.p1_re[m], loop.average.p1_im[m],
                               loop.average.p2[m]};
    const int shift = normalizing_shift(values, 4, kSolverMomentWidth);
    p0[m] = values[0] >> shift;
    p1_re[m] = values[1] >> shift;
    p1_im[m] = values[2] >> shift;
    p2[m] = values[3] >> shift;
    const int64_t product = p0[m] * p2[m];
    const int64_t det = product - p1_re[m] * p1_re[m] - p1_im[m] * p1_im[m];
    const bool singular = product <= 0 || det < (product >> settings.det_shift);
    const bool blind = loop.average.p2[m] < (p2_total >> settings.p2_shift);
    solved[m] = loop.loaded && loop.averaged >= settings.warm_up && !singular && !blind;
    if (!solved[m]) fell_back |= static_cast<uint16_t>(1u << m);
    report.det_ratio[m] = product > 0 ? static_cast<double>(det) / static_cast<double>(product) : 0.0;
    report.p2_share[m] =
        p2_total > 0 ? static_cast<double>(loop.average.p2[m]) / static_cast<double>(p2_total) : 0.0;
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
  std::array<double, kLanes> b_double{}, c_double{};
  for (int k = 0; k < kLanes; ++k) {
    b_lanes[k] = joint[k] >> stat_shift;
    c_lanes[k] = joint[kLanes + k] >> stat_shift;
    b_double[k] = static_cast<double>(joint[k]) * std::ldexp(1.0, stat_pre) / stats.instants;
    c_double[k] = static_cast<double>(joint[kLanes + k]) * std::ldexp(1.0, stat_pre) / stats.instants;
  }

  // Held corrections, wanted less applied, in integrator units
  for (int k = 0; k < kLanes; ++k) {
    if (!loop.wanted_valid || loop.written_gain[k] != gain_integrator_[k]) {
      loop.wanted_gain[k] = gain_integrator_[k];
    }
    if (!loop.wanted_valid || loop.written_skew[k] != trim_total(k)) loop.wanted_skew[k] = trim_total(k);
  }
  loop.wanted_valid = true;
  std::array<int64_t, kLanes> held_gain{}, held_skew{};
  bool held = false;
  for (int k = 0; k < kLanes; ++k) {
    held_gain[k] = loop.wanted_gain[k] - gain_integrator_[k];
    held_skew[k] = loop.wanted_skew[k] - trim_total(k);
    held |= held_gain[k] != 0 || held_skew[k] != 0;
  }
  report.held = held;

  // Full Newton estimates for the study's trace
  for (int m = 1; m <= kPatterns; ++m) {
    const std::complex<double> b = dft_double(b_double, m);
    const std::complex<double> c = dft_double(c_double, m);
    auto solve = [&](const Moments& sums, int count, std::complex<double>* gain, std::complex<double>* skew,
                     double* ratio) {
      *gain = 0.0;
      *skew = 0.0;
      if (count <= 0 || stats.instants <= 0) return;
      const double p0 = static_cast<double>(sums.p0[m]) / count;
      const double p2 = static_cast<double>(sums.p2[m]) / count;
      const std::complex<double> p1(static_cast<double>(sums.p1_re[m]) / count,
                                    static_cast<double>(sums.p1_im[m]) / count);
      const double det = p0 * p2 - std::norm(p1);
      if (ratio != nullptr) *ratio = p0 * p2 > 0.0 ? det / (p0 * p2) : 0.0;
      if (det <= 0.0) return;
      const double factor = stats.instants / 16.0;
      *gain = (p2 * b - p1 * c) / (det * factor * 16.0);
      *skew = (p0 * c - std::conj(p1) * b) / (det * factor * 16.0);
    };
    solve(loop.average, stats.moment_count, &trace.gain[m], &trace.skew[m], nullptr);
    solve(stats.moments, stats.moment_count, &trace.window_gain[m], &trace.window_skew[m], &trace.window_det[m]);
  }

  // In-band errors for the patterns that fall back
  std::array<int64_t, kLanes> variance{};
  for (int k = 0; k < kLanes; ++k) variance[k] = power[k] - power[0];
  const int variance_shift = normalizing_shift(variance.data(), kLanes, kSolverStatWidth);
  for (int64_t& value : variance) value >>= variance_shift;
  std::array<int64_t, kLanes> msd = skew_errors();
  const int msd_shift = normalizing_shift(msd.data(), kLanes, kSolverStatWidth);
  for (int64_t& value : msd) value >>= msd_shift;

  std::array<int, kPatterns + 1> gain_re{}, gain_im{}, skew_re{}, skew_im{};
  bool gain_moved = false, skew_moved = false;
  const bool hybrid = settings.mode == SolverMode::kHybrid;
  for (int m = 1; m <= kPatterns; ++m) {
    if (solved[m]) {
      int64_t b_re, b_im, c_re, c_im;
      dft(b_lanes, m, &b_re, &b_im);
      dft(c_lanes, m, &c_re, &c_im);
      bool clamped = false;
      b_re = saturate(b_re, kSolverDftWidth, &clamped);
      b_im = saturate(b_im, kSolverDftWidth, &clamped);
      c_re = saturate(c_re, kSolverDftWidth, &clamped);
      c_im = saturate(c_im, kSolverDftWidth, &clamped);
      std::complex<double> b_held = 0.0, c_held = 0.0;
      if (held && !settings.held_in_statistics) {
        // The held lanes' part of b and c is M times their transform. The
        // data carry a gain short by the held gain and a skew coefficient
        // short by the held skew, so a = -h 2^-32 and t = +h 2^-34. With the
        // moment sums over N / 16 instants and B scaled by N, that part is
        // N (P0 A + P1 T, P1* A + P2 T) in the scale of b_lanes when moments
        // are taken every 16 instants, and moment_every / 16 times that in
        // general.
        int64_t a_re, a_im, t_re, t_im;
        dft(held_gain, m, &a_re, &a_im);
        dft(held_skew, m, &t_re, &t_im);
        using Wide = __int128;
        const Wide n = Wide{stats.instants} * settings.moment_every;
        const int shift = 34 + 4 + stat_pre + stat_shift;
        const Wide ga_re = -Wide{a_re} * 4, ga_im = -Wide{a_im} * 4;  // a in units of 2^-34
        const Wide q0 = loop.average.p0[m], q2 = loop.average.p2[m];
        const Wide q1_re = loop.average.p1_re[m], q1_im = loop.average.p1_im[m];
        const Wide hb_re = n * (q0 * ga_re + q1_re * t_re - q1_im * t_im);
        const Wide hb_im = n * (q0 * ga_im + q1_re * t_im + q1_im * t_re);
        const Wide hc_re = n * (q1_re * ga_re + q1_im * ga_im + q2 * t_re);
        const Wide hc_im = n * (q1_re * ga_im - q1_im * ga_re + q2 * t_im);
        auto scaled = [shift](Wide value) { return static_cast<int64_t>(value >> shift); };
        b_re -= scaled(hb_re);
        b_im -= scaled(hb_im);
        c_re -= scaled(hc_re);
        c_im -= scaled(hc_im);
        b_re = saturate(b_re, kSolverDftWidth, &clamped);
        b_im = saturate(b_im, kSolverDftWidth, &clamped);
        c_re = saturate(c_re, kSolverDftWidth, &clamped);
        c_im = saturate(c_im, kSolverDftWidth, &clamped);
        const double unit = std::ldexp(1.0, -38) * settings.moment_every;
        const std::complex<double> a = -4.0 * std::complex<double>(static_cast<double>(a_re), static_cast<double>(a_im));
        const std::complex<double> t(static_cast<double>(t_re), static_cast<double>(t_im));
        const std::complex<double> p1(static_cast<double>(q1_re), static_cast<double>(q1_im));
        b_held = unit * (static_cast<double>(q0) * a + p1 * t);
        c_held = unit * (std::conj(p1) * a + static_cast<double>(q2) * t);
      }
      const int64_t eg_re = saturate(p2[m] * b_re - (p1_re[m] * c_re - p1_im[m] * c_im),
                                     kSolverErrorWidth, &clamped);
      const int64_t eg_im = saturate(p2[m] * b_im - (p1_re[m] * c_im + p1_im[m] * c_re),
                                     kSolverErrorWidth, &clamped);
      const int64_t et_re = saturate(p0[m] * c_re - (p1_re[m] * b_re + p1_im[m] * b_im),
                                     kSolverErrorWidth, &clamped);
      const int64_t et_im = saturate(p0[m] * c_im - (p1_re[m] * b_im - p1_im[m] * b_re),
                                     kSolverErrorWidth, &clamped);
      gain_re[m] = sign_of(eg_re);
      gain_im[m] = m == kPatterns ? 0 : sign_of(eg_im);
      skew_re[m] = sign_of(et_re);
      skew_im[m] = m == kPatterns ? 0 : sign_of(et_im);

      // Double-precision evaluation of the same solve
      const std::complex<double> b = dft_double(b_double, m) - b_held;
      const std::complex<double> c = dft_double(c_double, m) - c_held;
      const double d0 = static_cast<double>(loop.average.p0[m]);
      const double d2 = static_cast<double>(loop.average.p2[m]);
      const std::complex<double> d1(static_cast<double>(loop.average.p1_re[m]),
                                    static_cast<double>(loop.average.p1_im[m]));
      const std::complex<double> eg = d2 * b - d1 * c;
      const std::complex<double> et = d0 * c - std::conj(d1) * b;
      const double eg_scale = std::abs(d2 * b) + std::abs(d1 * c);
      const double et_scale = std::abs(d0 * c) + std::abs(d1 * b);
      auto compare = [&](int fixed, double exact, double scale) {
        if (std::fabs(exact) <= 1e-4 * scale) return;
        ++report.sign_checks;
        if (fixed != sign_of(exact)) ++report.sign_mismatches;
      };
      compare(gain_re[m], eg.real(), eg_scale);
      compare(skew_re[m], et.real(), et_scale);
      if (m != kPatterns) {
        compare(gain_im[m], eg.imag(), eg_scale);
        compare(skew_im[m], et.imag(), et_scale);
      }
      gain_moved = true;
      skew_moved = true;

      // Newton estimate of the skew pattern, fs rms over the lanes
      if (static_cast<int64_t>(report.windows) > settings.noise_from && stats.moment_count > 0) {
        const double per_instant = 1.0 / stats.moment_count;
        const double det = (d0 * d2 - std::norm(d1)) * per_instant * per_instant;
        const std::complex<double> skew = 16.0 / stats.instants * et * per_instant / det;
        const double lane_rms = (m == kPatterns ? 1.0 : std::sqrt(2.0)) / kLanes * kSamplePeriodFs;
        report.newton_mean_re[m] += skew.real() * lane_rms;
        report.newton_mean_im[m] += skew.imag() * lane_rms;
        report.newton_square[m] += std::norm(skew) * lane_rms * lane_rms;
        if (m == kPatterns) ++report.noise_windows;
      }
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

  trace.gain_frozen = gain_frozen;
  trace.skew_frozen = skew_frozen;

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
      move_trim(k, trim_q_[k], fine, first, land);

      // When the held part is removed through the moments, only a lane at a
      // code limit holds its correction, and one still stepping its code
      // follows the clamp. The moments' error times a large transient hold
      // misleads the nearly singular patterns.
      const int64_t excess = wanted[k] - trim_total(k);
      const bool at_limit = (excess > 0 && trim_q_[k] == kDtcMax) || (excess < 0 && trim_q_[k] == kDtcMin);
      if (!settings.held_in_statistics && !at_limit) wanted[k] = trim_total(k);
    }
    const uint32_t gear_windows = config_field(kSkewGear, 0, 16);
    const int final_exp = static_cast<int>(config_field(kSkewStep, 8, 5));
    if (gear_windows != 0 && ++skew_gear_.count >= gear_windows) {
      skew_gear_.count = 0;
      if (skew_gear_.exp > final_exp) --skew_gear_.exp;
    }
  }
  for (int k = 0; k < kLanes; ++k) {
    loop.written_gain[k] = gain_integrator_[k];
    loop.written_skew[k] = trim_total(k);
    loop.statistics_gain[k] = (loop.wanted_gain[k] - gain_integrator_[k]) >> 12;
    loop.statistics_skew[k] = (loop.wanted_skew[k] - trim_total(k)) >> 12;
  }
  if (gain_frozen && skew_frozen) ++report.frozen;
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
  const int decimation = solver_.settings.decimation;
  const int64_t count = static_cast<int64_t>(beats.size());

  // Lane parts of u and v at every instant, in double precision from the
  // kept y and d. With y' = y (1 + a_k) + t_k d on lane k's samples, u is
  // exactly u + sum of a_k u_k + t_k v_k, so the energy is one quadratic.
  std::vector<std::array<double, kLanes>> lane_u(instants), lane_v(instants);
  for (int i = 0; i < instants; ++i) {
    const int per_beat = solver_.settings.per_beat;
    const int64_t beat = kSolverMargin + static_cast<int64_t>(i / per_beat) * decimation;
    const int64_t j = beat * kLanes + instant_phase(i, per_beat);
    std::array<double, kLanes> u{}, v{};
    for (int s = -kSolverHalf; s <= kSolverHalf; ++s) {
      const int64_t n = j + s;
      if (n < 0 || n / kLanes >= count) continue;
      const SolverBeat& source = beats[static_cast<size_t>(n / kLanes)];
      const int lane = static_cast<int>(n % kLanes);
      const double tap = static_cast<double>(solver_taps()[s + kSolverHalf]) / (1 << kSolverUShift);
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
