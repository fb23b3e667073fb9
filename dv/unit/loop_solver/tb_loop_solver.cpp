#include <algorithm>
#include <cstdarg>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_loop_solver.h"
#include "solver_ref.h"
#include "verilated.h"

using namespace solver_ref;
using u64 = uint64_t;

namespace {

#ifndef UNIT_TRIM_ONLY
#define UNIT_TRIM_ONLY 0
#endif
constexpr bool kTrimOnly = UNIT_TRIM_ONLY != 0;
constexpr int kTrimLatency = 5;  // cycles from a load to the applied total
constexpr int kTimeout = 2000;
constexpr i64 kQStep = 1510;

// PACKED ARRAYS
template <size_t N>
void put(VlWide<N>& word, int lsb, int width, u64 value) {
  for (int i = 0; i < width; i++) {
    const int bit = lsb + i;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> std::min(i, 63)) & 1)
      word[bit / 32] |= mask;
    else
      word[bit / 32] &= ~mask;
  }
}

template <size_t N>
u64 get(const VlWide<N>& word, int lsb, int width) {
  u64 value = 0;
  for (int i = 0; i < width; i++) {
    const int bit = lsb + i;
    value |= u64((word[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

// A variance difference may need 57 bits, one more than put takes at once
template <size_t N>
void put_signed(VlWide<N>& word, int lsb, int width, i64 value) {
  for (int i = 0; i < width; i++) {
    const int bit = lsb + i;
    const int source = std::min(i, 63);
    const uint32_t mask = 1u << (bit % 32);
    if ((static_cast<u64>(value) >> source) & 1)
      word[bit / 32] |= mask;
    else
      word[bit / 32] &= ~mask;
  }
}

// STIMULUS
class Stimulus {
 public:
  explicit Stimulus(u64 seed) : rng_(seed) {}

  int uniform(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }
  double real() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }
  bool chance(double p) { return real() < p; }

  // Signed value of up to bits bits, with a magnitude drawn on a log scale
  i64 value(int bits) {
    const int used = uniform(1, bits);
    const i64 span = used >= 63 ? INT64_MAX : (i64{1} << (used - 1));
    std::uniform_int_distribution<i64> pick(-span, span - 1);
    return pick(rng_);
  }

  Config config() {
    Config c;
    const double pick = real();
    c.mode = pick < 0.65 ? kHybrid : pick < 0.85 ? kOutOfBand : pick < 0.96 ? kReserved : kStatistics;
    c.trim_only = kTrimOnly;
    c.gain_en = chance(0.92);
    c.skew_en = chance(0.92);
    c.trim_en = chance(0.8);
    c.gain_leak = chance(0.6) ? 0 : uniform(1, 31);
    c.skew_leak = chance(0.6) ? 0 : uniform(1, 31);
    c.det_shift = chance(0.7) ? 15 : uniform(0, 63);
    c.p2_shift = chance(0.7) ? 10 : uniform(0, 63);
    c.moment_leak = chance(0.7) ? 6 : uniform(0, 7);
    c.warm_up = chance(0.6) ? 8 : chance(0.8) ? uniform(0, 20) : 255;
    return c;
  }

  // Bands of the input: most runs fill every pattern's band within a few
  // bits of the others, some leave one band near the 2^-7 share of the P0
  // sum, and some are tone-like, with a few bands full and the rest images.
  void redraw_bands() {
    const double pick = real();
    for (int m = 1; m <= kPatterns; ++m) band_offset_[m] = uniform(0, 2);
    if (pick < 0.5) return;
    if (pick < 0.8) {
      band_offset_[uniform(1, kPatterns)] = uniform(3, 8);
      return;
    }
    const int first = uniform(1, kPatterns), count = uniform(1, 3);
    for (int m = 1; m <= kPatterns; ++m) {
      if ((m - first + kPatterns) % kPatterns >= count) band_offset_[m] = uniform(9, 16);
    }
  }

  // Moments of one pattern, positive definite unless asked otherwise. Some
  // land within a bit of the pattern's resolution threshold at DET_SHIFT 15,
  // taking det / (p2 sigma) as (1 - rho^2) P0 / C0.
  void moments(std::array<i64, kAddrs>& bank, int m, double p0, double capped, double singular, double blind) {
    const int base = kAddrMoment + 4 * (m - 1);
    double p2 = std::ldexp(0.5 + real(), uniform(16, 53));
    if (chance(blind)) p2 = std::ldexp(real(), uniform(0, 12));
    double rho = std::sqrt(real());
    if (chance(0.1)) {
      const double ratio = std::ldexp(std::exp2(2.0 * real() - 1.0), -resolution_shift(15, m));
      rho = std::sqrt(std::max(0.0, 1.0 - ratio * capped / p0));
    }
    if (chance(singular)) rho = chance(0.5) ? 1.0 : 1.0 - std::ldexp(1.0, -uniform(8, 20));
    const double theta = 2.0 * M_PI * real();
    const double p1 = rho * std::sqrt(p0 * p2);
    auto clip = [](double v) {
      const double limit = std::ldexp(1.0, 55) - 1024.0;
      return static_cast<i64>(std::max(-limit, std::min(limit, v)));
    };
    bank[base + 0] = clip(p0);
    bank[base + 1] = clip(p1 * std::cos(theta));
    bank[base + 2] = clip(p1 * std::sin(theta));
    bank[base + 3] = clip(p2);
    if (chance(0.005)) bank[base + uniform(0, 3)] = chance(0.5) ? (i64{1} << 55) - 1 : -(i64{1} << 55);
    if (chance(0.005)) bank[base + 0] = -bank[base + 0];
  }

  Window window() {
    Window w;
    const int log2 = uniform(12, 24);
    const i64 instants = ((i64{1} << (log2 + 1)) - 36) / 256 * 256;
    w.bank[kAddrCount] = instants;
    // Nyquist sums grow about as the root of N, and a few windows take the
    // widest values, whose gradients pass 70 bits
    const bool widest = chance(0.05);
    const int walk = log2 / 2 + 6;
    w.bank[kAddrAltU] = value(widest ? 46 : std::min(46, 21 + walk));
    const int b_bits = widest ? 56 : std::min(56, 68 - log2);
    for (int k = 0; k < kLanes; ++k) {
      w.bank[kAddrB + k] = value(b_bits);
      w.bank[kAddrC + k] = value(b_bits);
      w.bank[kAddrAltB + k] = value(widest ? 43 : std::min(43, 18 + walk));
      w.bank[kAddrAltC + k] = value(widest ? 45 : std::min(45, 20 + walk));
    }
    const double singular = chance(0.2) ? 0.3 : 0.02;
    const double blind = chance(0.2) ? 0.4 : 0.02;
    if (chance(0.08)) redraw_bands();
    const int scale = uniform(18, 53);
    std::array<double, kPatterns + 1> p0{};
    double total = 0.0, capped = 0.0;
    for (int m = 1; m <= kPatterns; ++m) {
      p0[m] = std::ldexp(0.5 + real(), scale - band_offset_[m]);
      total += p0[m];
    }
    for (int m = 1; m <= kPatterns; ++m) capped += std::min(p0[m], total / 8.0);
    for (int m = 1; m <= kPatterns; ++m) moments(w.bank, m, p0[m], capped, singular, blind);
    // A moment sum saturates at 56 bits, a bank word carries the rest as its sign
    for (i64& word : w.bank) word = sign_extend(word, kAccWidth);

    w.valid = chance(0.95);
    w.sat = chance(0.05) ? static_cast<unsigned>(uniform(1, 3)) : 0;
    w.overrange = chance(0.05);
    w.gain_frozen = chance(0.08);
    w.skew_frozen = chance(0.08);
    w.gain_final = chance(0.5);
    const int variance_bits = uniform(2, 57);
    const int msd_bits = uniform(2, 60);
    for (int k = 0; k < kLanes; ++k) {
      w.variance[k] = k == 0 && chance(0.9) ? 0 : value(variance_bits);
      w.msd[k] = k == 0 ? 0 : value(msd_bits);
    }
    if (chance(0.03)) w.variance.fill(0);
    w.gain_exp = chance(0.85) ? uniform(8, 22) : uniform(0, 31);
    w.skew_exp = chance(0.85) ? uniform(10, 24) : uniform(0, 31);
    return w;
  }

  // Moments that pass every test but the band test: P1 = P0 (3 + 2i) / 8
  // and P2 = P0 in every pattern
  static void set_moments(Window& w, const std::array<i64, kPatterns + 1>& p0) {
    for (int m = 1; m <= kPatterns; ++m) {
      const int base = kAddrMoment + 4 * (m - 1);
      w.bank[base + 0] = p0[m];
      w.bank[base + 1] = p0[m] / 8 * 3;
      w.bank[base + 2] = p0[m] / 4;
      w.bank[base + 3] = p0[m];
    }
  }

  static void set_pattern(Window& w, int m, const std::array<i64, 4>& sums) {
    for (int i = 0; i < 4; ++i) w.bank[kAddrMoment + 4 * (m - 1) + i] = sums[i];
  }

 private:
  std::mt19937_64 rng_;
  std::array<int, kPatterns + 1> band_offset_{};
};

// CRAFTED BOUNDS
// The directed cases place pattern m's normalized moments, scaled by 2^20,
// on a bound of its own tests. The sums S and C are worked out here from
// the crafted words, apart from the reference, which must agree on the
// reasons.

constexpr int kScale = 20;

inline i64 floor_sqrt(i64 value) {
  i64 root = static_cast<i64>(std::sqrt(static_cast<double>(value)));
  while (root * root > value) --root;
  while ((root + 1) * (root + 1) <= value) ++root;
  return root;
}

// Sum of positive words below 2^56, and the same with each capped at an
// eighth of the sum
struct Sums {
  i64 total = 0;
  i64 capped = 0;
};

inline Sums sums_of(const std::array<i64, kPatterns + 1>& words) {
  Sums sums;
  for (int m = 1; m <= kPatterns; ++m) sums.total += words[m];
  for (int m = 1; m <= kPatterns; ++m) sums.capped += std::min(words[m], sums.total >> 3);
  return sums;
}

// Normalized moments p0 = x, p1 = a - i b and p2 whose det is exactly
// ((p2 sigma) >>> shift) + offset. p2 steps up from start until x p2 less
// that det is a square plus a small square.
inline std::array<i64, 4> threshold_moments(i64 x, i64 sigma, int shift, i64 offset, i64 start) {
  for (i64 p2 = start; p2 < std::min(start + 100000, i64{1} << 23); ++p2) {
    const i64 det = static_cast<i64>((static_cast<i128>(p2) * sigma) >> shift) + offset;
    const i64 rest = x * p2 - det;
    if (rest < 0) continue;
    const i64 root = floor_sqrt(rest);
    for (i64 a = root; a >= 0 && a > root - 64; --a) {
      const i64 b = floor_sqrt(rest - a * a);
      if (b * b == rest - a * a) return {x, a, -b, p2};
    }
  }
  return {0, 0, 0, 0};
}

// HARNESS
struct Counts {
  int windows = 0, solved = 0, fallback = 0, gain_writes = 0, skew_loads = 0, limits = 0;
  int frozen = 0, discards = 0, cancels = 0, clears = 0, held = 0, statistics = 0;
  int commits = 0, overflow = 0, warming = 0, unresolved = 0, blind = 0;
  int band = 0, band_only = 0, directed = 0;
  int resolution_alone = 0, resolution_alone_windows = 0, near_bound_solved = 0;
};

class Harness {
 public:
  Harness(u64 seed, int windows) : stimulus_(seed), windows_(windows) {
    dut_ = std::make_unique<Vtb_loop_solver>();
    code_part_.fill(0);
    for (int k = 0; k < kLanes; ++k) code_part_[k] = i64{stimulus_.uniform(-64, 63)} * kQStep * 4096;
    for (int k = 0; k < kLanes; ++k) {
      applied_gain_[k] = stimulus_.value(20);
      applied_total_[k] = trim_clamp(code_part_[k] + stimulus_.value(24), code_part_[k]);
    }
  }

  int run() {
    reset();
    for (int n = 0; n < windows_; ++n) {
      Config cfg = n == 0 || stimulus_.chance(0.2) ? stimulus_.config() : config_;
      config_ = cfg;
      Window w = stimulus_.window();

      if (stimulus_.chance(0.04)) {
        pulse_clear();
        reference_.clear();
        ++counts_.clears;
      }
      if (stimulus_.chance(0.05)) commit();

      const double pick = stimulus_.real();
      if (cfg.mode == kStatistics) {
        solve_ignored(w, cfg, false);
        ++counts_.statistics;
      } else if (pick < 0.03) {
        solve_ignored(w, cfg, true);
        ++counts_.discards;
      } else if (pick < 0.06) {
        solve_cancelled(w, cfg);
        ++counts_.cancels;
      } else {
        solve(w, cfg);
      }
      ++counts_.windows;
      idle(stimulus_.uniform(1, 20));
    }
    directed();
    report();
    return errors_;
  }

 private:
  // CYCLES
  void tick() {
    dut_->clk = 0;
    dut_->eval();
    const bool read = dut_->loop_stats_sol_rd_en;
    const int addr = dut_->loop_stats_sol_rd_addr;
    dut_->clk = 1;
    dut_->eval();
    ++cycle_;

    if (read) {
      if (addr >= kAddrs) fail("read of unmapped address %d", addr);
      dut_->stats_loop_sol_rd_data = static_cast<u64>(bank_[addr < kAddrs ? addr : 0]) & ((u64{1} << 56) - 1);
    } else {
      dut_->stats_loop_sol_rd_data = 0x5A5A5A5A5A5A5Aull;  // never taken
    }

    // Integrators and trim
    if (dut_->solver_int_gain_wr) {
      ++gain_writes_;
      for (int k = 0; k < kLanes; ++k) {
        written_gain_[k] = sign_extend(static_cast<i64>(get(dut_->solver_int_gain_val, 28 * k, 28)), 28);
      }
      applied_gain_ = written_gain_;
      drive_applied();
    }
    if (dut_->solver_trim_cmd_valid) {
      const int lane = dut_->cmd_lane;
      const i64 total = sign_extend(static_cast<i64>(dut_->cmd_delta), 33);
      if (!dut_->cmd_load || dut_->cmd_recentre) fail("command without load or with recentre");
      loads_.push_back({lane, total});
      pending_.push_back({cycle_ + kTrimLatency, lane, trim_clamp(total, code_part_[lane])});
      last_command_ = cycle_;
    }
    while (!pending_.empty() && pending_.front().due <= cycle_) {
      applied_total_[pending_.front().lane] = pending_.front().total;
      pending_.pop_front();
      drive_applied();
    }
    gain_advanced_ += dut_->solver_gain_advanced;
    skew_advanced_ += dut_->solver_skew_advanced;
    limit_pulses_ += dut_->solver_int_limit;
    if (dut_->solver_int_gain_wr) gain_write_cycle_ = cycle_;
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; ++i) tick();
  }

  void reset() {
    dut_->rst_n = 0;
    dut_->eval_solver_start = 0;
    dut_->eval_solver_ready = 0;
    dut_->eval_solver_discard = 0;
    dut_->solver_clear = 0;
    drive_applied();
    idle(3);
    dut_->rst_n = 1;
    idle(2);
    if (dut_->solver_busy || dut_->loop_regs_fallback != 0 || dut_->loop_regs_held != 0) {
      fail("outputs not cleared by reset");
    }
  }

  void drive_applied() {
    for (int k = 0; k < kLanes; ++k) {
      put(dut_->int_solver_gain, 28 * k, 28, static_cast<u64>(applied_gain_[k]));
      put(dut_->trim_loop_total, 32 * k, 32, static_cast<u64>(applied_total_[k]));
    }
  }

  void drive(const Window& w, const Config& c) {
    dut_->cfg_mode = c.mode;
    dut_->cfg_gain_en = c.gain_en;
    dut_->cfg_skew_en = c.skew_en;
    dut_->cfg_trim_en = c.trim_en;
    dut_->cfg_gain_leak = c.gain_leak;
    dut_->cfg_skew_leak = c.skew_leak;
    dut_->cfg_det_shift = c.det_shift;
    dut_->cfg_p2_shift = c.p2_shift;
    dut_->cfg_moment_leak = c.moment_leak;
    dut_->cfg_gear_slack = 6;
    dut_->cfg_warm_up = c.warm_up;
    dut_->int_solver_gain_exp = w.gain_exp;
    dut_->skew_solver_exp = w.skew_exp;
    dut_->stats_loop_sol_valid = w.valid;
    dut_->stats_loop_sol_sat = w.sat;
    bank_ = w.bank;
    drive_evaluation(stimulus_.window());
  }

  // The evaluation's results, which the solver may take only with the ready
  // pulse. Until then the harness drives those of another window.
  void drive_evaluation(const Window& w) {
    dut_->eval_solver_gain_frozen = w.gain_frozen;
    dut_->eval_solver_skew_frozen = w.skew_frozen;
    dut_->eval_solver_overrange = w.overrange;
    dut_->eval_solver_gain_final = w.gain_final;
    for (int k = 0; k < kLanes; ++k) {
      put_signed(dut_->eval_solver_variance, 57 * k, 57, w.variance[k]);
      put_signed(dut_->skew_solver_msd, 60 * k, 60, w.msd[k]);
    }
  }

  // Most windows see the evaluation ready about as the loop has it, some
  // much earlier or later
  int ready_delay() {
    const double pick = stimulus_.real();
    if (pick < 0.7) return stimulus_.uniform(115, 130);
    if (pick < 0.85) return stimulus_.uniform(1, 114);
    return stimulus_.uniform(131, 260);
  }

  void ready(const Window& w) {
    drive_evaluation(w);
    dut_->eval_solver_ready = 1;
    tick();
    dut_->eval_solver_ready = 0;
  }

  void pulse_clear() {
    dut_->solver_clear = 1;
    tick();
    dut_->solver_clear = 0;
  }

  // Applied values moved by a commit between windows
  void commit() {
    ++counts_.commits;
    for (int k = 0; k < kLanes; ++k) {
      if (stimulus_.chance(0.3)) applied_gain_[k] = stimulus_.value(27);
      if (stimulus_.chance(0.3)) applied_total_[k] = trim_clamp(applied_total_[k] + stimulus_.value(20), code_part_[k]);
    }
    drive_applied();
  }

  void start(bool discard) {
    dut_->eval_solver_start = 1;
    dut_->eval_solver_discard = discard;
    tick();
    dut_->eval_solver_start = 0;
    dut_->eval_solver_discard = 0;
    start_cycle_ = cycle_;
  }

  void clear_observed() {
    loads_.clear();
    gain_writes_ = 0;
    gain_advanced_ = skew_advanced_ = limit_pulses_ = 0;
    last_command_ = gain_write_cycle_ = 0;
  }

  bool wait_idle() {
    for (int i = 0; i < kTimeout; ++i) {
      tick();
      if (!dut_->solver_busy) {
        idle(kTrimLatency + 2);
        return true;
      }
    }
    fail("solve did not finish in %d cycles", kTimeout);
    return false;
  }

  void check_unchanged(const char* what) {
    if (gain_writes_ != 0 || !loads_.empty() || gain_advanced_ != 0 || skew_advanced_ != 0 || limit_pulses_ != 0) {
      fail("%s: outputs moved (writes %d, loads %zu, advanced %d/%d, limit %d)", what, gain_writes_,
           loads_.size(), gain_advanced_, skew_advanced_, limit_pulses_);
    }
    check_held(what);
  }

  // A start in statistics mode, or with the discard flag, changes nothing
  void solve_ignored(const Window& w, const Config& c, bool discard) {
    drive(w, c);
    clear_observed();
    start(discard);
    idle(stimulus_.uniform(0, 130));
    ready(w);
    for (int i = 0; i < 400; ++i) {
      if (dut_->solver_busy) {
        fail("solver started %s", discard ? "on a discarded window" : "in statistics mode");
        break;
      }
      tick();
    }
    check_unchanged(discard ? "discard" : "statistics mode");
  }

  // A restart during the solve discards it and clears the moment average
  void solve_cancelled(const Window& w, const Config& c) {
    drive(w, c);
    clear_observed();
    const std::array<i64, kLanes> gain = applied_gain_, total = applied_total_;
    start(false);
    const int ready_at = ready_delay();
    const int cancel_at = stimulus_.uniform(0, 200);
    for (int i = 0; i <= std::max(ready_at, cancel_at); ++i) {
      if (i == ready_at) {
        drive_evaluation(w);
        dut_->eval_solver_ready = 1;
      }
      dut_->eval_solver_discard = i == cancel_at;
      dut_->solver_clear = i == cancel_at;
      tick();
      dut_->eval_solver_ready = 0;
    }
    dut_->eval_solver_discard = 0;
    dut_->solver_clear = 0;
    wait_idle();
    reference_.reload_only(gain, total);
    reference_.clear();
    check_unchanged("cancelled solve");
  }

  // A clear during the solve acts after it, as a commit landing CAL_CTRL does
  void solve(const Window& w, const Config& c) {
    drive(w, c);
    clear_observed();
    const std::array<i64, kLanes> gain_before = applied_gain_, total_before = applied_total_;
    const Outcome expect = reference_.run(w, c, gain_before, total_before);
    last_outcome_ = expect;
    const bool clear = stimulus_.chance(0.04);
    const int ready_at = ready_delay();
    const int clear_at = clear ? stimulus_.uniform(0, 250) : -1;
    start(false);
    for (int i = 0; i <= std::max(ready_at, clear_at); ++i) {
      if (i == ready_at) {
        drive_evaluation(w);
        dut_->eval_solver_ready = 1;
      }
      dut_->solver_clear = i == clear_at;
      tick();
      dut_->eval_solver_ready = 0;
    }
    dut_->solver_clear = 0;
    if (!wait_idle()) return;
    if (ready_at >= 115 && ready_at <= 130) {
      max_busy_ready_ = std::max<u64>(max_busy_ready_, cycle_ - start_cycle_ - kTrimLatency - 2);
    }
    const u64 busy = cycle_ - start_cycle_ - kTrimLatency - 2;

    char what[64];
    std::snprintf(what, sizeof what, "window %d", counts_.windows);
    if (expect.gain_write != (gain_writes_ == 1) || gain_writes_ > 1) {
      fail("%s: %d gain writes, expected %d", what, gain_writes_, expect.gain_write);
    } else if (expect.gain_write) {
      for (int k = 0; k < kLanes; ++k) {
        if (written_gain_[k] != expect.gain[k]) {
          fail("%s: gain of lane %d is %lld, expected %lld", what, k, (long long)written_gain_[k],
               (long long)expect.gain[k]);
        }
      }
    }
    if (expect.skew_load) {
      if (loads_.size() != kLanes) fail("%s: %zu trim loads, expected 16", what, loads_.size());
      for (size_t i = 0; i < loads_.size() && i < kLanes; ++i) {
        if (loads_[i].lane != static_cast<int>(i) || loads_[i].total != expect.total[i]) {
          fail("%s: load %zu is lane %d total %lld, expected lane %zu total %lld", what, i, loads_[i].lane,
               (long long)loads_[i].total, i, (long long)expect.total[i]);
        }
      }
    } else if (!loads_.empty()) {
      fail("%s: %zu trim loads, expected none", what, loads_.size());
    }
    if (gain_advanced_ != (expect.gain_write ? 1 : 0) || skew_advanced_ != (expect.skew_load ? 1 : 0)) {
      fail("%s: advanced %d/%d, expected %d/%d", what, gain_advanced_, skew_advanced_, expect.gain_write,
           expect.skew_load);
    }
    if (limit_pulses_ != (expect.limit ? 1 : 0)) {
      fail("%s: limit %d, expected %d", what, limit_pulses_, expect.limit);
    }
    if (dut_->loop_regs_fallback != expect.fallback) {
      fail("%s: fallback 0x%02x, expected 0x%02x", what, dut_->loop_regs_fallback, expect.fallback);
    }

    reference_.settle(applied_gain_, applied_total_);
    if (clear) {
      reference_.clear();
      ++counts_.clears;
    }
    check_held(what);

    // Figures
    if (expect.gain_write) {
      ++counts_.gain_writes;
      max_gain_write_ = std::max(max_gain_write_, gain_write_cycle_ - start_cycle_);
    }
    if (expect.skew_load) {
      ++counts_.skew_loads;
      max_last_command_ = std::max(max_last_command_, last_command_ - start_cycle_);
    }
    max_busy_ = std::max(max_busy_, busy);
    counts_.solved += __builtin_popcount(~expect.fallback & 0xFF);
    counts_.fallback += __builtin_popcount(expect.fallback);
    counts_.limits += expect.limit;
    counts_.frozen += !expect.gain_write && !expect.skew_load;
    counts_.held += reference_.held_lanes != 0;
    counts_.overflow += expect.overflow;
    counts_.warming += expect.warming;
    counts_.unresolved += __builtin_popcount(expect.unresolved);
    counts_.blind += __builtin_popcount(expect.blind);
    counts_.band += expect.band_short != 0;
    if (expect.band_short != 0 && expect.unresolved == 0 && !expect.warming) {
      counts_.band_only += __builtin_popcount(~expect.blind & 0xFF);
    }
    if (!directed_ && expect.band_short == 0 && !expect.warming) {
      const unsigned alone = expect.unresolved & ~expect.blind & 0xFF;
      counts_.resolution_alone += __builtin_popcount(alone);
      counts_.resolution_alone_windows += alone != 0;
      for (int m = 1; m <= kPatterns; ++m) {
        const unsigned bit = 1u << (m - 1);
        const bool passed = ((expect.unresolved | expect.blind) & bit) == 0;
        if (passed && expect.det[m] < 2 * expect.threshold[m]) ++counts_.near_bound_solved;
      }
    }
  }

  // DIRECTED CASES
  // After a clear the window loads the average as it is, so with WARM_UP 1
  // the tests see the window's own moments. The expected masks and reasons
  // are worked out here from the tests of the specification, and solve()
  // also holds the RTL to the reference.
  struct Expected {
    unsigned fallback = 0;
    unsigned unresolved = 0, blind = 0, band = 0;
  };

  void directed_solve(const std::string& what, Window w, int det_shift, int p2_shift, const Expected& want) {
    Config cfg = config_;
    cfg.mode = kHybrid;
    cfg.warm_up = 1;
    cfg.det_shift = det_shift;
    cfg.p2_shift = p2_shift;
    config_ = cfg;
    w.valid = true;
    w.sat = 0;
    w.overrange = false;
    pulse_clear();
    reference_.clear();
    ++counts_.clears;
    const int errors_before = errors_;
    const char* name = what.c_str();
    directed_ = true;
    case_error_.clear();
    solve(w, cfg);
    ++counts_.windows;
    ++counts_.directed;
    if (dut_->loop_regs_fallback != want.fallback) {
      case_error_.clear();
      fail("%s: fallback 0x%02x, expected 0x%02x", name, dut_->loop_regs_fallback, want.fallback);
    }
    if (reference_.fallback != want.fallback) {
      fail("%s: the reference gives fallback 0x%02x, expected 0x%02x", name, reference_.fallback, want.fallback);
    }
    if (last_outcome_.unresolved != want.unresolved || last_outcome_.blind != want.blind ||
        last_outcome_.band_short != want.band) {
      fail("%s: the reference finds unresolved 0x%02x, blind 0x%02x, band 0x%02x", name, last_outcome_.unresolved,
           last_outcome_.blind, last_outcome_.band_short);
    }
    directed_ = false;
    if (errors_ != errors_before) failed_cases_.push_back(case_error_);
    idle(10);
  }

  Window crafted(const std::array<i64, kPatterns + 1>& p0) {
    Window w = stimulus_.window();
    Stimulus::set_moments(w, p0);
    return w;
  }

  // Pattern m takes p0 = x or a little more and det at its own threshold
  // plus offset, and the others the crafted moments of the given P0. x
  // moves on when x p2 - det has a factor 4k + 3 to an odd power that few
  // p2 can cancel.
  Window bound_window(std::array<i64, kPatterns + 1> p0, int m, i64 x, int det_shift, i64 offset) {
    const int shift = resolution_shift(det_shift, m);
    std::array<i64, 4> moments{};
    i64 sigma = 0;
    for (i64 candidate = x; candidate < x + 64 && moments[0] == 0; ++candidate) {
      p0[m] = candidate << kScale;
      sigma = std::min(sums_of(p0).capped >> kScale, kSigmaLimit);
      moments = threshold_moments(candidate, sigma, shift, offset, candidate - candidate / 4);
    }
    const i64 det = moments[0] * moments[3] - moments[1] * moments[1] - moments[2] * moments[2];
    if (moments[0] == 0 || det != static_cast<i64>((static_cast<i128>(moments[3]) * sigma) >> shift) + offset) {
      fail("no moments of pattern %d at its threshold at DET_SHIFT %d", m, det_shift);
    }
    Window w = crafted(p0);
    std::array<i64, 4> sums{};
    for (int i = 0; i < 4; ++i) sums[i] = moments[i] * (i64{1} << kScale);
    Stimulus::set_pattern(w, m, sums);
    return w;
  }

  static std::string at_or_below(i64 offset) { return offset == 0 ? "at" : "one below"; }

  // One band at the threshold or one below it, which makes every pattern
  // fall back although each passes its own tests. With 127 x < 7 A < 127 x
  // + 128, the threshold (7 A + x) >> 7 is x, and (7 A + x - 1) >> 7 is x
  // too. DET_SHIFT is raised to 18 because a band at 2^-7 of S0 cannot
  // resolve pattern 8 at the reset value.
  void directed_band() {
    const i64 large = 7 * ((i64{1} << 55) - 1024) / 127;
    const i64 sizes[3] = {1000, (i64{1} << 23) + 3, large};
    const int shorts[3] = {8, 3, 1};
    for (int i = 0; i < 3; ++i) {
      const i64 x = sizes[i];
      const i64 a = (127 * x + 64) / 7;
      if (!(127 * x < 7 * a && 7 * a < 127 * x + 128) || a >= (i64{1} << 55)) {
        fail("directed case %d is not on the threshold", i);
      }
      std::array<i64, kPatterns + 1> p0{};
      p0.fill(a);
      for (const i64 offset : {i64{0}, i64{-1}}) {
        p0[shorts[i]] = x + offset;
        const std::string what = "band of pattern " + std::to_string(shorts[i]) + " " + at_or_below(offset) +
                                 " the threshold " + std::to_string(x);
        Expected want;
        want.fallback = offset == 0 ? 0x00 : 0xFF;
        want.band = offset == 0 ? 0 : 1u << (shorts[i] - 1);
        directed_solve(what, crafted(p0), 18, 10, want);
      }
    }

    // A tone that fills patterns 3 and 4, with full-rank images in the
    // others at 2^-10 of the tone, and the same with images at 2^-3. The
    // faint images also leave det / (p2 sigma) near 2^-9, under the
    // thresholds of patterns 7 and 8.
    std::array<i64, kPatterns + 1> tone{};
    for (int m = 1; m <= kPatterns; ++m) tone[m] = (i64{1} << 38) + (i64{m} << 30);
    tone[3] = i64{1} << 48;
    tone[4] = (i64{1} << 47) + (i64{1} << 45);
    Expected empty;
    empty.fallback = 0xFF;
    empty.band = 0xF3;
    empty.unresolved = 0xC0;
    directed_solve("single tone", crafted(tone), 15, 10, empty);
    for (int m = 1; m <= kPatterns; ++m) {
      if (m != 3 && m != 4) tone[m] <<= 7;
    }
    directed_solve("tone with images at 2^-3", crafted(tone), 15, 10, Expected{});
  }

  // Pattern m exactly at its own threshold, then one below it, at the reset
  // DET_SHIFT. Below it pattern m falls back alone. The other bands hold
  // twice pattern m's P0, which puts sigma near 14 p0 instead of the 8 p0
  // of equal bands.
  void directed_own() {
    for (int m = 1; m <= kPatterns; ++m) {
      const i64 x = (i64{5} << 20) + 977 * m;
      std::array<i64, kPatterns + 1> p0{};
      p0.fill(x << (kScale + 1));
      for (const i64 offset : {i64{0}, i64{-1}}) {
        Expected want;
        want.fallback = want.unresolved = offset == 0 ? 0 : 1u << (m - 1);
        const std::string what = "pattern " + std::to_string(m) + " det " + at_or_below(offset) +
                                 " its threshold at DET_SHIFT 15";
        directed_solve(what, bound_window(p0, m, x, 15, offset), 15, 10, want);
      }
    }
  }

  // One band holds 16 times the P0 of the others, so C0 is well under S0.
  // Pattern m sits at the threshold that C0 gives, where one taken from S0
  // would leave it unresolved.
  void directed_capped() {
    for (int m = 1; m <= kPatterns; ++m) {
      const int loud = m % kPatterns + 1;
      const i64 x = (i64{5} << 20) + 1231 * m;
      std::array<i64, kPatterns + 1> p0{};
      p0.fill(x << kScale);
      p0[loud] = x << (kScale + 4);
      for (const i64 offset : {i64{0}, i64{-1}}) {
        const std::string what = "pattern " + std::to_string(m) + " det " + at_or_below(offset) +
                                 " its threshold beside a loud band " + std::to_string(loud);
        const Window w = bound_window(p0, m, x, 15, offset);
        std::array<i64, kPatterns + 1> words{};
        for (int pattern = 1; pattern <= kPatterns; ++pattern) words[pattern] = w.bank[kAddrMoment + 4 * (pattern - 1)];
        const i64 uncapped = std::min(sums_of(words).total >> kScale, kSigmaLimit);
        std::array<i64, 4> v{};
        for (int i = 0; i < 4; ++i) v[i] = w.bank[kAddrMoment + 4 * (m - 1) + i] >> kScale;
        const i64 det = v[0] * v[3] - v[1] * v[1] - v[2] * v[2];
        if (det >= static_cast<i64>((static_cast<i128>(v[3]) * uncapped) >> resolution_shift(15, m))) {
          fail("%s: S0 would resolve it as well", what.c_str());
        }
        Expected want;
        want.fallback = want.unresolved = offset == 0 ? 0 : 1u << (m - 1);
        directed_solve(what, w, 15, 10, want);
      }
    }
  }

  // DET_SHIFT at R[m] and below it leaves pattern m a shift of 0, so the
  // threshold is p2 sigma itself, which only a dominant band can reach. The
  // other bands hold 1/32 of its P0 with singular moments (det 0) and fall
  // back. A shift that wrapped would resolve the case one below.
  void directed_low_shift() {
    for (int m = 1; m <= kPatterns; ++m) {
      std::vector<int> shifts = {kResolutionMargin[m]};
      if (kResolutionMargin[m] > 0) shifts.push_back(kResolutionMargin[m] - 1);
      if (kResolutionMargin[m] > 1) shifts.push_back(0);
      for (const int det_shift : shifts) {
        const i64 x = (i64{3} << 21) + 131 * m;
        std::array<i64, kPatterns + 1> p0{};
        p0.fill(x << (kScale - 5));
        for (const i64 offset : {i64{0}, i64{-1}}) {
          Window w = bound_window(p0, m, x, det_shift, offset);
          for (int other = 1; other <= kPatterns; ++other) {
            if (other != m) Stimulus::set_pattern(w, other, {p0[other], p0[other], 0, p0[other]});
          }
          Expected want;
          want.fallback = want.unresolved = offset == 0 ? 0xFF & ~(1u << (m - 1)) : 0xFF;
          const std::string what = "pattern " + std::to_string(m) + " det " + at_or_below(offset) +
                                   " p2 sigma at DET_SHIFT " + std::to_string(det_shift);
          directed_solve(what, w, det_shift, 10, want);
        }
      }
    }
  }

  // p2 = 0 leaves det = 0 and a zero threshold, and a negative p2 at a
  // shift of 3 gives a det above its threshold, so only p2 > 0 makes them
  // fall back. P2_SHIFT 63 keeps the P2 share test out of the way. Then
  // p0 = 0 in a window small enough that every band passes, at DET_SHIFT
  // 63, where det = 0 meets the zero threshold.
  void directed_p2() {
    for (int m = 1; m <= kPatterns; ++m) {
      const i64 x = (i64{5} << 20) + 313 * m;
      std::array<i64, kPatterns + 1> p0{};
      p0.fill(x << kScale);
      Window w = crafted(p0);
      Stimulus::set_pattern(w, m, {x << kScale, 0, 0, 0});
      Expected want;
      want.fallback = want.unresolved = 1u << (m - 1);
      directed_solve("pattern " + std::to_string(m) + " with p2 = 0", w, 15, 63, want);
    }
    {
      const i64 x = (i64{5} << 20) + 5;
      std::array<i64, kPatterns + 1> p0{};
      p0.fill(x << kScale);
      p0[8] = x << (kScale - 1);
      Window w = crafted(p0);
      Stimulus::set_pattern(w, 8, {p0[8], 0, 0, -p0[8]});
      Expected want;
      want.fallback = want.unresolved = 0x80;
      directed_solve("pattern 8 with p2 < 0 at DET_SHIFT 12", w, 12, 63, want);
    }
    for (const int m : {1, 8}) {
      std::array<i64, kPatterns + 1> p0{};
      p0.fill(15);
      p0[m] = 0;
      Window w = crafted(p0);
      Stimulus::set_pattern(w, m, {0, 0, 0, 15});
      directed_solve("pattern " + std::to_string(m) + " with p0 = 0 at DET_SHIFT 63", w, 63, 10, Expected{});
    }
  }

  // A negative P0 word reads as 2^56 less its magnitude in the sums, and
  // the other bands are raised to pass the band test against it. sigma then
  // saturates, and the negative det leaves pattern m unresolved whatever
  // sigma is. With a non-negative P0 that passes the band test, C0 >> s_m
  // stays under 2^30, so this is the only way to saturate sigma.
  void directed_saturated() {
    for (const int m : {1, 5, 8}) {
      const i64 x = (i64{5} << 20) + 71 * m;
      std::array<i64, kPatterns + 1> p0{};
      p0.fill(i64{1} << 52);
      Window w = crafted(p0);
      Stimulus::set_pattern(w, m, {-(x << kScale), 0, 0, x << kScale});
      Expected want;
      want.fallback = want.unresolved = 1u << (m - 1);
      const std::string what = "pattern " + std::to_string(m) + " with a negative P0 and sigma saturated";
      directed_solve(what, w, 15, 63, want);
      if (last_outcome_.sigma[m] != kSigmaLimit) fail("%s: sigma is not saturated", what.c_str());
    }
  }

  // One band's P2 is 64 times the others', so C2 is well under S2. Pattern
  // m takes p1 = 0 and the least P2 that passes the share test against C2,
  // which S2 would fail, and then one less.
  void directed_blind() {
    constexpr int kP2Shift = 10;
    for (int m = 1; m <= kPatterns; ++m) {
      const int loud = m % kPatterns + 1;
      const i64 x = (i64{5} << 20) + 523 * m;
      std::array<i64, kPatterns + 1> p0{};
      p0.fill(x << kScale);
      std::array<i64, kPatterns + 1> p2 = p0;
      p2[loud] = x << (kScale + 6);
      p2[m] = 0;
      for (int step = 0; step < 64; ++step) {
        const i64 next = sums_of(p2).capped >> kP2Shift;
        if (next == p2[m]) break;
        p2[m] = next;
      }
      const i64 least = p2[m];
      if (least != sums_of(p2).capped >> kP2Shift) fail("no P2 bound for pattern %d", m);
      if (least >= sums_of(p2).total >> kP2Shift) fail("S2 passes pattern %d as well", m);
      for (const i64 offset : {i64{0}, i64{-1}}) {
        Window w = crafted(p0);
        w.bank[kAddrMoment + 4 * (loud - 1) + 3] = p2[loud];
        Stimulus::set_pattern(w, m, {p0[m], 0, 0, least + offset});
        Expected want;
        want.fallback = want.blind = offset == 0 ? 0 : 1u << (m - 1);
        const std::string what = "pattern " + std::to_string(m) + " P2 " + at_or_below(offset) +
                                 " the capped share beside a loud band " + std::to_string(loud);
        directed_solve(what, w, 15, kP2Shift, want);
      }
    }
  }

  void directed() {
    directed_band();
    directed_own();
    directed_capped();
    directed_low_shift();
    directed_p2();
    directed_saturated();
    directed_blind();
  }

  void check_held(const char* what) {
    for (int k = 0; k < kLanes; ++k) {
      const i64 gain = sign_extend(static_cast<i64>(get(dut_->loop_stats_held_gain, 16 * k, 16)), 16);
      const i64 skew = sign_extend(static_cast<i64>(get(dut_->loop_stats_held_skew, 16 * k, 16)), 16);
      if (gain != reference_.held_gain[k] || skew != reference_.held_skew[k]) {
        fail("%s: held lane %d is %lld/%lld, expected %lld/%lld", what, k, (long long)gain, (long long)skew,
             (long long)reference_.held_gain[k], (long long)reference_.held_skew[k]);
      }
    }
    if (dut_->loop_regs_held != reference_.held_lanes) {
      fail("%s: held lanes 0x%04x, expected 0x%04x", what, dut_->loop_regs_held, reference_.held_lanes);
    }
    if (dut_->loop_regs_fallback != reference_.fallback) {
      fail("%s: fallback 0x%02x, expected 0x%02x", what, dut_->loop_regs_fallback, reference_.fallback);
    }
  }

  void fail(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    char text[512];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof text, format, args);
    va_end(args);
    if (errors_ < 20) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle_, text);
    if (directed_ && case_error_.empty()) case_error_ = text;
    ++errors_;
  }

  void report() {
    const Counts& n = counts_;
    std::printf("windows %d: %d gain writes, %d trim load sets, %d frozen, %d with a limit, %d with held lanes\n",
                n.windows, n.gain_writes, n.skew_loads, n.frozen, n.limits, n.held);
    std::printf("patterns solved %d, fallen back %d; discards %d, cancels %d, clears %d, commits %d, "
                "statistics-mode starts %d\n",
                n.solved, n.fallback, n.discards, n.cancels, n.clears, n.commits, n.statistics);
    std::printf("gradients past 70 bits %d, windows warming up %d, unresolved patterns %d, blind patterns %d\n",
                n.overflow, n.warming, n.unresolved, n.blind);
    std::printf("windows with an empty band %d, patterns that fell back on the band test alone %d, "
                "directed windows %d\n",
                n.band, n.band_only, n.directed);
    std::printf("patterns that fell back on their own resolution alone %d in %d windows, patterns solved "
                "with det under twice their threshold %d\n",
                n.resolution_alone, n.resolution_alone_windows, n.near_bound_solved);
    std::printf("cycles from start: gain write %llu, last trim load %llu, idle %llu, idle with the "
                "evaluation ready on cycle 115 to 130 %llu\n",
                (unsigned long long)max_gain_write_, (unsigned long long)max_last_command_,
                (unsigned long long)max_busy_, (unsigned long long)max_busy_ready_);
    for (const std::string& text : failed_cases_) std::printf("directed case failed: %s\n", text.c_str());
    // Every kind of window must have come up, or the run proves little
    if (n.gain_writes == 0 || n.skew_loads == 0 || n.frozen == 0 || n.limits == 0 || n.held == 0 ||
        n.solved == 0 || n.fallback == 0 || n.discards == 0 || n.cancels == 0 || n.clears == 0 ||
        n.overflow == 0 || n.warming == 0 || n.unresolved == 0 || n.blind == 0 || n.commits == 0 ||
        n.band == 0 || n.band_only == 0 || n.resolution_alone == 0 || n.near_bound_solved == 0) {
      fail("a kind of window never came up");
    }
  }

  struct Pending {
    u64 due;
    int lane;
    i64 total;
  };
  struct Load {
    int lane;
    i64 total;
  };

  Stimulus stimulus_;
  int windows_;
  std::unique_ptr<Vtb_loop_solver> dut_;
  Solver reference_;
  Outcome last_outcome_;
  std::vector<std::string> failed_cases_;
  bool directed_ = false;
  std::string case_error_;
  Config config_;
  Counts counts_;
  std::array<i64, kAddrs> bank_{};
  std::array<i64, kLanes> applied_gain_{}, applied_total_{}, written_gain_{}, code_part_{};
  std::deque<Pending> pending_;
  std::vector<Load> loads_;
  int gain_writes_ = 0, gain_advanced_ = 0, skew_advanced_ = 0, limit_pulses_ = 0;
  u64 cycle_ = 0, start_cycle_ = 0, last_command_ = 0, gain_write_cycle_ = 0;
  u64 max_gain_write_ = 0, max_last_command_ = 0, max_busy_ = 0, max_busy_ready_ = 0;
  int errors_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  u64 seed = 1;
  int windows = 400;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "--seed=", 7) == 0) seed = std::strtoull(argv[i] + 7, nullptr, 0);
    if (std::strncmp(argv[i], "--windows=", 10) == 0) windows = std::atoi(argv[i] + 10);
  }
  std::printf("loop solver unit test, %s, seed %llu\n", kTrimOnly ? "trim-only" : "corrector",
              (unsigned long long)seed);
  Harness harness(seed, windows);
  const int errors = harness.run();
  std::printf("%s: %d errors\n", errors == 0 ? "PASS" : "FAIL", errors);
  return errors == 0 ? 0 : 1;
}
