#pragma once

#include <array>
#include <cstdint>
#include <cstdlib>
#include <vector>

#include "../../model/model_solver_taps.h"
#include "sol_model.h"

namespace sol {

constexpr int kHalf = 96;
constexpr int kOperandDrop = 2;
constexpr int kTermShift = 6;
constexpr int kGuard = 4;

// Differentiators at 2^-15, taps 1 to L: the statistics' own 33-tap one, and
// the skew filter's 15-tap one with which trim-only removes c
constexpr std::array<int64_t, 16> kStatDiffTap = {32473, -15801, 10064, -7076, 5203, -3903, 2946, -2215,
                                                  1648,  -1204,  859,   -591,  389,  -239,  130,  -42};
constexpr std::array<int64_t, 7> kTrimDiffTap = {32210, -15289, 9333, -6174, 4228, -3383, 1648};

// One beat at the statistics tap, with what the ports carry on its cycle
struct TapBeat {
  std::array<int64_t, kLanes> y{};
  std::array<int64_t, kLanes> deriv{};  // skew filter's d, corrector only
  std::array<int64_t, kLanes> c{};  // trim-only coefficient in effect for the beat
  std::array<int64_t, kLanes> held_gain{};
  std::array<int64_t, kLanes> held_skew{};
  bool start = false;
  bool last = false;
  bool abort = false;
  int log2 = 12;
};

inline int64_t saturate(int64_t value, int width) {
  const int64_t high = (int64_t(1) << (width - 1)) - 1;
  if (value > high) return high;
  if (value < -high - 1) return -high - 1;
  return value;
}

// Statistics path, lane parts of G and window sums, written from the model's
// solver_feed and solver_instant
class Chain {
 public:
  explicit Chain(bool trim_only) : trim_only_(trim_only) {
    for (size_t t = 0; t < bdl::kSolverTap.size(); ++t) {
      int64_t value = bdl::kSolverTap[t];
      for (int position = 0; value != 0; ++position, value >>= 1) {
        if ((value & 1) == 0) continue;
        const int sign = (value & 2) ? -1 : 1;
        value -= sign;
        digits_[t].push_back(sign * (position + 1));
      }
    }
  }

  void reset() {
    beats_.clear();
    y_.clear();
    d_.clear();
    base_ = 0;
    open_ = false;
  }

  // Returns true when the beat completed a window
  bool push(const TapBeat& beat, Result* done) {
    const uint64_t index = base_ + beats_.size();
    beats_.push_back(beat);
    y_.push_back(beat.y);
    d_.push_back(trim_only_ ? Row{} : beat.deriv);
    if (trim_only_) {
      if (index >= 1) trim_path(index - 1);
      if (index >= 2) derivative(index - 2, view(y_, index - 2), kStatDiffTap.data(), int(kStatDiffTap.size()));
    } else {
      held(index);
      if (index >= 2) derivative(index - 1, view(y_, index - 1), kStatDiffTap.data(), int(kStatDiffTap.size()));
    }

    const bool in_window = !beat.abort && (beat.start || open_);
    open_ = in_window && !beat.last;
    if (in_window && beat.start) {
      first_ = index;
      prune(index);
    }
    if (!in_window || !beat.last) return false;
    *done = window(first_, index);
    return true;
  }

 private:
  using Row = std::array<int64_t, kLanes>;

  // Only the beats that a window's filters reach are kept
  void prune(uint64_t first) {
    const uint64_t keep = first > 8 ? first - 8 : 0;
    if (keep <= base_) return;
    const size_t drop = size_t(keep - base_);
    beats_.erase(beats_.begin(), beats_.begin() + long(drop));
    y_.erase(y_.begin(), y_.begin() + long(drop));
    d_.erase(d_.begin(), d_.begin() + long(drop));
    base_ = keep;
  }

  TapBeat& tap(uint64_t beat) { return beats_[size_t(beat - base_)]; }
  const TapBeat& tap(uint64_t beat) const { return beats_[size_t(beat - base_)]; }
  Row& row(std::vector<Row>& rows, uint64_t beat) { return rows[size_t(beat - base_)]; }
  const Row& row(const std::vector<Row>& rows, uint64_t beat) const { return rows[size_t(beat - base_)]; }

  // Rows of the beats around one beat, zero before the stream
  std::array<Row, 3> view(const std::vector<Row>& rows, uint64_t beat) const {
    std::array<Row, 3> result{};
    if (beat >= 1) result[0] = row(rows, beat - 1);
    result[1] = row(rows, beat);
    result[2] = row(rows, beat + 1);
    return result;
  }

