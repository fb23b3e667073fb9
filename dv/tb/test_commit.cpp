#include <algorithm>

#include "ops.h"
#include "tests.h"

namespace tb {

namespace {

int32_t sat16(int64_t value) {
  return static_cast<int32_t>(std::clamp<int64_t>(value, -32768, 32767));
}

// Offset and gain stage, as specified
int32_t front(int code, int32_t offset, int32_t gain) {
  const int64_t s = 16 * static_cast<int64_t>(code) - offset;
  return sat16(s + ((s * gain + (1 << 19)) >> 20));
}

// Independent check of the output against the coefficients each lane should
// hold, with the loops off and zero digital skew
class CoefficientCheck {
 public:
  explicit CoefficientCheck(Bench& bench) : bench_(bench) {
    bench.source = [this](uint64_t cycle, bdl::InBeat& in) {
      for (int k = 0; k < kLanes; ++k) {
        in.code[k] = static_cast<int16_t>(bench_.random().range(-1800, 1800));
      }
      history_[cycle % kDepth] = in;
    };
    bench.observer = [this](const Observed& beat) { check(beat); };
  }

  // From input cycle `cycle` on, lane k uses offset and gain
  void schedule(int k, uint64_t cycle, int32_t offset, int32_t gain) {
    pending_[k].push_back({cycle, offset, gain});
  }

  void set_now(int k, int32_t offset, int32_t gain) {
    offset_[k] = offset;
    gain_[k] = gain;
    pending_[k].clear();
  }

  uint64_t commit_beats() const { return commit_beats_; }
  void expect_commit_beats(std::vector<uint64_t> cycles) { commit_cycles_ = std::move(cycles); }
  bool enabled = false;

 private:
  struct Change {
    uint64_t cycle;
    int32_t offset, gain;
  };

  void check(const Observed& beat) {
    if (!enabled) return;
    const bdl::InBeat& in = history_[beat.cycle % kDepth];
    for (int k = 0; k < kLanes; ++k) {
      while (!pending_[k].empty() && pending_[k].front().cycle <= beat.cycle) {
        offset_[k] = pending_[k].front().offset;
        gain_[k] = pending_[k].front().gain;
        pending_[k].pop_front();
      }
      const int32_t expected = front(in.code[k], offset_[k], gain_[k]);
      if (beat.sample[k] != expected) {
        bench_.fail("lane " + std::to_string(k) + " at input cycle " + std::to_string(beat.cycle) +
                    ": expected " + std::to_string(expected) + " from offset " +
                    std::to_string(offset_[k]) + " and gain " + std::to_string(gain_[k]) +
                    ", got " + std::to_string(beat.sample[k]));
      }
    }
    const bool commit = (beat.tuser >> reg::kTuserCommit) & 1u;
    const bool expected_commit =
        std::find(commit_cycles_.begin(), commit_cycles_.end(), beat.cycle) != commit_cycles_.end();
    if (commit != expected_commit) {
      bench_.fail("TUSER commit " + std::to_string(commit) + " at input cycle " +
                  std::to_string(beat.cycle));
    }
    commit_beats_ += commit;
  }

