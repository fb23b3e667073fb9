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
// The access is in its setup phase on the last synchronizer edge, so it
// starts before cycle 0 and acts three wait states into the run. COMMIT_N is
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
    bench.check(record->cycle == 3 && record->result.wait_states == 3,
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
// twenty windows against the model.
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
