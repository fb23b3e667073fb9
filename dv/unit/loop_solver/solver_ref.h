#pragma once

#include <algorithm>
#include <array>
#include <cstdint>

// Fixed-point reference of the solver as the interface specification states
// it under Out-of-band solver, with held corrections in the statistics path.

namespace solver_ref {

using i64 = int64_t;
using u64 = uint64_t;
using i128 = __int128;

constexpr int kLanes = 16;
constexpr int kPatterns = 8;
constexpr int kTwiddleShift = 14;
constexpr int kGradientWidth = 70;
constexpr int kStatWidth = 24;
constexpr int kMomentWidth = 24;
constexpr int kDftWidth = 28;
constexpr int kErrorWidth = 56;
constexpr int kWantedWidth = 36;
constexpr int kGainIntegratorWidth = 28;
constexpr int kSkewIntegratorWidth = 32;
constexpr int kHeldWidth = 16;
constexpr int kAccWidth = 56;
constexpr int kBandShift = 7;
constexpr int kCapShift = 3;
constexpr i64 kSigmaLimit = (i64{1} << 31) - 1;

// R[m], taken off DET_SHIFT for the resolution threshold of pattern m
constexpr std::array<int, kPatterns + 1> kResolutionMargin = {0, 0, 2, 2, 3, 4, 5, 7, 9};

inline int resolution_shift(int det_shift, int m) { return std::max(0, det_shift - kResolutionMargin[m]); }

constexpr std::array<i64, 16> kTwiddleCos = {16384,  15137,  11585,  6270,  0,     -6270, -11585, -15137,
                                             -16384, -15137, -11585, -6270, 0,     6270,  11585,  15137};
constexpr std::array<i64, 16> kTwiddleSin = {0,     6270,   11585,  15137,  16384,  15137,  11585,  6270,
                                             0,     -6270,  -11585, -15137, -16384, -15137, -11585, -6270};

// Readout map
constexpr int kAddrB = 0;
constexpr int kAddrC = 16;
constexpr int kAddrAltB = 32;
constexpr int kAddrAltC = 48;
constexpr int kAddrAltU = 64;
constexpr int kAddrCount = 65;
constexpr int kAddrMoment = 72;
constexpr int kAddrs = kAddrMoment + 4 * kPatterns;

enum Mode { kStatistics = 0, kHybrid = 1, kOutOfBand = 2, kReserved = 3 };

struct Config {
  int mode = kHybrid;
  bool trim_only = false;
  bool gain_en = true, skew_en = true, trim_en = true;
  int gain_leak = 0, skew_leak = 0;
  int det_shift = 15, p2_shift = 10, moment_leak = 6, warm_up = 8;
};

struct Window {
  std::array<i64, kAddrs> bank{};
  bool valid = true;
  unsigned sat = 0;  // {moment, B or C}
  bool overrange = false;
  bool gain_frozen = false, skew_frozen = false, gain_final = false;
  std::array<i64, kLanes> variance{}, msd{};
  int gain_exp = 0, skew_exp = 0;
};

// What one solve sends out
struct Outcome {
  bool gain_write = false;
  std::array<i64, kLanes> gain{};
  bool skew_load = false;
  std::array<i64, kLanes> total{};
  bool limit = false;
  unsigned fallback = 0;  // bit m - 1
  // Reasons, for the testbench's tally only
  bool overflow = false;
  bool warming = false;
  unsigned unresolved = 0;  // patterns that fail their own resolution test
  unsigned blind = 0;
  unsigned band_short = 0;  // patterns whose band fails, so every pattern falls back
  std::array<i64, kPatterns + 1> det{}, threshold{}, sigma{};
};

inline i64 saturate(i64 value, int width, bool* clamped) {
  const i64 high = (i64{1} << (width - 1)) - 1;
  const i64 low = -high - 1;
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

inline i64 round_shift(i64 value, int shift) {
  if (shift <= 0) return value;
  return (value + (i64{1} << (shift - 1))) >> shift;
}

inline int bit_length(i64 value) {
  uint64_t magnitude = static_cast<uint64_t>(value < 0 ? -value : value);
  int length = 0;
  while (magnitude != 0) {
    ++length;
    magnitude >>= 1;
  }
  return length;
}

inline int sign_of(i64 value) { return (value > 0) - (value < 0); }

inline int normalizing_shift(const i64* values, int count, int width) {
  int length = 0;
  for (int i = 0; i < count; ++i) length = std::max(length, bit_length(values[i]));
  return std::max(0, length - (width - 1));
}

inline void dft(const std::array<i64, kLanes>& x, int m, i64* re, i64* im) {
  i64 sum_re = 0, sum_im = 0;
  for (int k = 0; k < kLanes; ++k) {
    sum_re += x[k] * kTwiddleCos[(m * k) & 15];
    sum_im -= x[k] * kTwiddleSin[(m * k) & 15];
  }
  *re = round_shift(sum_re, kTwiddleShift);
  *im = round_shift(sum_im, kTwiddleShift);
}

inline std::array<i64, kLanes> inverse_steps(const std::array<int, kPatterns + 1>& re,
                                             const std::array<int, kPatterns + 1>& im, int e) {
  std::array<i64, kLanes> step{};
  for (int k = 0; k < kLanes; ++k) {
    i64 sum = 0;
    for (int m = 1; m <= kPatterns; ++m) {
      sum += re[m] * kTwiddleCos[(m * k) & 15] - im[m] * kTwiddleSin[(m * k) & 15];
    }
    step[k] = (sum * (i64{1} << e)) >> kTwiddleShift;
  }
  const i64 reference = step[0];
  for (i64& value : step) value -= reference;
  return step;
}

// The trim's clamp of a loaded total around the lane's code
inline i64 trim_clamp(i64 total, i64 code_part) {
  bool clamped = false;
  return code_part + saturate(total - code_part, 28, &clamped);
}

inline i64 sign_extend(i64 value, int width) {
  const int unused = 64 - width;
  return static_cast<i64>(static_cast<uint64_t>(value) << unused) >> unused;
}

// An averaged P0 or P2 enters the 59-bit sums as its 56-bit word read unsigned
inline u64 unsigned_word(i64 value) { return static_cast<u64>(value) & ((u64{1} << kAccWidth) - 1); }

// Sum of the eight words, and the same sum with each term capped at an
// eighth of it
inline u64 capped_sum(const std::array<i64, kPatterns + 1>& values, u64* total) {
  *total = 0;
  for (int m = 1; m <= kPatterns; ++m) *total += unsigned_word(values[m]);
  const u64 cap = *total >> kCapShift;
  u64 capped = 0;
  for (int m = 1; m <= kPatterns; ++m) capped += std::min(unsigned_word(values[m]), cap);
  return capped;
}

class Solver {
 public:
  struct Moments {
    std::array<i64, kPatterns + 1> p0{}, p1_re{}, p1_im{}, p2{};
  };

  Moments average{};
  bool loaded = false;
  int averaged = 0;
  std::array<i64, kLanes> wanted_gain{}, wanted_skew{}, written_gain{}, written_skew{};
  bool wanted_valid = false;
  std::array<i64, kLanes> held_gain{}, held_skew{};
  unsigned held_lanes = 0;
  unsigned fallback = 0;

  // The wanted values reload on the next solve and nothing is held until
  // then. SOLVER_STATUS keeps its bits.
  void clear() {
    loaded = false;
    averaged = 0;
    wanted_valid = false;
    held_gain.fill(0);
    held_skew.fill(0);
  }

  // The solve up to the writes. applied_gain and applied_total are the
  // integrators and trim totals as the solve starts.
  Outcome run(const Window& w, const Config& cfg, const std::array<i64, kLanes>& applied_gain,
              const std::array<i64, kLanes>& applied_total) {
    Outcome out;
    bool gain_frozen = w.gain_frozen || !cfg.gain_en;
    bool skew_frozen = w.skew_frozen;
    const bool saturated = w.sat != 0;
    const bool valid = w.valid;
    if (!valid || saturated) {
      gain_frozen = true;
      skew_frozen = true;
    }

    // Moment average
    if (valid && !saturated && !w.overrange) {
      for (int m = 1; m <= kPatterns; ++m) {
        const int shift = std::min(cfg.moment_leak, bit_length(averaged));
        auto blend = [&](i64& avg, i64 value) { avg = loaded ? avg + ((value - avg) >> shift) : value; };
        const int base = kAddrMoment + 4 * (m - 1);
        blend(average.p0[m], sign_extend(w.bank[base + 0], kAccWidth));
        blend(average.p1_re[m], sign_extend(w.bank[base + 1], kAccWidth));
        blend(average.p1_im[m], sign_extend(w.bank[base + 2], kAccWidth));
        blend(average.p2[m], sign_extend(w.bank[base + 3], kAccWidth));
      }
      loaded = true;
      ++averaged;
    }

    // Fallback tests
    u64 band_total = 0, power_total = 0;
    const u64 band_capped = capped_sum(average.p0, &band_total);
    const u64 power_capped = capped_sum(average.p2, &power_total);
    std::array<bool, kPatterns + 1> solved{};
    std::array<i64, kPatterns + 1> p0{}, p1_re{}, p1_im{}, p2{};
    for (int m = 1; m <= kPatterns; ++m) {
      const unsigned bit = 1u << (m - 1);
      if (unsigned_word(average.p0[m]) < band_total >> kBandShift) out.band_short |= bit;
      if (unsigned_word(average.p2[m]) < power_capped >> cfg.p2_shift) out.blind |= bit;

      const i64 values[4] = {average.p0[m], average.p1_re[m], average.p1_im[m], average.p2[m]};
      const int shift = normalizing_shift(values, 4, kMomentWidth);
      p0[m] = values[0] >> shift;
      p1_re[m] = values[1] >> shift;
      p1_im[m] = values[2] >> shift;
      p2[m] = values[3] >> shift;
      out.sigma[m] = static_cast<i64>(std::min<u64>(band_capped >> shift, kSigmaLimit));
      out.det[m] = p0[m] * p2[m] - p1_re[m] * p1_re[m] - p1_im[m] * p1_im[m];
      out.threshold[m] = (p2[m] * out.sigma[m]) >> resolution_shift(cfg.det_shift, m);
      if (!(p2[m] > 0 && out.det[m] >= out.threshold[m])) out.unresolved |= bit;
    }
    for (int m = 1; m <= kPatterns; ++m) {
      const unsigned bit = 1u << (m - 1);
      const bool own = ((out.unresolved | out.blind) & bit) == 0;
      solved[m] = loaded && averaged >= cfg.warm_up && out.band_short == 0 && own;
      if (!solved[m]) out.fallback |= bit;
    }

    out.warming = !loaded || averaged < cfg.warm_up;

    // Gradient less its Nyquist component, times N
    const i64 instants = w.bank[kAddrCount];
    std::array<i64, 2 * kLanes> joint{};
    const int stat_pre = instants > 0 ? bit_length(instants) + 1 : 0;
    const i128 alt_u = sign_extend(w.bank[kAddrAltU], kAccWidth);
    for (int k = 0; k < kLanes; ++k) {
      const i128 n = instants;
      const i128 b = n * sign_extend(w.bank[kAddrB + k], kAccWidth) -
                     alt_u * sign_extend(w.bank[kAddrAltB + k], kAccWidth);
      const i128 c = n * sign_extend(w.bank[kAddrC + k], kAccWidth) -
                     alt_u * sign_extend(w.bank[kAddrAltC + k], kAccWidth);
      const i128 limit = static_cast<i128>(1) << (kGradientWidth - 1);
      if (b >= limit || b < -limit || c >= limit || c < -limit) {
        gain_frozen = true;
        skew_frozen = true;
        out.overflow = true;
      }
      joint[k] = static_cast<i64>(b >> stat_pre);
      joint[kLanes + k] = static_cast<i64>(c >> stat_pre);
    }
    const int stat_shift = normalizing_shift(joint.data(), 2 * kLanes, kStatWidth);
    std::array<i64, kLanes> b_lanes{}, c_lanes{};
    for (int k = 0; k < kLanes; ++k) {
      b_lanes[k] = joint[k] >> stat_shift;
      c_lanes[k] = joint[kLanes + k] >> stat_shift;
    }

    // Wanted values reload when the applied ones moved
    for (int k = 0; k < kLanes; ++k) {
      if (!wanted_valid || written_gain[k] != applied_gain[k]) wanted_gain[k] = applied_gain[k];
      if (!wanted_valid || written_skew[k] != applied_total[k]) wanted_skew[k] = applied_total[k];
    }
    wanted_valid = true;

    // In-band errors
    std::array<i64, kLanes> variance = w.variance;
    const int variance_shift = normalizing_shift(variance.data(), kLanes, kStatWidth);
    for (i64& value : variance) value >>= variance_shift;
    std::array<i64, kLanes> msd = w.msd;
    const int msd_shift = normalizing_shift(msd.data(), kLanes, kStatWidth);
    for (i64& value : msd) value >>= msd_shift;

    std::array<int, kPatterns + 1> gain_re{}, gain_im{}, skew_re{}, skew_im{};
    bool gain_moved = false, skew_moved = false;
    const bool hybrid = cfg.mode != kOutOfBand;
    for (int m = 1; m <= kPatterns; ++m) {
      if (solved[m]) {
        i64 b_re, b_im, c_re, c_im;
        dft(b_lanes, m, &b_re, &b_im);
        dft(c_lanes, m, &c_re, &c_im);
        bool clamped = false;
        b_re = saturate(b_re, kDftWidth, &clamped);
        b_im = saturate(b_im, kDftWidth, &clamped);
        c_re = saturate(c_re, kDftWidth, &clamped);
        c_im = saturate(c_im, kDftWidth, &clamped);
        const i64 eg_re = saturate(p2[m] * b_re - (p1_re[m] * c_re - p1_im[m] * c_im), kErrorWidth, &clamped);
        const i64 eg_im = saturate(p2[m] * b_im - (p1_re[m] * c_im + p1_im[m] * c_re), kErrorWidth, &clamped);
        const i64 et_re = saturate(p0[m] * c_re - (p1_re[m] * b_re + p1_im[m] * b_im), kErrorWidth, &clamped);
        const i64 et_im = saturate(p0[m] * c_im - (p1_re[m] * b_im - p1_im[m] * b_re), kErrorWidth, &clamped);
        gain_re[m] = sign_of(eg_re);
        gain_im[m] = m == kPatterns ? 0 : sign_of(eg_im);
        skew_re[m] = sign_of(et_re);
        skew_im[m] = m == kPatterns ? 0 : sign_of(et_im);
        gain_moved = true;
        skew_moved = true;
      } else if (hybrid) {
        i64 re, im;
        dft(variance, m, &re, &im);
        gain_re[m] = sign_of(re);
        gain_im[m] = m == kPatterns ? 0 : sign_of(im);
        gain_moved = true;
        if (w.gain_final) {
          dft(msd, m, &re, &im);
          skew_re[m] = sign_of(re);
          skew_im[m] = m == kPatterns ? 0 : sign_of(im);
          skew_moved = true;
        }
      }
    }

    bool limit = false;
    if (!gain_frozen && gain_moved) {
      const std::array<i64, kLanes> step = inverse_steps(gain_re, gain_im, w.gain_exp);
      for (int k = 1; k < kLanes; ++k) {
        const i64 leak = cfg.gain_leak == 0 ? 0 : wanted_gain[k] >> cfg.gain_leak;
        wanted_gain[k] = saturate(wanted_gain[k] - leak - step[k], kWantedWidth, &limit);
      }
      const auto [low, high] = std::minmax_element(wanted_gain.begin(), wanted_gain.end());
      const i64 midrange = (*low + *high) >> 1;
      out.gain_write = true;
      for (int k = 0; k < kLanes; ++k) {
        wanted_gain[k] = saturate(wanted_gain[k] - midrange, kWantedWidth, &limit);
        out.gain[k] = saturate(wanted_gain[k], kGainIntegratorWidth, &limit);
      }
    }

    const bool skew_enable = cfg.skew_en && (!cfg.trim_only || cfg.trim_en);
    if (skew_enable && !skew_frozen && skew_moved) {
      const std::array<i64, kLanes> step = inverse_steps(skew_re, skew_im, w.skew_exp);
      for (int k = 1; k < kLanes; ++k) {
        const i64 leak = cfg.skew_leak == 0 ? 0 : wanted_skew[k] >> cfg.skew_leak;
        wanted_skew[k] = saturate(wanted_skew[k] - leak + step[k], kWantedWidth, &limit);
      }
      const auto [low, high] = std::minmax_element(wanted_skew.begin(), wanted_skew.end());
      const i64 midrange = (*low + *high) >> 1;
      out.skew_load = true;
      for (int k = 0; k < kLanes; ++k) {
        wanted_skew[k] = saturate(wanted_skew[k] - midrange, kWantedWidth, &limit);
        out.total[k] = saturate(wanted_skew[k], kSkewIntegratorWidth, &limit);
      }
    }
    out.limit = limit;
    fallback = out.fallback;
    return out;
  }

  // Held parts once the integrators and the trim have taken the solve
  void settle(const std::array<i64, kLanes>& gain, const std::array<i64, kLanes>& total) {
    held_lanes = 0;
    for (int k = 0; k < kLanes; ++k) {
      written_gain[k] = gain[k];
      written_skew[k] = total[k];
      bool clamped = false;
      held_gain[k] = saturate((wanted_gain[k] - gain[k]) >> 12, kHeldWidth, &clamped);
      held_skew[k] = saturate((wanted_skew[k] - total[k]) >> 12, kHeldWidth, &clamped);
      if (wanted_gain[k] != gain[k] || wanted_skew[k] != total[k]) held_lanes |= 1u << k;
    }
  }

  // A solve cancelled after its start keeps only the reload of the wanted values
  void reload_only(const std::array<i64, kLanes>& applied_gain, const std::array<i64, kLanes>& applied_total) {
    for (int k = 0; k < kLanes; ++k) {
      if (!wanted_valid || written_gain[k] != applied_gain[k]) wanted_gain[k] = applied_gain[k];
      if (!wanted_valid || written_skew[k] != applied_total[k]) wanted_skew[k] = applied_total[k];
    }
    wanted_valid = true;
  }
};

}  // namespace solver_ref
