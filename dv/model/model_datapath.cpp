#include "model_state.h"

namespace bdl {

namespace {

constexpr int kTaps = 7;
constexpr std::array<int64_t, kTaps + 1> kDiffTap = {0,    32210, -15289, 9333,
                                                      -6174, 4228,  -3383,  1648};
constexpr int64_t kSampleMax = 32767;
constexpr int64_t kSampleMin = -32768;
constexpr int64_t kDerivMax = 131071;
constexpr int64_t kDerivMin = -131072;
constexpr int64_t kAccMax = (int64_t{1} << 55) - 1;
constexpr int64_t kAccMin = -(int64_t{1} << 55);

int64_t clamp(int64_t value, int64_t low, int64_t high, bool* clamped) {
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

void add_unsigned(int64_t& acc, int64_t value, uint8_t flag, uint8_t& sat) {
  acc += value;
  if (acc > kAccMax) {
    acc = kAccMax;
    sat |= flag;
  }
}

const FrontBeat kQuietFront{};
const CorrectedBeat kQuietCorrected{};

}  // namespace

// Coefficient change on one lane from the current input cycle on
void ModelState::set_active(int lane, int ofs, int gain, int skew) {
  const uint64_t c = cycle;
  active_ofs_ambiguity_[lane].note(static_cast<uint32_t>(active_ofs_[lane]),
                                   static_cast<uint32_t>(ofs), c, c + kActiveSettle);
  active_gain_ambiguity_[lane].note(static_cast<uint32_t>(active_gain_[lane]),
                                    static_cast<uint32_t>(gain), c, c + kActiveSettle);
  active_ofs_[lane] = ofs;
  active_gain_[lane] = gain;
  active_skew_[lane] = skew;
}

// OFFSET AND GAIN

void ModelState::front_stage(const InBeat& in, FrontBeat& beat) const {
  uint16_t flag = in.ovr;
  for (int k = 0; k < kLanes; ++k) {
    const int64_t s = 16 * int64_t{in.code[k]} - active_ofs_[k];
    bool clamped = false;
    const int64_t y =
        clamp(s + ((s * active_gain_[k] + (int64_t{1} << 19)) >> 20), kSampleMin, kSampleMax,
              &clamped);
    if (clamped) flag |= static_cast<uint16_t>(1u << k);
    beat.y[k] = static_cast<int32_t>(y);
    beat.skew[k] = active_skew_[k];
  }
  beat.flag = flag;
}

// SKEW FILTER AND TUSER

void ModelState::correct_beat(uint64_t index, OutBeat* out) {
  const FrontBeat& beat = front_[index & 3];
  CorrectedBeat& result = corrected_[index & 7];
  result.window = beat.window;
  result.window_first = beat.window_first;
  result.window_last = beat.window_last;

  uint32_t tuser_flags = 0;
  if (trim_only) {
    result.out = beat.y;
    result.own = beat.flag;
    tuser_flags = beat.flag;
  } else {
    // Samples before input cycle 0 are taken as zero with no flag
    const FrontBeat& before = index == 0 ? kQuietFront : front_[(index - 1) & 3];
    const FrontBeat& after = front_[(index + 1) & 3];
    std::array<int64_t, 3 * kLanes> y{};
    for (int k = 0; k < kLanes; ++k) {
      y[k] = before.y[k];
      y[kLanes + k] = beat.y[k];
      y[2 * kLanes + k] = after.y[k];
    }
    const uint64_t flags = before.flag | (uint64_t{beat.flag} << kLanes) |
                           (uint64_t{after.flag} << (2 * kLanes));

    uint16_t own = 0;
    for (int k = 0; k < kLanes; ++k) {
      const int n = kLanes + k;
      int64_t a = 0;
      for (int i = 1; i <= kTaps; ++i) a += kDiffTap[i] * (y[n + i] - y[n - i]);

      bool d_clamped = false;
      const int64_t d = clamp((a + (int64_t{1} << 14)) >> 15, kDerivMin, kDerivMax, &d_clamped);
      const int64_t c = beat.skew[k];
      bool out_clamped = false;
      const int64_t value =
          clamp(y[n] - ((c * d + (int64_t{1} << 21)) >> 22), kSampleMin, kSampleMax, &out_clamped);
      result.out[k] = static_cast<int32_t>(value);
      result.deriv[k] = static_cast<int32_t>(d);

      const bool own_flag = ((beat.flag >> k) & 1u) || out_clamped || (d_clamped && c != 0);
      const bool neighbour_flag = ((flags >> (n - kTaps)) & 0x7FFFu) != 0;
      if (own_flag) own |= static_cast<uint16_t>(1u << k);
      if (own_flag || neighbour_flag) tuser_flags |= 1u << k;
    }
    result.own = own;
  }

  for (int k = 0; k < kLanes; ++k) out->sample[k] = static_cast<int16_t>(result.out[k]);
  out->tuser = beat.side | tuser_flags;
}

// STATISTICS

void ModelState::accumulate(uint64_t index) {
  const CorrectedBeat& beat = corrected_[index & 7];
  if (beat.window == 0) return;
  if (beat.window_first) {
    accumulator_ = StatsBank{};
    accumulator_window_ = beat.window;
    accumulator_first_ = index;
  }
  if (beat.window != accumulator_window_) return;

  const CorrectedBeat& before = index == 0 ? kQuietCorrected : corrected_[(index - 1) & 7];
  const CorrectedBeat& after = corrected_[(index + 1) & 7];
  for (int k = 0; k < kLanes; ++k) {
    LaneStats& lane = accumulator_[k];
    const int64_t y = beat.out[k];
    const int64_t previous = k == 0 ? before.out[kLanes - 1] : beat.out[k - 1];
    const int64_t next = k == kLanes - 1 ? after.out[0] : beat.out[k + 1];

    lane.sum += y;
    if (lane.sum > kAccMax) {
      lane.sum = kAccMax;
      lane.sat |= kSatSum;
    } else if (lane.sum < kAccMin) {
      lane.sum = kAccMin;
      lane.sat |= kSatSum;
    }
    add_unsigned(lane.power, y * y, kSatPower, lane.sat);
    add_unsigned(lane.msd, (y - previous) * (y - previous), kSatMsd, lane.sat);
    add_unsigned(lane.sens, (next - previous) * (next - previous), kSatSens, lane.sat);
    lane.ovr += (beat.own >> k) & 1u;
  }

  // The last instant of the solver statistics is complete well before the
  // window's end
  if (beat.window_last && completing_.valid && completing_.seq == beat.window) post_window();
}

}  // namespace bdl
