#include <algorithm>

#include "model_state.h"

namespace bdl {

namespace {

constexpr uint32_t kId = 0x42444C01;
constexpr std::array<uint32_t, kConfigRegs> kConfigFields = {
    0x1F7F, 0x1F1F1F, 0xFFFF, 0x1F1F1F, 0xFFFF, 0x1F1F1F, 0xFFFF,
    0xFFFFFFFF, 0x3F3F, 0xFFFF, 0xFFFF, 0xFFFF, 0xFFF, 0xFF, 0xFFF73F3F};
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

uint64_t ModelState::stat_value(const StatsBank& bank, int lane, int field) const {
  const LaneStats& stats = bank[lane];
  switch (field) {
    case 0:
      return static_cast<uint64_t>(stats.sum);
    case 1:
      return static_cast<uint64_t>(stats.power);
    case 2:
      return static_cast<uint64_t>(stats.msd);
    case 3:
      return static_cast<uint64_t>(stats.sens);
    case 4:
      return static_cast<uint64_t>(stats.oob_b);
    case 5:
      return static_cast<uint64_t>(stats.oob_c);
    case 6:
      return stats.ovr;
    default:
      return stats.sat;
  }
}

// REGISTER VIEW

void ModelState::record_view() {
  const uint64_t t = cycle;  // the state is the one after cycle t - 1
  RegisterView& seen = views_[(t + 1) & 1];

  // Results of a completed window the model has not yet posted
  seen.unposted = completing_.valid && t > completing_.last_beat + 1;
  seen.posting = t > bank_first_ && t <= bank_last_;
  seen.bank = bank_;
  seen.old_bank = old_bank_;

  seen.status = status_.value() & kStatusMask;
  seen.status_fixed = status_.fixed(t);
  if (seen.unposted) seen.status_fixed &= ~kStWindowResult;
  seen.irq_enable = irq_enable_;
  seen.window_count = window_count_;
  seen.window_count_fixed = window_count_ambiguity_.mask(t);
  if (seen.unposted) seen.window_count_fixed &= ~(window_count_ ^ (window_count_ + 1));
  for (int i = 0; i < kCounters; ++i) {
    seen.counters[i] = counters_[i];
    seen.counters_fixed[i] = counter_ambiguity_[i].mask(t);
    if (seen.unposted && (i < 7 || i == kCntFrzGuard)) seen.counters_fixed[i] &= ~(counters_[i] ^ (counters_[i] + 1));
  }

  seen.l_apply = static_cast<uint32_t>(l_apply_);
  seen.sysref_control = sysref_mode_ | (sysref_arm_ ? 0x10u : 0u);
  seen.sysref_period = sysref_period_;
  seen.reload = reload_;
  seen.marker_shift = static_cast<uint32_t>(marker_shift_);
  seen.commit_n = commit_n_;
  seen.commit_state =
      (commit_.armed ? 1u : 0u) | (commit_.fired ? 2u : 0u) | (schedule_stopped_ ? 4u : 0u);
  seen.landing_count = update_count_;
  for (int i = 0; i < update_count_; ++i) seen.landings[i] = updates_[i].land;
  seen.last_realign = last_realign_;
  seen.index = index_;
  seen.capture = capture_;

  seen.shadow_config = shadow_config_;
  seen.dirty_cfg = dirty_cfg_;
  seen.shadow_lanes = {shadow_ofs_, shadow_gain_, shadow_skew_, shadow_dtc_};
  seen.dirty_lanes = {dirty_ofs_, dirty_gain_, dirty_skew_, dirty_dtc_};
  for (int k = 0; k < kLanes; ++k) {
    uint32_t* word = &seen.active[4 * k];
    uint32_t* fixed = &seen.active_fixed[4 * k];
    word[0] = static_cast<uint32_t>(active_ofs_[k]);
    fixed[0] = active_ofs_ambiguity_[k].mask(t);
    word[1] = static_cast<uint32_t>(active_gain_[k]);
    fixed[1] = active_gain_ambiguity_[k].mask(t);
    word[2] = static_cast<uint32_t>(trim_q_[k] * q_step_ + trim_c_[k]);
    fixed[2] = skew_ambiguity_[k].mask(t);
    word[3] = trim_word(trim_q_[k], trim_c_[k]);
    fixed[3] = trim_ambiguity_[k].mask(t);
  }

  seen.snap_control = snapshot_.control;
  seen.snap_status = snapshot_.status_word(t);
  seen.snap_n = snapshot_.n_index;
  seen.snap_first = snapshot_.first;
  seen.high_latch = high_latch_;
  seen.high_latch_fixed = high_latch_mask_;
  seen.solver_status = solver_status_;
  seen.solver_status_fixed = solver_status_ambiguity_.mask(t);
  if (seen.unposted && solver_active()) seen.solver_status_fixed = 0;
}

// Level at the edge of input cycle t, from the state after t - 2
int ModelState::irq() const {
  const RegisterView& seen = view();
  const uint32_t enabled = seen.irq_enable & kStatusMask;
  if ((seen.status & seen.status_fixed & enabled) != 0) return 1;
  if (((seen.status | ~seen.status_fixed) & enabled) == 0) return 0;
  return -1;
}

// Every read returns the view of the state after cycle t - 2, and a LO read
// loads the latch from the same view
bool ModelState::read_register(uint16_t addr, uint32_t* data, uint32_t* mask, int* waits) {
  const RegisterView& seen = view();
  *mask = ~0u;

  auto load_latch = [&](uint64_t value, uint64_t fixed) {
    *data = static_cast<uint32_t>(value);
    *mask = static_cast<uint32_t>(fixed);
    high_latch_ = static_cast<uint32_t>(value >> 32);
    high_latch_mask_ = static_cast<uint32_t>(fixed >> 32);
  };
  auto read_latch = [&]() {
    *data = seen.high_latch;
    *mask = seen.high_latch_fixed;
  };

  if (addr >= 0x400 && addr < 0x800) {
    *waits = 1;
    const int lane = (addr - 0x400) >> 6;
    const int offset = addr & 0x3F;
    if (offset >= 0x38) return false;
    const int field = offset < 0x30 ? offset >> 3 : 6 + ((offset - 0x30) >> 2);
    const bool high = offset < 0x30 && (offset & 4) != 0;
    if (high) {
      read_latch();
      return true;
    }
    const uint64_t value = stat_value(seen.bank, lane, field);
    uint64_t fixed = ~0ull;
    if (seen.unposted) {
      fixed = 0;
    } else if (seen.posting) {
      fixed = ~(value ^ stat_value(seen.old_bank, lane, field));
    }
    if (field < 6) {
      load_latch(value, fixed);
    } else {
      *data = static_cast<uint32_t>(value);
      *mask = static_cast<uint32_t>(fixed);
    }
    return true;
  }

  if (addr >= 0x200 && addr < 0x300) {
    *waits = 1;
    const int word = (addr - 0x200) >> 2;
    *data = seen.active[word];
    *mask = seen.active_fixed[word];
    return true;
  }

  *waits = 0;
  if (addr >= 0x100 && addr < 0x200) {
    const int lane = (addr - 0x100) >> 4;
    *data = static_cast<uint32_t>(seen.shadow_lanes[(addr >> 2) & 3][lane]);
    return true;
  }
  if (addr >= 0x080 && addr < 0x080 + 4 * kConfigRegs) {
    *data = seen.shadow_config[(addr - 0x080) >> 2];
    return true;
  }
  if ((addr >= 0x0C0 && addr < 0x0C0 + 4 * kBlockCounters) || addr == 0x074) {
    const int index = addr == 0x074 ? static_cast<int>(kCntFrzGuard) : (addr - 0x0C0) >> 2;
    *data = seen.counters[index];
    *mask = seen.counters_fixed[index];
    return true;
  }
  if (addr >= 0x060 && addr <= 0x06C) {
    *data = seen.dirty_lanes[(addr - 0x060) >> 2];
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
      *data = seen.status;
      *mask = seen.status_fixed;
      return true;
    case 0x010:
      *data = seen.irq_enable;
      return true;
    case 0x014:
      *data = seen.window_count;
      *mask = seen.window_count_fixed;
      return true;
    case 0x018:
      *data = seen.l_apply;
      return true;
    case 0x020:
      load_latch(seen.index, ~0ull);
      return true;
    case 0x038:
      load_latch(seen.capture, ~0ull);
      return true;
    case 0x0F8:
      load_latch(seen.snap_first, ~0ull);
      return true;
    case 0x024:
    case 0x03C:
    case 0x0FC:
      read_latch();
      return true;
    case 0x028:
      *data = seen.sysref_control;
      return true;
    case 0x02C:
      *data = seen.sysref_period;
      return true;
    case 0x030:
      *data = static_cast<uint32_t>(seen.reload);
      return true;
    case 0x034:
      *data = static_cast<uint32_t>(seen.reload >> 32);
      return true;
    case 0x040:
      *data = seen.marker_shift;
      return true;
    case 0x050:
      *data = static_cast<uint32_t>(seen.commit_n);
      return true;
    case 0x054:
      *data = static_cast<uint32_t>(seen.commit_n >> 32);
      return true;
    case 0x058:
      *data = seen.commit_state;
      return true;
    case 0x070:
      *data = seen.dirty_cfg;
      return true;
    case 0x078:
      *data = seen.solver_status;
      *mask = seen.solver_status_fixed;
      return true;
    case 0x0E8:
      *data = seen.snap_control;
      return true;
    case 0x0EC:
      *data = seen.snap_status;
      return true;
    case 0x0F0:
      *data = static_cast<uint32_t>(seen.snap_n);
      return true;
    case 0x0F4:
      *data = static_cast<uint32_t>(seen.snap_n >> 32);
      return true;
    default:
      return false;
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
      if ((view().commit_state & 3u) != 0) {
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
    case 0x018: {
      // Refusals see the state after cycle t - 2. An update or restart
      // reload due to land within 132 cycles may already be decided and
      // strobed under the old L_apply, so the value holds until it lands.
      const RegisterView& seen = view();
      if ((seen.commit_state & 3u) != 0) return false;
      for (int i = 0; i < seen.landing_count; ++i) {
        if (seen.landings[i] >= cycle && seen.landings[i] - cycle <= kLApplyGuard) return false;
      }
      l_apply_ = static_cast<int>(merge(static_cast<uint32_t>(l_apply_), data, byte_mask) & 0x7F);
      return true;
    }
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

  // Refusals see the state after cycle t - 2
  const RegisterView& seen = view();
  if ((seen.commit_state & 3u) != 0) {
    *refused = true;
    return;
  }
  if (seen.last_realign != kNever && seen.last_realign + 4 >= t) {
    *refused = true;
    return;
  }

  const uint64_t number = ((seen.index >> 4) + 2) & kCycleMask;
  const uint64_t lead = seen.l_apply + kCommitPrep;
  const uint64_t index =
      op == kOpNow ? ((number + kCommitMinLead + lead) & kCycleMask) << 4 : seen.commit_n;
  const uint64_t fire = ((index >> 4) - lead) & kCycleMask;
  const int64_t distance = sign_extend60(fire - number);
  if (distance < kCommitMinLead) {
    *refused = true;
    return;
  }
  if (op == kOpNow) commit_n_ = index;

  // A realignment on t - 1 came too late for the response, so it cancels the
  // commit as it arms
  if (last_realign_ != kNever && last_realign_ + 1 == t) {
    count_event(kCntCommitCancelled, kStCommitCancelled);
    return;
  }

  commit_ = Commit{};
  commit_.armed = true;
  commit_.split = static_cast<int>(index & 15);
  commit_.fire_cycle = t + static_cast<uint64_t>(distance);
  commit_.stop_cycle = commit_.fire_cycle - kCommitMinLead;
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
  if (cfg & (1u << kCalCtrl)) solver_clear();
  previous_dm_held_ = false;

  status_.set(kStCommitLanded);
  next_start_ = c + 1;
  commit_ = Commit{};
  return true;
}

}  // namespace bdl