  static constexpr int kDepth = 64;
  Bench& bench_;
  std::array<bdl::InBeat, kDepth> history_{};
  std::array<int32_t, kLanes> offset_{}, gain_{};
  std::array<std::deque<Change>, kLanes> pending_;
  std::vector<uint64_t> commit_cycles_;
  uint64_t commit_beats_ = 0;
};

void loops_off(Bench& bench) {
  commit_config(bench, reg::kCalCtrl, reg::win_log2(12));
}

}  // namespace

// Commits at every lane split with apply latencies of 0, 1 and 127: each lane
// switches on its own sample, and each DTC strobe leads by L_apply
TB_TEST(commit_lanes) {
  CoefficientCheck check(bench);
  bench.hardware_reset();
  loops_off(bench);
  check.enabled = true;
  Random& random = bench.random();

  int commits = 0;
  for (const int l_apply : {0, 1, 127}) {
    set_l_apply(bench, l_apply);
    for (int f = 0; f < 16; ++f) {
      // Random offsets and gains on every lane, DTC codes on some lanes with
      // T = q Q so that the digital skew stays zero
      std::array<int32_t, kLanes> offset{}, gain{};
      std::array<int, kLanes> code{};
      uint16_t dtc_lanes = static_cast<uint16_t>(random.bits32());
      for (int k = 0; k < kLanes; ++k) {
        offset[k] = static_cast<int32_t>(random.range(-2048, 2047));
        gain[k] = static_cast<int32_t>(random.range(-32768, 32767));
        bench.write(reg::shadow_ofs(k), static_cast<uint32_t>(offset[k]) & 0xFFFu);
        bench.write(reg::shadow_gain(k), static_cast<uint32_t>(gain[k]) & 0xFFFFu);
        if ((dtc_lanes >> k) & 1u) {
          code[k] = static_cast<int>(random.range(-64, 63));
          bench.write(reg::shadow_dtc(k), static_cast<uint32_t>(code[k]) & 0x7Fu);
          bench.write(reg::shadow_skew(k), static_cast<uint32_t>(code[k] * 1510) & 0xFFFFFu);
        }
      }

      const int64_t delta = counter_delta(bench);
      const uint64_t landing = bench.cycle() + 1100 + l_apply + random.range(0, 300);
      const uint64_t index = 16 * static_cast<uint64_t>(static_cast<int64_t>(landing) + delta) + f;
      bench.dtc.log.clear();
      const CommitTicket ticket = commit_at(bench, index);
      bench.check(ticket.accepted, "commit at N mod 16 = " + std::to_string(f) + " refused");
      bench.check(ticket.first_landing == landing, "landing cycle bookkeeping");
      for (int k = 0; k < kLanes; ++k) {
        check.schedule(k, landing + (k < f ? 1 : 0), offset[k], gain[k]);
      }
      check.expect_commit_beats(f ? std::vector<uint64_t>{landing, landing + 1}
                                  : std::vector<uint64_t>{landing});
      finish_commit(bench, ticket);

      for (int k = 0; k < kLanes; ++k) {
        const uint64_t due = landing + (k < f ? 1 : 0) - l_apply;
        int seen = 0;
        for (const auto& strobe : bench.dtc.log) {
          if (strobe.lane != k) continue;
          ++seen;
          bench.check(strobe.cycle == due && strobe.code == code[k],
                      "DTC strobe of lane " + std::to_string(k) + " at input cycle " +
                          std::to_string(strobe.cycle) + " with code " +
                          std::to_string(strobe.code) + ", due at " + std::to_string(due));
        }
        bench.check(seen == static_cast<int>((dtc_lanes >> k) & 1u),
                    "DTC strobe count of lane " + std::to_string(k));
      }
      bench.check((read_status(bench) >> reg::kStCommitLanded) & 1u, "COMMIT_LANDED not set");
      clear_status(bench);
      ++commits;
    }
  }
  bench.figure("commits", std::to_string(commits));
}

// A shadow write acting on the firing cycle joins the commit, one acting on
// the next cycle waits for the next commit with its dirty bit set
TB_TEST(commit_shadow_after_fire) {
  CoefficientCheck check(bench);
  bench.hardware_reset();
  loops_off(bench);
  check.enabled = true;
  set_l_apply(bench, 5);

  // Arms a commit landing about 1500 cycles ahead, and times one shadow write
  // of lane to act on the firing cycle plus shift
  auto commit_with_write = [&](int lane, int32_t value, int shift) {
    const int64_t delta = counter_delta(bench);
    const uint64_t landing = bench.cycle() + 1500;
    const CommitTicket ticket =
        commit_at(bench, 16 * static_cast<uint64_t>(static_cast<int64_t>(landing) + delta));
    bench.check(ticket.accepted, "commit refused");
    const uint64_t firing = landing - 5 - reg::kCommitPrep;
    // Setup phase one edge before the access completes
    while (bench.cycle() < firing + shift - 1) bench.step();
    const ApbRecord record = bench.apb({true, reg::shadow_ofs(lane), static_cast<uint32_t>(value), 0xF});
    bench.check(record.cycle == firing + shift, "write timing");
    return ticket;
  };

  CommitTicket ticket = commit_with_write(5, 160, 0);
  check.schedule(5, ticket.first_landing, 160, 0);
  check.expect_commit_beats({ticket.first_landing});
  finish_commit(bench, ticket);
  bench.check(bench.read(reg::kDirtyOfs) == 0, "lane 5 dirty after its commit landed");
  bench.check(static_cast<int32_t>(bench.read(reg::active_ofs(5))) == 160, "lane 5 offset");

  bench.write(reg::shadow_ofs(7), 64);
  ticket = commit_with_write(6, 320, 1);
  check.schedule(7, ticket.first_landing, 64, 0);
  check.expect_commit_beats({ticket.first_landing});
  finish_commit(bench, ticket);
  const uint32_t dirty = bench.read(reg::kDirtyOfs);
  bench.check(dirty == (1u << 6), "DIRTY_OFS " + hex(dirty) + " after landing, expected lane 6");
  bench.check(bench.read(reg::active_ofs(6)) == 0, "lane 6 offset landed early");

  ticket = commit_now(bench);
  bench.check(ticket.accepted, "third commit refused");
  check.schedule(6, ticket.first_landing, 320, 0);
  check.expect_commit_beats({ticket.first_landing});
  finish_commit(bench, ticket);
  bench.check(static_cast<int32_t>(bench.read(reg::active_ofs(6))) == 320, "lane 6 offset");
  bench.check(bench.read(reg::kDirtyOfs) == 0, "dirty bits left after the third commit");
}

// Refusals, commit-now, cancel and the minimum lead boundary
TB_TEST(commit_refused) {
  bench.hardware_reset();
  clear_status(bench);

  auto refused = [&](uint32_t command, const std::string& what) {
    bdl::ApbAccess access;
    access.write = true;
    access.addr = reg::kCommitCtrl;
    access.wdata = command;
    const ApbRecord record = bench.apb(access);
    bench.check(record.result.slverr, what + " was not refused");
    bench.check((read_status(bench) >> reg::kStCommitRefused) & 1u, what + ": no COMMIT_REFUSED");
    clear_status(bench);
  };

  // Lead of exactly the minimum is taken, one less is refused. The write of
  // COMMIT_CTRL acts three wait states after its setup phase.
  for (const int slack : {-1, 0}) {
    const int64_t delta = counter_delta(bench);
    // Two writes of N, then the arming write with its three wait states
    const uint64_t acts = bench.cycle() + 4 + 4;
    const uint64_t index =
        16 * static_cast<uint64_t>(static_cast<int64_t>(acts) + delta + 1024 + 8 + slack);
    bench.write64(reg::kCommitNLo, index);
    const ApbRecord record = bench.apb({true, reg::kCommitCtrl, reg::kArm, 0xF});
    bench.check(record.cycle == acts, "arming write acted on input cycle " +
                                          std::to_string(record.cycle) + ", planned " +
                                          std::to_string(acts));
    bench.check(record.result.slverr == (slack < 0),
                "arming with lead " + std::to_string(1024 + slack) + " cycles: PSLVERR " +
                    std::to_string(record.result.slverr));
    if (slack < 0) clear_status(bench);
  }
  bench.check(bench.read(reg::kCommitCtrl) & reg::kArmed, "commit not armed");

  refused(reg::kArm, "a second arming");
  refused(reg::kNow, "commit-now while armed");
  bench.check(!bench.write_ok(reg::kLApply, 3), "L_APPLY write while armed was taken");
  {
    bdl::ApbAccess access;
    access.write = true;
    access.addr = reg::kCtrl;
    access.wdata = 1;
    bench.check(bench.apb(access).result.slverr, "CAL_RESTART while armed was taken");
    bench.check((read_status(bench) >> reg::kStRestartRefused) & 1u, "no RESTART_REFUSED");
  }

  // Cancel, then cancel again with nothing armed
  clear_status(bench);
  bench.write(reg::kCommitCtrl, reg::kCancel);
  bench.check((read_status(bench) >> reg::kStCommitCancelled) & 1u, "no COMMIT_CANCELLED");
  bench.check(read_counter(bench, reg::kCntCommitCancelled) == 1, "cancel counter");
  bench.write(reg::kCommitCtrl, reg::kCancel);
  bench.check(read_counter(bench, reg::kCntCommitCancelled) == 1, "idle cancel counted");
  bench.check((bench.read(reg::kCommitCtrl) & (reg::kArmed | reg::kFired)) == 0, "still armed");

  refused(reg::kArm | reg::kNow, "ARM with NOW");
  refused(reg::kArm | reg::kCancel, "ARM with CANCEL");

  // A command with no bits does nothing
  clear_status(bench);
  bench.write(reg::kCommitCtrl, 0);
  bench.check(!((read_status(bench) >> reg::kStCommitRefused) & 1u), "an empty command was refused");
  bench.check((bench.read(reg::kCommitCtrl) & reg::kArmed) == 0, "an empty command armed");

  // Commit-now lands
  bench.write(reg::shadow_ofs(2), 48);
  const CommitTicket ticket = commit_now(bench);
  bench.check(ticket.accepted, "commit-now refused");
  finish_commit(bench, ticket);
  bench.check(static_cast<int32_t>(bench.read(reg::active_ofs(2))) == 48, "commit-now did not land");

  // Arming in the past is refused
  const uint64_t now_index = bench.read64(reg::kTbCountLo);
  bench.write64(reg::kCommitNLo, now_index - 16 * 100);
  refused(reg::kArm, "a commit in the past");
}

// An armed commit far ahead lets calibration run until 1024 cycles before it
// fires, then the schedule stops until it lands
TB_TEST(commit_far_future) {
  bench.adc.tones = {{1.21e9, -3.0, 0.0}};
  for (int k = 0; k < kLanes; ++k) bench.adc.lane[k].offset_lsb = k - 8.0;
  bench.hardware_reset();

  const int64_t delta = counter_delta(bench);
  const uint64_t landing = bench.cycle() + 60000;
  bench.write(reg::kOfsDelta, 7);
  const CommitTicket ticket =
      commit_at(bench, 16 * static_cast<uint64_t>(static_cast<int64_t>(landing) + delta) + 9);
  bench.check(ticket.accepted, "commit refused");
  const uint64_t firing = landing - reg::kCommitPrep;
  const uint64_t stop = firing - 1024;

  const uint32_t windows_before = bench.read(reg::kWindowCount);
  while (bench.cycle() < stop - 6000) bench.step(256);
  const uint32_t windows_running = bench.read(reg::kWindowCount);
  bench.check(windows_running - windows_before >= 8,
              "calibration stalled while the commit waited: " +
                  std::to_string(windows_running - windows_before) + " windows");
  bench.check(!(bench.read(reg::kCommitCtrl) & reg::kStopped), "schedule stopped early");

  while (bench.cycle() < stop + 200) bench.step(16);
  const uint32_t windows_stopped = bench.read(reg::kWindowCount);
  bench.check(bench.read(reg::kCommitCtrl) & reg::kStopped, "schedule not stopped");
  while (bench.cycle() < landing) bench.step(16);
  bench.check(bench.read(reg::kWindowCount) == windows_stopped, "a window completed while stopped");
  finish_commit(bench, ticket);
  wait_windows(bench, 2);
  bench.figure("windows_before_stop", std::to_string(windows_stopped - windows_before));
}

}  // namespace tb
