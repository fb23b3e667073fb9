#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <random>
#include <vector>

#include "Vbdl_loop.h"
#include "Vbdl_loop___024root.h"
#include "verilated.h"

using i64 = int64_t;
using u64 = uint64_t;
using i128 = __int128;

namespace {

constexpr int kLanes = 16;
constexpr i64 kOfsMax = (1LL << 23) - 1;
constexpr i64 kGainMax = (1LL << 27) - 1;

// CONFIGURATION
struct Step {
  unsigned start_exp, final_exp, gear_windows, leak_shift;
};

struct Config {
  bool ofs_en, gain_en, skew_en, trim_en, dc_remove;
  unsigned mode;  // 0 statistics only, 1 hybrid, 2 out-of-band only, 3 as hybrid
  unsigned win_log2;
  Step ofs, gain, skew;
  u64 pwr_floor;
  unsigned sens_shift, pwr_spread_shift;
  u64 mean_spread, ofs_delta;
  unsigned gear_slack;
};

template <size_t N>
void put(VlWide<N>& word, int lsb, int width, u64 value) {
  for (int i = 0; i < width; i++) {
    const int bit = lsb + i;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1)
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

u64 pack_step(const Step& s) {
  return (u64(s.start_exp) << 26) | (u64(s.final_exp) << 21) | (u64(s.gear_windows) << 5) |
         s.leak_shift;
}

// Fields of bdl_cal_cfg_t from the least significant end. The solver
// settings other than GEAR_SLACK, TRIM_HOLD, TRIM_Q and TRIM_WIN are left at
// zero.
void drive_config(Vbdl_loop& dut, const Config& c) {
  auto& w = dut.regs_cal_cfg;
  for (size_t i = 0; i < w.Words; i++) w[i] = 0;
  put(w, 8, 4, c.gear_slack);
  int lsb = 27 + 8 + 12 + 16;
  auto field = [&](int width, u64 value) {
    put(w, lsb, width, value);
    lsb += width;
  };
  field(16, c.ofs_delta);
  field(6, c.pwr_spread_shift);
  field(16, c.mean_spread);
  field(6, c.sens_shift);
  field(32, c.pwr_floor);
  field(31, pack_step(c.skew));
  field(31, pack_step(c.gain));
  field(31, pack_step(c.ofs));
  field(5, c.win_log2);
  field(2, c.mode);
  field(1, c.dc_remove);
  field(1, c.trim_en);
  field(1, c.skew_en);
  field(1, c.gain_en);
  field(1, c.ofs_en);
}

i64 sign_extend(u64 value, int width) {
  return i64(value << (64 - width)) >> (64 - width);
}

int sgn(i128 v) { return v > 0 ? 1 : (v < 0 ? -1 : 0); }

// READOUT BANK
struct Bank {
  i64 sum[kLanes];
  u64 power[kLanes], msd[kLanes], sens[kLanes], ovr[kLanes], sat[kLanes];
  i64 guard;  // E_G, the sum of the solver's B_k, 60 bits signed
};

// LOOP REFERENCE
struct Gear {
  unsigned exp, count;
};

struct Outcome {
  unsigned frz;
  bool limit;
  bool guard;
};

// What the solver is handed at its start
struct SolverInputs {
  bool gain_frozen, skew_frozen, overrange, gain_final;
  i128 variance[kLanes];  // P_k - P_0
  i128 msd[kLanes];  // E_k, E_0 = 0
};

// One skew command as the trim receives it
struct Command {
  bool recentre;
  int lane;
  i64 delta;
  i64 err;
  u64 sens;
  bool operator==(const Command& o) const {
    return recentre == o.recentre && lane == o.lane && delta == o.delta && err == o.err &&
           sens == o.sens;
  }
};

#ifndef UNIT_TRIM_ONLY
#define UNIT_TRIM_ONLY 0
#endif
constexpr bool kTrimOnly = UNIT_TRIM_ONLY != 0;

// Skew step of sign x 2^e, exact up to 2^31
i64 skew_delta(int sign, unsigned exp) { return sign * (1LL << exp); }

struct Loops {
  i64 ofs[kLanes], gain[kLanes];
  i64 ofs_committed[kLanes], gain_committed[kLanes];
  Gear ofs_gear, gain_gear, skew_gear;
  bool delta_held;
  std::vector<Command> commands;
  i128 delta_prev[kLanes];
  unsigned wide_errors = 0;  // errors past 57 bits
  unsigned solver_windows = 0;  // applied windows that the solver owned
  SolverInputs solver_inputs{};

  void reset(const Config& c) {
    for (int k = 0; k < kLanes; k++) ofs[k] = gain[k] = ofs_committed[k] = gain_committed[k] = 0;
    reload_gears(c, true, true, true);
    delta_held = false;
  }

  void reload_gears(const Config& c, bool of, bool ga, bool sk) {
    if (of) ofs_gear = {c.ofs.start_exp, 0};
    if (ga) gain_gear = {c.gain.start_exp, 0};
    if (sk) skew_gear = {c.skew.start_exp, 0};
  }

  void restart(const Config& c) {
    for (int k = 0; k < kLanes; k++) {
      ofs[k] = ofs_committed[k] << 12;
      gain[k] = gain_committed[k] << 12;
    }
    reload_gears(c, true, true, true);
    delta_held = false;
  }

  static i64 clamp(i128 v, i64 top, bool& hit) {
    if (v > top) return hit = true, top;
    if (v < -top - 1) return hit = true, -top - 1;
    return i64(v);
  }

  static void advance(Gear& g, const Step& s) {
    if (s.gear_windows == 0) return;
    if (++g.count >= s.gear_windows) {
      g.count = 0;
      if (g.exp > s.final_exp) g.exp--;
    }
  }

  // Returns the freeze reasons in status order and whether an integrator
  // saturated. The solver's bank is never valid here, so in those modes it must leave
  // gain, skew and both gears alone, and only the offset loop moves.
  Outcome window(const Bank& b, unsigned w, const Config& c, bool apply) {
    const bool solver = c.mode != 0;
    i128 p[kLanes];
    i128 sum_p = 0, sum_s = 0;
    bool any_ovr = false, any_sat = false;
    for (int k = 0; k < kLanes; k++) {
      const i128 m = b.sum[k];
      p[k] = i128(b.power[k]) - ((m * m) >> w);
      sum_p += p[k];
      sum_s += b.sens[k];
      any_ovr |= b.ovr[k] != 0;
      any_sat |= b.sat[k] != 0;
    }
    // Spreads over the lanes without overrange
    i128 max_p = 0, min_p = 0, max_m = 0, min_m = 0;
    bool seen = false;
    for (int k = 0; k < kLanes; k++) {
      if (b.ovr[k] != 0) continue;
      max_p = seen ? std::max(max_p, p[k]) : p[k];
      min_p = seen ? std::min(min_p, p[k]) : p[k];
      max_m = seen ? std::max<i128>(max_m, b.sum[k]) : i128(b.sum[k]);
      min_m = seen ? std::min<i128>(min_m, b.sum[k]) : i128(b.sum[k]);
      seen = true;
    }
    i128 delta[kLanes];
    bool drift = false;
    for (int k = 1; k < kLanes; k++) {
      delta[k] = i128(b.sum[k]) - b.sum[0];
      const i128 d = delta[k] - delta_prev[k];
      drift |= (d < 0 ? -d : d) > (i128(c.ofs_delta) << w);
    }
    const bool frz_power = sum_p < (i128(c.pwr_floor) << w);
    const bool frz_sens = sum_s < (sum_p >> c.sens_shift);
    const bool frz_mean = max_m - min_m > (i128(c.mean_spread) << w);
    const bool frz_spread = max_p - min_p > (max_p >> c.pwr_spread_shift);
    const bool frz_delta = ofs_gear.exp <= c.ofs.final_exp && delta_held && drift;
    const unsigned frz = any_ovr | any_sat << 1 | frz_power << 2 | frz_sens << 3 | frz_mean << 4 |
                         frz_spread << 5 | frz_delta << 6;
    const bool frz_guard = solver && i128(b.guard) > sum_p;
    const bool common = any_ovr || any_sat || frz_power || frz_spread || frz_mean || frz_guard;
    SolverInputs& in = solver_inputs;
    in.gain_frozen = !c.gain_en || common;
    in.skew_frozen = common || frz_sens;
    in.overrange = any_ovr;
    in.gain_final = !c.gain_en || gain_gear.exp <= c.gain.final_exp + c.gear_slack;
    {
      i128 total = 0;
      for (int k = 0; k < kLanes; k++) total += b.msd[k];
      in.msd[0] = 0;
      for (int k = 1; k < kLanes; k++) in.msd[k] = in.msd[k - 1] + i128(b.msd[k]) - (total >> 4);
      for (int k = 0; k < kLanes; k++) in.variance[k] = p[k] - p[0];
    }
    commands.clear();
    if (!apply) return {frz, false, frz_guard};

    bool limit = false, ofs_adv = false, gain_adv = false;
    const bool skew_after_gain = !c.gain_en || gain_gear.exp <= c.gain.final_exp;
    const u64 gain_flags = 0x3;
    solver_windows += solver;
    const bool bad0 = b.ovr[0] != 0 || (b.sat[0] & 1);
    for (int k = 0; k < kLanes; k++) {
      bool qual = c.ofs_en && !frz_mean && !frz_delta && !bad0 && !b.ovr[k] && !(b.sat[k] & 1);
      if (k == 0) qual = qual && c.dc_remove;
      if (qual) {
        const int s = k == 0 ? sgn(b.sum[0]) : sgn(delta[k]);
        const i64 leak = c.ofs.leak_shift ? ofs[k] >> c.ofs.leak_shift : 0;
        ofs[k] = clamp(i128(ofs[k]) - leak + i128(s) * (i128(1) << ofs_gear.exp), kOfsMax, limit);
        ofs_adv = true;
      }
    }
    for (int k = 1; k < kLanes; k++) {
      const bool qual = c.gain_en && !solver && !frz_power && !frz_spread && !frz_mean && !bad0 &&
                        !(b.sat[0] & gain_flags) && !b.ovr[k] && !(b.sat[k] & gain_flags);
      if (qual) {
        const int s = -sgn(p[k] - p[0]);
        const i64 leak = c.gain.leak_shift ? gain[k] >> c.gain.leak_shift : 0;
        gain[k] =
            clamp(i128(gain[k]) - leak + i128(s) * (i128(1) << gain_gear.exp), kGainMax, limit);
        gain_adv = true;
      }
    }
    if (gain_adv) {
      i64 hi = gain[0], lo = gain[0];
      for (int k = 1; k < kLanes; k++) hi = std::max(hi, gain[k]), lo = std::min(lo, gain[k]);
      const i64 mid = (hi + lo) >> 1;
      for (int k = 0; k < kLanes; k++) gain[k] = clamp(i128(gain[k]) - mid, kGainMax, limit);
      advance(gain_gear, c.gain);
    }
    // On a qualified window every lane 1 to 15 gets a command, then the
    // re-centering. Lane k's error is the running sum of D_i - Dm over lanes
    // 1 to k.
    const bool skew_qual = !solver && c.skew_en && (c.trim_en || !kTrimOnly) && skew_after_gain &&
                           !any_ovr && !any_sat && !frz_power && !frz_sens && !frz_spread &&
                           !frz_mean;
    i128 sum_d = 0;
    for (int k = 0; k < kLanes; k++) sum_d += b.msd[k];
    const i128 mean_d = sum_d >> 4;
    i128 running = 0;
    for (int k = 1; k < kLanes && skew_qual; k++) {
      running += i128(b.msd[k]) - mean_d;
      wide_errors += running >= (i128(1) << 56) || running < -(i128(1) << 56);
      const i64 err = i64(running);
      commands.push_back({false, k, skew_delta(sgn(err), skew_gear.exp), err, b.sens[k]});
    }
    if (!commands.empty()) {
      commands.push_back({true, 0, 0, 0, 0});
      advance(skew_gear, c.skew);
    }
    if (ofs_adv) {
      advance(ofs_gear, c.ofs);
      for (int k = 1; k < kLanes; k++) delta_prev[k] = delta[k];
      delta_held = true;
    }
    return {frz, limit, frz_guard};
  }
};

// BANK GENERATOR
// Lane means drift slowly with occasional jumps, lane powers sit near a
// common level, and rare overrange, saturation and weak-signal windows hit
// every freeze reason.
struct Generator {
  std::mt19937_64 rng;
  std::mt19937_64 guard_rng;  // its own stream, so that the other fields stay as they were
  double mean[kLanes], level;

  explicit Generator(u64 seed) : rng(seed), guard_rng(seed * 13 + 5) {
    for (auto& m : mean) m = uniform(-400, 400);
    level = 4.0e6;
  }

  double uniform(double lo, double hi) { return std::uniform_real_distribution<>(lo, hi)(rng); }
  bool chance(double p) { return uniform(0, 1) < p; }
  int lane() { return int(rng() % kLanes); }

  Bank draw(unsigned w) {
    Bank b{};
    const double n = double(1ULL << w);
    if (chance(0.15)) mean[lane()] += uniform(-200, 200);
    if (chance(0.1)) level = chance(0.5) ? uniform(100, 8000) : uniform(1e6, 2e8);
    const double spread = chance(0.2) ? 0.4 : 0.05;
    const bool huge = chance(0.05);
    const double sens = chance(0.15) ? 0.002 : 0.5;
    // A bowed profile of D with noise, and rarely D near full scale on
    // half the lanes, which drives the running sum past the error field.
    const double curve = uniform(-0.05, 0.05);
    const bool full = chance(0.06);
    const bool flat = chance(0.05);
    auto bow = [&](int k) { return 1.0 + curve * std::sin(3.14159 * k / 16) + uniform(-0.05, 0.05); };
    for (int k = 0; k < kLanes; k++) {
      // A huge mean keeps SUM^2 / W below 2^54, which leaves POWER in range.
      const double mu = huge ? uniform(-1.0, 1.0) * std::ldexp(1.0, (54 - int(w)) / 2)
                             : mean[k] + uniform(-0.02, 0.02);
      b.sum[k] = i64(mu * n);
      const i128 m = b.sum[k];
      const u64 ac = u64(level * (1.0 + uniform(-spread, spread)) * n);
      b.power[k] = u64(((m * m) >> w) + ac);
      b.sens[k] = u64(ac * uniform(0.0, sens));
      b.msd[k] = (flat || chance(0.1)) && k > 0 ? b.msd[k - 1] : u64(ac * bow(k));
      if (full && k >= 1 && k <= 8) b.msd[k] = (1ULL << 55) - 1 - (rng() % 1000);
      b.ovr[k] = chance(0.01) ? rng() % 100 + 1 : 0;
      b.sat[k] = chance(0.01) ? 1u << (rng() % 6) : 0;
    }
    b.guard = draw_guard(b, w);
    return b;
  }

  // E_G mostly well below the total power P, as mismatch images leave it,
  // then on either side of P by one, far above it, or far negative.
  i64 draw_guard(const Bank& b, unsigned w) {
    i128 total = 0;
    for (int k = 0; k < kLanes; k++) {
      const i128 m = b.sum[k];
      total += i128(b.power[k]) - ((m * m) >> w);
    }
    const i128 top = (i128(1) << 59) - 1;
    const double ratio = std::uniform_real_distribution<>(0, 1)(guard_rng);
    i128 guard;
    if (ratio < 0.6) {
      guard = i128(double(total) * (ratio / 30 - 0.01));
    } else if (ratio < 0.75) {
      guard = total + i128(guard_rng() % 3) - 1;
    } else if (ratio < 0.95) {
      guard = i128(double(total) * (1.5 + 40 * (ratio - 0.75)));
    } else {
      guard = -top + i128(guard_rng() % 1000);
    }
    return i64(std::min(guard, top));
  }
};

u64 read_field(const Bank& b, int lane, int field) {
  const u64 mask = (1ULL << 56) - 1;
  switch (field) {
    case 0: return u64(b.sum[lane]) & mask;
    case 1: return b.power[lane];
    case 2: return b.msd[lane];
    case 3: return b.sens[lane];
    case 6: return b.ovr[lane];
    case 7: return b.sat[lane];
    default: return 0;
  }
}

// SCHEDULE REFERENCE
struct Update {
  i64 land;  // -1 once dropped
  bool decided;
};

struct Events {
  bool stop = false, resume = false, lead = false, restart = false, fire = false;
};

struct Coverage {
  unsigned frz = 0, windows = 0, limits = 0, drops = 0, restarts = 0, commits = 0, aborts = 0;
  unsigned gear_moves = 0, leaks = 0, kept = 0, start_aborts = 0;
  unsigned skew_commands = 0, skew_zero = 0, recentres = 0, skew_gear_moves = 0, handovers = 0;
  unsigned wide_errors = 0, solver_windows = 0, solver_starts = 0, solver_discards = 0;
  unsigned guards = 0;  // windows frozen for the guard band
  unsigned command_span = 0;  // most cycles from the bank copy to a command
  unsigned start_span = 0;  // most cycles from the bank copy to the evaluation's ready
  unsigned solver_span = 0;  // most cycles from the bank copy to the solver's end
  i64 solver_slack = 1 << 30;  // fewest cycles from the solver's end to the decision
  i64 solver_margin = 1 << 30;  // the same with the latest copy, L_apply 127 and a 512-beat gap
  unsigned solver_run = 0;
};

// The decision of the shortest gap at L_apply 127 comes 512 + 1 - 127 - 3
// cycles after the last beat, and the copy at most 79 cycles after it.
constexpr i64 kLatestCopy = 79;
constexpr i64 kDecisionLead = 512 + 1 - 127 - 3 - kLatestCopy;

int errors = 0;

void expect(bool ok, i64 cycle, const char* what) {
  if (!ok && errors++ < 20) std::printf("cycle %lld: %s\n", (long long)cycle, what);
}

uint16_t lfsr_step(uint16_t l) {
  return uint16_t((l << 1) | (((l >> 15) ^ (l >> 13) ^ (l >> 12) ^ (l >> 10)) & 1));
}

i64 lane_bits(const VlWide<6>& w, int k) { return sign_extend(get(w, 12 * k, 12), 12); }
i64 lane_bits(const VlWide<8>& w, int k) { return sign_extend(get(w, 16 * k, 16), 16); }

void tick(Vbdl_loop& dut) {
  dut.clk = 1;
  dut.eval();
  dut.clk = 0;
}

// PHASE
// One phase runs from reset with its own configuration and event plan: a
// calibration restart, a commit that lands a new gear setting, and a
// commit cancelled after it stopped the schedule.
void run_phase(Vbdl_loop& dut, u64 seed, Coverage& cov) {
  std::mt19937_64 rng(seed);
  auto pick = [&](unsigned lo, unsigned hi) { return unsigned(lo + rng() % (hi - lo + 1)); };
  // The solver settings draw from their own generator, so that the event
  // plans stay as they were before the modes were added.
  std::mt19937_64 solver_rng(seed * 31 + 7);
  auto solver_pick = [&](unsigned lo, unsigned hi) {
    return unsigned(lo + solver_rng() % (hi - lo + 1));
  };
  auto step = [&](bool big) {
    Step s{};
    s.start_exp = big ? pick(22, 31) : pick(6, 16);
    s.final_exp = s.start_exp - std::min(s.start_exp, pick(0, 4));
    s.gear_windows = pick(0, 3);
    s.leak_shift = rng() % 3 ? 0 : pick(1, 12);
    return s;
  };
  Config cfg{};
  cfg.ofs_en = rng() % 8 != 0;
  cfg.gain_en = rng() % 8 != 0;
  cfg.skew_en = rng() % 8 != 0;
  cfg.trim_en = seed % 10 != 9;
  cfg.dc_remove = rng() % 2;
  cfg.mode = seed % 3 == 1 ? solver_pick(1, 3) : 0;
  cfg.win_log2 = seed % 7 == 3 ? 16 : 12 + rng() % 2;
  cfg.ofs = step(rng() % 4 == 0);
  cfg.gain = step(rng() % 4 == 0);
  cfg.skew = step(rng() % 4 == 0);
  cfg.pwr_floor = 65536;
  cfg.sens_shift = pick(3, 8);
  cfg.pwr_spread_shift = pick(2, 4);
  cfg.mean_spread = pick(800, 4000);
  cfg.ofs_delta = pick(1, 6);
  cfg.gear_slack = solver_pick(0, 15);
  Config landed = cfg;
  landed.ofs.start_exp = pick(8, 14);
  landed.ofs.final_exp = landed.ofs.start_exp - 2;
  landed.gain.gear_windows = pick(1, 3);
  landed.skew.start_exp = pick(10, 31);
  landed.skew.final_exp = landed.skew.start_exp - 3;
  landed.skew.gear_windows = pick(1, 2);
  landed.win_log2 = 12;
  landed.mode = seed % 4 == 0 ? (cfg.mode == 0 ? solver_pick(1, 3) : 0) : cfg.mode;
  const unsigned l_apply = std::vector<unsigned>{0, 1, 127, pick(2, 126)}[rng() % 4];
  const int windows = cfg.win_log2 == 16 ? 6 : 40;
  const i64 span = i64(windows) * ((1LL << cfg.win_log2) + 768);

  // Odd phases place the commit stop against the schedule: on a decision
  // cycle, one cycle before it, or on a window start. They also repeat the
  // calibration restart around the decision of its reload.
  std::map<i64, Events> plan;
  const bool aimed = seed % 2 == 1;
  const int aim = int(rng() % 4);
  const i64 restart_at = 20000 + i64(rng() % u64(span / 3));
  const i64 again_at = restart_at + 1024 - i64(l_apply) - 3 + i64(rng() % 3) - 1;
  const i64 landing_skew = i64(l_apply) + 8 + i64(rng() % 2);
  i64 fire_at = span / 2 + i64(rng() % 8000);
  i64 last_landing = aimed ? 4 * span : fire_at + landing_skew;
  const i64 cancel_stop = span * 3 / 4 + i64(rng() % 8000);
  const i64 cancel_at = cancel_stop + i64(rng() % 900);
  auto plan_commit = [&](i64 stop_at) {
    fire_at = stop_at + 1024;
    last_landing = fire_at + landing_skew;
    plan[stop_at - 1].stop = true;
    plan[fire_at].fire = true;
    plan[last_landing].resume = true;
  };
  plan[restart_at - 1].restart = true;
  if (aimed) plan[again_at - 1].restart = true;
  if (!aimed) plan_commit(fire_at - 1024 - i64(rng() % 3));
  plan[cancel_stop - 1].stop = true;
  plan[cancel_at].lead = true;
  bool commit_planned = !aimed;

  const unsigned dirty_cfg = unsigned(rng() & 0x7E) | (landed.mode != cfg.mode ? 1u : 0u);
  const bool ofs_gear_landed = dirty_cfg & 0x6, gain_gear_landed = dirty_cfg & 0x18;
  const bool skew_gear_landed = dirty_cfg & 0x60;
  const u64 dirty_ofs = rng() & 0xFFFF, dirty_gain = rng() & 0xFFFF;
  i64 shadow_ofs[kLanes], shadow_gain[kLanes];
  for (int k = 0; k < kLanes; k++) {
    shadow_ofs[k] = sign_extend(rng(), 12);
    shadow_gain[k] = sign_extend(rng(), 16);
  }

  // Reset
  Loops ref{};
  ref.reset(cfg);
  Generator gen(seed * 7919 + 1);
  dut.rst_n = 0;
  dut.clk = 0;
  dut.regs_l_apply = l_apply;
  drive_config(dut, cfg);
  dut.tb_loop_stop_next = dut.tb_loop_resume_next = dut.tb_loop_resume_lead = 0;
  dut.regs_loop_restart_next = dut.tb_fire = dut.stats_loop_window_done = 0;
  dut.front_loop_ofs_pending = dut.front_loop_gain_pending = 0;
  dut.stats_loop_sol_rd_data = 0;
  dut.stats_loop_sol_valid = 0;
  dut.stats_loop_sol_sat = 0;
  for (size_t i = 0; i < dut.trim_loop_total.Words; i++) dut.trim_loop_total[i] = 0;
  for (int k = 0; k < kLanes; k++) {
    put(dut.regs_shadow_ofs, 12 * k, 12, u64(shadow_ofs[k]));
    put(dut.regs_shadow_gain, 16 * k, 16, u64(shadow_gain[k]));
  }
  dut.regs_dirty_ofs = dirty_ofs;
  dut.regs_dirty_gain = dirty_gain;
  dut.regs_dirty_cfg = dirty_cfg;
  dut.eval();
  tick(dut);
  dut.rst_n = 1;
  dut.eval();

  uint16_t lfsr = 0xACE1;
  i64 next_start = 1024;  // -1 while stopped
  i64 period_next = -1;  // X_{j+1} of the window in progress
  i64 window_first = -1, window_last = -1;
  unsigned window_log2 = 12;
  std::vector<Update> updates;
  bool drop_due = false;
  i64 pend_ofs[kLanes] = {}, pend_gain[kLanes] = {};
  for (int k = 0; k < kLanes; k++) pend_ofs[k] = pend_gain[k] = -100;

  Bank bank{};
  i64 done_at = -1, check_at = -1;
  unsigned owed_log2 = 12;
  bool owed = false, owed_discard = false;
  Outcome want{};
  unsigned seen_frz = 0;
  bool seen_guard = false;
  bool seen_limit = false;
  i64 commit_write_at = -100;
  u64 rd_data = 0;
  int evaluated = 0;
  std::vector<Command> seen_commands;
  std::vector<i64> decisions;
  bool solver_owed = false;
  i64 solver_last = -1;  // last cycle the solver was busy
  i64 solver_first = -1;
  auto& root = *dut.rootp;

  for (i64 c = -1; evaluated < windows && c < 3 * span; c++) {
    // A restart inside an evaluation moves past it, because the reference
    // applies a window at once and would still count its INT_LIMIT.
    if (plan.count(c) && plan[c].restart && done_at >= 0 && c + 1 >= done_at && c + 1 <= check_at) {
      plan[c].restart = false;
      plan[check_at + 1].restart = true;
    }
    const Events ev = plan.count(c) ? plan[c] : Events{};
    const bool stop = ev.stop || ev.restart;
    const Config& now_cfg = c > last_landing ? landed : cfg;
    const i64 beat = c + 1;

    // Schedule reference for the flags of beat c + 1
    const bool want_start = next_start == beat || ev.resume;
    if (want_start) {
      lfsr = lfsr_step(lfsr);
      window_log2 = (beat > last_landing ? landed : cfg).win_log2;
      window_first = beat;
      window_last = beat + (1LL << window_log2) - 1;
      period_next = beat + (1LL << window_log2) + 512 + (lfsr & 511);
      next_start = period_next;
    }
    const bool want_last = !stop && window_first >= 0 && window_last == beat;
    bool want_abort = false, want_drop = false;
    if (stop) {
      want_abort = window_first >= 0 && beat >= window_first && beat <= window_last;
      window_first = window_last = -1;
      next_start = -1;
      for (auto& u : updates) {
        if (u.land >= 0 && !u.decided && u.land - beat > i64(l_apply) + 3) {
          u.land = -1;
          want_drop = true;
        }
      }
    }
    if (ev.restart) {
      next_start = beat + 1024;
      updates.push_back({beat + 1024, false});
    }
    if (ev.lead) next_start = c + 1024;
    if (want_last) {
      window_first = window_last = -1;
      updates.push_back({period_next, false});
      if (!commit_planned && c > span / 2) {
        const i64 decision = period_next - i64(l_apply) - 3;
        plan_commit(std::vector<i64>{decision, decision + 1, decision - 1, period_next}[aim]);
        commit_planned = true;
      }
    }
    bool want_land = false, want_decide = false;
    for (auto& u : updates) {
      if (u.land >= 0 && u.decided && u.land == beat) want_land = true;
      if (u.land >= 0 && !u.decided && u.land - i64(l_apply) - 3 == c) {
        u.decided = true;
        want_decide = true;
      }
    }

    // Inputs of cycle c
    dut.tb_loop_stop_next = ev.stop;
    dut.regs_loop_restart_next = ev.restart;
    dut.tb_loop_resume_next = ev.resume;
    dut.tb_loop_resume_lead = ev.lead;
    dut.tb_fire = ev.fire;
    dut.stats_loop_window_done = c == done_at;
    dut.stats_loop_rd_data = rd_data;
    dut.stats_loop_sol_b_sum = u64(bank.guard) & ((1ULL << 60) - 1);
    drive_config(dut, now_cfg);
    uint32_t po = 0, pg = 0;
    for (int k = 0; k < kLanes; k++) {
      po |= uint32_t(c <= pend_ofs[k]) << k;
      pg |= uint32_t(c <= pend_gain[k]) << k;
    }
    dut.front_loop_ofs_pending = po;
    dut.front_loop_gain_pending = pg;
    dut.eval();

    // Schedule and events
    expect(dut.loop_tb_win_start_next == want_start, c, "win_start");
    expect(dut.loop_tb_win_last_next == want_last, c, "win_last");
    expect(dut.loop_tb_win_abort_next == want_abort, c, "win_abort");
    expect(dut.loop_tb_upd_land_next == want_land, c, "upd_land");
    expect(dut.loop_trim_decide == want_decide, c, "decide");
    expect(dut.loop_regs_update_dropped == drop_due, c, "update_dropped");
    expect(dut.loop_trim_restart == (plan.count(c - 1) && plan[c - 1].restart), c, "trim restart");
    const bool want_strobe = std::count(decisions.begin(), decisions.end(), c - 2) > 0;
    expect(dut.loop_trim_strobe_next == (want_strobe ? 0xFFFF : 0), c, "handover strobe");
    cov.handovers += want_strobe;
    if (want_decide) decisions.push_back(c);
    if (dut.loop_trim_cmd_valid) {
      const u64 lane = get(dut.loop_trim_cmd, 149, 4);
      seen_commands.push_back({get(dut.loop_trim_cmd, 153, 1) != 0, int(lane),
                               sign_extend(get(dut.loop_trim_cmd, 116, 33), 33),
                               sign_extend(get(dut.loop_trim_cmd, 56, 60), 60),
                               get(dut.loop_trim_cmd, 0, 56)});
      expect(check_at >= 0 && c < check_at, c, "command outside an evaluation");
      cov.command_span = std::max(cov.command_span, unsigned(c - done_at));
    }
    cov.aborts += want_abort;
    cov.kept += want_land && next_start < 0;
    cov.start_aborts += want_start && want_abort;
    cov.drops += drop_due;
    drop_due = want_drop;

    // Pending writes
    if (want_decide) {
      expect(dut.loop_front_ofs_wr == 0xFFFF && dut.loop_front_gain_wr == 0xFFFF, c, "update mask");
      for (int k = 0; k < kLanes; k++) {
        expect(lane_bits(dut.loop_front_ofs_val, k) == ref.ofs[k] >> 12, c, "offset value");
        if (lane_bits(dut.loop_front_ofs_val, k) != ref.ofs[k] >> 12 && errors < 20)
          std::printf("  lane %d ofs %lld want %lld\n", k, (long long)lane_bits(dut.loop_front_ofs_val, k), (long long)(ref.ofs[k] >> 12));
        expect(lane_bits(dut.loop_front_gain_val, k) == ref.gain[k] >> 12, c, "gain value");
        i64 land = 0;
        for (auto& u : updates)
          if (u.decided && u.land - i64(l_apply) - 3 == c) land = u.land;
        pend_ofs[k] = pend_gain[k] = land;
      }
    } else if (c == commit_write_at) {
      expect(dut.loop_front_ofs_wr == dirty_ofs && dut.loop_front_gain_wr == dirty_gain, c,
             "commit mask");
      for (int k = 0; k < kLanes; k++) {
        if ((dirty_ofs >> k) & 1) {
          expect(lane_bits(dut.loop_front_ofs_val, k) == shadow_ofs[k], c, "commit offset");
          pend_ofs[k] = last_landing;
        }
        if ((dirty_gain >> k) & 1) {
          expect(lane_bits(dut.loop_front_gain_val, k) == shadow_gain[k], c, "commit gain");
          pend_gain[k] = last_landing;
        }
      }
      cov.commits++;
    } else {
      expect(dut.loop_front_ofs_wr == 0 && dut.loop_front_gain_wr == 0, c, "stray write");
    }

    // Freeze reasons and INT_LIMIT of the window under evaluation
    seen_frz |= dut.loop_regs_frz;
    seen_guard |= dut.loop_regs_frz_guard;
    seen_limit |= dut.loop_regs_int_limit;
    if (c == check_at) {
      expect(!solver_owed, c, "solver never ready");
      expect(seen_frz == want.frz, c, "freeze reasons");
      expect(seen_guard == want.guard, c, "guard band freeze");
      expect(seen_limit == want.limit, c, "INT_LIMIT");
      expect(seen_commands == ref.commands, c, "skew commands");
      if (!(seen_commands == ref.commands) && errors < 20) {
        std::printf("  %zu commands, want %zu\n", seen_commands.size(), ref.commands.size());
        for (size_t i = 0; i < std::max(seen_commands.size(), ref.commands.size()); i++) {
          const Command none{false, -1, 0, 0, 0};
          const Command& a = i < seen_commands.size() ? seen_commands[i] : none;
          const Command& b = i < ref.commands.size() ? ref.commands[i] : none;
          std::printf("  %d lane %d delta %lld err %lld sens %llu, want %d lane %d delta %lld err %lld "
                      "sens %llu\n",
                      a.recentre, a.lane, (long long)a.delta, (long long)a.err,
                      (unsigned long long)a.sens, b.recentre, b.lane, (long long)b.delta,
                      (long long)b.err, (unsigned long long)b.sens);
        }
      }
      for (const Command& m : ref.commands) {
        cov.recentres += m.recentre;
        cov.skew_commands += !m.recentre;
        cov.skew_zero += !m.recentre && m.delta == 0;
      }
      if (seen_frz != want.frz && errors < 20)
        std::printf("  frz %02x want %02x\n", seen_frz, want.frz);
      cov.frz |= want.frz;
      cov.guards += want.guard;
      cov.limits += want.limit;
      evaluated++;
    }

    // Stats read port with one cycle of latency. The solver's sums have a
    // port of their own.
    u64 next_data = rd_data;
    if (dut.loop_stats_rd_en) {
      next_data = read_field(bank, dut.loop_stats_rd_lane, dut.loop_stats_rd_field);
      expect(dut.loop_stats_rd_field != 4 && dut.loop_stats_rd_field != 5, c,
             "solver sums read on the lane port");
    }

    // Solver run, from the bank copy to its last output
    if (root.bdl_loop__DOT__solver_busy) {
      if (solver_last != c - 1) solver_first = c;
      solver_last = c;
      cov.solver_run = std::max(cov.solver_run, unsigned(c + 1 - solver_first));
    }
    if (want_decide && now_cfg.mode != 0 && solver_last > done_at) {
      cov.solver_span = std::max(cov.solver_span, unsigned(solver_last + 1 - done_at));
      cov.solver_slack = std::min(cov.solver_slack, c - solver_last - 1);
      const i64 margin = kDecisionLead - (solver_last - done_at) - 1;
      cov.solver_margin = std::min(cov.solver_margin, margin);
      expect(margin >= 0, c, "solver too slow for the shortest gap at L_apply 127");
    }

    // Solver start on the bank copy, and what the evaluation hands it, seen
    // inside the loop
    if (root.bdl_loop__DOT__eval_solver_start) {
      expect(c == done_at, c, "solver start off the bank copy");
      expect(now_cfg.mode != 0, c, "solver start in statistics mode");
    }
    expect(root.bdl_loop__DOT__eval_solver_start == (c == done_at && now_cfg.mode != 0), c,
           "solver start missing");
    if (root.bdl_loop__DOT__eval_solver_ready) {
      const SolverInputs& in = ref.solver_inputs;
      expect(solver_owed && c > done_at && c < check_at, c, "solver ready outside an evaluation");
      expect(now_cfg.mode != 0, c, "solver ready in statistics mode");
      expect(root.bdl_loop__DOT__eval_solver_discard == owed_discard, c, "solver discard");
      expect(root.bdl_loop__DOT__eval_solver_gain_frozen == in.gain_frozen, c, "solver gain frozen");
      expect(root.bdl_loop__DOT__eval_solver_skew_frozen == in.skew_frozen, c, "solver skew frozen");
      expect(root.bdl_loop__DOT__eval_int_frz % 2 == in.overrange, c, "solver overrange");
      expect(root.bdl_loop__DOT__eval_solver_gain_final == in.gain_final, c, "solver gain final");
      for (int k = 0; k < kLanes; k++) {
        const i128 variance = sign_extend(get(root.bdl_loop__DOT__eval_solver_variance, 57 * k, 57), 57);
        const i128 msd = sign_extend(get(root.bdl_loop__DOT__skew_solver_msd, 60 * k, 60), 60);
        expect(variance == in.variance[k], c, "solver variance");
        expect(msd == in.msd[k], c, "solver running-sum error");
        if (msd != in.msd[k] && errors < 20)
          std::printf("  lane %d E %lld want %lld\n", k, (long long)msd, (long long)in.msd[k]);
      }
      solver_owed = false;
      cov.solver_starts++;
      cov.start_span = std::max(cov.start_span, unsigned(c - done_at));
      cov.solver_discards += owed_discard;
    }

    // Reference state at the edge ending cycle c
    if (ev.restart) {
      ref.restart(now_cfg);
      owed_discard = owed;
      cov.restarts++;
    }
    if (ev.fire) {
      for (int k = 0; k < kLanes; k++) {
        if ((dirty_ofs >> k) & 1) {
          ref.ofs[k] = shadow_ofs[k] << 12;
          ref.ofs_committed[k] = shadow_ofs[k];
        }
        if ((dirty_gain >> k) & 1) {
          ref.gain[k] = shadow_gain[k] << 12;
          ref.gain_committed[k] = shadow_gain[k];
        }
      }
      commit_write_at = c + 1;
    }
    if (ev.resume) {
      ref.delta_held = false;
      ref.reload_gears(landed, ofs_gear_landed, gain_gear_landed, skew_gear_landed);
    }
    if (want_last) {
      owed = true;
      owed_discard = false;
      owed_log2 = window_log2;
      done_at = beat + 20 + i64(rng() % (kLatestCopy - 19));
    }
    if (c == done_at) {
      bank = gen.draw(owed_log2);
      const unsigned exp_before = ref.ofs_gear.exp + 64 * ref.gain_gear.exp;
      const unsigned skew_before = ref.skew_gear.exp;
      i64 before[kLanes];
      for (int k = 0; k < kLanes; k++) before[k] = ref.ofs[k];
      want = ref.window(bank, owed_log2, now_cfg, !owed_discard);
      solver_owed = now_cfg.mode != 0;
      cov.gear_moves += exp_before != ref.ofs_gear.exp + 64 * ref.gain_gear.exp;
      cov.skew_gear_moves += skew_before != ref.skew_gear.exp;
      if (now_cfg.ofs.leak_shift)
        for (int k = 0; k < kLanes; k++)
          cov.leaks += (before[k] >> now_cfg.ofs.leak_shift) != 0 && before[k] != ref.ofs[k];
      cov.windows++;
      check_at = c + 260;
      seen_frz = 0;
      seen_guard = false;
      seen_limit = false;
      seen_commands.clear();
      owed = false;
    }

    tick(dut);
    rd_data = next_data;
  }
  expect(evaluated == windows, -1, "phase ended early");
  cov.wide_errors += ref.wide_errors;
  cov.solver_windows += ref.solver_windows;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  auto ctx = std::make_unique<VerilatedContext>();
  auto dut = std::make_unique<Vbdl_loop>(ctx.get());
  const int phases = argc > 1 ? std::atoi(argv[1]) : 12;
  Coverage cov;
  for (int p = 0; p < phases && errors == 0; p++) run_phase(*dut, 1000 + p, cov);
  dut->final();
  std::printf(
      "windows %u, restarts %u, commits %u, aborts %u (%u on a start), drops %u, landings while "
      "stopped %u, limits %u, gear moves %u, leaks %u, reasons %02x, guard band freezes %u\n",
      cov.windows, cov.restarts, cov.commits, cov.aborts, cov.start_aborts, cov.drops, cov.kept,
      cov.limits, cov.gear_moves, cov.leaks, cov.frz, cov.guards);
  std::printf(
      "skew commands %u (%u with sign 0, %u past 57 bits), solver windows %u, starts %u (%u "
      "discarded, ready %u cycles after the copy at most), re-centerings %u, skew gear moves %u, "
      "handover strobes %u, last command %u cycles after the copy\n"
      "solver done %u cycles after the copy at most, %lld cycles before the decision at least "
      "(%lld with the latest copy, L_apply 127 and a 512-beat gap), busy for %u cycles\n",
      cov.skew_commands, cov.skew_zero, cov.wide_errors, cov.solver_windows, cov.solver_starts,
      cov.solver_discards, cov.start_span, cov.recentres,
      cov.skew_gear_moves,
      cov.handovers, cov.command_span, cov.solver_span, (long long)cov.solver_slack,
      (long long)cov.solver_margin, cov.solver_run);
  const bool covered = cov.frz == 0x7F && cov.limits > 0 && cov.gear_moves > 0 && cov.leaks > 0 &&
                       cov.restarts > 0 && cov.commits > 0 && cov.drops > 0 && cov.aborts > 0 &&
                       cov.kept > 0 && cov.start_aborts > 0 && cov.skew_commands > 0 &&
                       cov.skew_zero > 0 && cov.wide_errors > 0 &&
                       cov.solver_windows > 0 && cov.solver_starts > 0 && cov.recentres > 0 &&
                       cov.guards > 0 &&
                       cov.skew_gear_moves > 0 &&
                       cov.handovers > 0;
  if (!covered) std::printf("coverage goal missed\n");
  std::printf("%s\n", errors == 0 && covered ? "PASS" : "FAIL");
  return errors == 0 && covered ? 0 : 1;
}