  static int64_t derivative_of(const std::array<Row, 3>& rows, int lane, const int64_t* taps, int half) {
    const int n = kLanes + lane;
    int64_t a = 0;
    for (int i = 1; i <= half; ++i) {
      a += taps[i - 1] * (rows[size_t((n + i) / kLanes)][size_t((n + i) % kLanes)] -
                          rows[size_t((n - i) / kLanes)][size_t((n - i) % kLanes)]);
    }
    return saturate((a + (int64_t(1) << 14)) >> 15, 18);
  }

  void derivative(uint64_t beat, const std::array<Row, 3>& rows, const int64_t* taps, int half) {
    for (int k = 0; k < kLanes; ++k) row(d_, beat)[k] = derivative_of(rows, k, taps, half);
  }

  // Held values are taken on a window's first beat
  void held(uint64_t beat) {
    if (tap(beat).start) {
      held_gain_ = tap(beat).held_gain;
      held_skew_ = tap(beat).held_skew;
    }
    for (int k = 0; k < kLanes; ++k) {
      const int64_t y = row(y_, beat)[k];
      const int64_t value = y + ((y * held_gain_[k] + (int64_t(1) << 19)) >> 20) -
                            ((held_skew_[k] * row(d_, beat)[k] + (int64_t(1) << 21)) >> 22);
      row(y_, beat)[k] = saturate(value, 16);
    }
  }

  // Trim-only forms the skew filter's d from its output and applies c, then
  // the held values. Its regressor is the 33-tap one, a beat later.
  void trim_path(uint64_t beat) {
    std::array<Row, 3> raw{};
    if (beat >= 1) raw[0] = tap(beat - 1).y;
    raw[1] = tap(beat).y;
    raw[2] = tap(beat + 1).y;
    for (int k = 0; k < kLanes; ++k) {
      const int64_t d = derivative_of(raw, k, kTrimDiffTap.data(), int(kTrimDiffTap.size()));
      const int64_t c = tap(beat).c[k];
      row(d_, beat)[k] = d;
      row(y_, beat)[k] = saturate(tap(beat).y[k] - ((c * d + (int64_t(1) << 21)) >> 22), 16);
    }
    held(beat);
  }

  Parts parts(uint64_t beat, int turn) const {
    Parts result;
    for (int part = 0; part < 2; ++part) {
      const int64_t j = int64_t(beat) * kLanes + ((turn + 8 * part) & 15);
      Row u{}, v{};
      for (int t = -kHalf; t <= kHalf; ++t) {
        const int64_t n = j + t;
        if (n < 0) continue;
        const int lane = int(n % kLanes);
        const int64_t y = round_shift(row(y_, uint64_t(n / kLanes))[size_t(lane)], kOperandDrop);
        const int64_t d = round_shift(row(d_, uint64_t(n / kLanes))[size_t(lane)], kOperandDrop);
        for (int digit : digits_[size_t(t + kHalf)]) {
          const int position = std::abs(digit) - 1;
          u[size_t(lane)] += round_shift((digit > 0 ? y : -y) * (int64_t(1) << position), kTermShift);
          v[size_t(lane)] += round_shift((digit > 0 ? d : -d) * (int64_t(1) << position), kTermShift);
        }
      }
      int64_t total = 0;
      for (int k = 0; k < kLanes; ++k) {
        u[k] = round_shift(u[k], kGuard);
        v[k] = round_shift(v[k], kGuard);
        total += u[k];
        result.uk[part][k] = round_shift(u[k], kLaneDrop);
        result.vk[part][k] = round_shift(v[k], kLaneDrop);
      }
      result.u[part] = total;
    }
    return result;
  }

  Result window(uint64_t first, uint64_t last) const {
    Sums sums;
    Result result;
    const int log2 = tap(first).log2;
    const int instants = instant_count(log2);
    for (uint64_t b = first; b <= last; ++b) {
      const int64_t offset = int64_t(b - first) - kMargin;
      Parts beat_parts;
      if (offset >= 0 && offset * 2 < instants) beat_parts = parts(b, int(offset & 15));
      sums.push(b == first, b == last, false, log2, beat_parts, &result);
    }
    return result;
  }

  bool trim_only_;
  std::array<std::vector<int>, 2 * kHalf + 1> digits_;
  std::vector<TapBeat> beats_;
  std::vector<Row> y_;
  std::vector<Row> d_;
  uint64_t base_ = 0;
  std::array<int64_t, kLanes> held_gain_{};
  std::array<int64_t, kLanes> held_skew_{};
  bool open_ = false;
  uint64_t first_ = 0;
};

}  // namespace sol
