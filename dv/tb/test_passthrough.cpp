#include <set>

#include "ops.h"
#include "tests.h"

namespace tb {

namespace {

// Independent check of out = 16 x code, flags and schedule sideband
class Passthrough {
 public:
  explicit Passthrough(Bench& bench) : bench_(bench) {
    bench.source = [this](uint64_t cycle, bdl::InBeat& in) { generate(cycle, in); };
    bench.observer = [this](const Observed& beat) { check(beat); };
    bench.sysref = [this](uint64_t cycle) { return sysref_high_.count(cycle) != 0; };
  }

  void after_reset() {
    first_beat_ = true;
    schedule_ = true;
    index_ = 0;
    realign_at_ = ~0ull;
    window_start_.clear();
    uint16_t lfsr = 0xACE1;
    uint64_t start = reg::kFirstWindow;
    for (int j = 0; j < 4; ++j) {
      lfsr = lfsr_step(lfsr);
      window_start_.insert(start);
      start += 4096 + 512 + (lfsr & 511u);
    }
    schedule_end_ = *window_start_.rbegin();
    first_update_ = *std::next(window_start_.begin());
  }

  uint64_t first_update() const { return first_update_; }
  void stop_schedule_check() { schedule_ = false; }
  void sysref_pulse(uint64_t cycle, int width) {
    for (int i = 0; i < width; ++i) sysref_high_.insert(cycle + i);
  }
  void expect_realign(uint64_t cycle, uint64_t reload) {
    realign_at_ = cycle;
    realign_index_ = reload & ~15ull;
  }
  int measured_latency() const { return latency_; }
  uint64_t checked() const { return checked_; }
  uint64_t realigns_seen() const { return realigns_seen_; }

 private:
  void generate(uint64_t cycle, bdl::InBeat& in) {
    Random& random = bench_.random();
    for (int k = 0; k < kLanes; ++k) {
      const uint64_t pick = random.below(16);
      int code = static_cast<int>(random.range(kCodeMin, kCodeMax));
      if (pick == 0) code = kCodeMax;
      if (pick == 1) code = kCodeMin;
      in.code[k] = static_cast<int16_t>(code);
      if (random.chance(0.03)) in.ovr |= static_cast<uint16_t>(1u << k);
    }
    history_[cycle % kDepth] = in;
    history_cycle_[cycle % kDepth] = cycle;
  }

  const bdl::InBeat& input(uint64_t cycle) {
    if (history_cycle_[cycle % kDepth] != cycle) bench_.fail("input history lost");
    return history_[cycle % kDepth];
  }

  bool own_flag(int64_t sample) {
    if (sample < 0) return false;
    const uint64_t cycle = static_cast<uint64_t>(sample) / kLanes;
    return (input(cycle).ovr >> (sample % kLanes)) & 1u;
  }

  void check(const Observed& beat) {
    const uint64_t now = bench_.cycle();
    if (first_beat_) {
      // Find the input cycle this beat carries, from the data alone
      latency_ = -1;
      for (uint64_t back = 0; back < 40 && back <= now; ++back) {
        const uint64_t cycle = now - back;
        if (history_cycle_[cycle % kDepth] != cycle) continue;
        bool same = true;
        for (int k = 0; k < kLanes; ++k) same &= beat.sample[k] == 16 * input(cycle).code[k];
        if (same) {
          latency_ = static_cast<int>(back);
          break;
        }
      }
      bench_.check(latency_ == bench_.latency(),
                   "first output beat carries the input of " + std::to_string(latency_) +
                       " cycles earlier, specified " + std::to_string(bench_.latency()));
      first_beat_ = false;
    }

    const bdl::InBeat& in = input(beat.cycle);
    for (int k = 0; k < kLanes; ++k) {
      if (beat.sample[k] != 16 * in.code[k]) {
        bench_.fail("passthrough broken at input cycle " + std::to_string(beat.cycle) + ", lane " +
                    std::to_string(k) + ": code " + std::to_string(in.code[k]) + ", output " +
                    std::to_string(beat.sample[k]));
      }
      bool flag = (in.ovr >> k) & 1u;
      if (!bench_.trim_only()) {
        const int64_t n = static_cast<int64_t>(beat.cycle * kLanes + k);
        if (n < 7) continue;  // neighbours before input cycle 0 are not specified
        for (int i = -7; i <= 7; ++i) flag |= own_flag(n + i);
      }
      if (((beat.tuser >> k) & 1u) != flag) {
        bench_.fail("TUSER overrange of lane " + std::to_string(k) + " at input cycle " +
                    std::to_string(beat.cycle) + ": expected " + std::to_string(flag));
      }
    }

    // Sample index and marker, 2^16 after reset
    if (beat.cycle == realign_at_) {
      index_ = realign_index_;
    } else if (beat.cycle != 0) {
      index_ += 16;
    }
    const bool realign = (beat.tuser >> reg::kTuserRealign) & 1u;
    if (realign != (beat.cycle == realign_at_)) {
      bench_.fail("TUSER realign " + std::to_string(realign) + " at input cycle " +
                  std::to_string(beat.cycle));
    }
    realigns_seen_ += realign;
    const bool marker = (beat.tuser >> reg::kTuserMarker) & 1u;
    if (marker != ((index_ & 0xFFFFu) == 0)) {
      bench_.fail("TUSER marker " + std::to_string(marker) + " at input cycle " +
                  std::to_string(beat.cycle) + ", sample index " + hex(index_, 16));
    }

    if (schedule_ && beat.cycle < schedule_end_) {
      const bool start = (beat.tuser >> reg::kTuserWinStart) & 1u;
      const bool update = (beat.tuser >> reg::kTuserUpdate) & 1u;
      const bool expected_start = window_start_.count(beat.cycle) != 0;
      const bool expected_update = expected_start && beat.cycle != reg::kFirstWindow;
      if (start != expected_start || update != expected_update) {
        bench_.fail("window schedule at input cycle " + std::to_string(beat.cycle) +
                    ": win_start " + std::to_string(start) + ", update " + std::to_string(update));
      }
      bench_.check(!((beat.tuser >> reg::kTuserCommit) & 1u), "unexpected TUSER commit");
    }
    ++checked_;
  }

