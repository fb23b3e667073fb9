#include <algorithm>

#include "model_state.h"

namespace bdl {

namespace {

constexpr uint32_t kId = 0x42444C01;
constexpr std::array<uint32_t, kConfigRegs> kConfigFields = {
    0x1F3F, 0x1F1F1F, 0xFFFF, 0x1F1F1F, 0xFFFF, 0x1F1F1F, 0xFFFF,
    0xFFFFFFFF, 0x3F3F, 0xFFFF, 0xFFFF, 0xFFFF, 0xFFF, 0xFF};
constexpr std::array<int, 4> kLaneShadowWidth = {12, 16, 20, 7};
constexpr int kWinLog2Min = 12;
constexpr int kWinLog2Max = 24;
constexpr uint32_t kOpArm = 1;
constexpr uint32_t kOpNow = 2;
constexpr uint32_t kOpCancel = 4;

int32_t sign_extend(uint32_t value, int width) {
  const uint32_t sign = 1u << (width - 1);
  const uint32_t field = width == 32 ? value : value & ((1u << width) - 1);
  return static_cast<int32_t>((field ^ sign) - sign);
}

int64_t sign_extend60(uint64_t value) {
  const uint64_t sign = 1ull << 59;
  return static_cast<int64_t>(((value & kCycleMask) ^ sign) - sign);
}

uint32_t strobe_mask(uint8_t strb) {
  uint32_t mask = 0;
  for (int b = 0; b < 4; ++b) {
    if ((strb >> b) & 1u) mask |= 0xFFu << (8 * b);
  }
  return mask;
}

uint32_t merge(uint32_t old_value, uint32_t data, uint32_t byte_mask) {
  return (old_value & ~byte_mask) | (data & byte_mask);
}

uint32_t trim_word(int q, int c) {
  return (static_cast<uint32_t>(q) & 0xFFFFu) | (static_cast<uint32_t>(c) << 16);
}

}  // namespace

// STATUS REGISTER

void StatusRegister::set(uint32_t bits) {
  value_ |= bits;
  unknown_ &= ~bits;
  for (int i = 0; i < count_; ++i) pending_[i].cleared &= ~bits;
}

void StatusRegister::set_within(uint32_t bits, uint64_t first, uint64_t last, bool certain,
                                bool from_loop) {
  uint32_t cleared = 0;
  for (int b = 0; b < kStatusBits; ++b) {
    if (((bits >> b) & 1u) && last_clear_[b] > first) cleared |= 1u << b;
  }
  value_ |= bits;

  // Merging into the last slot only widens the masked range
  if (count_ == kSlots) {
    Pending& slot = pending_[kSlots - 1];
    slot.bits |= bits;
    slot.cleared |= cleared;
    slot.first = std::min(slot.first, first);
    slot.last = std::max(slot.last, last);
    slot.certain = slot.certain && certain;
    slot.from_loop = slot.from_loop || from_loop;
    return;
  }
  pending_[count_++] = Pending{bits, cleared, first, last, certain, from_loop};
}

void StatusRegister::make_uncertain(uint32_t bits, uint64_t from) {
  for (int i = 0; i < count_; ++i) {
    Pending& entry = pending_[i];
    if (entry.from_loop && (entry.bits & bits) != 0 && entry.last >= from) entry.certain = false;
  }
}

void StatusRegister::clear(uint32_t bits, uint64_t cycle) {
  for (int b = 0; b < kStatusBits; ++b) {
    if ((bits >> b) & 1u) last_clear_[b] = cycle;
  }
  for (int i = 0; i < count_; ++i) {
    if (cycle > pending_[i].first) pending_[i].cleared |= pending_[i].bits & bits;
  }
  value_ &= ~bits;
  unknown_ &= ~bits;
}

void StatusRegister::retire(uint64_t cycle) {
  int kept = 0;
  for (int i = 0; i < count_; ++i) {
    const Pending& entry = pending_[i];
    if (entry.last > cycle) {
      pending_[kept++] = entry;
      continue;
    }
    const uint32_t open = entry.certain ? entry.cleared : entry.bits;
    value_ |= entry.bits & ~open;
    unknown_ |= open;
    unknown_ &= ~(entry.bits & ~open);
  }
  count_ = kept;
}

uint32_t StatusRegister::fixed(uint64_t read_cycle) const {
  uint32_t open = unknown_;
  for (int i = 0; i < count_; ++i) {
    if (read_cycle > pending_[i].first && read_cycle <= pending_[i].last) open |= pending_[i].bits;
  }
  return ~open;
}

void Ambiguity::note(uint32_t old_value, uint32_t new_value, uint64_t from, uint64_t to) {
  note_mask(~(old_value ^ new_value), from, to);
}

void Ambiguity::note_mask(uint32_t same, uint64_t from, uint64_t to) {
  if (last != 0 && from <= last) {
    fixed &= same;
    last = std::max(last, to);
    return;
  }
  fixed = same;
  first = from;
  last = to;
}

// APB

ApbResult ModelState::access(const ApbAccess& request) {
  ApbResult result;
  const uint16_t addr = request.addr & 0xFFFCu;
  if (!request.write && addr >= 0x8000) return read_snapshot_data(addr);
  bool ok = false;
  bool quiet = false;
  if (request.write) {
    ok = write_register(addr, request.wdata, strobe_mask(request.strb), request.strb,
                        &result.wait_states, &quiet);
  } else {
    ok = read_register(addr, &result.rdata, &result.rdata_mask, &result.wait_states);
  }

  if (!ok) {
    result.slverr = true;
    if (!quiet) status_.set(kStApbErr);
    if (!request.write) {
      result.rdata = 0;
      result.rdata_mask = ~0u;
    }
  }
  if (request.write) result.rdata_mask = ~0u;
  return result;
}

uint32_t ModelState::stat_word(const StatsBank& bank, int lane, int field, bool high) const {
  const LaneStats& stats = bank[lane];
  int64_t value = 0;
  switch (field) {
    case 0:
      value = stats.sum;
      break;
    case 1:
      value = stats.power;
      break;
    case 2:
      value = stats.msd;
      break;
    case 3:
      value = stats.sens;
      break;
    case 4:
      value = stats.oob_b;
      break;
    case 5:
      value = stats.oob_c;
      break;
    case 6:
      value = stats.ovr;
      break;
    case 7:
      value = stats.sat;
      break;
    default:
      break;
  }
  const uint64_t word = static_cast<uint64_t>(value);
  return static_cast<uint32_t>(high ? word >> 32 : word);
}

bool ModelState::read_register(uint16_t addr, uint32_t* data, uint32_t* mask, int* waits) {
  const uint64_t t = cycle;
  *mask = ~0u;

  // Results of a completed window the model has not yet posted
  const bool unposted = completing_.valid && t > completing_.last_beat + 1;

  if (addr >= 0x400 && addr < 0x800) {
    *waits = 1;
    const int lane = (addr - 0x400) >> 6;
    const int offset = addr & 0x3F;
    if (offset >= 0x38) return false;
    const int field = offset < 0x30 ? offset >> 3 : 6 + ((offset - 0x30) >> 2);
    const bool high = offset < 0x30 && (offset & 4) != 0;
    if (high) {
      *data = high_latch_;
      *mask = high_latch_mask_;
      return true;
    }
    const bool posting = t > bank_first_ && t <= bank_last_;
    *data = stat_word(bank_, lane, field, false);
    if (unposted) {
      *mask = 0;
    } else if (posting) {
      *mask = ~(*data ^ stat_word(old_bank_, lane, field, false));
    }
    if (field < 6) {
      high_latch_ = stat_word(bank_, lane, field, true);
      high_latch_mask_ = ~0u;
      if (unposted) {
        high_latch_mask_ = 0;
      } else if (posting) {
        high_latch_mask_ = ~(high_latch_ ^ stat_word(old_bank_, lane, field, true));
      }
    }
    return true;
  }

  if (addr >= 0x200 && addr < 0x300) {
    *waits = 1;
    const int lane = (addr - 0x200) >> 4;
    switch (addr & 0xC) {
      case 0x0:
        *data = static_cast<uint32_t>(active_ofs_[lane]);
        *mask = active_ofs_ambiguity_[lane].mask(t);
        break;
      case 0x4:
        *data = static_cast<uint32_t>(active_gain_[lane]);
        *mask = active_gain_ambiguity_[lane].mask(t);
        break;
      case 0x8:
        *data = static_cast<uint32_t>(trim_q_[lane] * q_step_ + trim_c_[lane]);
        *mask = skew_ambiguity_[lane].mask(t);
        break;
      default:
        *data = trim_word(trim_q_[lane], trim_c_[lane]);
        *mask = trim_ambiguity_[lane].mask(t);
        break;
    }
    return true;
  }

  *waits = 0;
  if (addr >= 0x100 && addr < 0x200) {
    const int lane = (addr - 0x100) >> 4;
    const std::array<const LaneValues*, 4> shadows = {&shadow_ofs_, &shadow_gain_, &shadow_skew_,
                                                      &shadow_dtc_};
    *data = static_cast<uint32_t>((*shadows[(addr >> 2) & 3])[lane]);
    return true;
  }
  if (addr >= 0x080 && addr < 0x080 + 4 * kConfigRegs) {
    *data = shadow_config_[(addr - 0x080) >> 2];
    return true;
  }
  if (addr >= 0x0C0 && addr < 0x0C0 + 4 * kCounters) {
    const int index = (addr - 0x0C0) >> 2;
    *data = counters_[index];
    *mask = counter_ambiguity_[index].mask(t);
    if (unposted && index < 7) *mask &= ~(*data ^ (*data + 1));
    return true;
  }

  switch (addr) {
    case 0x000:
      *data = kId;
      return true;
    case 0x004:
      *data = trim_only ? 1 : 0;
      return true;
    case 0x008:
      *data = 0;
      return true;
    case 0x00C:
      *data = status_.value() & kStatusMask;
      *mask = status_.fixed(t);
      if (unposted) *mask &= ~kStWindowResult;
      return true;
    case 0x010:
      *data = irq_enable_;
      return true;
    case 0x014:
      *data = window_count_;
      *mask = window_count_ambiguity_.mask(t);
      if (unposted) *mask &= ~(*data ^ (*data + 1));
      return true;
    case 0x018:
      *data = static_cast<uint32_t>(l_apply_);
      return true;
    case 0x020:
    case 0x038: {
      const uint64_t value = addr == 0x020 ? index_ : capture_;
      *data = static_cast<uint32_t>(value);
      high_latch_ = static_cast<uint32_t>(value >> 32);
      high_latch_mask_ = ~0u;
      return true;
    }
    case 0x024:
    case 0x03C:
      *data = high_latch_;
      *mask = high_latch_mask_;
      return true;
    case 0x028:
      *data = sysref_mode_ | (sysref_arm_ ? 0x10u : 0u);
      return true;
    case 0x02C:
      *data = sysref_period_;
      return true;
    case 0x030:
      *data = static_cast<uint32_t>(reload_);
      return true;
    case 0x034:
      *data = static_cast<uint32_t>(reload_ >> 32);
      return true;
    case 0x040:
      *data = static_cast<uint32_t>(marker_shift_);
      return true;
    case 0x050:
      *data = static_cast<uint32_t>(commit_n_);
      return true;
    case 0x054:
      *data = static_cast<uint32_t>(commit_n_ >> 32);
      return true;
    case 0x058:
      *data = (commit_.armed ? 1u : 0u) | (commit_.fired ? 2u : 0u) |
              (schedule_stopped_ ? 4u : 0u);
      return true;
    case 0x060:
      *data = dirty_ofs_;
      return true;
    case 0x064:
      *data = dirty_gain_;
      return true;
    case 0x068:
      *data = dirty_skew_;
      return true;
    case 0x06C:
      *data = dirty_dtc_;
      return true;
    case 0x070:
      *data = dirty_cfg_;
      return true;
    default:
      return read_snapshot_register(addr, data, mask);
  }
}

bool ModelState::write_register(uint16_t addr, uint32_t data, uint32_t byte_mask, uint8_t strb,
                                int* waits, bool* quiet_error) {
  *waits = 0;
  const bool strobed = strb != 0;

  // Lane shadows
  if (addr >= 0x100 && addr < 0x200) {
    const int lane = (addr - 0x100) >> 4;
    const int reg = (addr >> 2) & 3;
    const std::array<LaneValues*, 4> shadows = {&shadow_ofs_, &shadow_gain_, &shadow_skew_,
                                                &shadow_dtc_};
    const std::array<uint16_t*, 4> dirty = {&dirty_ofs_, &dirty_gain_, &dirty_skew_, &dirty_dtc_};
    int32_t& value = (*shadows[reg])[lane];
    const uint32_t merged = merge(static_cast<uint32_t>(value), data, byte_mask);
    value = sign_extend(merged, kLaneShadowWidth[reg]);
    if (strobed) *dirty[reg] |= static_cast<uint16_t>(1u << lane);
    return true;
  }

  // Calibration configuration shadows
  if (addr >= 0x080 && addr < 0x080 + 4 * kConfigRegs) {
    const int reg = (addr - 0x080) >> 2;
    const uint32_t value = merge(shadow_config_[reg], data, byte_mask) & kConfigFields[reg];
    if (reg == kCalCtrl) {
      const int win_log2 = static_cast<int>((value >> 8) & 0x1F);
      if (win_log2 < kWinLog2Min || win_log2 > kWinLog2Max) return false;
    }
    shadow_config_[reg] = value;
    if (strobed) dirty_cfg_ |= static_cast<uint16_t>(1u << reg);
    return true;
  }

  switch (addr) {
    case 0x008:
      if ((data & byte_mask & 1u) == 0) return true;
      if (commit_.armed || commit_.fired) {
        status_.set(kStRestartRefused);
        *quiet_error = true;
        return false;
      }
      restart_request_ = true;
      return true;
    case 0x00C:
      status_.clear(data & byte_mask & kStatusMask, cycle);
      return true;
    case 0x010:
      irq_enable_ = merge(irq_enable_, data, byte_mask) & kStatusMask;
      return true;
    case 0x018:
      if (commit_.armed || commit_.fired) return false;
      l_apply_ = static_cast<int>(merge(static_cast<uint32_t>(l_apply_), data, byte_mask) & 0x7F);
      return true;
    case 0x028: {
      const uint32_t old_value = sysref_mode_ | (sysref_arm_ ? 0x10u : 0u);
      const uint32_t value = merge(old_value, data, byte_mask) & 0x13u;
      sysref_mode_ = value & 3u;
      sysref_arm_ = (value & 0x10u) != 0;
      return true;
    }
    case 0x02C:
      sysref_period_ = merge(sysref_period_, data, byte_mask) & 0xFFFFFFu;
      return true;
    case 0x030:
      reload_ = (reload_ & ~0xFFFFFFFFull) | merge(static_cast<uint32_t>(reload_), data, byte_mask);
      return true;
    case 0x034:
      reload_ = (reload_ & 0xFFFFFFFFull) |
                (uint64_t{merge(static_cast<uint32_t>(reload_ >> 32), data, byte_mask)} << 32);
      return true;
    case 0x040: {
      const uint32_t value = merge(static_cast<uint32_t>(marker_shift_), data, byte_mask) & 0x3Fu;
      if (value < 4) return false;
      marker_shift_ = static_cast<int>(value);
      return true;
    }
    case 0x050:
      commit_n_ =
          (commit_n_ & ~0xFFFFFFFFull) | merge(static_cast<uint32_t>(commit_n_), data, byte_mask);
      return true;
    case 0x054:
      commit_n_ = (commit_n_ & 0xFFFFFFFFull) |
                  (uint64_t{merge(static_cast<uint32_t>(commit_n_ >> 32), data, byte_mask)} << 32);
      return true;
    case 0x058: {
      *waits = 3;
      bool refused = false;
      write_commit_ctrl(data & byte_mask & 7u, &refused);
      if (refused) {
        status_.set(kStCommitRefused);
        *quiet_error = true;
        return false;
      }
      return true;
    }
    default:
      return write_snapshot_register(addr, data, byte_mask);
  }
}

// COMMITS

void ModelState::write_commit_ctrl(uint32_t op, bool* refused) {
  const uint64_t t = cycle;
  if (op == 0) return;
  if (op != kOpArm && op != kOpNow && op != kOpCancel) {
    *refused = true;
    return;
  }

  if (op == kOpCancel) {
    if (commit_.armed && t <= commit_.fire_cycle) cancel_commit();
    return;
  }

  if (commit_.armed || commit_.fired) {
    *refused = true;
    return;
  }
  if (last_realign_ != kNever && last_realign_ + 3 >= t) {
    *refused = true;
    return;
  }

  const uint64_t number = now();
  const uint64_t lead = static_cast<uint64_t>(l_apply_) + kCommitPrep;
  const uint64_t index =
      op == kOpNow ? ((number + kCommitMinLead + lead) & kCycleMask) << 4 : commit_n_;
  const uint64_t fire = ((index >> 4) - lead) & kCycleMask;
  const int64_t distance = sign_extend60(fire - number);
  if (distance < kCommitMinLead) {
    *refused = true;
    return;
  }

  commit_ = Commit{};
  commit_.armed = true;
  commit_.split = static_cast<int>(index & 15);
  commit_.fire_cycle = t + static_cast<uint64_t>(distance);
  commit_.stop_cycle = commit_.fire_cycle - kCommitMinLead;
  if (op == kOpNow) commit_n_ = index;
}

void ModelState::cancel_commit() {
  if (commit_.stopped_schedule) next_start_ = cycle + kRestartLead;
  count_event(kCntCommitCancelled, kStCommitCancelled);
  commit_ = Commit{};
}

void ModelState::change_trim(int lane, int q, int c, int q_step, uint64_t first, uint64_t last) {
  const int old_q = trim_q_[lane];
  const int old_c = trim_c_[lane];
  trim_ambiguity_[lane].note(trim_word(old_q, old_c), trim_word(q, c), first, last);

  // q, c and Q may each be old or new while the change is in flight
  const uint32_t target = static_cast<uint32_t>(q * q_step + c);
  uint32_t same = ~0u;
  for (int pick = 0; pick < 8; ++pick) {
    const int qq = (pick & 1) ? q : old_q;
    const int cc = (pick & 2) ? c : old_c;
    const int step = (pick & 4) ? q_step : q_step_;
    same &= ~(static_cast<uint32_t>(qq * step + cc) ^ target);
  }
  skew_ambiguity_[lane].note_mask(same, first, last);

  trim_q_[lane] = q;
  trim_c_[lane] = c;
}

// Trim moves by the loop and the handover. The word read back is either the
// old or the new one, never a mix of old q and new c.
void ModelState::note_trim_move(int lane, int q, int c, uint64_t first, uint64_t last) {
  const int old_q = trim_q_[lane];
  const int old_c = trim_c_[lane];
  if (q == old_q && c == old_c) return;
  trim_ambiguity_[lane].note(trim_word(old_q, old_c), trim_word(q, c), first, last);
  skew_ambiguity_[lane].note(static_cast<uint32_t>(old_q * q_step_ + old_c),
                             static_cast<uint32_t>(q * q_step_ + c), first, last);
}

void ModelState::move_trim(int lane, int q, int64_t c_fine, uint64_t first, uint64_t last) {
  const int c = static_cast<int>(c_fine >> 12);
  note_trim_move(lane, q, c, first, last);
  trim_q_[lane] = q;
  trim_c_[lane] = c;
  trim_fraction_[lane] = static_cast<int32_t>(c_fine & 4095);
}

// Total skew in integrator units
int64_t ModelState::trim_total(int lane) const {
  const int64_t coefficient = int64_t{trim_q_[lane]} * q_step_ + trim_c_[lane];
  return coefficient * kIntegratorOne + trim_fraction_[lane];
}

void ModelState::fire_commit() {
  const uint64_t c = cycle;
  Commit& commit = commit_;
  commit.armed = false;
  commit.fired = true;
  commit.land_first = c + static_cast<uint64_t>(l_apply_) + kCommitPrep;
  commit.land_last = commit.land_first + (commit.split != 0 ? 1 : 0);

  // Freeze the dirty shadows
  commit.dirty_ofs = dirty_ofs_;
  commit.dirty_gain = dirty_gain_;
  commit.dirty_trim = dirty_skew_ | dirty_dtc_;
  commit.dirty_dtc = dirty_dtc_;
  commit.dirty_cfg = dirty_cfg_;
  commit.ofs = shadow_ofs_;
  commit.gain = shadow_gain_;
  commit.dtc = shadow_dtc_;
  commit.config = shadow_config_;
  const uint16_t dirty_skew = dirty_skew_;
  dirty_ofs_ = dirty_gain_ = dirty_skew_ = dirty_dtc_ = 0;
  dirty_cfg_ = 0;

  // Trim split of the committed total skew
  const bool q_dirty = ((commit.dirty_cfg >> kTrimQ) & 1u) != 0;
  const int q_step = q_dirty ? static_cast<int>(commit.config[kTrimQ] & 0xFFFu) : q_step_;
  bool clamped = false;
  for (int k = 0; k < kLanes; ++k) {
    if (((commit.dirty_trim >> k) & 1u) == 0) {
      commit.skew[k] = trim_c_[k];
      change_trim(k, trim_q_[k], trim_c_[k], q_step, c, commit.land_first);
      continue;
    }
    const int q = ((commit.dirty_dtc >> k) & 1u) ? commit.dtc[k] : trim_q_[k];
    const int64_t total = ((dirty_skew >> k) & 1u)
                              ? int64_t{shadow_skew_[k]}
                              : int64_t{trim_q_[k]} * q_step_ + trim_c_[k];
    const int64_t wanted = total - int64_t{q} * q_step;
    const int64_t skew = std::clamp<int64_t>(wanted, -32768, 32767);
    clamped |= skew != wanted;
    committed_total_[k] = static_cast<int32_t>(total);
    commit.skew[k] = static_cast<int32_t>(skew);
    change_trim(k, q, static_cast<int>(skew), q_step, c, commit.land_first);
    trim_fraction_[k] = 0;
  }
  q_step_ = q_step;
  if (clamped) status_.set_within(kStIntLimit, c, commit.land_first, true, false);
}

bool ModelState::land_commit(uint32_t* side) {
  const uint64_t c = cycle;
  if (!commit_.fired || (c != commit_.land_first && c != commit_.land_last)) return false;

  const uint16_t upper = static_cast<uint16_t>(0xFFFFu << commit_.split);
  const uint16_t lanes = c == commit_.land_first ? upper : static_cast<uint16_t>(~upper);
  for (int k = 0; k < kLanes; ++k) {
    if (((lanes >> k) & 1u) == 0) continue;
    const int ofs = ((commit_.dirty_ofs >> k) & 1u) ? commit_.ofs[k] : active_ofs_[k];
    const int gain = ((commit_.dirty_gain >> k) & 1u) ? commit_.gain[k] : active_gain_[k];
    const int skew = ((commit_.dirty_trim >> k) & 1u) ? commit_.skew[k] : active_skew_[k];
    set_active(k, ofs, gain, skew);
    if ((commit_.dirty_trim >> k) & 1u) seek_[k] = SeekLane{};
  }
  *side |= kTuCommit;
  if (c != commit_.land_last) return true;

  // Last landing cycle
  for (int i = 0; i < kConfigRegs; ++i) {
    if ((commit_.dirty_cfg >> i) & 1u) config_[i] = commit_.config[i];
  }
  for (int k = 0; k < kLanes; ++k) {
    if ((commit_.dirty_ofs >> k) & 1u) {
      committed_ofs_[k] = commit_.ofs[k];
      ofs_integrator_[k] = int64_t{commit_.ofs[k]} * kIntegratorOne;
    }
    if ((commit_.dirty_gain >> k) & 1u) {
      committed_gain_[k] = commit_.gain[k];
      gain_integrator_[k] = int64_t{commit_.gain[k]} * kIntegratorOne;
    }
  }
  const uint16_t cfg = commit_.dirty_cfg;
  if (cfg & ((1u << kOfsStep) | (1u << kOfsGear))) restart_gear(ofs_gear_, kOfsStep);
  if (cfg & ((1u << kGainStep) | (1u << kGainGear))) restart_gear(gain_gear_, kGainStep);
  if (cfg & ((1u << kSkewStep) | (1u << kSkewGear))) restart_gear(skew_gear_, kSkewStep);
  previous_dm_held_ = false;

  status_.set(kStCommitLanded);
  next_start_ = c + 1;
  commit_ = Commit{};
  return true;
}

}  // namespace bdl
