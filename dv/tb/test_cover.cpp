#include <algorithm>
#include <cmath>
#include <string>
#include <vector>

#include "ops.h"
#include "spectrum.h"
#include "test_skew.h"
#include "tests.h"

namespace tb {

namespace {

bool bit(uint32_t value, int index) { return ((value >> index) & 1u) != 0; }

bool contains(const std::vector<uint64_t>& list, uint64_t cycle) {
  return std::find(list.begin(), list.end(), cycle) != list.end();
}

// Cycles of the update and window-start beats
struct Marks {
  explicit Marks(Bench& bench) : bench_(bench) {
    bench.observer = [this](const Observed& beat) {
      last = beat.cycle;
      if (bit(beat.tuser, reg::kTuserUpdate)) updates.push_back(beat.cycle);
      if (bit(beat.tuser, reg::kTuserWinStart)) starts.push_back(beat.cycle);
    };
  }
  void wait_beat(uint64_t cycle) {
    while (last < cycle) bench_.step();
  }
  void clear() {
    updates.clear();
    starts.clear();
    last = 0;
  }
  std::vector<uint64_t> updates, starts;
  uint64_t last = 0;

 private:
  Bench& bench_;
};

// A write whose access phase is first seen at the edge of input cycle t
ApbRecord write_at(Bench& bench, uint64_t t, uint16_t addr, uint32_t data) {
  bench.apb_wait();
  bench.check(bench.cycle() + 1 <= t, "write wanted on input cycle " + std::to_string(t) +
                                          ", already at " + std::to_string(bench.cycle()));
  while (bench.cycle() + 1 < t) bench.step();
  bdl::ApbAccess access;
  access.write = true;
  access.addr = addr;
  access.wdata = data;
  return bench.apb(access);
}

void busy_lanes(Bench& bench, double offset, double gain) {
  Random& random = bench.random();
  for (int k = 0; k < kLanes; ++k) {
    bench.adc.lane[k].offset_lsb = random.uniform(-offset, offset);
    bench.adc.lane[k].gain = random.uniform(-gain, gain);
    bench.adc.lane[k].noise_rms = 0.3;
  }
  bench.adc.tones = {{coherent(1.3e9), -2.0, 0.0}};
}

// MODE 0 with the gain and skew gears of release 1.0. The lane-wise gain
// loop runs only in this mode. The writes go out with the test's own first
// commit, which must follow.
void statistics_only(Bench& bench) {
  bench.write(reg::kCalCtrl, (reg::kCalCtrlReset & ~reg::kModeMask) | reg::kModeStatistics);
  bench.write(reg::kGainStep, 0x0C18);
  bench.write(reg::kGainGear, 8);
  bench.write(reg::kSkewStep, 0x0C18);
  bench.write(reg::kSkewGear, 16);
}

// Statistics-only unless +mode=hybrid
void choose_mode(Bench& bench) {
  const Options& options = bench.options();
  const bool hybrid = options.has("mode") && options.args.at("mode") == "hybrid";
  if (!hybrid) statistics_only(bench);
  bench.figure("cal_mode", hybrid ? "hybrid" : "statistics");
}

}  // namespace

// CALIBRATION RESTART WHILE A RESTART IS PENDING
// A second CAL_RESTART acting on the decision cycle of the first restart's
// reload, (t + 1024) - L_apply - 3, lets that reload land on t + 1024. One
// acting a cycle earlier drops it and counts the drop. Either way the
// schedule starts again 1024 cycles after the second restart.
namespace {

struct RestartTrial {
  int l_apply;
  int offset;  // second restart against the reload's decision cycle
};

void restart_pending(Bench& bench, const std::vector<RestartTrial>& trials) {
  busy_lanes(bench, 8.0, 0.01);
  Marks marks(bench);
  bench.hardware_reset();
  wait_windows(bench, 3);

  for (const RestartTrial& trial : trials) {
    set_l_apply(bench, trial.l_apply);
    const ApbRecord first = bench.apb({true, reg::kCtrl, 1u, 0xF});
    bench.check(!first.result.slverr, "first CAL_RESTART refused");
    // The first restart may drop the update of the window that just ended
    clear_status(bench);
    const uint32_t drops = read_counter(bench, reg::kCntUpdateDropped);
    const uint64_t reload = first.cycle + 1024;
    const uint64_t second_cycle = reload - trial.l_apply - 3 + trial.offset;
    const ApbRecord second = write_at(bench, second_cycle, reg::kCtrl, 1u);
    bench.check(second.cycle == second_cycle && !second.result.slverr, "second CAL_RESTART");
    const uint64_t resume = second.cycle + 1024;
    const bool lands = trial.offset >= 0;
    const std::string what = "L_apply " + std::to_string(trial.l_apply) + ", second restart " +
                             std::to_string(reload - second.cycle) + " cycles before the reload";

    marks.wait_beat(resume + 4);
    bench.check(contains(marks.updates, reload) == lands,
                what + ": first reload " + (lands ? "did not land" : "landed"));
    bench.check(contains(marks.updates, resume), what + ": no reload on the second restart");
    bench.check(contains(marks.starts, resume), what + ": no window on the second restart");
    const auto windows = std::count_if(marks.starts.begin(), marks.starts.end(), [&](uint64_t cycle) {
      return cycle >= first.cycle && cycle < resume;
    });
    bench.check(windows == 0, what + ": a window started between the restarts");
    bench.check(bit(read_status(bench), reg::kStUpdateDropped) == !lands, what + ": UPDATE_DROPPED");
    bench.check(read_counter(bench, reg::kCntUpdateDropped) == drops + (lands ? 0u : 1u),
                what + ": UPDATE_DROPPED counter");
    wait_windows(bench, 1);
  }
}

}  // namespace

TB_TEST(cover_restart_pending) { restart_pending(bench, {{5, -1}, {0, -1}}); }

TB_TEST(cover_restart_on_decision) { restart_pending(bench, {{5, 0}, {0, 0}}); }

// COMMIT_CTRL AS THE FIRST ACCESS AFTER A RESET
// The access is in its setup phase on the last synchronizer edge, so the
// block sees it start on E_0 and it acts on cycle 4 after four wait states.
// COMMIT_N is
// zero after reset, so ARM is refused for its lead, and NOW arms a commit
// at 16 (now + 1024 + 8) that lands on its beat.
TB_TEST(cover_first_access_commit) {
  busy_lanes(bench, 10.0, 0.01);
  Marks marks(bench);
  bench.hardware_reset();
  Random& random = bench.random();

  for (const uint32_t command : {reg::kArm, reg::kNow, reg::kNow}) {
    bench.step(random.range(3000, 9000));
    bench.assert_reset();
    bench.step(random.range(1, 6));
    bdl::ApbAccess access;
    access.write = true;
    access.addr = reg::kCommitCtrl;
    access.wdata = command;
    ApbRecord* record = bench.apb_queue(access);
    marks.clear();
    bench.release_reset();
    while (!record->done) bench.step();
    bench.check(record->cycle == 4 && record->result.wait_states == 4,
                "first COMMIT_CTRL write acted on input cycle " + std::to_string(record->cycle));
    const std::string what = command == reg::kArm ? "ARM" : "NOW";
    if (command == reg::kArm) {
      bench.check(record->result.slverr, "ARM with N = 0 taken");
      bench.check(bit(read_status(bench), reg::kStCommitRefused), "no COMMIT_REFUSED");
      continue;
    }
    bench.check(!record->result.slverr, "NOW as the first access refused");
    const uint64_t n = record->cycle + 1024 + reg::kCommitPrep;
    const uint64_t index = bench.read64(reg::kCommitNLo);
    bench.check(index == 16 * n, "COMMIT_N " + hex(index, 16) + ", expected " + hex(16 * n, 16));
    marks.wait_beat(n + 4);
    bench.check(bit(read_status(bench), reg::kStCommitLanded), "no COMMIT_LANDED");
    bench.check((bench.read(reg::kCommitCtrl) & (reg::kArmed | reg::kFired)) == 0, "commit pending");
    marks.wait_beat(n + 1 + 8);
    bench.check(contains(marks.starts, n + 1), "schedule did not restart after the landing");
  }
  wait_windows(bench, 1);
}

// OFFSET AND GAIN LEAK
// Every lane gets the same committed offset and gain and the same codes, so
// on the first window the lane errors are zero and lanes 1 to 15 only leak.
// The result is computed here from the leak, the gain midrange and the
// integrator fraction. An acquisition with the same leaks then runs for
// twenty windows against the model. The test runs in statistics-only mode,
// and with +mode=hybrid in hybrid mode, where the solver leaks its wanted
// gains by the same rule and falls back with zero signs on the first window.
TB_TEST(cover_leak) {
  const int offset_leak = 6, gain_leak = 10;
  const int32_t offset = 1000, gain = 20000;
  Marks marks(bench);
  bench.source = [](uint64_t cycle, bdl::InBeat& in) {
    const double phase = 2 * 3.14159265358979323846 * static_cast<double>(cycle % 37) / 37.0;
    const int16_t code = static_cast<int16_t>(std::lround(1500.0 * std::sin(phase)));
    in.code.fill(code);
  };
  bench.hardware_reset();
  choose_mode(bench);
  for (int k = 0; k < kLanes; ++k) {
    bench.write(reg::shadow_ofs(k), static_cast<uint32_t>(offset));
    bench.write(reg::shadow_gain(k), static_cast<uint32_t>(gain));
  }
  bench.write(reg::kOfsStep, (static_cast<uint32_t>(offset_leak) << 16) | 0x0812u);
  bench.write(reg::kGainStep, (static_cast<uint32_t>(gain_leak) << 16) | 0x0C18u);
  const CommitTicket ticket = commit_now(bench);
  bench.check(ticket.accepted, "commit refused");
  finish_commit(bench, ticket);

  // First update after the landing
  marks.updates.clear();
  while (marks.updates.empty()) bench.step(64);
  marks.wait_beat(marks.updates.front() + 8);
  const ActiveCoefficients active = read_active(bench);

  const int64_t offset_start = int64_t{offset} << 12;
  const int64_t offset_leaked = offset_start - (offset_start >> offset_leak);
  const int64_t gain_start = int64_t{gain} << 12;
  const int64_t gain_leaked = gain_start - (gain_start >> gain_leak);
  const int64_t middle = (std::max(gain_start, gain_leaked) + std::min(gain_start, gain_leaked)) >> 1;
  for (int k = 0; k < kLanes; ++k) {
    const int64_t want_offset = (k == 0 ? offset_start : offset_leaked) >> 12;
    const int64_t want_gain = ((k == 0 ? gain_start : gain_leaked) - middle) >> 12;
    bench.check(active.offset[k] == want_offset && active.gain[k] == want_gain,
                "lane " + std::to_string(k) + " offset " + std::to_string(active.offset[k]) +
                    " and gain " + std::to_string(active.gain[k]) + ", expected " +
                    std::to_string(want_offset) + " and " + std::to_string(want_gain));
  }

  // Acquisition with the leaks
  busy_lanes(bench, 10.0, 0.01);
  bench.source = nullptr;
  bench.adc.prepare();
  wait_windows(bench, 20);
  const ActiveCoefficients after = read_active(bench);
  int moved = 0;
  for (int k = 1; k < kLanes; ++k) moved += after.offset[k] != active.offset[k];
  bench.check(moved >= 12, "only " + std::to_string(moved) + " offsets moved with the leak");
  bench.figure("offset_1", std::to_string(after.offset[1]));
  bench.figure("gain_1", std::to_string(after.gain[1]));
}

namespace {

// As the trim-only settle test: every lane 0.3 to 0.4 of a step from its
// nearer code, on alternate sides, with the gain loop off
void between_codes(Bench& bench) {
  bench.check(bench.trim_only(), bench.options().test + " runs on trim-only");
  for (int k = 0; k < kLanes; ++k) {
    LaneErrors& lane = bench.adc.lane[k];
    const double side = (k % 2 != 0) ? 1.0 : -1.0;
    const double steps = k == 0 ? 0.0 : side * (k / 2 + 0.3 + 0.05 * (k % 3));
    lane.skew_fs = steps * kDtcStep * 1e15;
    lane.noise_rms = 0.3;
  }
  bench.adc.tones = {{coherent(1.3e9), -1.0, 0.0}};
}

}  // namespace

// TRIM_HOLD = 0
// With TRIM_HOLD = 0, which acts as 1, a held lane whose skew moves by one
// and a half steps leaves hold on its first counting window. With the reset
// value of 4 it would wait for four.
TB_TEST(cover_trim_hold_zero) {
  between_codes(bench);
  UpdateWatch watch(bench);
  bench.hardware_reset();
  bench.write(reg::kCalCtrl, 0x0C0Du);
  bench.write(reg::kTrimHold, 0);
  const CommitTicket ticket = commit_now(bench);
  bench.check(ticket.accepted, "commit refused");
  finish_commit(bench, ticket);
  for (int w = 0; w < 24; ++w) watch.next_update();
  const ActiveCoefficients settled = read_trim(bench, kResetQ);

  const int lane = 5;
  bench.adc.lane[lane].skew_fs += 1.5 * kDtcStep * 1e15;
  bench.adc.prepare();
  std::string path;
  int moved_at = -1;
  for (int w = 1; w <= 10; ++w) {
    watch.next_update();
    const ActiveCoefficients active = read_trim(bench, kResetQ);
    const int code = active.code[lane] - active.code[0];
    path += " " + std::to_string(code);
    if (moved_at < 0 && code > settled.code[lane] - settled.code[0]) moved_at = w;
  }
  bench.figure("moved_at_update", std::to_string(moved_at));
  bench.check(moved_at > 0 && moved_at <= 2,
              "lane 5 left hold on update " + std::to_string(moved_at) + ", codes" + path);
  const ActiveCoefficients final_state = read_trim(bench, kResetQ);
  const auto residual = skew_residual(bench, final_state);
  const double against = std::fabs(residual[lane] - residual[0]);
  bench.figure("lane5_against_lane0_fs", against, 2);
  bench.check(against < 0.5 * kDtcStep * 1e15, "lane 5 did not settle on its new code, codes" + path);
}

// RUN COUNT AT ITS LIMIT
// Lane 4 holds at code +63 with lane 12 near -63, so the codes are not
// re-centred. Its skew then moves far past the top of the range, so every
// window counts and every step from the fourth on is refused at the limit.
// The run count saturates at 255 instead of wrapping, so TRIM_LIMIT must be
// set on every window from the fourth to well past the 256th.
TB_TEST(cover_run_saturation) {
  bench.check(bench.trim_only(), "cover_run_saturation runs on trim-only");
  for (int k = 0; k < kLanes; ++k) {
    bench.adc.lane[k].skew_fs = bench.random().uniform(-10.0, 10.0);
    bench.adc.lane[k].noise_rms = 0.3;
  }
  const double step_fs = kDtcStep * 1e15;
  bench.adc.lane[4].skew_fs = 62.6 * step_fs;
  bench.adc.lane[12].skew_fs = -62.4 * step_fs;
  bench.adc.tones = {{coherent(1.3e9), -1.0, 0.0}};
  UpdateWatch watch(bench);
  bench.hardware_reset();
  bench.write(reg::kCalCtrl, 0x0C0Du);
  bench.write(reg::shadow_dtc(4), 62);
  bench.write(reg::shadow_dtc(12), static_cast<uint32_t>(-62) & 0x7Fu);
  const CommitTicket ticket = commit_now(bench);
  bench.check(ticket.accepted, "commit refused");
  finish_commit(bench, ticket);
  for (int w = 0; w < 8; ++w) watch.next_update();
  const ActiveCoefficients held = read_trim(bench, kResetQ);
  bench.check(held.code[4] == 63, "lane 4 at code " + std::to_string(held.code[4]) + ", not 63");

  bench.adc.lane[4].skew_fs = 70.0 * step_fs;
  bench.adc.prepare();
  watch.next_update();  // the window that saw both skews
  const int windows = static_cast<int>(bench.options().integer("windows", 275));
  int first_limit = -1, misses = 0;
  clear_status(bench);
  for (int w = 1; w <= windows; ++w) {
    watch.next_update();
    const bool limit = bit(read_status(bench), reg::kStTrimLimit);
    clear_status(bench);
    if (limit && first_limit < 0) first_limit = w;
    if (first_limit > 0 && !limit) ++misses;
  }
  const ActiveCoefficients end = read_trim(bench, kResetQ);
  bench.figure("first_limit_window", std::to_string(first_limit));
  bench.figure("windows", std::to_string(windows));
  bench.check(first_limit > 0 && first_limit <= 5, "TRIM_LIMIT first on window " +
                                                       std::to_string(first_limit));
  bench.check(misses == 0, "TRIM_LIMIT missing on " + std::to_string(misses) + " windows");
  bench.check(end.code[4] == 63, "lane 4 left code 63");
}

}  // namespace tb