  static constexpr int kDepth = 256;
  Bench& bench_;
  std::array<bdl::InBeat, kDepth> history_{};
  std::array<uint64_t, kDepth> history_cycle_{};
  std::set<uint64_t> window_start_;
  std::set<uint64_t> sysref_high_;
  uint64_t schedule_end_ = 0;
  uint64_t first_update_ = 0;
  bool schedule_ = true;
  bool first_beat_ = true;
  int latency_ = -1;
  uint64_t index_ = 0;
  uint64_t realign_at_ = ~0ull;
  uint64_t realign_index_ = 0;
  uint64_t checked_ = 0;
  uint64_t realigns_seen_ = 0;
};

}  // namespace

// Zero coefficients give out = 16 x code at exactly the specified latency,
// after every reset and every realignment.
TB_TEST(passthrough) {
  Passthrough check(bench);
  Random& random = bench.random();

  // Reset from random state, then resets in mid-traffic. The first update
  // event is the first chance for a coefficient to move.
  for (int round = 0; round < 3; ++round) {
    if (round == 0) {
      bench.hardware_reset(static_cast<int>(random.range(2, 20)));
    } else {
      bench.step(random.range(0, 3));
      bench.assert_reset();
      bench.step(random.range(1, 12));
      bench.release_reset();
      while (!bench.active()) bench.step();
    }
    check.after_reset();
    const uint64_t stop = check.first_update() + bench.latency();
    while (bench.cycle() < stop) bench.step();
    bench.check(check.measured_latency() == bench.latency(), "latency");
  }
  bench.figure("latency", std::to_string(check.measured_latency()));

  // Loops off, then long passthrough across update events
  bench.hardware_reset(3);
  check.after_reset();
  check.stop_schedule_check();
  commit_config(bench, reg::kCalCtrl, reg::win_log2(12));
  bench.step(30000);

  // One-shot realignment with low reload bits set
  const uint64_t reload = (random.next() & ~0xFFFFull) | 0xFFF7ull;
  bench.write64(reg::kReloadLo, reload);
  bench.write(reg::kSysrefCtrl, reg::kSysrefOneShot | reg::kSysrefArm);
  uint64_t edge = bench.cycle() + 40;
  check.sysref_pulse(edge, 5);
  check.expect_realign(edge, reload);
  bench.step(200);
  bench.check(check.realigns_seen() == 1, "one-shot SYSREF did not realign once");
  const uint64_t captured = bench.read64(reg::kSysrefCaptLo);
  bench.check(captured == 16 * edge, "SYSREF_CAPT " + hex(captured, 16) + ", expected " +
                                         hex(16 * edge, 16));
  bench.step(5000);

  // Continuous mode: on-phase edges keep the count, an off-phase edge realigns
  bench.write(reg::kSysrefCtrl, reg::kSysrefContinuous);
  const uint64_t base = edge + 64 * ((bench.cycle() - edge) / 64 + 2);
  for (int i = 0; i < 4; ++i) check.sysref_pulse(base + 64 * i, 3);
  const uint64_t off_phase = base + 64 * 4 + 13;
  check.sysref_pulse(off_phase, 3);
  for (int i = 1; i < 4; ++i) check.sysref_pulse(off_phase + 64 * i, 3);
  bench.write64(reg::kReloadLo, 0x100000ull);
  check.expect_realign(off_phase, 0x100000ull);
  while (bench.cycle() < off_phase + 64 * 5) bench.step();
  bench.check(check.realigns_seen() == 2, "continuous SYSREF realigned " +
                                              std::to_string(check.realigns_seen() - 1) +
                                              " times, expected once");

  // Off: an edge only captures
  bench.write(reg::kSysrefCtrl, reg::kSysrefOff);
  check.sysref_pulse(bench.cycle() + 50, 2);
  bench.step(3000);
  bench.check(check.realigns_seen() == 2, "SYSREF realigned in mode off");
  bench.figure("checked_beats", std::to_string(check.checked()));
}

}  // namespace tb
