#include <algorithm>
#include <deque>
#include <string>
#include <vector>

#include "ops.h"
#include "spectrum.h"
#include "tests.h"

namespace tb {

namespace {

bool bit(uint32_t value, int index) { return ((value >> index) & 1u) != 0; }

int32_t sat16(int64_t value) {
  return static_cast<int32_t>(std::clamp<int64_t>(value, -32768, 32767));
}

// Offset and gain stage
int32_t front(int code, int32_t offset, int32_t gain) {
  const int64_t s = 16 * static_cast<int64_t>(code) - offset;
  return sat16(s + ((s * gain + (1 << 19)) >> 20));
}

// BEAT RECORDER
// Keeps recent output beats and the cycles of flagged beats. It also steps
// its own copy of the gap LFSR on every window start and predicts where the
// next window starts if the schedule is left alone.
class Recorder {
 public:
  explicit Recorder(Bench& bench) : bench_(bench) {
    bench.observer = [this](const Observed& beat) { take(beat); };
  }

  std::vector<uint64_t> starts, updates, commits, realigns;
  uint64_t predicted = 0;     // next window start, valid while clean
  bool clean = false;         // no stop since the last start
  int predictions_checked = 0;
  int window_log2 = 12;

  void disturb() { clean = false; }

  const Observed& beat(uint64_t cycle) const {
    bench_.check(!history_.empty() && cycle >= history_.front().cycle &&
                     cycle <= history_.back().cycle,
                 "beat of input cycle " + std::to_string(cycle) + " not kept");
    return history_[cycle - history_.front().cycle];
  }

  void wait_beat(uint64_t cycle) {
    while (history_.empty() || history_.back().cycle < cycle) bench_.step();
  }

  static bool has(const std::vector<uint64_t>& list, uint64_t cycle) {
    return std::find(list.begin(), list.end(), cycle) != list.end();
  }

  static int count(const std::vector<uint64_t>& list, uint64_t first, uint64_t last) {
    return static_cast<int>(std::count_if(list.begin(), list.end(), [&](uint64_t cycle) {
      return cycle >= first && cycle <= last;
    }));
  }

 private:
  void take(const Observed& beat) {
    history_.push_back(beat);
    if (history_.size() > 8192) history_.pop_front();
    if (bit(beat.tuser, reg::kTuserUpdate)) updates.push_back(beat.cycle);
    if (bit(beat.tuser, reg::kTuserCommit)) commits.push_back(beat.cycle);
    if (bit(beat.tuser, reg::kTuserRealign)) realigns.push_back(beat.cycle);
    if (bit(beat.tuser, reg::kTuserWinStart)) {
      if (clean) {
        bench_.check(beat.cycle == predicted,
                     "window started on input cycle " + std::to_string(beat.cycle) +
                         ", the gap LFSR puts it on " + std::to_string(predicted));
        ++predictions_checked;
      }
      starts.push_back(beat.cycle);
      lfsr_ = lfsr_step(lfsr_);
      predicted = beat.cycle + (1ull << window_log2) + 512 + (lfsr_ & 511u);
      clean = true;
    }
  }