namespace tb {

namespace {

// A COMMIT_CTRL write acting on input cycle t, three wait states after its
// setup phase
ApbRecord commit_write_at(Bench& bench, uint64_t t, uint32_t command) {
  bench.apb_wait();
  bench.check(bench.cycle() + 4 <= t, "COMMIT_CTRL write wanted on input cycle " +
                                          std::to_string(t) + ", already at " +
                                          std::to_string(bench.cycle()));
  while (bench.cycle() + 4 < t) bench.step();
  const ApbRecord record = bench.apb({true, reg::kCommitCtrl, command, 0xF});
  bench.check(record.cycle == t, "COMMIT_CTRL write acted on input cycle " +
                                     std::to_string(record.cycle) + ", planned " +
                                     std::to_string(t));
  return record;
}

struct Realigns {
  explicit Realigns(Bench& bench) {
    bench.sysref = [this](uint64_t cycle) { return cycle >= rise && cycle < rise + 3; };
    bench.observer = [this](const Observed& beat) {
      if (bit(beat.tuser, reg::kTuserRealign)) cycles.push_back(beat.cycle);
    };
  }
  uint64_t rise = ~0ull;
  std::vector<uint64_t> cycles;
};

}  // namespace

// COMMIT_CTRL AROUND FIRING AND REALIGNMENT
// Between firing and landing, with L_apply = 127, ARM is refused and CANCEL
// does nothing. With nothing pending, ARM acting two, three or four cycles
// after a realignment is refused, ARM acting on the cycle after it is taken
// and cancelled at once, and the same arming five cycles later is taken.
TB_TEST(cover_commit_around_fire) {
  busy_lanes(bench, 5.0, 0.005);
  Realigns realigns(bench);
  bench.hardware_reset();
  set_l_apply(bench, 127);
  clear_status(bench);

  // Fired, not landed
  bench.write(reg::shadow_ofs(1), 0x20);
  const int64_t delta = counter_delta(bench);
  const uint64_t landing = bench.cycle() + 1500;
  const CommitTicket ticket =
      commit_at(bench, 16 * static_cast<uint64_t>(static_cast<int64_t>(landing) + delta));
  bench.check(ticket.accepted && ticket.first_landing == landing, "commit refused or misplaced");
  const uint64_t firing = landing - 127 - reg::kCommitPrep;
  while (bench.cycle() < firing + 20) bench.step();
  bench.check(bench.read(reg::kCommitCtrl) & reg::kFired, "commit not fired");
  const ApbRecord again = bench.apb({true, reg::kCommitCtrl, reg::kArm, 0xF});
  bench.check(again.result.slverr, "ARM after firing taken");
  bench.check(bit(read_status(bench), reg::kStCommitRefused), "no COMMIT_REFUSED after firing");
  const ApbRecord cancel = bench.apb({true, reg::kCommitCtrl, reg::kCancel, 0xF});
  bench.check(!cancel.result.slverr && cancel.cycle < landing, "CANCEL after firing");
  finish_commit(bench, ticket);
  const uint32_t status = read_status(bench);
  bench.check(!bit(status, reg::kStCommitCancelled) && bit(status, reg::kStCommitLanded),
              "CANCEL after firing acted, STATUS " + hex(status));
  bench.check(read_counter(bench, reg::kCntCommitCancelled) == 0, "cancel counted after firing");
  bench.check(bench.read(reg::active_ofs(1)) == 0x20, "commit did not land after the CANCEL");

  // Realignment on t - 1 to t - 4
  bench.write64(reg::kReloadLo, 0x1000);
  bench.write64(reg::kCommitNLo, 16ull << 22);
  for (int distance = 1; distance <= 4; ++distance) {
    bench.write(reg::kSysrefCtrl, reg::kSysrefOneShot | reg::kSysrefArm);
    clear_status(bench);
    const uint64_t acts = bench.cycle() + 20;
    realigns.rise = acts - distance;
    const ApbRecord early = commit_write_at(bench, acts, reg::kArm);
    const std::string what = "ARM " + std::to_string(distance) + " cycles after a realignment";
    bench.check(early.result.slverr == (distance > 1), what + ": PSLVERR " +
                                                           std::to_string(early.result.slverr));

    // Refused if the early arming had left a commit armed
    const ApbRecord taken = commit_write_at(bench, acts + 5, reg::kArm);
    bench.check(!taken.result.slverr, what + ": ARM after the realignment window refused");
    const uint32_t status = read_status(bench);
    bench.check(bit(status, reg::kStCommitRefused) == (distance > 1) &&
                    bit(status, reg::kStCommitCancelled) == (distance == 1),
                what + ": STATUS " + hex(status));
    bench.write(reg::kCommitCtrl, reg::kCancel);
    bench.step(40);
    bench.check(!realigns.cycles.empty() && realigns.cycles.back() == realigns.rise,
                "no realignment on the SYSREF edge");
  }
  bench.check(realigns.cycles.size() == 4, "realignments");
}

// SYSREF IN MODE 3 AND ONE-SHOT AFTER ARM HAS CLEARED
// Neither realigns, and both capture the index the edge's cycle has.
TB_TEST(cover_sysref_modes) {
  busy_lanes(bench, 5.0, 0.005);
  Realigns realigns(bench);
  bench.hardware_reset();
  const uint64_t reload = 0x0000ABCD00001230ull;
  bench.write64(reg::kReloadLo, reload);

  auto edge = [&](uint32_t control, const std::string& what) {
    bench.write(reg::kSysrefCtrl, control);
    const int64_t delta = counter_delta(bench);
    realigns.rise = bench.cycle() + 30;
    while (bench.cycle() < realigns.rise + 40) bench.step();
    const uint64_t captured = bench.read64(reg::kSysrefCaptLo);
    const uint64_t expected = 16 * static_cast<uint64_t>(static_cast<int64_t>(realigns.rise) + delta);
    bench.check(captured == expected, what + ": SYSREF_CAPT " + hex(captured, 16) + ", expected " +
                                          hex(expected, 16));
  };

  edge(3, "mode 3");
  bench.check(realigns.cycles.empty(), "mode 3 realigned");
  edge(reg::kSysrefOneShot | reg::kSysrefArm, "one-shot with ARM");
  bench.check(realigns.cycles.size() == 1 && realigns.cycles[0] == realigns.rise, "no realignment");
  bench.check(bench.read(reg::kSysrefCtrl) == reg::kSysrefOneShot, "ARM not cleared");
  edge(reg::kSysrefOneShot, "one-shot after ARM cleared");
  bench.check(realigns.cycles.size() == 1, "one-shot realigned without ARM");
  bench.check(read_counter(bench, reg::kCntRealign) == 1, "REALIGN counter");
  const uint64_t index = bench.read64(reg::kTbCountLo);
  bench.check((index >> 32) == (reload >> 32), "counter left the reload");
}

// TRIM-ONLY RE-CENTERING UPWARD AND TRIM_HOLD = 2
// Lane 5 walks down twenty codes with the others near zero, so the codes
// are re-centred upward and lane 0, which never steps, ends well above zero.
// Then a held lane whose skew moves by 1.5 steps leaves hold after two
// counting windows.
TB_TEST(cover_trim_recentre) {
  bench.check(bench.trim_only(), "cover_trim_recentre runs on trim-only");
  const double step_fs = kDtcStep * 1e15;
  for (int k = 0; k < kLanes; ++k) {
    bench.adc.lane[k].skew_fs = k == 0 ? 0.0 : bench.random().uniform(-5.0, 5.0);
    bench.adc.lane[k].noise_rms = 0.3;
  }
  bench.adc.lane[5].skew_fs = -20.3 * step_fs;
  bench.adc.lane[9].skew_fs = 0.35 * step_fs;
  bench.adc.tones = {{coherent(1.3e9), -1.0, 0.0}};
  UpdateWatch watch(bench);
  bench.hardware_reset();
  bench.write(reg::kCalCtrl, 0x0C0Du);
  bench.write(reg::kTrimHold, 2);
  const CommitTicket ticket = commit_now(bench);
  bench.check(ticket.accepted, "commit refused");
  finish_commit(bench, ticket);
  for (int w = 0; w < 28; ++w) watch.next_update();
  const ActiveCoefficients walked = read_trim(bench, kResetQ);
  bench.figure("lane0_code", std::to_string(walked.code[0]));
  bench.check(walked.code[5] - walked.code[0] == -20, "lane 5 at " +
                                                          std::to_string(walked.code[5] - walked.code[0]) +
                                                          " codes from lane 0, not -20");
  bench.check(walked.code[0] >= 5, "codes not re-centred upward, lane 0 at " +
                                       std::to_string(walked.code[0]));

  const int before = walked.code[9] - walked.code[0];
  bench.adc.lane[9].skew_fs += 1.5 * step_fs;
  bench.adc.prepare();
  int moved_at = -1;
  for (int w = 1; w <= 6 && moved_at < 0; ++w) {
    watch.next_update();
    const ActiveCoefficients active = read_trim(bench, kResetQ);
    if (active.code[9] - active.code[0] != before) moved_at = w;
  }
  bench.figure("hold_moved_at", std::to_string(moved_at));
  bench.check(moved_at == 2 || moved_at == 3, "lane 9 left hold on update " + std::to_string(moved_at));
}

// TRIM-ONLY AT BOTH CODE LIMITS
// Lanes 4 and 12 sit 3.5 ps either side, more than the 127 codes of the
// DTC, so each walks to its limit and the next step is refused with
// TRIM_LIMIT.
TB_TEST(cover_trim_limits) {
  bench.check(bench.trim_only(), "cover_trim_limits runs on trim-only");
  const double step_fs = kDtcStep * 1e15;
  for (int k = 0; k < kLanes; ++k) {
    bench.adc.lane[k].skew_fs = bench.random().uniform(-5.0, 5.0);
    bench.adc.lane[k].noise_rms = 0.3;
  }
  bench.adc.lane[4].skew_fs = 70.0 * step_fs;
  bench.adc.lane[12].skew_fs = -70.0 * step_fs;
  bench.adc.tones = {{coherent(1.3e9), -1.0, 0.0}};
  UpdateWatch watch(bench);
  bench.hardware_reset();
  bench.write(reg::kCalCtrl, 0x0C0Du);
  bench.write(reg::shadow_dtc(4), 58);
  bench.write(reg::shadow_dtc(12), static_cast<uint32_t>(-59) & 0x7Fu);
  const CommitTicket ticket = commit_now(bench);
  bench.check(ticket.accepted, "commit refused");
  finish_commit(bench, ticket);
  clear_status(bench);
  for (int w = 0; w < 16; ++w) watch.next_update();
  const ActiveCoefficients active = read_trim(bench, kResetQ);
  bench.check(active.code[4] == 63 && active.code[12] == -64,
              "lanes 4 and 12 at codes " + std::to_string(active.code[4]) + " and " +
                  std::to_string(active.code[12]));
  bench.check(bit(read_status(bench), reg::kStTrimLimit), "TRIM_LIMIT not set");
}

// CALIBRATION RESTART THAT CLAMPS C
// Committed totals far from code 0 clamp c, and the restart recomputes c
// from them and clamps again, with INT_LIMIT. The skew loop and the trim
// are off, so nothing else moves c.
TB_TEST(cover_restart_clamp) {
  busy_lanes(bench, 5.0, 0.005);
  bench.hardware_reset();
  bench.write(reg::kCalCtrl, reg::win_log2(12) | reg::kOfsEn | reg::kGainEn);
  bench.write(reg::shadow_skew(3), 100000);
  bench.write(reg::shadow_skew(9), static_cast<uint32_t>(-200000) & 0xFFFFFu);
  clear_status(bench);
  const CommitTicket ticket = commit_now(bench);
  bench.check(ticket.accepted, "commit refused");
  finish_commit(bench, ticket);
  bench.check(bit(read_status(bench), reg::kStIntLimit), "INT_LIMIT not set by the commit");

  auto expect = [&](const std::string& what) {
    const ActiveCoefficients active = read_active(bench);
    bench.check(active.code[3] == 0 && active.digital[3] == 32767 && active.total[3] == 32767,
                what + ": lane 3 q " + std::to_string(active.code[3]) + " c " +
                    std::to_string(active.digital[3]));
    bench.check(active.code[9] == 0 && active.digital[9] == -32768 && active.total[9] == -32768,
                what + ": lane 9 q " + std::to_string(active.code[9]) + " c " +
                    std::to_string(active.digital[9]));
  };
  expect("after the commit");
  wait_windows(bench, 1);
  clear_status(bench);
  const ApbRecord restart = bench.apb({true, reg::kCtrl, 1u, 0xF});
  bench.check(!restart.result.slverr, "CAL_RESTART refused");
  while (bench.cycle() < restart.cycle + 1024 + 40) bench.step(16);
  bench.check(bit(read_status(bench), reg::kStIntLimit), "INT_LIMIT not set by the restart");
  expect("after the restart");
}

// SATURATION OF T
// Lane 6 is committed to code 63 and the largest total, and sits 6 ps late,
// so a skew step of 2^31 saturates its T at 32 bits. The c clamp keeps it at
// code 63 and c = 32767.
TB_TEST(cover_skew_saturation) {
  bench.check(!bench.trim_only(), "cover_skew_saturation runs on the corrector");
  for (int k = 0; k < kLanes; ++k) {
    bench.adc.lane[k].skew_fs = bench.random().uniform(-50.0, 50.0);
    bench.adc.lane[k].noise_rms = 0.3;
  }
  bench.adc.lane[6].skew_fs = 6000.0;
  bench.adc.tones = {{coherent(1.3e9), -1.0, 0.0}};
  bench.hardware_reset();
  bench.write(reg::kCalCtrl, 0x0C0Du);
  bench.write(reg::kSkewStep, (31u << 8) | 31u);
  bench.write(reg::kSkewGear, 0);
  bench.write(reg::shadow_dtc(6), 63);
  bench.write(reg::shadow_skew(6), 0x7FFFF);
  const CommitTicket ticket = commit_now(bench);
  bench.check(ticket.accepted, "commit refused");
  finish_commit(bench, ticket);
  clear_status(bench);
  wait_windows(bench, 3);
  bench.step(1100);
  const uint32_t trim = bench.read(reg::active_trim(6));
  bench.check(sign_extend(trim & 0xFFFFu, 16) == 63 && sign_extend(trim >> 16, 16) == 32767,
              "lane 6 ACT_TRIM " + hex(trim));
  bench.check(bit(read_status(bench), reg::kStIntLimit), "INT_LIMIT not set");
}

// SATURATION OF A SOLVER LOAD
// Hybrid mode with GAIN_EN clear, so the gain gear counts as final and the
// patterns that fall back take skew signs from the first solve. The skew gear
// is held at 2^30, which carries the wanted totals past 32 bits within a few
// solves, so the loop saturates the loaded totals and c clamps. A held lane
// is one whose wanted total the trim cannot reach, so its c must end within
// one handover (Q) of a clamp limit.
TB_TEST(cover_load_saturation) {
  for (int k = 0; k < kLanes; ++k) {
    bench.adc.lane[k].skew_fs = bench.random().uniform(-500.0, 500.0);
    bench.adc.lane[k].noise_rms = 0.3;
  }
  bench.adc.tones = {{coherent(1.3e9), -1.0, 0.0}};
  UpdateWatch watch(bench);
  bench.hardware_reset();
  const int exponent = static_cast<int>(bench.options().integer("skew_exp", 30));
  bench.write(reg::kCalCtrl, reg::kCalCtrlReset & ~reg::kGainEn);
  bench.write(reg::kSkewStep, step_register(exponent, exponent));
  bench.write(reg::kSkewGear, 0);
  const CommitTicket ticket = commit_now(bench);
  bench.check(ticket.accepted, "commit refused");
  finish_commit(bench, ticket);
  clear_status(bench);

  // First solves
  watch.next_update();
  watch.next_update();
  bench.check(bit(read_status(bench), reg::kStIntLimit), "INT_LIMIT not set by the first solves");

  // Held lanes against their clamps
  const int windows = static_cast<int>(bench.options().integer("windows", 24));
  uint32_t held_any = 0;
  int limit_updates = 0;
  for (int w = 0; w < windows; ++w) {
    clear_status(bench);
    watch.next_update();
    limit_updates += bit(read_status(bench), reg::kStIntLimit);
    const uint32_t held = reg::held_of(bench.read(reg::kSolverStatus));
    held_any |= held;
    const ActiveCoefficients active = read_trim(bench, kResetQ);
    for (int k = 0; k < kLanes; ++k) {
      if (!bit(held, k)) continue;
      const int32_t c = active.digital[k];
      bench.check(c >= 32767 - kResetQ || c <= -32768 + kResetQ,
                  "update " + std::to_string(w) + ": held lane " + std::to_string(k) + " at code " +
                      std::to_string(active.code[k]) + " with c " + std::to_string(c));
    }
  }
  bench.figure("held_lanes", hex(held_any, 4));
  bench.figure("int_limit_updates", std::to_string(limit_updates));
  bench.check(held_any != 0, "no lane held");
}

// SATURATION IN THE GAIN RE-CENTERING
// Lane 2 is committed to the top of the gain range and needs more gain, and
// lane 7 to the bottom and needs less. Both integrators saturate on the
// update, the midrange is then -1, and subtracting it saturates lane 2 again.
// With +mode=hybrid the solver's wanted gains run past the range instead and
// the applied gains saturate at the same ends.
TB_TEST(cover_gain_saturation) {
  for (int k = 0; k < kLanes; ++k) bench.adc.lane[k].noise_rms = 0.3;
  bench.adc.lane[2].gain = -0.04;
  bench.adc.lane[7].gain = 0.04;
  bench.adc.tones = {{coherent(1.3e9), -3.0, 0.0}};
  bench.hardware_reset();
  choose_mode(bench);
  bench.write(reg::shadow_gain(2), 0x7FFF);
  bench.write(reg::shadow_gain(7), 0x8000);
  const CommitTicket ticket = commit_now(bench);
  bench.check(ticket.accepted, "commit refused");
  finish_commit(bench, ticket);
  clear_status(bench);
  wait_windows(bench, 2);
  bench.step(1100);
  const ActiveCoefficients active = read_active(bench);
  bench.check(active.gain[2] == 32767 && active.gain[7] == -32768,
              "gains " + std::to_string(active.gain[2]) + " and " + std::to_string(active.gain[7]));
  bench.check(bit(read_status(bench), reg::kStIntLimit), "INT_LIMIT not set");
}

}  // namespace tb

