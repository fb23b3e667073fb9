#pragma once

#include <array>
#include <cstdint>
#include <deque>

namespace stats {

constexpr int kLanes = 16;
constexpr int kFields = 8;
constexpr int kAccBits = 56;
constexpr int kAccumulators = 4;  // sum, power, msd, sens
constexpr __int128 kAccMax = (__int128(1) << (kAccBits - 1)) - 1;
constexpr __int128 kAccMin = -(__int128(1) << (kAccBits - 1));

enum Field { kSum, kPower, kMsd, kSens, kOobB, kOobC, kOvr, kSat };

struct Beat {
  std::array<int16_t, kLanes> sample{};
  std::array<int32_t, kLanes> deriv{};  // 18-bit signed
  uint32_t side = 0;  // marker, realign, update and commit bits as driven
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

// The lanes' own fields. OOB_B, OOB_C and bits 4 and 5 of the flags are the
// solver's and are filled in by the testbench.
struct LaneResult {
  std::array<Accumulator, kAccumulators> acc{};
  uint32_t ovr = 0;

  uint64_t read(int field) const {
    const uint64_t mask = (uint64_t(1) << kAccBits) - 1;
    if (field < kAccumulators) return uint64_t(acc[field].value) & mask;
    if (field == kOvr) return ovr;
    if (field == kSat) {
      uint64_t flags = 0;
      for (int i = 0; i < kAccumulators; i++) flags |= uint64_t(acc[i].sat) << i;
      return flags;
    }
    return 0;
  }
};

using WindowResult = std::array<LaneResult, kLanes>;

// Sums of one window per lane. A beat is taken in when the beat after it
// arrives, which brings y[n+1] of lane 15. Beats before the first one after
// reset count as zero.
class Model {
 public:
  void reset() {
    history_.clear();
    for (int i = 0; i < kSide; i++) history_.push_back(Slot{});
    open_ = false;
  }

  // Returns true when a beat completed a window, with the arrival number of
  // its last beat
  bool push(const Beat& beat, uint64_t arrival, WindowResult* done, uint64_t* last_arrival) {
    history_.push_back(Slot{beat, true, arrival});
    if (history_.size() < 2 * kSide + 1) return false;
    while (history_.size() > 2 * kSide + 1) history_.pop_front();
    const Slot& centre = history_[kSide];
    if (!centre.valid) return false;
    bool completed = take(done);
    *last_arrival = centre.arrival;
    return completed;
  }

 private:
  static constexpr int kSide = 1;

  struct Slot {
    Beat beat;
    bool valid = false;
    uint64_t arrival = 0;
  };

  int64_t y_at(int offset) const {
    // offset in samples from lane 0 of the centre beat
    int beat = kSide + (offset >= 0 ? offset / kLanes : -((-offset + kLanes - 1) / kLanes));
    int lane = offset - (beat - kSide) * kLanes;
    return history_[beat].beat.sample[lane];
  }

  bool take(WindowResult* done) {
    const Beat& beat = history_[kSide].beat;
    bool in_window = !beat.win_abort && (beat.win_start || open_);
    open_ = in_window && !beat.win_last;
    if (!in_window) return false;
    if (beat.win_start) work_ = WindowResult{};

    for (int lane = 0; lane < kLanes; lane++) {
      int64_t y = beat.sample[lane];
      int64_t before = y_at(lane - 1);
      int64_t after = y_at(lane + 1);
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

  std::deque<Slot> history_;
  bool open_ = false;
  WindowResult work_{};
};

}  // namespace stats
