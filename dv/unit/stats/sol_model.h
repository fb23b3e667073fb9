#pragma once

#include <array>
#include <cstdint>

namespace sol {

constexpr int kLanes = 16;
constexpr int kPatterns = 8;
constexpr int kMargin = 9;
constexpr int kLaneDrop = 8;
constexpr int kTwiddleShift = 14;
constexpr int64_t kAccMax = (int64_t(1) << 55) - 1;
constexpr int64_t kAccMin = -(int64_t(1) << 55);

// Readout map of the solver bank
constexpr int kAddrB = 0;
constexpr int kAddrC = 16;
constexpr int kAddrAltB = 32;
constexpr int kAddrAltC = 48;
constexpr int kAddrAltU = 64;
constexpr int kAddrCount = 65;
constexpr int kAddrMoment = 72;
constexpr int kAddrs = 128;

constexpr std::array<int64_t, 16> kCos = {16384,  15137,  11585,  6270,  0,     -6270, -11585, -15137,
                                          -16384, -15137, -11585, -6270, 0,     6270,  11585,  15137};
constexpr std::array<int64_t, 16> kSin = {0,     6270,   11585,  15137,  16384,  15137, 11585, 6270,
                                          0,     -6270,  -11585, -15137, -16384, -15137, -11585, -6270};

// Lane parts of the two instants of one beat, u_k and v_k after the lane drop
struct Parts {
  std::array<int64_t, 2> u{};
  std::array<std::array<int64_t, kLanes>, 2> uk{};
  std::array<std::array<int64_t, kLanes>, 2> vk{};
};

inline int64_t round_shift(int64_t value, int shift) {
  return (value + (int64_t(1) << (shift - 1))) >> shift;
}

inline void add_saturating(int64_t& acc, int64_t value, bool& sat) {
  acc += value;
  if (acc > kAccMax) {
    acc = kAccMax;
    sat = true;
  } else if (acc < kAccMin) {
    acc = kAccMin;
    sat = true;
  }
}

inline void dft(const std::array<int64_t, kLanes>& x, int m, int64_t* re, int64_t* im) {
  int64_t sum_re = 0, sum_im = 0;
  for (int k = 0; k < kLanes; ++k) {
    sum_re += x[k] * kCos[(m * k) & 15];
    sum_im -= x[k] * kSin[(m * k) & 15];
  }
  *re = round_shift(sum_re, kTwiddleShift);
  *im = round_shift(sum_im, kTwiddleShift);
}

inline int instant_count(int log2) { return ((1 << log2) - 2 * kMargin) * 2 / 256 * 256; }

struct Result {
  std::array<int64_t, kLanes> b{}, c{}, alt_b{}, alt_c{};
  int64_t alt_u = 0;
  int64_t count = 0;
  std::array<std::array<int64_t, 4>, kPatterns + 1> moment{};  // P0, P1 re, P1 im, P2
  bool bc_sat = false;
  bool moment_sat = false;
  bool valid = false;

  uint64_t read(int address) const {
    const uint64_t mask = (uint64_t(1) << 56) - 1;
    int64_t value = 0;
    if (address < kAddrC) {
      value = b[address];
    } else if (address < kAddrAltB) {
      value = c[address - kAddrC];
    } else if (address < kAddrAltC) {
      value = alt_b[address - kAddrAltB];
    } else if (address < kAddrAltU) {
      value = alt_c[address - kAddrAltC];
    } else if (address == kAddrAltU) {
      value = alt_u;
    } else if (address == kAddrCount) {
      value = count;
    } else if (address >= kAddrMoment && address < kAddrMoment + 4 * kPatterns) {
      value = moment[1 + (address - kAddrMoment) / 4][(address - kAddrMoment) % 4];
    }
    return uint64_t(value) & mask;
  }
};

// Sums of one window from the lane parts of every beat, as the model's
// solver_feed and solver_instant form them
class Sums {
 public:
  void reset() { open_ = false; }

  // Returns true when the beat completed a window
  bool push(bool start, bool last, bool abort, int log2, const Parts& parts, Result* done) {
    const bool in_window = !abort && (start || open_);
    open_ = in_window && !last;
    if (!in_window) return false;
    if (start) {
      work_ = Result{};
      instants_ = instant_count(log2);
      work_.count = instants_;
      counted_ = 0;
      offset_ = 0;
    } else {
      ++offset_;
    }
    if (offset_ >= kMargin) {
      for (int part = 0; part < 2; ++part) {
        const int i = int(offset_ - kMargin) * 2 + part;
        if (i >= instants_) break;
        const int phase = ((i / 2) + 8 * (i % 2)) & 15;
        const bool moment = ((i >> 4) % 16) == (i % 16);
        instant(parts, part, phase, moment);
        ++counted_;
      }
    }
    if (!last) return false;
    work_.valid = counted_ == instants_ && instants_ > 0;
    *done = work_;
    return true;
  }

 private:
  void instant(const Parts& parts, int part, int phase, bool moment) {
    const int64_t total = parts.u[part];
    std::array<int64_t, kLanes> u{}, v{};
    for (int k = 0; k < kLanes; ++k) {
      u[k] = parts.uk[part][k] * (int64_t(1) << kLaneDrop);
      v[k] = parts.vk[part][k] * (int64_t(1) << kLaneDrop);
    }
    const int64_t sign = (phase & 1) ? -1 : 1;
    work_.alt_u += sign * total;
    for (int k = 0; k < kLanes; ++k) {
      add_saturating(work_.b[k], total * u[k], work_.bc_sat);
      add_saturating(work_.c[k], total * v[k], work_.bc_sat);
      work_.alt_b[k] += sign * u[k];
      work_.alt_c[k] += sign * v[k];
    }
    if (!moment) return;
    for (int m = 1; m <= kPatterns; ++m) {
      int64_t z_re, z_im, w_re, w_im;
      dft(u, m, &z_re, &z_im);
      dft(v, m, &w_re, &w_im);
      add_saturating(work_.moment[m][0], z_re * z_re + z_im * z_im, work_.moment_sat);
      add_saturating(work_.moment[m][1], z_re * w_re + z_im * w_im, work_.moment_sat);
      add_saturating(work_.moment[m][2], z_im * w_re - z_re * w_im, work_.moment_sat);
      add_saturating(work_.moment[m][3], w_re * w_re + w_im * w_im, work_.moment_sat);
    }
  }

  bool open_ = false;
  int64_t offset_ = 0;
  int instants_ = 0;
  int counted_ = 0;
  Result work_{};
};

}  // namespace sol