namespace tb {

// SNAPSHOT INDEX TRIGGERS ACROSS A 2^30 CYCLE BOUNDARY AND ON A REALIGNMENT
// After a realignment to 200 cycles below cycle number 3 x 2^30, raw index
// captures at 10 cycles below the boundary, on it and 50 above it fire
// exactly where the reloaded count reaches N, and so do captures armed on
// the cycle after the realignment. An index capture armed by a write acting
// on a realigning cycle is cancelled by that realignment, with N below the
// reloaded index and with N after it.
TB_TEST(cover_snap_index_boundary) {
  busy_lanes(bench, 5.0, 0.005);
  constexpr int kKeep = 4096;
  std::vector<bdl::InBeat> codes(kKeep);
  bench.source = [&bench, &codes](uint64_t cycle, bdl::InBeat& in) {
    bench.adc.sample(cycle, bench.dtc, in);
    codes[cycle % kKeep] = in;
  };
  Realigns realigns(bench);
  bench.hardware_reset();
  const uint64_t boundary = 3ull << 30;  // cycle number
  const uint64_t reload = (boundary - 200) * 16;
  bench.write64(reg::kReloadLo, reload);
  const uint32_t index_raw = reg::kSnapArm | reg::snap_trigger(reg::kSnapIndex) | reg::kSnapRaw;

  auto realign_soon = [&]() {
    bench.write(reg::kSysrefCtrl, reg::kSysrefOneShot | reg::kSysrefArm);
    realigns.rise = bench.cycle() + 30;
    return realigns.rise;
  };
  auto word = [](const bdl::InBeat& beat, int pair) {
    return (static_cast<uint32_t>(static_cast<uint16_t>(beat.code[2 * pair]))) |
           (static_cast<uint32_t>(static_cast<uint16_t>(beat.code[2 * pair + 1])) << 16);
  };

  // A raw index capture armed on cycle rise + delay at N = idx(rise) + 16 ahead,
  // with the fire cycle, SNAP_FIRST and buffer words checked
  auto capture = [&](uint64_t delay, int64_t ahead, const std::string& what) {
    const uint64_t rise = realign_soon();
    const uint64_t target = boundary - 200 + ahead;
    bench.write64(reg::kSnapNLo, target * 16 + 9);
    const ApbRecord arm = write_at(bench, rise + delay, reg::kSnapCtrl, index_raw);
    bench.check(arm.cycle == rise + delay && !arm.result.slverr, what + ": arming");
    const uint64_t fire = std::max(arm.cycle, rise + static_cast<uint64_t>(ahead));
    const uint64_t done = fire + reg::kSnapBeats + 1;
    while (bench.cycle() < done + 2) bench.step(8);
    bench.check(realigns.cycles.back() == rise, what + ": no realignment on the edge");
    const uint64_t first = bench.read64(reg::kSnapFirstLo);
    bench.check(first == reload + 16 * (fire - rise), what + ": SNAP_FIRST " + hex(first, 16));
    bench.check(bench.read(reg::kSnapStatus) == reg::kSnapDone, what + ": SNAP_STATUS");
    for (const int beat : {0, 1, 511, 1023}) {
      for (const int pair : {0, 7}) {
        const uint32_t got = bench.read(reg::snap_data(beat, pair));
        const uint32_t want = word(codes[(fire + beat) % kKeep], pair);
        bench.check(got == want, what + ": beat " + std::to_string(beat) + " pair " +
                                     std::to_string(pair) + " holds " + hex(got) + ", driven " +
                                     hex(want));
      }
    }
  };

  // Across the boundary, on it and just below it
  capture(12, 190, "N 10 cycles below the boundary");
  capture(12, 200, "N on the boundary");
  capture(12, 250, "N 50 cycles above the boundary");

  // Armed on the cycle after a realignment, against the reloaded count
  capture(1, 40, "armed after the realignment, N 40 cycles ahead");
  capture(1, 0, "armed after the realignment, N at the reloaded index");

  // Armed on a realigning cycle
  const uint64_t first = bench.read64(reg::kSnapFirstLo);
  for (const int64_t offset : {-5, 30}) {
    const uint64_t rise = realign_soon();
    bench.write64(reg::kSnapNLo, reload + 16 * offset);
    clear_status(bench);
    const ApbRecord arm = write_at(bench, rise, reg::kSnapCtrl, index_raw);
    bench.check(arm.cycle == rise && !arm.result.slverr, "arming on the realigning cycle");
    const ApbRecord seen = bench.apb({false, reg::kStatus, 0, 0});
    bench.check(seen.cycle == rise + 2 && bit(seen.result.rdata, reg::kStSnapCancelled),
                "no SNAP_CANCELLED after arming on the realigning cycle");
    bench.check(bench.read(reg::kSnapStatus) == 0, "capture still armed");
    bench.step(reg::kSnapBeats + 40);
    bench.check(!bit(read_status(bench), reg::kStSnapDone), "a cancelled capture completed");
    bench.check(bench.read64(reg::kSnapFirstLo) == first, "SNAP_FIRST moved");
    bench.check(realigns.cycles.back() == rise, "no realignment on the arming cycle");
  }
}

}  // namespace tb