  Bench& bench_;
  std::deque<Observed> history_;
  uint16_t lfsr_ = 0xACE1;
};

// An access whose access phase is first seen at the edge of input cycle t
ApbRecord access_at(Bench& bench, uint64_t t, const bdl::ApbAccess& access) {
  bench.apb_wait();
  bench.check(bench.cycle() + 1 <= t, "access wanted on input cycle " + std::to_string(t) +
                                          ", already at " + std::to_string(bench.cycle()));
  while (bench.cycle() + 1 < t) bench.step();
  return bench.apb(access);
}

bdl::ApbAccess read_access(uint16_t addr) {
  bdl::ApbAccess access;
  access.addr = addr;
  access.strb = 0;
  return access;
}

bdl::ApbAccess write_access(uint16_t addr, uint32_t data) {
  bdl::ApbAccess access;
  access.write = true;
  access.addr = addr;
  access.wdata = data;
  return access;
}

// A COMMIT_CTRL write acting on input cycle t. Its setup phase goes out four
// edges ahead because of the three wait states.
ApbRecord commit_write_at(Bench& bench, uint64_t t, uint32_t command) {
  bench.apb_wait();
  bench.check(bench.cycle() + 4 <= t, "COMMIT_CTRL write wanted on input cycle " +
                                          std::to_string(t) + ", already at " +
                                          std::to_string(bench.cycle()));
  while (bench.cycle() + 4 < t) bench.step();
  const ApbRecord record = bench.apb(write_access(reg::kCommitCtrl, command));
  bench.check(record.cycle == t, "COMMIT_CTRL write acted on input cycle " +
                                     std::to_string(record.cycle) + ", planned " +
                                     std::to_string(t));
  return record;
}

// Exactly one window start in [from, to], and it is on `expected`
void expect_restart(Bench& bench, Recorder& recorder, uint64_t from, uint64_t expected,
                    const std::string& what) {
  recorder.wait_beat(expected + 8);
  const int seen = Recorder::count(recorder.starts, from, expected + 8);
  bench.check(seen == 1 && Recorder::has(recorder.starts, expected),
              what + ": " + std::to_string(seen) + " window starts from input cycle " +
                  std::to_string(from) + ", expected one on " + std::to_string(expected));
}

}  // namespace

// CANCELLED COMMITS AND THE SCHEDULE
// A CANCEL and a realignment each cancel a commit that has stopped the
// schedule, and the next window starts 1024 cycles after the cancelling
// cycle. After a realignment to a reload with its low bits set, a commit at
// N mod 16 = 11 lands on the right beats of the realigned counter.
TB_TEST(review_cancel_restart) {
  bench.adc.tones = {{1.1e9, -6.0, 0.2}};
  for (int k = 0; k < kLanes; ++k) {
    bench.adc.lane[k].offset_lsb = bench.random().uniform(-6.0, 6.0);
    bench.adc.lane[k].noise_rms = 0.3;
  }
  uint64_t rise = ~0ull;
  bench.sysref = [&rise](uint64_t cycle) { return cycle >= rise && cycle < rise + 3; };
  Recorder recorder(bench);
  bench.hardware_reset();
  set_l_apply(bench, 20);
  clear_status(bench);

  // CANCEL after the stop point
  const int64_t delta = counter_delta(bench);
  const uint64_t firing = bench.cycle() + 3000;
  const uint64_t landing = firing + 20 + reg::kCommitPrep;
  bench.write(reg::shadow_ofs(4), 0x400);
  const CommitTicket far =
      commit_at(bench, 16 * static_cast<uint64_t>(static_cast<int64_t>(landing) + delta));
  bench.check(far.accepted && far.first_landing == landing, "far commit refused or misplaced");
  while (bench.cycle() < firing - 1024 + 40) bench.step(8);
  const uint32_t waiting = bench.read(reg::kCommitCtrl);
  bench.check((waiting & (reg::kArmed | reg::kStopped)) == (reg::kArmed | reg::kStopped),
              "COMMIT_CTRL " + hex(waiting) + " past the stop point");
  recorder.disturb();
  while (bench.cycle() < firing - 300) bench.step(8);
  const ApbRecord cancel = bench.apb(write_access(reg::kCommitCtrl, reg::kCancel));
  bench.check(!cancel.result.slverr, "CANCEL refused");
  const uint32_t cancelled = bench.read(reg::kCommitCtrl);
  bench.check((cancelled & (reg::kArmed | reg::kFired)) == 0 && (cancelled & reg::kStopped),
              "COMMIT_CTRL " + hex(cancelled) + " after the CANCEL");
  expect_restart(bench, recorder, cancel.cycle, cancel.cycle + 1024, "CANCEL");
  bench.check(recorder.commits.empty(), "a cancelled commit landed");
  bench.check(bench.read(reg::active_ofs(4)) != 0x400, "cancelled offset in effect");
  bench.check(bench.read(reg::kDirtyOfs) == (1u << 4), "cancelled commit took its shadow");

  // A full window after the restart completes
  const uint32_t windows = bench.read(reg::kWindowCount);
  while (bench.cycle() < cancel.cycle + 1024 + 4096 + 200) bench.step(64);
  bench.check(bench.read(reg::kWindowCount) == windows + 1, "no window after the CANCEL restart");

  // Realignment of a commit-now, which stops the schedule on its arming cycle
  const uint64_t reload = 0x00000123456789ABull;
  bench.write64(reg::kReloadLo, reload);
  bench.write(reg::kSysrefCtrl, reg::kSysrefOneShot | reg::kSysrefArm);
  const CommitTicket now = commit_now(bench);
  bench.check(now.accepted, "commit-now refused");
  recorder.disturb();
  rise = now.arm_cycle + 200;
  const ApbRecord counted =
      access_at(bench, rise + 2, read_access(reg::kCounterBase + 4 * reg::kCntRealign));
  bench.check(counted.result.rdata == 1, "REALIGN counter " + std::to_string(counted.result.rdata) +
                                             " two cycles after the realignment");
  recorder.wait_beat(rise + 2);
  bench.check(recorder.realigns == std::vector<uint64_t>{rise}, "realignment not on the SYSREF edge");
  bench.check(read_counter(bench, reg::kCntCommitCancelled) == 2, "cancel counter after the realignment");
  bench.check((bench.read(reg::kCommitCtrl) & (reg::kArmed | reg::kFired)) == 0,
              "commit survived the realignment");
  expect_restart(bench, recorder, rise, rise + 1024, "realignment");
  const ApbRecord low = bench.apb(read_access(reg::kTbCountLo));
  const uint64_t index = (static_cast<uint64_t>(bench.read(reg::kTbCountHi)) << 32) | low.result.rdata;
  const uint64_t expected_index = (reload & ~15ull) + 16 * (low.cycle - 2 - rise);
  bench.check(index == expected_index, "TB_COUNT " + hex(index, 16) + ", expected " +
                                           hex(expected_index, 16));

  // Commit at N mod 16 = 11 on a constant input, so that each lane's output
  // changes only where its new offset lands
  bdl::InBeat constant{};
  for (int k = 0; k < kLanes; ++k) constant.code[k] = static_cast<int16_t>(200 + 7 * k);
  bench.source = [&constant](uint64_t, bdl::InBeat& in) { in = constant; };
  const int split = 11;
  const uint64_t base_cycle = reload >> 4;
  const uint64_t split_landing = bench.cycle() + 2000;
  const uint64_t n = base_cycle + (split_landing - rise);
  const CommitTicket commit = commit_at(bench, 16 * n + split);
  bench.check(commit.accepted && commit.first_landing == split_landing,
              "commit after the realignment refused or misplaced");
  recorder.disturb();
  // Past the stop and the last update it lets land, before the firing cycle
  const uint64_t split_firing = split_landing - 20 - reg::kCommitPrep;
  while (bench.cycle() < split_firing - 900) bench.step(8);
  const ActiveCoefficients held = read_active(bench);
  std::array<int32_t, kLanes> offset{};
  for (int k = 0; k < kLanes; ++k) {
    offset[k] = held.offset[k] > 0 ? held.offset[k] - 40 - k : held.offset[k] + 40 + k;
    bench.write(reg::shadow_ofs(k), static_cast<uint32_t>(offset[k]) & 0xFFFu);
    if (!bench.trim_only()) bench.check(held.digital[k] == 0, "digital skew not zero");
  }
  finish_commit(bench, commit);
  recorder.wait_beat(split_landing + 4);
  bench.check(Recorder::count(recorder.commits, 0, ~0ull) == 2 &&
                  Recorder::has(recorder.commits, split_landing) &&
                  Recorder::has(recorder.commits, split_landing + 1),
              "TUSER commit not on the two landing beats");
  for (int k = 0; k < kLanes; ++k) {
    const uint64_t lands = split_landing + (k < split ? 1 : 0);
    for (uint64_t cycle = split_landing - 3; cycle <= split_landing + 3; ++cycle) {
      const bool after = cycle >= lands;
      const int32_t expected =
          front(constant.code[k], after ? offset[k] : held.offset[k], held.gain[k]);
      const int32_t got = recorder.beat(cycle).sample[k];
      bench.check(got == expected, "lane " + std::to_string(k) + " on input cycle " +
                                       std::to_string(cycle) + ": " + std::to_string(got) +
                                       ", expected " + std::to_string(expected) +
                                       (after ? " with the committed offset" : " with the old offset"));
    }
  }
}

// SHADOW DTC AND SKEW WRITES AROUND THE FIRING CYCLE
// A DTC write acting on F is strobed with the commit, split across the two
// landing cycles. A DTC and SKEW write acting on F + 1 is not strobed, keeps
// its dirty bits and goes out with the next commit.
TB_TEST(review_dtc_after_fire) {
  bench.adc.tones = {{0.9e9, -3.0, 0.0}};
  for (int k = 0; k < kLanes; ++k) bench.adc.lane[k].noise_rms = 0.3;
  bench.hardware_reset();
  commit_config(bench, reg::kCalCtrl, reg::win_log2(12));
  const int l_apply = 9;
  set_l_apply(bench, l_apply);
  const int q_step = 1510;

  auto arm = [&](int split) {
    const int64_t delta = counter_delta(bench);
    const uint64_t landing = bench.cycle() + 1500;
    const CommitTicket ticket =
        commit_at(bench, 16 * static_cast<uint64_t>(static_cast<int64_t>(landing) + delta) + split);
    bench.check(ticket.accepted && ticket.first_landing == landing, "commit refused or misplaced");
    return ticket;
  };
  auto firing_of = [&](const CommitTicket& ticket) {
    return ticket.first_landing - l_apply - reg::kCommitPrep;
  };
  auto trim = [&](int lane) {
    const uint32_t value = bench.read(reg::active_trim(lane));
    return std::make_pair(sign_extend(value & 0xFFFFu, 16), sign_extend(value >> 16, 16));
  };
  auto expect_strobes = [&](std::vector<DtcModel::Strobe> wanted, const std::string& what) {
    bench.check(bench.dtc.log.size() == wanted.size(),
                what + ": " + std::to_string(bench.dtc.log.size()) + " strobes, expected " +
                    std::to_string(wanted.size()));
    for (const auto& want : wanted) {
      bool found = false;
      for (const auto& strobe : bench.dtc.log) {
        found |= strobe.lane == want.lane && strobe.code == want.code && strobe.cycle == want.cycle;
      }
      bench.check(found, what + ": no strobe of lane " + std::to_string(want.lane) + " with code " +
                             std::to_string(want.code) + " on input cycle " +
                             std::to_string(want.cycle));
    }
  };

  // Lane 3 written early, lane 12 on the firing cycle
  bench.write(reg::shadow_dtc(3), 7);
  bench.dtc.log.clear();
  const CommitTicket first = arm(6);
  const ApbRecord on_fire =
      access_at(bench, firing_of(first), write_access(reg::shadow_dtc(12), static_cast<uint32_t>(-9) & 0x7Fu));
  bench.check(on_fire.cycle == firing_of(first), "DTC write missed the firing cycle");
  finish_commit(bench, first);
  expect_strobes({{first.first_landing + 1 - l_apply, 3, 7}, {first.first_landing - l_apply, 12, -9}},
                 "commit with a write on F");
  bench.check(bench.read(reg::kDirtyDtc) == 0, "DIRTY_DTC left after the landing");
  bench.check(trim(3) == std::make_pair(7, -7 * q_step), "lane 3 q and c after the commit");
  bench.check(trim(12) == std::make_pair(-9, 9 * q_step), "lane 12 q and c after the commit");
  bench.check(bench.read(reg::active_skew(12)) == 0, "lane 12 total skew moved");

  // Lane 2 written on F + 1 and after
  bench.dtc.log.clear();
  const CommitTicket second = arm(0);
  const ApbRecord late =
      access_at(bench, firing_of(second) + 1, write_access(reg::shadow_dtc(2), 20));
  bench.check(late.cycle == firing_of(second) + 1, "DTC write missed F + 1");
  bench.write(reg::shadow_skew(2), 5000);
  finish_commit(bench, second);
  expect_strobes({}, "commit with a write on F + 1");
  bench.check(bench.read(reg::kDirtyDtc) == (1u << 2) && bench.read(reg::kDirtySkew) == (1u << 2),
              "dirty bits of lane 2 not kept for the next commit");
  bench.check(trim(2) == std::make_pair(0, 0), "lane 2 landed with the wrong commit");

  // The next commit takes them
  bench.dtc.log.clear();
  const CommitTicket third = commit_now(bench);
  bench.check(third.accepted, "commit-now refused");
  finish_commit(bench, third);
  expect_strobes({{third.first_landing - l_apply, 2, 20}}, "next commit");
  bench.check(trim(2) == std::make_pair(20, 5000 - 20 * q_step), "lane 2 q and c after the next commit");
  bench.check(static_cast<int32_t>(bench.read(reg::active_skew(2))) == 5000, "lane 2 total skew");
}

// A LANE STUCK AT A RAIL
// Lane 7 sits at +2047 with its overrange flag on every sample. Only the
// loops that read lane 7 freeze. Its mean and power are left out of the
// spread rules, so the other lanes calibrate offset and gain to the end.
// Gears of two windows reach the final steps after 16 and 20 windows.
TB_TEST(review_stuck_lane) {
  Random& random = bench.random();
  for (int k = 0; k < kLanes; ++k) {
    bench.adc.lane[k].offset_lsb = random.uniform(-6.0, 6.0);
    bench.adc.lane[k].gain = random.uniform(-0.006, 0.006);
    bench.adc.lane[k].noise_rms = 0.3;
  }
  bench.adc.tones = {{coherent(1.3e9), -3.0, 0.0}};
  const int stuck = 7;
  bench.source = [&bench, stuck](uint64_t cycle, bdl::InBeat& in) {
    bench.adc.sample(cycle, bench.dtc, in);
    in.code[stuck] = 2047;
    in.ovr = static_cast<uint16_t>(in.ovr | (1u << stuck));
  };
  bench.hardware_reset();

  // Statistics-only mode, because in the solver modes an overrange anywhere
  // holds gain and skew on every lane
  bench.write(reg::kCalCtrl, reg::kCalCtrlReset & ~reg::kModeMask);
  bench.write(reg::kOfsStep, (10u << 8) | 18u);
  bench.write(reg::kOfsGear, 2);
  bench.write(reg::kGainStep, (14u << 8) | 24u);
  bench.write(reg::kGainGear, 2);
  const CommitTicket ticket = commit_now(bench);
  bench.check(ticket.accepted, "gear commit refused");
  finish_commit(bench, ticket);
  wait_windows(bench, 24);
  bench.step(1100);

  const uint32_t status = read_status(bench);
  bench.check(bit(status, reg::kStFrzOvr), "FRZ_OVR not set");
  bench.check(!bit(status, reg::kStFrzMeanSpread) && !bit(status, reg::kStFrzPwrSpread),
              "a spread rule froze the loops with lane 7 at the rail, STATUS " + hex(status));
  bench.check(read_counter(bench, reg::kCntFrzMeanSpread) == 0 &&
                  read_counter(bench, reg::kCntFrzPwrSpread) == 0,
              "spread freeze counted");

  // Lane 7 keeps its offset, and its gain moves only with the re-centering
  const ActiveCoefficients active = read_active(bench);
  bench.check(active.offset[stuck] == 0, "lane 7 offset moved");
  bench.check(active.gain[stuck] == active.gain[0], "lane 7 gain moved against lane 0");

  // The other lanes against lane 0, after correction
  double offset_low = 1e9, offset_high = -1e9, gain_low = 1e9, gain_high = -1e9;
  for (int k = 0; k < kLanes; ++k) {
    if (k == stuck) continue;
    const LaneErrors& lane = bench.adc.lane[k];
    const double corrected = 1.0 + active.gain[k] * 0x1.0p-20;
    const double offset = (lane.offset_lsb - active.offset[k] / 16.0) * corrected;
    const double gain = (1.0 + lane.gain) * corrected;
    offset_low = std::min(offset_low, offset);
    offset_high = std::max(offset_high, offset);
    gain_low = std::min(gain_low, gain);
    gain_high = std::max(gain_high, gain);
  }
  bench.figure("offset_spread_lsb", offset_high - offset_low, 3);
  bench.figure("gain_spread_ppm", (gain_high - gain_low) * 1e6, 1);
  bench.check(offset_high - offset_low < 0.25, "offsets of the other lanes did not converge");
  bench.check(gain_high - gain_low < 2e-4, "gains of the other lanes did not converge");

  const uint32_t window = 1u << 12;
  bench.check(bench.read(reg::stat_ovr(stuck)) == window, "STAT_OVR of lane 7 is not the window");
  for (int k = 0; k < kLanes; ++k) {
    if (k != stuck) bench.check(bench.read(reg::stat_ovr(k)) == 0, "overrange on another lane");
  }
}

// THE SKEW LOOP WAITS FOR THE GAIN GEAR
// In statistics-only mode gain steps 2^14 to 2^12 with a gear of two windows
// reach the final gear after four windows. In hybrid mode (+mode=hybrid) every
// pattern falls back on the tone, and the fallback skew waits until the gain
// exponent is within GEAR_SLACK (6) of final, which steps 2^20 to 2^12 reach
// after four windows too. No total skew may move before the fifth window.
TB_TEST(review_skew_waits_gain) {
  Random& random = bench.random();
  for (int k = 0; k < kLanes; ++k) {
    bench.adc.lane[k].offset_lsb = random.uniform(-3.0, 3.0);
    bench.adc.lane[k].gain = random.uniform(-0.005, 0.005);
    bench.adc.lane[k].skew_fs = random.uniform(-1500.0, 1500.0);
    bench.adc.lane[k].noise_rms = 0.3;
  }
  bench.adc.tones = {{1.3e9, -1.0, 0.0}};
  bench.hardware_reset();
  const bool hybrid = bench.options().has("mode") && bench.options().args.at("mode") == "hybrid";
  bench.figure("cal_mode", hybrid ? "hybrid" : "statistics");
  if (!hybrid) bench.write(reg::kCalCtrl, reg::kCalCtrlReset & ~reg::kModeMask);
  bench.write(reg::kGainStep, (12u << 8) | (hybrid ? 20u : 14u));
  bench.write(reg::kGainGear, 2);
  const CommitTicket ticket = commit_now(bench);
  bench.check(ticket.accepted, "gear commit refused");
  finish_commit(bench, ticket);
  const uint32_t base = bench.read(reg::kWindowCount);
  const uint64_t strobes = bench.dtc.strobes();

  int polls = 0;
  for (;;) {
    const uint32_t before = bench.read(reg::kWindowCount);
    std::array<int32_t, kLanes> total{};
    for (int k = 0; k < kLanes; ++k) total[k] = static_cast<int32_t>(bench.read(reg::active_skew(k)));
    const uint32_t after = bench.read(reg::kWindowCount);
    if (after - base > 4) break;
    for (int k = 0; k < kLanes; ++k) {
      bench.check(total[k] == 0, "lane " + std::to_string(k) + " total skew " +
                                     std::to_string(total[k]) + " after " +
                                     std::to_string(before - base) + " windows");
    }
    bench.check(bench.dtc.strobes() == strobes, "DTC strobed before the gain gear was final");
    ++polls;
    bench.step(400);
  }
  while (bench.read(reg::kWindowCount) - base < 6) bench.step(256);
  int moved = 0;
  for (int k = 0; k < kLanes; ++k) moved += bench.read(reg::active_skew(k)) != 0;
  bench.check(moved > 0, "the skew loop did not move once the gain gear was final");
  bench.figure("polls", std::to_string(polls));
  bench.figure("lanes_moved", std::to_string(moved));
}

// A SCHEDULE STOP AROUND THE DECISION CYCLE
// The schedule is stopped on cycle s by commit-now acting on s, by an armed
// commit whose stop point F - 1024 is s, or by CAL_RESTART acting on s. An
// update landing on X still lands when X - s <= L_apply + 3, with its
// strobes L_apply ahead, and is dropped and counted one cycle earlier, with
// no strobe. The skew loop runs from the first window with 2 ps of skew, so
// codes move on most updates.
namespace {

enum class Stop { kNow, kArm, kRestart };

struct StopTrial {
  Stop stop;
  int l_apply;
  int offset;  // stop cycle against the decision cycle X - L_apply - 3
};

void stop_trials(Bench& bench, const std::vector<StopTrial>& trials) {
  Random& random = bench.random();
  for (int k = 0; k < kLanes; ++k) {
    bench.adc.lane[k].skew_fs = random.uniform(-2000.0, 2000.0);
    bench.adc.lane[k].dtc_step_error = random.uniform(-0.03, 0.03);
    bench.adc.lane[k].noise_rms = 0.3;
  }
  bench.adc.tones = {{1.3e9, -1.0, 0.0}};
  Recorder recorder(bench);
  bench.hardware_reset();
  commit_config(bench, reg::kCalCtrl, 0x0C0Du);
  recorder.disturb();

  const char* const names[] = {"commit-now", "armed commit", "CAL_RESTART"};
  int landed_strobes = 0, dropped = 0;
  for (const StopTrial& trial : trials) {
    set_l_apply(bench, trial.l_apply);
    // A window that started with the schedule undisturbed
    const size_t seen = recorder.starts.size();
    while (recorder.starts.size() == seen || !recorder.clean) bench.step(16);
    const uint64_t landing = recorder.predicted;
    const uint64_t decision = landing - trial.l_apply - 3;
    const uint64_t stop = decision + trial.offset;
    const bool lands = landing - stop <= static_cast<uint64_t>(trial.l_apply) + 3;
    const std::string what = std::string(names[static_cast<int>(trial.stop)]) + ", L_apply " +
                             std::to_string(trial.l_apply) + ", stop " +
                             std::to_string(static_cast<int64_t>(landing) - static_cast<int64_t>(stop)) +
                             " cycles before the update";

    clear_status(bench);
    const uint32_t drops = read_counter(bench, reg::kCntUpdateDropped);
    bench.dtc.log.clear();
    uint64_t resume = 0;  // the cycle the schedule restarts on
    if (trial.stop == Stop::kNow) {
      commit_write_at(bench, stop, reg::kNow);
      resume = stop + 1024 + trial.l_apply + reg::kCommitPrep + 1;
    } else if (trial.stop == Stop::kArm) {
      // n - L_apply - 8 - 1024 is the cycle number of s
      const int64_t delta = counter_delta(bench);
      const uint64_t n = static_cast<uint64_t>(static_cast<int64_t>(stop) + delta) + 1024 +
                         trial.l_apply + reg::kCommitPrep;
      const CommitTicket ticket = commit_at(bench, 16 * n);
      bench.check(ticket.accepted && ticket.arm_cycle < stop, what + ": arming refused or late");
      resume = ticket.first_landing + 1;
    } else {
      const ApbRecord restart = access_at(bench, stop, write_access(reg::kCtrl, 1));
      bench.check(restart.cycle == stop && !restart.result.slverr, what + ": CAL_RESTART");
      resume = stop + 1024;
    }
    recorder.disturb();
    recorder.wait_beat(landing + 2);

    bench.check(Recorder::has(recorder.updates, landing) == lands,
                what + ": update " + (lands ? "did not land" : "landed"));
    bench.check(!Recorder::has(recorder.starts, landing), what + ": a window started after the stop");
    const uint32_t status = read_status(bench);
    bench.check(bit(status, reg::kStUpdateDropped) == !lands, what + ": UPDATE_DROPPED " +
                                                                   std::to_string(bit(status, reg::kStUpdateDropped)));
    bench.check(read_counter(bench, reg::kCntUpdateDropped) == drops + (lands ? 0u : 1u),
                what + ": UPDATE_DROPPED counter");
    for (const auto& strobe : bench.dtc.log) {
      if (strobe.cycle > landing) continue;
      bench.check(lands && strobe.cycle == landing - static_cast<uint64_t>(trial.l_apply),
                  what + ": strobe of lane " + std::to_string(strobe.lane) + " on input cycle " +
                      std::to_string(strobe.cycle));
      ++landed_strobes;
    }
    dropped += !lands;

    // The schedule comes back where the stop says
    expect_restart(bench, recorder, landing, resume, what);
    bench.check((bench.read(reg::kCommitCtrl) & (reg::kArmed | reg::kFired)) == 0,
                what + ": commit did not land");
  }
  bench.figure("strobes_with_stop", std::to_string(landed_strobes));
  bench.figure("dropped", std::to_string(dropped));
  bench.figure("window_predictions", std::to_string(recorder.predictions_checked));
}

}  // namespace

TB_TEST(review_stop_at_decision) {
  stop_trials(bench, {{Stop::kNow, 127, 0}, {Stop::kNow, 127, -1}, {Stop::kNow, 127, 129},
                      {Stop::kNow, 0, 0}, {Stop::kNow, 0, -1}, {Stop::kNow, 40, 2},
                      {Stop::kArm, 0, 0}, {Stop::kArm, 0, -1}, {Stop::kArm, 5, 0},
                      {Stop::kArm, 5, -1}, {Stop::kRestart, 0, -1}, {Stop::kRestart, 5, -1}});
}

// CAL_RESTART acting on the decision cycle itself
TB_TEST(review_restart_at_decision) {
  stop_trials(bench, {{Stop::kRestart, 0, 0}, {Stop::kRestart, 5, 0}});
}

}  // namespace tb
