#pragma once

#include <array>
#include <cstdint>

namespace stats {

constexpr int kLanes = 16;
constexpr int kFields = 8;
constexpr int kAccBits = 56;
constexpr __int128 kAccMax = (__int128(1) << (kAccBits - 1)) - 1;
constexpr __int128 kAccMin = -(__int128(1) << (kAccBits - 1));

enum Field { kSum, kPower, kMsd, kSens, kOobB, kOobC, kOvr, kSat };

struct Beat {
  std::array<int16_t, kLanes> sample{};
  uint16_t ovr = 0;
  bool win_start = false;
  bool win_last = false;
  bool win_abort = false;
};

// Exact sum that stops on the bound it first crosses
struct Accumulator {
  __int128 value = 0;
  bool sat = false;

  void add(__int128 term) {
    if (sat) return;
    value += term;
    if (value > kAccMax) {
      value = kAccMax;
      sat = true;
    } else if (value < kAccMin) {
      value = kAccMin;
      sat = true;
    }
  }
};

struct LaneResult {
  std::array<Accumulator, 4> acc{};  // sum, power, msd, sens
  uint32_t ovr = 0;

  uint64_t read(int field) const {
    const uint64_t mask = (uint64_t(1) << kAccBits) - 1;
    if (field <= kSens) return uint64_t(acc[field].value) & mask;
    if (field == kOvr) return ovr;
    if (field == kSat) {
      uint64_t flags = 0;
      for (int i = 0; i < 4; i++) flags |= uint64_t(acc[i].sat) << i;
      return flags;
    }
    return 0;
  }
};

using WindowResult = std::array<LaneResult, kLanes>;

// Sums of one window per lane. A beat is taken in when the next one arrives,
// because lane 15 needs y[n+1].
class Model {
 public:
  void reset() {
    held_valid_ = false;
    prev_valid_ = false;
    open_ = false;
  }

  // Returns true when the held beat completed a window
  bool push(const Beat& beat, WindowResult* done) {
    bool completed = false;
    if (held_valid_) completed = take(beat.sample[0], done);
    prev_valid_ = held_valid_;
    prev_last_ = held_.sample[kLanes - 1];
    held_ = beat;
    held_valid_ = true;
    return completed;
  }

 private:
  bool take(int next_first, WindowResult* done) {
    const Beat& beat = held_;
    bool in_window = !beat.win_abort && (beat.win_start || open_);
    open_ = in_window && !beat.win_last;
    if (!in_window) return false;
    if (beat.win_start) work_ = WindowResult{};

    for (int lane = 0; lane < kLanes; lane++) {
      int64_t y = beat.sample[lane];
      int64_t before = lane > 0 ? beat.sample[lane - 1] : (prev_valid_ ? prev_last_ : 0);
      int64_t after = lane < kLanes - 1 ? beat.sample[lane + 1] : next_first;
      LaneResult& r = work_[lane];
      r.acc[kSum].add(y);
      r.acc[kPower].add(y * y);
      r.acc[kMsd].add((y - before) * (y - before));
      r.acc[kSens].add((after - before) * (after - before));
      r.ovr += (beat.ovr >> lane) & 1;
    }

    if (!beat.win_last) return false;
    *done = work_;
    return true;
  }

  Beat held_;
  bool held_valid_ = false;
  int16_t prev_last_ = 0;
  bool prev_valid_ = false;
  bool open_ = false;
  WindowResult work_{};
};

}  // namespace stats
