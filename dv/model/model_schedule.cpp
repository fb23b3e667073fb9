#include <algorithm>
#include <cstdlib>

#include "model_state.h"

namespace bdl {

namespace {

constexpr int kOfsIntegratorWidth = 24;
constexpr int kGainIntegratorWidth = 28;
constexpr int kSkewIntegratorWidth = 32;  // 20 integer bits of T
constexpr int kSkewFineWidth = 28;        // c with its fraction
constexpr int kIntegratorFraction = 12;
constexpr int kGapBase = 512;

// The update of window j is known to land on X_{j+1} from the window's
// start, but the model lists it from the window's last beat. An L_APPLY
// write acting on t looks at the state after t - 2 for landings up to
// t + 132, and the gap puts every landing of a window still in progress
// beyond that, so both give the same refusals.
static_assert(kGapBase > kLApplyGuard + 2, "an L_APPLY refusal could miss the update of a window in progress");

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

template <typename T>
int sign_of(T value) {
  return (value > 0) - (value < 0);
}

uint16_t step_lfsr(uint16_t state) {
  const uint16_t feedback = ((state >> 15) ^ (state >> 13) ^ (state >> 12) ^ (state >> 10)) & 1u;
  return static_cast<uint16_t>((state << 1) | feedback);
}

}  // namespace

// EVENTS AND COUNTERS

void ModelState::count_event(int counter, uint32_t status_bit) {
  status_.set(status_bit);
  if (counters_[counter] < 0xFFFF) ++counters_[counter];
}

uint32_t ModelState::config_field(ConfigReg reg, int lsb, int width) const {
  return (config_[reg] >> lsb) & ((1u << width) - 1);
}

void ModelState::restart_gear(Gear& gear, ConfigReg step_reg) {
  gear.exp = static_cast<int>(config_field(step_reg, 0, 5));
  gear.count = 0;
}

// WINDOW SCHEDULE

void ModelState::start_window() {
  const uint64_t c = cycle;
  lfsr_ = step_lfsr(lfsr_);
  const uint64_t gap = kGapBase + (lfsr_ & 511u);

  schedule_stopped_ = false;
  window_active_ = true;
  if (++window_seq_ == 0) window_seq_ = 1;
  window_log2_ = static_cast<int>(config_field(kCalCtrl, 8, 5));
  window_first_ = c;
  window_last_ = c + (1ull << window_log2_) - 1;
  window_next_ = c + (1ull << window_log2_) + gap;
  next_start_ = window_next_;
}

void ModelState::complete_window() {
  window_active_ = false;
  completing_.valid = true;
  completing_.seq = window_seq_;
  completing_.log2 = window_log2_;
  completing_.last_beat = cycle;
  completing_.next_start = window_next_;
  completing_.discard = false;

  PendingUpdate& update = updates_[update_count_++];
  update = PendingUpdate{};
  update.land = window_next_;
  update.trim_from = cycle + kTrimSettle;
}

// Updates take their values on the decision cycle X - L_apply - 3
void ModelState::decide_updates() {
  for (int i = 0; i < update_count_; ++i) {
    PendingUpdate& update = updates_[i];
    if (update.decided || cycle + l_apply_ + 3 < update.land) continue;
    update.decided = true;
    hand_over(update, true);
    seek_codes(update, true);
    for (int k = 0; k < kLanes; ++k) {
      update.ofs[k] = static_cast<int32_t>(ofs_integrator_[k] >> kIntegratorFraction);
      update.gain[k] = static_cast<int32_t>(gain_integrator_[k] >> kIntegratorFraction);
      update.skew[k] = trim_c_[k];
    }
  }
}

void ModelState::stop_schedule(uint64_t restart) {
  window_active_ = false;

  int kept = 0;
  for (int i = 0; i < update_count_; ++i) {
    if (updates_[i].decided) {
      updates_[kept++] = updates_[i];
    } else {
      count_event(kCntUpdateDropped, kStUpdateDropped);
    }
  }
  update_count_ = kept;

  // COMMIT_CTRL reports only stops by a commit, not by CAL_RESTART
  if (restart == kNever) schedule_stopped_ = true;
  next_start_ = restart;
}

bool ModelState::land_updates(bool commit_lands) {
  bool landed = false;
  int kept = 0;
  for (int i = 0; i < update_count_; ++i) {
    const PendingUpdate& update = updates_[i];
    if (update.land != cycle) {
      updates_[kept++] = update;
      continue;
    }
    if (commit_lands) {
      count_event(kCntUpdateDropped, kStUpdateDropped);
      continue;
    }
    for (int k = 0; k < kLanes; ++k) set_active(k, update.ofs[k], update.gain[k], update.skew[k]);
    landed = true;
  }
  update_count_ = kept;
  return landed;
}

// CALIBRATION RESTART

void ModelState::calibration_restart() {
  const uint64_t t = cycle;
  stop_schedule(t + kRestartLead);

  PendingUpdate& update = updates_[update_count_++];
  update = PendingUpdate{};
  update.land = t + kRestartLead;
  update.trim_from = t;

  for (int k = 0; k < kLanes; ++k) {
    ofs_integrator_[k] = int64_t{committed_ofs_[k]} * kIntegratorOne;
    gain_integrator_[k] = int64_t{committed_gain_[k]} * kIntegratorOne;
  }
  restart_gear(ofs_gear_, kOfsStep);
  restart_gear(gain_gear_, kGainStep);
  restart_gear(skew_gear_, kSkewStep);
  previous_dm_held_ = false;
  seek_.fill(SeekLane{});
  solver_clear();

  bool clamped = false;
  for (int k = 0; k < kLanes; ++k) {
    const int64_t wanted = int64_t{committed_total_[k]} - int64_t{trim_q_[k]} * q_step_;
    const int64_t c = std::clamp<int64_t>(wanted, -32768, 32767);
    clamped |= c != wanted;
    change_trim(k, trim_q_[k], static_cast<int>(c), q_step_, t, t + kRestartLead);
    trim_fraction_[k] = 0;
  }
  if (clamped) status_.set_within(kStIntLimit, t, t + kRestartLead, true, false);
  hand_over(update, false);

  // A completed window still counts its freeze reasons, but its integrator
  // update is discarded. One whose loop already ran may or may not have
  // flagged INT_LIMIT in hardware.
  if (completing_.valid) completing_.discard = true;
  status_.make_uncertain(kStIntLimit, t);
}

// READOUT BANK AND LOOPS

void ModelState::post_window() {
  const CompletingWindow window = completing_;
  completing_.valid = false;

  const uint64_t first = window.last_beat + 1;
  const uint64_t last = window.last_beat + latency() + kPostingSlack;
  const uint64_t decision = window.next_start - l_apply_ - 3;

  old_bank_ = bank_;
  bank_ = accumulator_;
  post_solver_stats(window.seq);
  bank_first_ = first;
  bank_last_ = last;
  window_count_ambiguity_.note(window_count_, window_count_ + 1, first, last);
  ++window_count_;

  uint32_t bits = kStWindowDone;
  for (const LaneStats& lane : bank_) {
    if (lane.sat != 0) bits |= kStAccSat;
  }
  status_.set_within(bits, first, last, true, false);

  run_loops(window, first, decision);
}

void ModelState::run_loops(const CompletingWindow& window, uint64_t first, uint64_t deadline) {
  const int w = window.log2;

  // Window figures
  std::array<int64_t, kLanes> mean{};
  std::array<int64_t, kLanes> power{};
  __int128 power_sum = 0;
  __int128 sens_sum = 0;
  bool overrange = false;
  bool saturated = false;
  for (int k = 0; k < kLanes; ++k) {
    const LaneStats& lane = bank_[k];
    const __int128 square = static_cast<__int128>(lane.sum) * lane.sum;
    mean[k] = lane.sum;
    power[k] = static_cast<int64_t>(lane.power - (square >> w));
    power_sum += power[k];
    sens_sum += lane.sens;
    overrange |= lane.ovr != 0;
    saturated |= lane.sat != 0;
  }
  // Spreads over the lanes without overrange (all zero when every lane has one)
  int64_t mean_min = 0, mean_max = 0, power_min = 0, power_max = 0;
  bool spread_seen = false;
  for (int k = 0; k < kLanes; ++k) {
    if (bank_[k].ovr != 0) continue;
    mean_min = spread_seen ? std::min(mean_min, mean[k]) : mean[k];
    mean_max = spread_seen ? std::max(mean_max, mean[k]) : mean[k];
    power_min = spread_seen ? std::min(power_min, power[k]) : power[k];
    power_max = spread_seen ? std::max(power_max, power[k]) : power[k];
    spread_seen = true;
  }

  // Freeze reasons
  const int sens_shift = static_cast<int>(config_field(kQualShift, 0, 6));
  const int spread_shift = static_cast<int>(config_field(kQualShift, 8, 6));
  const __int128 power_floor = static_cast<__int128>(config_[kPwrFloor]) << w;
  const int64_t mean_spread = int64_t{config_field(kMeanSpread, 0, 16)} << w;
  const int64_t ofs_delta = int64_t{config_field(kOfsDelta, 0, 16)} << w;
  const int ofs_final = static_cast<int>(config_field(kOfsStep, 8, 5));

  bool delta_jump = false;
  if (ofs_gear_.exp <= ofs_final && previous_dm_held_) {
    for (int k = 1; k < kLanes; ++k) {
      const int64_t dm = mean[k] - mean[0];
      const int64_t change = dm - previous_dm_[k];
      if ((change < 0 ? -change : change) > ofs_delta) delta_jump = true;
    }
  }

  const bool frz_ovr = overrange;
  const bool frz_sat = saturated;
  const bool frz_power = power_sum < power_floor;
  const bool frz_sens = sens_sum < (power_sum >> sens_shift);
  const bool frz_mean_spread = mean_max - mean_min > mean_spread;
  const bool frz_pwr_spread = power_max - power_min > (power_max >> spread_shift);
  const std::array<bool, 7> reasons = {frz_ovr,         frz_sat,        frz_power, frz_sens,
                                       frz_mean_spread, frz_pwr_spread, delta_jump};

  uint32_t reason_bits = 0;
  for (int i = 0; i < 7; ++i) {
    if (!reasons[i]) continue;
    reason_bits |= 1u << (kFreezeShift + i);
    const uint32_t old_count = counters_[kCntFrzOvr + i];
    if (old_count < 0xFFFF) ++counters_[kCntFrzOvr + i];
    counter_ambiguity_[kCntFrzOvr + i].note(old_count, counters_[kCntFrzOvr + i], first, deadline);
  }

  // Energy in the guard band above the total AC power is a signal there, not
  // mismatch images, so the solver must not take it
  __int128 guard_energy = 0;
  for (const LaneStats& lane : bank_) guard_energy += lane.oob_b;
  const bool frz_guard = solver_active() && guard_energy > power_sum;
  if (frz_guard) {
    reason_bits |= kStFrzGuard;
    const uint32_t old_count = counters_[kCntFrzGuard];
    if (old_count < 0xFFFF) ++counters_[kCntFrzGuard];
    counter_ambiguity_[kCntFrzGuard].note(old_count, counters_[kCntFrzGuard], first, deadline);
  }
  if (reason_bits != 0) status_.set_within(reason_bits, first, deadline, true, false);

  if (window.discard) return;

  bool limit = false;
  const uint32_t cal_ctrl = config_[kCalCtrl];
  const bool lane0_clean = bank_[0].ovr == 0;

  // Offset loop
  const bool ofs_enable = (cal_ctrl & 1u) != 0;
  const bool dc_remove = (cal_ctrl & 0x10u) != 0;
  const int ofs_leak = static_cast<int>(config_field(kOfsStep, 16, 5));
  bool ofs_advanced = false;
  if (ofs_enable && !frz_mean_spread && !delta_jump && lane0_clean &&
      (bank_[0].sat & kSatSum) == 0) {
    for (int k = 0; k < kLanes; ++k) {
      int sign = 0;
      if (k == 0) {
        if (!dc_remove) continue;
        sign = sign_of(mean[0]);
      } else {
        if (bank_[k].ovr != 0 || (bank_[k].sat & kSatSum) != 0) continue;
        sign = sign_of(mean[k] - mean[0]);
      }
      int64_t& integrator = ofs_integrator_[k];
      const int64_t leak = ofs_leak == 0 ? 0 : integrator >> ofs_leak;
      integrator = saturate(integrator - leak + sign * (int64_t{1} << ofs_gear_.exp),
                            kOfsIntegratorWidth, &limit);
      ofs_advanced = true;
    }
  }
  if (ofs_advanced) {
    for (int k = 1; k < kLanes; ++k) previous_dm_[k] = mean[k] - mean[0];
    previous_dm_held_ = true;
    const uint32_t gear_windows = config_field(kOfsGear, 0, 16);
    if (gear_windows != 0 && ++ofs_gear_.count >= gear_windows) {
      ofs_gear_.count = 0;
      if (ofs_gear_.exp > ofs_final) --ofs_gear_.exp;
    }
  }

  bool loop_skew_frozen = true;
  if (solver_active()) {
    // Out-of-band solver. Any overrange freezes gain and skew of every lane.
    // Fallback skew steps start a few gain gears before final, because the
    // solver's gain gear runs for far longer than the statistics mode's.
    const int gear_slack = static_cast<int>(config_field(kSolverCfg, 20, 4));
    const bool gain_final =
        (cal_ctrl & 2u) == 0 || gain_gear_.exp <= static_cast<int>(config_field(kGainStep, 8, 5)) + gear_slack;
    const bool common = frz_ovr || frz_sat || frz_power || frz_pwr_spread || frz_mean_spread || frz_guard;
    const bool gain_frozen = (cal_ctrl & 2u) == 0 || common;
    const bool skew_frozen = common || frz_sens;
    limit |= run_solver(window, power, gain_frozen, skew_frozen, gain_final, overrange, first, deadline);
  } else {
    // Gain loop. The skew loop waits until the gain gear is final, as it
    // stood before this window's gain update.
    const bool gain_enable = (cal_ctrl & 2u) != 0;
    const bool skew_after_gain =
        !gain_enable || gain_gear_.exp <= static_cast<int>(config_field(kGainStep, 8, 5));
    const int gain_leak = static_cast<int>(config_field(kGainStep, 16, 5));
    const uint8_t gain_sat = kSatSum | kSatPower;
    bool gain_advanced = false;
    if (gain_enable && !frz_power && !frz_pwr_spread && !frz_mean_spread && lane0_clean &&
        (bank_[0].sat & gain_sat) == 0) {
      for (int k = 1; k < kLanes; ++k) {
        if (bank_[k].ovr != 0 || (bank_[k].sat & gain_sat) != 0) continue;
        const int sign = -sign_of(power[k] - power[0]);
        int64_t& integrator = gain_integrator_[k];
        const int64_t leak = gain_leak == 0 ? 0 : integrator >> gain_leak;
        integrator = saturate(integrator - leak + sign * (int64_t{1} << gain_gear_.exp),
                              kGainIntegratorWidth, &limit);
        gain_advanced = true;
      }
    }
    if (gain_advanced) {
      const auto [low, high] = std::minmax_element(gain_integrator_.begin(), gain_integrator_.end());
      const int64_t midrange = (*low + *high) >> 1;
      for (int64_t& integrator : gain_integrator_) {
        integrator = saturate(integrator - midrange, kGainIntegratorWidth, &limit);
      }
      const uint32_t gear_windows = config_field(kGainGear, 0, 16);
      const int gain_final = static_cast<int>(config_field(kGainStep, 8, 5));
      if (gear_windows != 0 && ++gain_gear_.count >= gear_windows) {
        gain_gear_.count = 0;
        if (gain_gear_.exp > gain_final) --gain_gear_.exp;
      }
    }

    // Skew loop. Dm takes every lane, so any overrange freezes every lane.
    const bool skew_frozen = frz_ovr || frz_power || frz_sens || frz_pwr_spread || frz_mean_spread ||
                             frz_sat || !skew_after_gain;
    limit |= run_skew_loop(skew_frozen, window.last_beat + kTrimSettle, window.next_start);
    loop_skew_frozen = skew_frozen;
  }
  const bool seek = trim_only && !solver_active() && (cal_ctrl & 0xCu) == 0xCu && !loop_skew_frozen;
  const std::array<int64_t, kLanes> error = skew_errors();
  for (int i = 0; i < update_count_; ++i) {
    PendingUpdate& update = updates_[i];
    if (update.land != window.next_start || update.decided) continue;
    if (trim_only && !solver_active()) {
      update.seek = seek;
      update.error = error;
      for (int k = 0; k < kLanes; ++k) update.sens[k] = bank_[k].sens;
      seek_codes(update, false);
    } else {
      hand_over(update, false);
    }
  }

  if (limit) status_.set_within(kStIntLimit, first, deadline, true, true);
}

bool ModelState::run_skew_loop(bool frozen, uint64_t first, uint64_t land) {
  if (trim_only || (config_[kCalCtrl] & 4u) == 0 || frozen) return false;

  bool limit = false;
  std::array<int64_t, kLanes> total{};
  for (int k = 0; k < kLanes; ++k) total[k] = trim_total(k);

  // Lane steps on the running-sum error
  const std::array<int64_t, kLanes> error = skew_errors();
  const int leak_shift = static_cast<int>(config_field(kSkewStep, 16, 5));
  for (int k = 1; k < kLanes; ++k) {
    const int64_t leak = leak_shift == 0 ? 0 : total[k] >> leak_shift;
    total[k] = saturate(total[k] - leak + sign_of(error[k]) * (int64_t{1} << skew_gear_.exp),
                        kSkewIntegratorWidth, &limit);
  }

  // Re-centre, then keep c in range around the present code
  const auto [low, high] = std::minmax_element(total.begin(), total.end());
  const int64_t midrange = (*low + *high) >> 1;
  for (int k = 0; k < kLanes; ++k) {
    const int64_t wanted = saturate(total[k] - midrange, kSkewIntegratorWidth, &limit);
    const int64_t code_part = int64_t{trim_q_[k]} * q_step_ * kIntegratorOne;
    const int64_t fine = saturate(wanted - code_part, kSkewFineWidth, &limit);
    move_trim(k, trim_q_[k], fine, first, land);
  }

  const uint32_t gear_windows = config_field(kSkewGear, 0, 16);
  const int final_exp = static_cast<int>(config_field(kSkewStep, 8, 5));
  if (gear_windows != 0 && ++skew_gear_.count >= gear_windows) {
    skew_gear_.count = 0;
    if (skew_gear_.exp > final_exp) --skew_gear_.exp;
  }
  return limit;
}

// Running sums of the MSD deviations, positive for a lane late against lane 0
std::array<int64_t, kLanes> ModelState::skew_errors() const {
  int64_t total = 0;
  for (const LaneStats& lane : bank_) total += lane.msd;
  const int64_t mean = total >> 4;

  std::array<int64_t, kLanes> error{};
  for (int k = 1; k < kLanes; ++k) error[k] = error[k - 1] + bank_[k].msd - mean;
  return error;
}

// TRIM-ONLY SKEW LOOP

// Decided on the decision cycle. The preview at the window's end only widens
// the read-back masks.
void ModelState::seek_codes(PendingUpdate& update, bool apply) {
  if (!trim_only || !update.seek) return;

  const int hold_windows = std::max(1, static_cast<int>(config_field(kTrimHold, 0, 8)));
  std::array<SeekLane, kLanes> lanes = seek_;
  std::array<int, kLanes> code{};
  for (int k = 0; k < kLanes; ++k) code[k] = trim_q_[k];
  bool refused = false;

  // Lane steps
  for (int k = 1; k < kLanes; ++k) {
    SeekLane& lane = lanes[k];
    const SeekLane before = lane;
    const int64_t e = update.error[k];
    const int64_t s = update.sens[k];
    const int g = sign_of(e);
    if (g == 0 && !lane.hold) continue;

    using Wide = unsigned __int128;
    const Wide present = static_cast<Wide>(e < 0 ? -e : e) * static_cast<uint64_t>(lane.sens);
    const Wide recorded =
        static_cast<Wide>(lane.error < 0 ? -lane.error : lane.error) * static_cast<uint64_t>(s);

    int step = 0;
    bool to_seek = false;
    if (!lane.hold) {
      if (!lane.valid || g == -lane.side) {
        step = g;
      } else {
        lane.hold = true;
        lane.run_count = 0;
        if (present > recorded) step = g;
        if (step == 0) continue;
      }
    } else {
      const bool counts = g != 0 && present > recorded;
      if (!counts) {
        lane.run_count = 0;
      } else if (g == lane.run_sign) {
        lane.run_count = std::min(lane.run_count + 1, 255);
      } else {
        lane.run_sign = g;
        lane.run_count = 1;
      }
      if (lane.run_count < hold_windows) continue;
      step = g;
      to_seek = true;
    }

    const int q = code[k] + step;
    if (q < kDtcMin || q > kDtcMax) {
      refused = true;
      const SeekLane counted = lane;
      lane = before;
      if (before.hold) {
        lane.run_sign = counted.run_sign;
        lane.run_count = counted.run_count;
      }
      continue;
    }
    code[k] = q;
    lane.valid = true;
    lane.error = e;
    lane.sens = s;
    lane.side = -g;
    lane.run_count = 0;
    if (to_seek) lane.hold = false;
  }

  // Re-centring by one code
  const auto [low, high] = std::minmax_element(code.begin(), code.end());
  const int spread = *low + *high;
  const int shift = spread >= 2 ? -1 : (spread <= -2 ? 1 : 0);
  for (int& q : code) q += shift;

  for (int k = 0; k < kLanes; ++k) {
    if (code[k] == trim_q_[k]) continue;
    if (!apply) {
      note_trim_move(k, code[k], trim_c_[k], update.trim_from, update.land);
      continue;
    }
    const int64_t fine = int64_t{trim_c_[k]} * kIntegratorOne + trim_fraction_[k];
    move_trim(k, code[k], fine, update.trim_from, update.land);
    update.stepped |= static_cast<uint16_t>(1u << k);
    update.dtc[k] = code[k];
  }
  if (!apply) return;
  seek_ = lanes;
  if (update.stepped != 0) update.strobe = update.land - l_apply_;
  if (refused) status_.set(kStTrimLimit);
}

// HANDOVER

// Handovers are decided on the decision cycle, but the trim may show them
// from the window's end, so a preview only widens the read-back masks. A
// preview whose update is dropped later is harmless.
void ModelState::hand_over(PendingUpdate& update, bool apply) {
  if ((trim_only && !solver_active()) || (config_[kCalCtrl] & 8u) == 0) return;

  const int window = static_cast<int>(config_field(kTrimWin, 0, 16));
  bool refused = false;
  for (int k = 0; k < kLanes; ++k) {
    const int c = trim_c_[k];
    if (std::abs(c) <= window) continue;
    const int s = sign_of(c);
    const int q = trim_q_[k] + s;
    if (q < kDtcMin || q > kDtcMax) {
      refused = true;
      continue;
    }
    if (!apply) {
      note_trim_move(k, q, c - s * q_step_, update.trim_from, update.land);
      continue;
    }
    const int64_t fine = int64_t{c - s * q_step_} * kIntegratorOne + trim_fraction_[k];
    move_trim(k, q, fine, update.trim_from, update.land);
    update.stepped |= static_cast<uint16_t>(1u << k);
    update.dtc[k] = q;
  }
  if (!apply) return;
  if (update.stepped != 0) update.strobe = update.land - l_apply_;
  if (refused) status_.set(kStTrimLimit);
}

}  // namespace bdl
