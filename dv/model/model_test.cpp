// The testbench build compiles every source in this folder, so the main of
// this test is only built when model.mk defines BDL_MODEL_TEST.
#ifdef BDL_MODEL_TEST

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "bdl_model.h"
#include "bdl_model_lag.h"
#include "model_solver.h"
#include "model_solver_taps.h"

namespace {

int failures = 0;
int checks = 0;

void expect(bool ok, const std::string& what) {
  ++checks;
  if (!ok) {
    ++failures;
    std::printf("FAIL %s\n", what.c_str());
  }
}

void expect_eq(long long got, long long want, const std::string& what) {
  expect(got == want,
         what + ": got " + std::to_string(got) + ", expected " + std::to_string(want));
}

// REGISTER OFFSETS
constexpr uint16_t kCtrl = 0x008;
constexpr uint16_t kStatus = 0x00C;
constexpr uint16_t kWindowCount = 0x014;
constexpr uint16_t kLApply = 0x018;
constexpr uint16_t kTbCountLo = 0x020;
constexpr uint16_t kSysrefCtrl = 0x028;
constexpr uint16_t kSysrefPeriod = 0x02C;
constexpr uint16_t kReloadLo = 0x030;
constexpr uint16_t kSysrefCaptLo = 0x038;
constexpr uint16_t kMarkerShift = 0x040;
constexpr uint16_t kCommitNLo = 0x050;
constexpr uint16_t kCommitCtrl = 0x058;
constexpr uint16_t kDirtyOfs = 0x060;
constexpr uint16_t kSolverStatus = 0x078;
constexpr uint16_t kCalCtrl = 0x080;
constexpr uint16_t kGainStep = 0x08C;
constexpr uint16_t kSkewStep = 0x094;
constexpr uint16_t kSkewGear = 0x098;
constexpr uint16_t kSolverCfg = 0x0B8;
constexpr uint16_t kCounter = 0x0C0;

constexpr uint16_t ofs_reg(int lane) { return static_cast<uint16_t>(0x100 + 16 * lane); }
constexpr uint16_t gain_reg(int lane) { return static_cast<uint16_t>(0x104 + 16 * lane); }
constexpr uint16_t skew_reg(int lane) { return static_cast<uint16_t>(0x108 + 16 * lane); }
constexpr uint16_t dtc_reg(int lane) { return static_cast<uint16_t>(0x10C + 16 * lane); }
constexpr uint16_t act_reg(int lane, int word) {
  return static_cast<uint16_t>(0x200 + 16 * lane + 4 * word);
}
constexpr uint16_t stat_reg(int lane, int field) {
  return static_cast<uint16_t>(0x400 + 64 * lane + 8 * field);
}

constexpr uint32_t kTuMarker = 1u << 16;
constexpr uint32_t kTuRealign = 1u << 17;
constexpr uint32_t kTuUpdate = 1u << 18;
constexpr uint32_t kTuCommit = 1u << 19;
constexpr uint32_t kTuWinStart = 1u << 20;

// BENCH
class Bench {
 public:
  explicit Bench(bool trim_only)
      : trim_only(trim_only), model_(trim_only), lag_(bdl::output_lag(trim_only)) {}

  const bool trim_only;
  std::function<void(uint64_t, bdl::InBeat&)> source;

  uint64_t cycle() const { return model_.cycle_count(); }
  const bdl::OutBeat& beat(uint64_t c) const { return beats_.at(c); }
  const bdl::DtcDrive& dtc(uint64_t c) const { return dtc_.at(c); }

  void run(uint64_t count) {
    for (uint64_t i = 0; i < count; ++i) {
      const uint64_t c = cycle();
      bdl::InBeat in;
      if (source) source(c, in);
      bdl::DtcDrive drive;
      const bdl::OutBeat out = model_.cycle(in, &drive);
      dtc_.push_back(drive);
      if (c >= static_cast<uint64_t>(lag_)) beats_.push_back(out);
    }
  }

  // Runs until every beat up to and including the given cycle is out
  void run_past(uint64_t c) {
    while (beats_.size() <= c) run(1);
  }

  void run_to(uint64_t c) {
    if (cycle() < c) run(c - cycle());
  }

  // An access acts on the cycle it is issued in, which then runs. Back to
  // back accesses are spaced as on APB, a setup edge and the wait states
  // apart.
  bdl::ApbResult access(bool write, uint16_t addr, uint32_t data = 0, uint8_t strb = 0xF) {
    bdl::ApbAccess request;
    request.write = write;
    request.addr = addr;
    request.wdata = data;
    request.strb = write ? strb : 0;
    run_to(next_access_);
    last_cycle = cycle();
    const bdl::ApbResult result = model_.apb(request);
    next_access_ = last_cycle + 2 + std::max(result.wait_states, 0);
    run(1);
    return result;
  }
  bool write(uint16_t addr, uint32_t data, uint8_t strb = 0xF) {
    return !access(true, addr, data, strb).slverr;
  }
  uint32_t read(uint16_t addr) { return access(false, addr).rdata; }
  uint64_t read64(uint16_t addr) {
    const uint64_t low = read(addr);
    return low | (uint64_t{read(static_cast<uint16_t>(addr + 4))} << 32);
  }

  void reset() {
    model_.reset();
    beats_.clear();
    dtc_.clear();
    next_access_ = 1;
  }

  int irq() const { return model_.irq(); }
  bdl::SolverReport solver_report() const { return model_.solver_report(); }

  // Earliest cycle the next access can act on
  uint64_t next_access() const { return std::max(next_access_, cycle()); }

  uint64_t last_cycle = 0;

 private:
  bdl::Model model_;
  int lag_;
  std::vector<bdl::OutBeat> beats_;
  std::vector<bdl::DtcDrive> dtc_;
  uint64_t next_access_ = 1;
};

std::string variant(const Bench& bench) { return bench.trim_only ? "trim-only" : "corrector"; }

// Commit now and return the landing cycle, which is now + 1024 + L_apply + 8
uint64_t commit_now(Bench& bench, int l_apply) {
  const bdl::ApbResult result = bench.access(true, kCommitCtrl, 2);
  expect(!result.slverr, variant(bench) + " commit now accepted");
  return bench.last_cycle + 1024 + l_apply + 8;
}

// OFFSET AND GAIN ARITHMETIC
void test_front(bool trim_only) {
  Bench bench(trim_only);
  const std::string name = variant(bench) + " front";
  const std::array<int, 16> code = {100, -2048, 2047, 0, 0, 5, 5, 5, 5, 5, 5, 5, 5, 5, 5, 5};
  bench.source = [&](uint64_t, bdl::InBeat& in) {
    for (int k = 0; k < 16; ++k) in.code[k] = static_cast<int16_t>(code[k]);
  };

  const std::array<int, 5> ofs = {32, 2047, -2048, 3, 17};
  const std::array<int, 5> gain = {1048, -32768, 0, 32767, 32767};
  for (int k = 0; k < 5; ++k) {
    bench.write(ofs_reg(k), static_cast<uint32_t>(ofs[k]));
    bench.write(gain_reg(k), static_cast<uint32_t>(gain[k]));
  }
  expect_eq(bench.read(ofs_reg(2)), 0xFFFFF800u, name + " OFS read sign-extended");
  expect_eq(bench.read(kDirtyOfs), 0x1F, name + " DIRTY_OFS");

  const uint64_t land = commit_now(bench, 0);
  bench.run_past(land + 8);

  // 16 x - ofs, then the gain with round-half-up at 2^-20
  const std::array<int, 16> before = {1600, -32768, 32752, 0, 0, 80, 80, 80,
                                      80,   80,     80,    80, 80, 80, 80, 80};
  const std::array<int, 16> after = {1570, -32768, 32767, -3, -18, 80, 80, 80,
                                     80,   80,     80,    80, 80, 80, 80, 80};
  for (int k = 0; k < 16; ++k) {
    const std::string lane = name + " lane " + std::to_string(k);
    expect_eq(bench.beat(land - 1).sample[k], before[k], lane + " before");
    expect_eq(bench.beat(land).sample[k], after[k], lane + " after");
  }

  // Front clamps on lanes 1 and 2 spread to samples n - 7 to n + 7 in the corrector
  const uint32_t flags_before = trim_only ? 0 : 0xFC00;
  const uint32_t flags_after = trim_only ? 0x0006 : 0xFFFF;
  expect_eq(bench.beat(land - 1).tuser, flags_before, name + " TUSER before landing");
  expect_eq(bench.beat(land).tuser, flags_after | kTuCommit, name + " TUSER on landing");
  expect_eq(bench.beat(land + 1).tuser, flags_after | kTuWinStart,
            name + " TUSER after landing, where the schedule restarts");

  bench.run_to(land + 5);
  expect_eq(bench.read(act_reg(0, 0)), 32, name + " ACT_OFS lane 0");
  expect_eq(bench.read(act_reg(1, 1)), 0xFFFF8000u, name + " ACT_GAIN lane 1");
  expect_eq(bench.read(kStatus) & (1u << 13), 1u << 13, name + " COMMIT_LANDED");
}

// SKEW FILTER
void test_skew_filter() {
  Bench bench(false);
  uint64_t impulse_lane4 = ~0ull;
  uint64_t impulse_lane3 = ~0ull;
  bench.source = [&](uint64_t c, bdl::InBeat& in) {
    if (c == impulse_lane4) in.code[4] = 1000;
    if (c == impulse_lane3) in.code[3] = 1000;
  };
  bench.write(skew_reg(4), 32767);
  bench.write(skew_reg(5), static_cast<uint32_t>(-20000));
  const uint64_t land = commit_now(bench, 0);
  impulse_lane4 = land + 10;
  impulse_lane3 = land + 20;
  bench.run_past(land + 30);

  // d = (h[i] (y[n+i] - y[n-i]) + 2^14) >>> 15, out = y - ((c d + 2^21) >>> 22)
  const bdl::OutBeat& first = bench.beat(land + 10);
  expect_eq(first.sample[4], 16000, "skew filter impulse sample");
  expect_eq(first.sample[5], -75, "skew filter lane 5 after impulse (d = -15728)");
  expect_eq(first.sample[3], 0, "skew filter lane 3 has zero c");
  const bdl::OutBeat& second = bench.beat(land + 20);
  expect_eq(second.sample[4], 123, "skew filter lane 4 after impulse (d = -15728)");
  expect_eq(second.sample[5], 36, "skew filter lane 5 two after impulse (d = 7465)");
  expect_eq(second.tuser & 0xFFFF, 0, "skew filter no flags");

  bench.run_to(land + 40);
  expect_eq(bench.read(act_reg(4, 2)), 32767, "ACT_SKEW lane 4");
  expect_eq(bench.read(act_reg(5, 3)), static_cast<uint32_t>(-20000) << 16, "ACT_TRIM lane 5");
}

// Output and derivative clamps of lane 4 with the taps at full scale against it
void test_skew_clamp() {
  Bench bench(false);
  uint64_t centre = ~0ull;
  bench.source = [&](uint64_t c, bdl::InBeat& in) {
    for (int k = 0; k < 16; ++k) {
      const long long n = 16 * static_cast<long long>(c) + k;
      const long long offset = n - 16 * static_cast<long long>(centre) - 4;
      int value = 0;
      if (offset == 0) value = 2047;
      if (offset >= 1 && offset <= 7) value = (offset % 2 == 0) ? 2047 : -2047;
      if (offset <= -1 && offset >= -7) value = (offset % 2 == 0) ? -2047 : 2047;
      in.code[k] = static_cast<int16_t>(value);
    }
  };
  bench.write(skew_reg(4), 32767);
  const uint64_t land = commit_now(bench, 0);
  centre = land + 10;
  bench.run_past(centre + 2);

  // a = -72265 * 65504, d clamps at -131072, out = 32752 + 1024 clamps at 32767
  const bdl::OutBeat& out = bench.beat(centre);
  expect_eq(out.sample[4], 32767, "skew clamp sample");
  expect_eq(out.tuser & 0xFFFF, 1u << 4, "skew clamp flags only the lane with nonzero c");
}

// GAP LFSR
void test_schedule(bool trim_only) {
  Bench bench(trim_only);
  const std::string name = variant(bench) + " schedule";

  // Window 0 ends on 5119 and is posted within 64 cycles of its last beat leaving
  const uint64_t posted = 5119 + (trim_only ? 6 : 16) + 64;
  bench.run_to(5120);
  bdl::ApbResult count = bench.access(false, kWindowCount);
  expect(count.rdata == 0 && count.rdata_mask == ~0u, name + " WINDOW_COUNT before posting");
  count = bench.access(false, kWindowCount);
  expect_eq(count.rdata_mask, ~1u, name + " WINDOW_COUNT mask while posting");
  bench.run_to(posted);
  count = bench.access(false, kWindowCount);
  expect_eq(count.rdata_mask, ~1u, name + " WINDOW_COUNT mask at the posting limit");
  count = bench.access(false, kWindowCount);
  expect(count.rdata == 1 && count.rdata_mask == ~0u, name + " WINDOW_COUNT after posting");
  bench.run_past(21000);

  // l = 0x59C3, 0xB387, 0x670F, 0xCE1E gives gaps of 963, 903, 783 and 542
  const std::vector<uint64_t> starts = {1024, 6083, 11082, 15961, 20599};
  std::vector<uint64_t> seen;
  std::vector<uint64_t> updates;
  for (uint64_t c = 0; c <= 21000; ++c) {
    if (bench.beat(c).tuser & kTuWinStart) seen.push_back(c);
    if (bench.beat(c).tuser & kTuUpdate) updates.push_back(c);
  }
  expect(seen == starts, name + " window starts");
  expect(updates == std::vector<uint64_t>(starts.begin() + 1, starts.end()), name + " updates");
  expect_eq(bench.read(kWindowCount), 4, name + " WINDOW_COUNT");
  expect_eq(bench.read(kCommitCtrl), 0, name + " COMMIT_CTRL while running");
}

// COMMIT LANE SPLIT
void test_commit_split(bool trim_only) {
  Bench bench(trim_only);
  const std::string name = variant(bench) + " split";
  bench.source = [](uint64_t, bdl::InBeat& in) { in.code.fill(100); };

  const int l_apply = 5;
  bench.write(kLApply, l_apply);
  for (int k = 0; k < 16; ++k) bench.write(ofs_reg(k), static_cast<uint32_t>(16 * (k + 1)));
  bench.write(dtc_reg(2), static_cast<uint32_t>(-7));
  bench.write(dtc_reg(9), 12);

  // N = 16 n + 6 with F = n - 13
  const uint64_t n = bench.cycle() + 1500;
  const uint64_t fire = n - l_apply - 8;
  bench.write(kCommitNLo, static_cast<uint32_t>(16 * n + 6));
  bench.write(kCommitNLo + 4, 0);
  const bdl::ApbResult arm = bench.access(true, kCommitCtrl, 1);
  expect(!arm.slverr, name + " arm accepted");
  expect_eq(arm.wait_states, 3, name + " COMMIT_CTRL write wait states");
  expect_eq(bench.read(kCommitCtrl), 0x5, name + " armed and schedule stopped");

  // A gain write acting on F is in the commit, an offset write on F + 1 is not
  bench.run_to(fire);
  bench.write(gain_reg(1), 1048);
  bench.write(ofs_reg(0), 1);
  expect_eq(bench.read(kCommitCtrl), 0x6, name + " fired");
  expect_eq(bench.read(kDirtyOfs), 0x1, name + " later write stays dirty");

  // The schedule restarts on the cycle after the last landing cycle, which a
  // read sees two cycles later
  bench.run_to(n + 3);
  expect_eq(bench.read(kCommitCtrl), 0x4, name + " landed, schedule still stopped");
  expect_eq(bench.read(kCommitCtrl), 0x0, name + " schedule restarted");
  expect_eq(bench.beat(n + 2).tuser & kTuWinStart, kTuWinStart, name + " window after landing");
  bench.run_past(n + 3);

  for (int k = 0; k < 16; ++k) {
    const int lowered = 1600 - 16 * (k + 1);
    const std::string lane = name + " lane " + std::to_string(k);
    expect_eq(bench.beat(n - 1).sample[k], 1600, lane + " before");
    expect_eq(bench.beat(n).sample[k], k >= 6 ? lowered : 1600, lane + " on n");
    expect_eq(bench.beat(n + 1).sample[k], k == 1 ? 1570 : lowered, lane + " on n + 1");
  }
  expect_eq(bench.beat(n - 1).tuser & kTuCommit, 0, name + " no commit bit before n");
  expect_eq(bench.beat(n).tuser & kTuCommit, kTuCommit, name + " commit bit on n");
  expect_eq(bench.beat(n + 1).tuser & kTuCommit, kTuCommit, name + " commit bit on n + 1");
  expect_eq(bench.beat(n + 2).tuser & kTuCommit, 0, name + " no commit bit after");

  // DTC strobes at E_1, E_{n - L} for lane 9 and E_{n + 1 - L} for lane 2
  std::vector<uint64_t> strobe_cycles;
  for (uint64_t c = 0; c < bench.cycle(); ++c) {
    if (bench.dtc(c).update != 0) strobe_cycles.push_back(c);
  }
  expect(strobe_cycles == std::vector<uint64_t>{1, n - l_apply, n + 1 - l_apply},
         name + " strobe cycles");
  expect_eq(bench.dtc(1).update, 0xFFFF, name + " reset strobe");
  expect_eq(bench.dtc(n - l_apply).update, 1u << 9, name + " strobe on n - L");
  expect_eq(bench.dtc(n - l_apply).code[9], 12, name + " code of lane 9");
  expect_eq(bench.dtc(n + 1 - l_apply).update, 1u << 2, name + " strobe on n + 1 - L");
  expect_eq(bench.dtc(n + 1 - l_apply).code[2], -7, name + " code of lane 2");

  // ACT_TRIM and ACT_SKEW of a committed DTC code with Q = 1510
  bench.run_to(n + 10);
  expect_eq(bench.read(act_reg(2, 3)), (static_cast<uint32_t>(10570) << 16) | 0xFFF9u,
            name + " ACT_TRIM lane 2");
  expect_eq(bench.read(act_reg(2, 2)), 0, name + " ACT_SKEW lane 2");
}

// REFUSALS AND ERRORS
void test_refusals(bool trim_only) {
  Bench bench(trim_only);
  const std::string name = variant(bench) + " refusal";
  constexpr uint32_t kApbErr = 1u << 17;
  constexpr uint32_t kRefused = 1u << 12;
  constexpr uint32_t kRestartRefused = 1u << 18;

  bdl::ApbResult result = bench.access(false, 0x0BC);
  expect(result.slverr && result.rdata == 0, name + " unmapped read");
  expect_eq(bench.read(kStatus), kApbErr, name + " APB_ERR");
  bench.write(kStatus, kApbErr);
  expect(!bench.write(0x000, 1), name + " write to ID");
  expect(!bench.write(kCalCtrl, 0x0B03), name + " WIN_LOG2 of 11");
  expect(!bench.write(kMarkerShift, 3), name + " MARKER_SHIFT of 3");
  expect_eq(bench.read(kCalCtrl), 0x0C2F, name + " CAL_CTRL unchanged");
  expect_eq(bench.read(0x070), 0, name + " no dirty bit from a refused write");
  expect_eq(bench.read(kStatus), kApbErr, name + " APB_ERR again");
  bench.write(kStatus, ~0u);

  // Minimum lead: F - now must be at least 1024. Without a realignment now is
  // the arming cycle, two cycles after the write of N.
  uint64_t now = bench.next_access() + 2;
  bench.write(kCommitNLo, static_cast<uint32_t>(16 * (now + 1023 + 8)));
  result = bench.access(true, kCommitCtrl, 1);
  expect_eq(static_cast<long long>(bench.last_cycle), static_cast<long long>(now),
            name + " arming cycle");
  expect(result.slverr && result.wait_states == 3, name + " lead of 1023");
  expect_eq(bench.read(kStatus), kRefused, name + " COMMIT_REFUSED without APB_ERR");
  now = bench.next_access() + 2;
  bench.write(kCommitNLo, static_cast<uint32_t>(16 * (now + 1024 + 8)));
  expect(bench.write(kCommitCtrl, 1), name + " lead of 1024");

  // Armed commit
  expect(!bench.write(kCommitCtrl, 2), name + " second arming");
  expect(!bench.write(kCommitCtrl, 5), name + " two operations");
  expect(!bench.write(kLApply, 3), name + " L_APPLY while armed");
  expect(!bench.write(kCtrl, 1), name + " CAL_RESTART while armed");
  expect_eq(bench.read(kStatus), kRefused | kApbErr | kRestartRefused, name + " status");
  expect(bench.write(kCommitCtrl, 0), name + " empty COMMIT_CTRL write");
  expect(bench.write(kCommitCtrl, 4), name + " cancel");
  expect_eq(bench.read(kCounter + 4 * 9), 1, name + " COMMIT_CANCELLED counter");
  expect_eq(bench.read(kCommitCtrl), 0x4, name + " nothing armed");
  expect(bench.write(kLApply, 3), name + " L_APPLY after cancel");

  // Wait states
  expect_eq(bench.access(false, act_reg(3, 1)).wait_states, 1, name + " active block wait");
  expect_eq(bench.access(false, stat_reg(7, 3)).wait_states, 1, name + " statistics wait");
  expect_eq(bench.access(false, kStatus).wait_states, 0, name + " status wait");
}

// STATISTICS, FREEZE RULES AND THE OFFSET LOOP
void test_offset_window(bool trim_only) {
  Bench bench(trim_only);
  const std::string name = variant(bench) + " offset window";
  bench.source = [](uint64_t c, bdl::InBeat& in) {
    in.code.fill(100);
    in.code[3] = 110;
    in.code[7] = 110;
    if (c == 2000) in.ovr = 1u << 7;
  };
  // ACT_OFS may hold either value for four cycles after the landing beat,
  // seen by reads two cycles later. One read per run, each on its own cycle.
  for (uint64_t t = 6083; t <= 6090; ++t) {
    Bench probe(trim_only);
    probe.source = bench.source;
    probe.run_to(t);
    const bdl::ApbResult result = probe.access(false, act_reg(3, 0));
    const bool settling = t >= 6085 && t <= 6088;
    const std::string when = " on " + std::to_string(t);
    expect_eq(result.rdata_mask, settling ? ~0x40u : ~0u, name + " ACT_OFS mask" + when);
    if (!settling) expect_eq(result.rdata, t <= 6084 ? 0 : 64, name + " ACT_OFS" + when);
  }
  bench.run_to(6100);

  // Constant lanes: P_k = 0, so FRZ_POWER and FRZ_OVR hold, and the lane
  // pattern puts its energy in the guard band (FRZ_GUARD)
  expect_eq(bench.read(kWindowCount), 1, name + " WINDOW_COUNT");
  expect_eq(bench.read(kStatus), (1u << 21) | (1u << 14) | (1u << 5) | (1u << 3), name + " STATUS");
  expect_eq(bench.read(0x074), 1, name + " GUARD_COUNT");
  expect_eq(bench.read(kCounter + 4 * 0), 1, name + " FRZ_OVR counter");
  expect_eq(bench.read(kCounter + 4 * 2), 1, name + " FRZ_POWER counter");
  expect_eq(bench.read(kCounter + 4 * 4), 0, name + " FRZ_MEAN_SPREAD counter");

  // W = 4096 beats of y = 1600 and 1760
  expect_eq(static_cast<long long>(bench.read64(stat_reg(0, 0))), 6553600, name + " SUM_0");
  expect_eq(static_cast<long long>(bench.read64(stat_reg(3, 0))), 7208960, name + " SUM_3");
  expect_eq(static_cast<long long>(bench.read64(stat_reg(3, 1))), 12687769600, name + " POWER_3");
  expect_eq(static_cast<long long>(bench.read64(stat_reg(3, 2))), 104857600, name + " MSD_3");
  expect_eq(static_cast<long long>(bench.read64(stat_reg(4, 2))), 104857600, name + " MSD_4");
  expect_eq(static_cast<long long>(bench.read64(stat_reg(0, 2))), 0, name + " MSD_0");
  expect_eq(static_cast<long long>(bench.read64(stat_reg(2, 3))), 104857600, name + " SENS_2");
  expect_eq(static_cast<long long>(bench.read64(stat_reg(3, 3))), 0, name + " SENS_3");
  expect_eq(bench.read(0x430 + 64 * 7), 1, name + " OVR_7");
  expect_eq(bench.read(0x430 + 64 * 6), 0, name + " OVR_6");

  // Lane 3 steps by 2^18 integrator LSBs, lane 7 is frozen by its own overrange
  bench.run_past(6090);
  expect_eq(bench.beat(6082).sample[3], 1760, name + " lane 3 before the update");
  expect_eq(bench.beat(6083).sample[3], 1696, name + " lane 3 on the update");
  expect_eq(bench.beat(6083).sample[7], 1760, name + " lane 7 frozen");
  expect_eq(bench.beat(6083).tuser & (kTuUpdate | kTuWinStart), kTuUpdate | kTuWinStart,
            name + " update beat");
  expect_eq(bench.read(act_reg(3, 0)), 64, name + " ACT_OFS lane 3");
}

// GAIN LOOP ON P_k
// Statistics-only mode with a gain step of 2^24, committed, so every window
// moves by the returned number of cycles
uint64_t statistics_mode(Bench& bench) {
  bench.write(kCalCtrl, 0x0C0F);
  bench.write(kGainStep, 0x0C18);
  const uint64_t land = commit_now(bench, 0);
  return land + 1 - 1024;
}

void alternating_lane5(Bench& bench) {
  bench.source = [](uint64_t c, bdl::InBeat& in) {
    const int sign = (c % 2 == 0) ? 1 : -1;
    in.code.fill(static_cast<int16_t>(100 * sign));
    in.code[5] = static_cast<int16_t>(104 * sign);
  };
}

int front_output(int code, int gain) {
  const long long s = 16ll * code;
  return static_cast<int>(s + ((s * gain + (1ll << 19)) >> 20));
}

void test_gain_window(bool trim_only) {
  Bench bench(trim_only);
  const std::string name = variant(bench) + " gain window";
  alternating_lane5(bench);
  const uint64_t shift = statistics_mode(bench);
  bench.run_to(6100 + shift);

  // P_k = A_k with zero means, lane 5 has the most power and is turned down
  expect_eq(bench.read(kStatus), (1u << 14) | (1u << 13), name + " no freeze reason");
  expect_eq(static_cast<long long>(bench.read64(stat_reg(5, 1))), 11341398016, name + " POWER_5");
  expect_eq(static_cast<long long>(bench.read64(stat_reg(0, 0))), 0, name + " SUM_0");

  // G_5 = -2^24, then the midrange -2^23 is taken from all sixteen lanes
  expect_eq(bench.read(act_reg(5, 1)), static_cast<uint32_t>(-2048), name + " ACT_GAIN lane 5");
  expect_eq(bench.read(act_reg(0, 1)), 2048, name + " ACT_GAIN lane 0");
  const uint64_t land = 6083 + shift;
  bench.run_past(land + 4);
  const int sign = (land + 1) % 2 == 0 ? 1 : -1;
  expect_eq(bench.beat(land + 1).sample[0], sign * 1603, name + " lane 0 output");
  expect_eq(bench.beat(land + 1).sample[5], sign * 1661, name + " lane 5 output");
  expect_eq(bench.beat(land + 2).sample[5], -sign * 1661, name + " lane 5 next output");
}

// 2^14 cos and sin of 2 pi k / 16
constexpr long long kCos[16] = {16384, 15137, 11585, 6270, 0, -6270, -11585, -15137,
                                -16384, -15137, -11585, -6270, 0, 6270, 11585, 15137};
constexpr long long kSin[16] = {0, 6270, 11585, 15137, 16384, 15137, 11585, 6270,
                                0, -6270, -11585, -15137, -16384, -15137, -11585, -6270};

int sign_of(long long value) { return (value > 0) - (value < 0); }

// Hybrid from reset on the same input. Every pattern falls back during the
// warm-up, so the gain takes the signs of the transformed variance
// differences, of which only lane 5's is nonzero, with the reset gear 2^21.
// Skew waits for the gain gear to come within GEAR_SLACK of final.
void test_gain_fallback(bool trim_only) {
  Bench bench(trim_only);
  const std::string name = variant(bench) + " gain fallback";
  alternating_lane5(bench);
  bench.run_to(6100);
  expect_eq(bench.read(kStatus), 1u << 14, name + " no freeze reason");
  expect_eq(bench.read(kSolverStatus), 0x1FE, name + " SOLVER_STATUS");

  // Signs of X_m = v exp(-2 pi i 5 m / 16) with v > 0
  std::array<long long, 9> re{}, im{};
  for (int m = 1; m <= 8; ++m) {
    re[m] = sign_of(kCos[(5 * m) & 15]);
    im[m] = m == 8 ? 0 : sign_of(-kSin[(5 * m) & 15]);
  }
  std::array<long long, 16> wanted{};
  long long reference = 0;
  for (int k = 0; k < 16; ++k) {
    long long sum = 0;
    for (int m = 1; m <= 8; ++m) sum += re[m] * kCos[(m * k) & 15] - im[m] * kSin[(m * k) & 15];
    const long long step = (sum * (1ll << 21)) >> 14;
    if (k == 0) reference = step;
    wanted[k] = -(step - reference);
  }
  const long long low = *std::min_element(wanted.begin(), wanted.end());
  const long long high = *std::max_element(wanted.begin(), wanted.end());
  const long long midrange = (low + high) >> 1;
  std::array<int, 16> gain{};
  for (int k = 0; k < 16; ++k) {
    gain[k] = static_cast<int>((wanted[k] - midrange) >> 12);
    expect_eq(static_cast<int32_t>(bench.read(act_reg(k, 1))), gain[k],
              name + " ACT_GAIN lane " + std::to_string(k));
  }
  bench.run_past(6090);
  const int sign = 6084 % 2 == 0 ? 1 : -1;
  expect_eq(bench.beat(6084).sample[0], front_output(sign * 100, gain[0]), name + " lane 0 output");
  expect_eq(bench.beat(6084).sample[5], front_output(sign * 104, gain[5]), name + " lane 5 output");
  expect_eq(bench.read(kSolverStatus), 0x1FE, name + " nothing held");
}

// SOLVER STATISTICS
// B and C of the first window against a calculation from the output beats.
// Nothing is held on the first window, and trim-only applies c = 0, so the
// statistics path sees the output samples in both variants.
constexpr long long kStatDiffTap[16] = {32473, -15801, 10064, -7076, 5203, -3903, 2946, -2215,
                                        1648,  -1204,  859,   -591,  389,  -239,  130,  -42};

long long clamp_to(long long value, long long low, long long high) {
  return value < low ? low : (value > high ? high : value);
}

long long rounded(long long value, int shift) { return (value + (1ll << (shift - 1))) >> shift; }

void test_solver_window(bool trim_only) {
  Bench bench(trim_only);
  const std::string name = variant(bench) + " solver window";
  uint32_t state = 12345;
  bench.source = [&](uint64_t, bdl::InBeat& in) {
    for (int k = 0; k < 16; ++k) {
      state = state * 1664525u + 1013904223u;
      in.code[k] = static_cast<int16_t>(static_cast<int>((state >> 16) % 1601) - 800);
    }
  };
  const long long start = 1024;
  bench.run_past(start + 4200);

  auto y = [&](long long n) -> long long {
    if (n < 0) return 0;
    return bench.beat(static_cast<uint64_t>(n / 16)).sample[n % 16];
  };
  auto d = [&](long long n) -> long long {
    long long a = 0;
    for (int i = 1; i <= 16; ++i) a += kStatDiffTap[i - 1] * (y(n + i) - y(n - i));
    return clamp_to((a + 16384) >> 15, -131072, 131071);
  };

  // Signed digits of every tap, lowest first
  std::vector<std::vector<int>> digits(bdl::kSolverTap.size());
  for (size_t t = 0; t < digits.size(); ++t) {
    for (long long value = bdl::kSolverTap[t], position = 0; value != 0; ++position, value >>= 1) {
      if ((value & 1) == 0) continue;
      const int sign = (value & 2) ? -1 : 1;
      value -= sign;
      digits[t].push_back(sign * static_cast<int>(position + 1));
    }
  }

  const int instants = (4096 - 18) * 2 / 256 * 256;
  expect_eq(instants, 7936, name + " N");
  long long b[16] = {}, c[16] = {};
  for (int i = 0; i < instants; ++i) {
    const long long beat = start + 9 + i / 2;
    const long long j = 16 * beat + (((i / 2) + 8 * (i % 2)) & 15);
    long long u_part[16] = {}, v_part[16] = {};
    for (int t = -96; t <= 96; ++t) {
      const long long n = j + t;
      const long long y_short = rounded(y(n), 2);
      const long long d_short = rounded(d(n), 2);
      for (const int digit : digits[static_cast<size_t>(t + 96)]) {
        const long long weight = (digit > 0 ? 1ll : -1ll) << (std::abs(digit) - 1);
        u_part[n & 15] += rounded(y_short * weight, 6);
        v_part[n & 15] += rounded(d_short * weight, 6);
      }
    }
    long long u = 0;
    for (int k = 0; k < 16; ++k) {
      u_part[k] = rounded(u_part[k], 4);
      v_part[k] = rounded(v_part[k], 4);
      u += u_part[k];
    }
    for (int k = 0; k < 16; ++k) {
      b[k] += u * rounded(u_part[k], 8) * 256;
      c[k] += u * rounded(v_part[k], 8) * 256;
    }
  }

  for (int k = 0; k < 16; ++k) {
    expect_eq(static_cast<long long>(bench.read64(stat_reg(k, 4))), b[k], name + " OOB_B lane " + std::to_string(k));
    expect_eq(static_cast<long long>(bench.read64(stat_reg(k, 5))), c[k], name + " OOB_C lane " + std::to_string(k));
    expect_eq(bench.read(0x434 + 64 * k), 0, name + " SAT lane " + std::to_string(k));
  }
}

// TIMEBASE
void test_timebase(bool trim_only) {
  Bench bench(trim_only);
  const std::string name = variant(bench) + " timebase";
  uint64_t pulse = ~0ull;
  bench.source = [&](uint64_t c, bdl::InBeat& in) { in.sysref = c >= pulse && c < pulse + 3; };

  bench.write(kReloadLo, 0x9ABCDEF7u);
  bench.write(kReloadLo + 4, 0x12345678u);
  bench.write(kSysrefCtrl, 0x11);
  expect_eq(bench.read(kSysrefCtrl), 0x11, name + " armed");
  const uint64_t first_pulse = bench.cycle() + 10;
  pulse = first_pulse;

  // A clear on the realigning cycle loses against the set
  bench.run_to(pulse);
  bench.write(kStatus, 1u << 10);
  expect_eq(bench.read(kStatus), 1u << 10, name + " REALIGN set wins");

  // Commit arming is refused up to four cycles after a realignment
  expect_eq(static_cast<long long>(bench.next_access()), static_cast<long long>(pulse + 4),
            name + " arming cycle");
  expect(!bench.write(kCommitCtrl, 2), name + " arming four cycles after realign");
  expect(bench.write(kCommitCtrl, 2), name + " arming nine cycles after realign");
  expect_eq(bench.read(kSysrefCtrl), 0x01, name + " ARM cleared");
  bench.run_past(pulse + 2);
  expect_eq(bench.beat(pulse).tuser & kTuRealign, kTuRealign, name + " realign bit");
  expect_eq(bench.beat(pulse - 1).tuser & kTuRealign, 0, name + " no realign before");
  expect_eq(bench.beat(pulse + 1).tuser & kTuRealign, 0, name + " one realign only");

  const uint64_t base = 0x123456789ABCDEF0ull;
  const uint64_t t = bench.next_access();
  expect_eq(static_cast<long long>(bench.read64(kTbCountLo)),
            static_cast<long long>(base + 16 * (t - 2 - pulse)), name + " TB_COUNT");
  expect_eq(static_cast<long long>(bench.read64(kSysrefCaptLo)), static_cast<long long>(16 * pulse),
            name + " SYSREF_CAPT");
  expect_eq(bench.read(kCounter + 4 * 8), 1, name + " REALIGN counter");

  // A continuous-mode edge off phase realigns and cancels the armed commit
  bench.write(kSysrefPeriod, 64);
  bench.write(kSysrefCtrl, 2);
  pulse = bench.cycle() + 5;
  if ((pulse - first_pulse) % 64 == 0) ++pulse;
  bench.run_past(pulse + 1);
  expect_eq(bench.beat(pulse).tuser & kTuRealign, kTuRealign, name + " continuous realign");
  expect_eq(bench.read(kCounter + 4 * 9), 1, name + " commit cancelled by realignment");
  expect_eq(bench.read(kCommitCtrl) & 3, 0, name + " nothing armed");

  // Markers at idx multiples of 2^MARKER_SHIFT
  bench.write(kMarkerShift, 5);
  bench.run_past(bench.cycle() + 4);
  const uint64_t c = bench.cycle() - 3;
  const bool marked = (bench.beat(c).tuser & kTuMarker) != 0;
  const bool next_marked = (bench.beat(c + 1).tuser & kTuMarker) != 0;
  expect(marked != next_marked, name + " marker every other beat at MARKER_SHIFT 5");
}

// CALIBRATION RESTART
void test_restart(bool trim_only) {
  Bench bench(trim_only);
  const std::string name = variant(bench) + " restart";
  bench.run_to(5500);
  const bool ok = bench.write(kCtrl, 1);
  expect(ok, name + " accepted");
  const uint64_t t = bench.last_cycle;
  bench.run_past(t + 1100);

  // Window 0 completed and counts, its update on 6083 is dropped
  expect_eq(bench.read(kWindowCount), 1, name + " WINDOW_COUNT");
  expect_eq(bench.read(kCounter + 4 * 7), 1, name + " UPDATE_DROPPED counter");
  expect_eq(bench.read(kStatus) & (1u << 15), 1u << 15, name + " UPDATE_DROPPED");
  for (uint64_t c = t; c < t + 1100; ++c) {
    const uint32_t side = bench.beat(c).tuser & (kTuUpdate | kTuWinStart);
    expect_eq(side, c == t + 1024 ? (kTuUpdate | kTuWinStart) : 0,
              name + " beat " + std::to_string(c));
  }
}

// GEAR, LEAK AND DC REMOVAL
void test_offset_gear(bool trim_only) {
  Bench bench(trim_only);
  const std::string name = variant(bench) + " offset gear";
  bench.source = [](uint64_t, bdl::InBeat& in) {
    in.code.fill(100);
    in.code[3] = 110;
  };
  bench.write(kCalCtrl, 0x0C13);
  bench.write(kCalCtrl + 4, 0x00020810);
  bench.write(kCalCtrl + 8, 1);
  const uint64_t restart = commit_now(bench, 0) + 1;

  // Gaps of 963, 903 and 783 cycles after windows of 4096
  const std::array<uint64_t, 3> update = {restart + 5059, restart + 10058, restart + 14937};
  const std::array<std::array<int, 3>, 3> expected = {{{16, 0, 16}, {20, 8, 20}, {19, 10, 19}}};
  for (int i = 0; i < 3; ++i) {
    bench.run_past(update[i]);
    expect_eq(bench.beat(update[i]).tuser & kTuUpdate, kTuUpdate, name + " update beat");
    bench.run_to(update[i] + 10);
    const std::string step = name + " update " + std::to_string(i + 1);
    expect_eq(bench.read(act_reg(0, 0)), expected[i][0], step + " lane 0");
    expect_eq(bench.read(act_reg(1, 0)), expected[i][1], step + " lane 1");
    expect_eq(bench.read(act_reg(3, 0)), expected[i][2], step + " lane 3");
  }
}

// Lane 5 rises by 1 LSB after window 0, so dm_5 moves by 65536 > 3 << 12
void test_ofs_delta(bool trim_only) {
  Bench bench(trim_only);
  const std::string name = variant(bench) + " offset delta";
  uint64_t bump = ~0ull;
  bench.source = [&](uint64_t c, bdl::InBeat& in) {
    in.code.fill(100);
    in.code[3] = 110;
    if (c >= bump) in.code[5] = 101;
  };
  bench.write(kCalCtrl + 4, 0x0808);
  const uint64_t restart = commit_now(bench, 0) + 1;
  bump = restart + 4096 + 100;

  // Window 0 advances and stores dm', windows 1 and 2 are frozen against it
  bench.run_to(restart + 5059);
  expect_eq(bench.read(kCounter + 4 * 6), 0, name + " no delta on the first window");
  bench.run_to(restart + 14937);
  expect_eq(bench.read(kCounter + 4 * 6), 2, name + " FRZ_OFS_DELTA counter");
  expect_eq(bench.read(kStatus) & (1u << 9), 1u << 9, name + " FRZ_OFS_DELTA");
}

// A restart after window 0 completes keeps its count but not its integrator step
void test_restart_discard(bool trim_only, uint64_t t) {
  Bench bench(trim_only);
  const std::string name = variant(bench) + " restart on " + std::to_string(t);
  bench.source = [](uint64_t, bdl::InBeat& in) {
    in.code.fill(100);
    in.code[3] = 110;
  };
  bench.run_to(t);
  bench.write(kCtrl, 1);
  bench.run_past(t + 1030);
  expect_eq(bench.beat(t + 1024).tuser & kTuUpdate, kTuUpdate, name + " restart update");
  expect_eq(bench.beat(t + 1025).sample[3], 1760, name + " lane 3 keeps its offset");
  expect_eq(bench.read(kWindowCount), 1, name + " WINDOW_COUNT");
  expect_eq(bench.read(kCounter + 4 * 2), 1, name + " FRZ_POWER counted");
  expect_eq(bench.read(kCounter + 4 * 7), 1, name + " update of window 0 dropped");
}

// A commit stop drops the pending update, and the next update carries its step
void test_commit_stop(bool trim_only) {
  Bench bench(trim_only);
  const std::string name = variant(bench) + " commit stop";
  bench.source = [](uint64_t, bdl::InBeat& in) {
    in.code.fill(100);
    in.code[3] = 110;
  };
  bench.run_to(5200);
  const uint64_t land = commit_now(bench, 0);
  expect_eq(bench.read(kCounter + 4 * 7), 1, name + " UPDATE_DROPPED counter");
  bench.run_past(land + 4096 + 903 + 2);
  expect_eq(bench.beat(6083).tuser & kTuUpdate, 0, name + " no update on 6083");
  expect_eq(bench.beat(land + 1).tuser & kTuWinStart, kTuWinStart, name + " restart after landing");
  const uint64_t next = land + 1 + 4096 + 903;
  expect_eq(bench.beat(next - 1).sample[3], 1760, name + " lane 3 before the next update");
  expect_eq(bench.beat(next).sample[3], 1632, name + " lane 3 carries both steps");
}

// A committed total skew far from its code clamps c and sets INT_LIMIT
void test_trim_clamp(bool trim_only) {
  Bench bench(trim_only);
  const std::string name = variant(bench) + " trim clamp";
  bench.write(skew_reg(6), 100000);
  bench.write(dtc_reg(6), 10);
  const uint64_t land = commit_now(bench, 0);
  const uint64_t fire = land - 8;

  bench.run_to(fire + 2);
  const bdl::ApbResult during = bench.access(false, act_reg(6, 3));
  expect_eq(during.rdata_mask, ~(0x7FFF000Au), name + " ACT_TRIM mask in flight");
  bench.run_to(land + 2);

  // c' = 100000 - 10 * 1510 = 84900 clamps at 32767
  expect_eq(bench.read(act_reg(6, 3)), 0x7FFF000Au, name + " ACT_TRIM");
  expect_eq(bench.read(act_reg(6, 2)), 47867, name + " ACT_SKEW");
  expect_eq(bench.read(kStatus) & 0x2, 0x2, name + " INT_LIMIT");

  // A Q commit keeps q and c, so T follows
  bench.write(kCalCtrl + 0x30, 1000);
  const uint64_t second = commit_now(bench, 0);
  bench.run_to(second + 1);
  expect_eq(bench.read(act_reg(6, 2)), 42767, name + " ACT_SKEW after a Q commit");
  expect_eq(bench.read(act_reg(6, 3)), 0x7FFF000Au, name + " ACT_TRIM after a Q commit");
}


// SKEW LOOP AND HANDOVER

// Beats alternate in sign, each lane at its own amplitude. Every beat has an
// even count in a window, so the means are zero.
void alternating_source(Bench& bench, const std::array<int, 16>& amplitude) {
  bench.source = [amplitude](uint64_t c, bdl::InBeat& in) {
    const int sign = (c % 2 == 0) ? 1 : -1;
    for (int k = 0; k < 16; ++k) in.code[k] = static_cast<int16_t>(sign * amplitude[k]);
  };
}

std::array<int, 16> flat_amplitude() {
  std::array<int, 16> amplitude{};
  amplitude.fill(100);
  return amplitude;
}

// Lanes 8 to 15 inverted and lane 7 at 104, so D_7 = 64^2 W, D_8 = 3264^2 W
// and every other D is 0. Dm = 666112 W puts E_1 to E_7 below zero and E_8 to
// E_15 above it.
std::array<int, 16> split_amplitude() {
  std::array<int, 16> amplitude{};
  for (int k = 0; k < 16; ++k) amplitude[k] = k < 8 ? 100 : -100;
  amplitude[7] = 104;
  return amplitude;
}

// The skew loop waits for a final gain gear, so these cases run in
// statistics-only mode with GAIN_EN clear, and with a skew step of 2^24. The
// commit restarts the schedule on the cycle after its landing, which moves
// every window by the returned number of cycles.
uint64_t gain_off(Bench& bench, int l_apply, uint32_t cal_ctrl = 0x0C0D) {
  bench.write(kCalCtrl, cal_ctrl);
  bench.write(kSkewStep, 0x0C18);
  bench.write(kSkewGear, 16);
  const uint64_t land = commit_now(bench, l_apply);
  return land + 1 - 1024;
}

uint32_t trim_word(int q, int c) {
  return (static_cast<uint32_t>(q) & 0xFFFFu) | (static_cast<uint32_t>(c) << 16);
}

// First update beat after the given cycle
uint64_t next_update(Bench& bench, uint64_t after) {
  uint64_t c = after + 1;
  for (;; ++c) {
    bench.run_past(c);
    if (bench.beat(c).tuser & kTuUpdate) return c;
  }
}

// The corrector steps lanes 1 to 7 down and 8 to 15 up by 2^24, the midrange
// is 0, and every digital part of 4096 hands over one code. Trim-only moves
// the same codes directly and keeps c.
void test_skew_running_sum(bool trim_only) {
  Bench bench(trim_only);
  const std::string name = variant(bench) + " skew running sum";
  alternating_source(bench, split_amplitude());
  bench.write(kLApply, 20);
  const uint64_t shift = gain_off(bench, 20);

  // Window 0 ends on 5119 + shift and its update lands on 6083 + shift
  const uint64_t land = 6083 + shift;
  bench.run_to(land - 1);
  const bdl::ApbResult before = bench.access(false, act_reg(6, 3));
  const uint32_t moved6 = trim_only ? trim_word(-1, 0) : trim_word(-1, -2586);
  expect_eq(before.rdata_mask, ~(trim_word(0, 0) ^ moved6),
            name + " ACT_TRIM lane 6 mask before landing");
  bench.run_to(land + 2);
  expect_eq(bench.read(kStatus) & 0x3F8u, 0, name + " no freeze");
  expect_eq(static_cast<long long>(bench.read64(stat_reg(0, 2))), 0, name + " MSD_0");
  expect_eq(static_cast<long long>(bench.read64(stat_reg(7, 2))), 16777216, name + " MSD_7");
  expect_eq(static_cast<long long>(bench.read64(stat_reg(8, 2))), 43637538816LL, name + " MSD_8");

  for (int k = 0; k < 16; ++k) {
    const std::string lane = name + " lane " + std::to_string(k);
    const int q = k == 0 ? 0 : (k < 8 ? -1 : 1);
    const int c = trim_only ? 0 : q * 2586;
    const bdl::ApbResult trim = bench.access(false, act_reg(k, 3));
    expect_eq(trim.rdata_mask, ~0u, lane + " ACT_TRIM fixed after landing");
    expect_eq(trim.rdata, trim_word(q, c), lane + " ACT_TRIM");
  }
  expect_eq(bench.read(act_reg(8, 2)), trim_only ? 1510 : 4096, name + " ACT_SKEW lane 8");

  // Strobes at E_{X - L_apply} with the new codes
  for (uint64_t t = land - 4000; t < land + 2; ++t) {
    const bdl::DtcDrive& drive = bench.dtc(t);
    expect_eq(drive.update, t == land - 20 ? 0xFFFE : 0, name + " strobe on " + std::to_string(t));
  }
  expect_eq(bench.dtc(land - 20).code[6], -1, name + " DTC code lane 6");
  expect_eq(bench.dtc(land - 20).code[8], 1, name + " DTC code lane 8");
  expect_eq(bench.dtc(land + 1).code[0], 0, name + " DTC code lane 0");
  if (!trim_only) return;

  // The error keeps its sign, so trim-only goes on seeking one code an update
  const uint64_t second = next_update(bench, land);
  bench.run_past(second + 2);
  for (uint64_t t = land + 1; t <= second; ++t) {
    expect_eq(bench.dtc(t).update, t == second - 20 ? 0xFFFE : 0,
              name + " second strobe on " + std::to_string(t));
  }
  expect_eq(bench.dtc(second - 20).code[3], -2, name + " lane 3 second code");
  expect_eq(bench.dtc(second - 20).code[12], 2, name + " lane 12 second code");
  expect_eq(bench.read(act_reg(12, 2)), 3020, name + " ACT_SKEW lane 12");
}

// Every lane's error is below zero because only D_0 (lane 15 against the
// next beat) is large, so lanes 1 to 15 step down by 2^24, the midrange
// -2^23 lifts every lane by 2048, and each lane then hands over one code
// towards its own sign
void test_skew_recentre() {
  Bench bench(false);
  const std::string name = "skew re-centring";
  alternating_source(bench, flat_amplitude());
  const uint64_t shift = gain_off(bench, 0);
  bench.run_to(6090 + shift);

  for (int k = 0; k < 16; ++k) {
    const std::string lane = name + " lane " + std::to_string(k);
    const int total = k == 0 ? 2048 : -2048;
    expect_eq(bench.read(act_reg(k, 2)), static_cast<uint32_t>(total), lane + " ACT_SKEW");
    const uint32_t trim = k == 0 ? trim_word(1, 538) : trim_word(-1, -538);
    expect_eq(bench.read(act_reg(k, 3)), trim, lane + " ACT_TRIM");
  }
  expect_eq(bench.dtc(6083 + shift).update, 0xFFFF, name + " every lane strobed");
  expect_eq(bench.dtc(6083 + shift).code[13], -1, name + " lane 13 code");
  expect_eq(bench.dtc(6083 + shift).code[0], 1, name + " lane 0 code");
  expect_eq(bench.read(kStatus) & 0x6u, 0, name + " no INT_LIMIT or TRIM_LIMIT");
}

// Any overrange freezes every lane of the skew loop, because Dm takes them all
void test_skew_overrange(bool trim_only) {
  Bench bench(trim_only);
  const std::string name = variant(bench) + " skew overrange";
  const std::array<int, 16> amplitude = split_amplitude();
  bench.source = [amplitude](uint64_t c, bdl::InBeat& in) {
    const int sign = (c % 2 == 0) ? 1 : -1;
    for (int k = 0; k < 16; ++k) in.code[k] = static_cast<int16_t>(sign * amplitude[k]);
    if (c == 4000) in.ovr = 1u << 11;
  };
  const uint64_t shift = gain_off(bench, 0);
  bench.run_to(6083 + shift + 4);
  expect_eq(bench.read(kStatus) & 0x8u, 0x8u, name + " FRZ_OVR");
  for (int k = 0; k < 16; ++k) {
    expect_eq(bench.read(act_reg(k, 3)), 0, name + " lane " + std::to_string(k) + " held");
  }
  for (uint64_t t = 2; t < 6083 + shift; ++t) {
    expect_eq(bench.dtc(t).update, 0, name + " no strobe on " + std::to_string(t));
  }
}

// TRIM-ONLY BRACKET AND HOLD

// A tone sampled late by tau - q step on every lane, with one code worth
// 0.004 of a sample period (556 fs) so that the error of a fraction of a step
// is far above the quantization. The DTC applies a strobed code L_apply = 2 cycles on.
class DelayedTone {
 public:
  explicit DelayedTone(Bench& bench) : bench_(bench) {
    bench.source = [this](uint64_t c, bdl::InBeat& in) {
      if (c >= 2) {
        const bdl::DtcDrive& drive = bench_.dtc(c - 2);
        for (int k = 0; k < 16; ++k) {
          if ((drive.update >> k) & 1u) applied[k] = drive.code[k];
        }
      }
      for (int k = 0; k < 16; ++k) {
        const double t = 16.0 * static_cast<double>(c) + k + (tau[k] - applied[k]) * 0.004;
        const double x = 1500.0 * std::sin(2.0 * 3.14159265358979 * 0.1234567 * t);
        in.code[k] = static_cast<int16_t>(std::lround(x));
      }
    };
  }

  std::array<double, 16> tau{};  // in codes
  std::array<int, 16> applied{};

  int relative(int lane) const { return applied[lane] - applied[0]; }

 private:
  Bench& bench_;
};

// Runs updates and returns how many of them strobed a DTC
int run_updates(Bench& bench, int count) {
  int strobed = 0;
  uint64_t from = bench.cycle();
  for (int i = 0; i < count; ++i) {
    const uint64_t land = next_update(bench, from);
    bench.run_past(land + 4);
    if (bench.dtc(land - 2).update != 0) ++strobed;
    from = land;
  }
  return strobed;
}

// Lane 5 is 10.3 codes late, so it seeks up, holds at 10 (error 0.3 against
// 0.7 at 11) and stays. Moved to 11.9 it steps to 11 once the error has grown
// past the one recorded at 11 for TRIM_HOLD windows, seeks on to 12 and holds
// there (0.1 against 0.9).
void test_trim_bracket() {
  Bench bench(true);
  const std::string name = "trim-only bracket";
  DelayedTone tone(bench);
  tone.tau[5] = 10.3;
  bench.write(kLApply, 2);
  gain_off(bench, 2, 0x0C0C);

  run_updates(bench, 20);
  expect_eq(tone.relative(5), 10, name + " lane 5 settles at 10");
  for (int k = 1; k < 16; ++k) {
    if (k != 5) expect_eq(tone.relative(k), 0, name + " lane " + std::to_string(k) + " at 0");
  }
  expect_eq(run_updates(bench, 30), 0, name + " no strobe once settled");
  expect_eq(tone.relative(5), 10, name + " lane 5 still at 10");
  expect_eq(static_cast<int32_t>(bench.read(act_reg(5, 2))), tone.applied[5] * 1510,
            name + " ACT_SKEW is q Q");

  // Jump to 11.9: four windows at 10, then one each at 11 and 12
  tone.tau[5] = 11.9;
  std::vector<int> path;
  for (int i = 0; i < 20; ++i) {
    run_updates(bench, 1);
    path.push_back(tone.relative(5));
  }
  expect_eq(path[2], 10, name + " lane 5 holds 10 for three more windows");
  expect_eq(path[3], 11, name + " lane 5 steps to 11 on the fourth");
  expect_eq(path[4], 12, name + " lane 5 seeks on to 12");
  expect_eq(path.back(), 12, name + " lane 5 stays at 12");

  // A DTC commit returns the lane to seek, which climbs back
  const int code = tone.applied[5];
  bench.write(dtc_reg(5), static_cast<uint32_t>(code - 3) & 0x7Fu);
  commit_now(bench, 2);
  run_updates(bench, 2);
  expect_eq(tone.relative(5), 12 - 3 + 2, name + " lane 5 seeks one code an update");
  run_updates(bench, 5);
  expect_eq(tone.relative(5), 12, name + " lane 5 back at 12 after the commit");

  // Calibration restart keeps every code and strobes nothing
  const std::array<int, 16> held = tone.applied;
  expect(bench.write(kCtrl, 1), name + " restart accepted");
  const uint64_t restart = bench.last_cycle;
  bench.run_past(restart + 1030);
  for (uint64_t t = restart; t < restart + 1030; ++t) {
    expect_eq(bench.dtc(t).update, 0, name + " no strobe after restart on " + std::to_string(t));
  }
  expect(tone.applied == held, name + " codes kept by the restart");
  run_updates(bench, 6);
  expect_eq(tone.relative(5), 12, name + " lane 5 at 12 after the restart");
}

// The split pattern never reverses, so lanes 8 to 15 seek up to +63 and lanes
// 1 to 7 down to -64. The next steps are refused with TRIM_LIMIT. With
// TRIM_EN clear nothing moves at all.
void test_trim_limits() {
  Bench bench(true);
  const std::string name = "trim-only code limits";
  alternating_source(bench, split_amplitude());
  gain_off(bench, 0);
  uint64_t land = next_update(bench, bench.cycle());
  for (int i = 1; i < 63; ++i) land = next_update(bench, land);
  bench.run_past(land + 2);
  expect_eq(bench.dtc(land).code[9], 63, name + " lane 9 at +63");
  expect_eq(bench.dtc(land).code[2], -63, name + " lane 2 at -63");
  expect_eq(bench.read(kStatus) & 0x4u, 0, name + " no TRIM_LIMIT yet");

  land = next_update(bench, land);
  bench.run_past(land + 2);
  expect_eq(bench.dtc(land).update, 0x00FE, name + " only lanes 1 to 7 strobed");
  expect_eq(bench.dtc(land).code[2], -64, name + " lane 2 at -64");
  expect_eq(bench.read(kStatus) & 0x4u, 0x4u, name + " TRIM_LIMIT");
  bench.write(kStatus, 0x4u);
  land = next_update(bench, land);
  bench.run_past(land + 2);
  expect_eq(bench.dtc(land).update, 0, name + " no strobe at both limits");
  expect_eq(bench.read(kStatus) & 0x4u, 0x4u, name + " TRIM_LIMIT again");
  expect_eq(bench.read(act_reg(9, 3)), trim_word(63, 0), name + " lane 9 ACT_TRIM");

  Bench off(true);
  alternating_source(off, split_amplitude());
  const uint64_t shift = gain_off(off, 0, 0x0C05);
  off.run_past(3 * 6083 + shift);
  for (uint64_t t = 2; t < 3 * 6083 + shift; ++t) {
    expect_eq(off.dtc(t).update, 0, name + " TRIM_EN clear, no strobe on " + std::to_string(t));
  }
  expect_eq(off.read(act_reg(9, 3)), 0, name + " TRIM_EN clear, lane 9 held");
}

// A commit armed after window 0 drops its update, so trim-only takes no
// decision for it. The first step comes with the next update and is one code.
void test_trim_dropped() {
  Bench bench(true);
  const std::string name = "trim-only dropped update";
  alternating_source(bench, split_amplitude());
  const uint64_t shift = gain_off(bench, 0);
  bench.run_to(5200 + shift);
  const uint64_t land = commit_now(bench, 0);
  expect_eq(bench.read(kCounter + 4 * 7), 1, name + " UPDATE_DROPPED counter");
  bench.run_past(land + 2);
  for (uint64_t t = 2; t <= land + 2; ++t) {
    expect_eq(bench.dtc(t).update, 0, name + " no strobe on " + std::to_string(t));
  }
  const uint64_t next = next_update(bench, land);
  bench.run_past(next + 2);
  expect_eq(bench.dtc(next).update, 0xFFFE, name + " first strobe");
  expect_eq(bench.dtc(next).code[3], -1, name + " lane 3 one code down");
  expect_eq(bench.dtc(next).code[12], 1, name + " lane 12 one code up");
}

// Lane 8 starts at q = -20 and c = 32000 (T = 1800) with TRIM_EN clear. It
// steps to 5896 and lanes 1 to 7 to -4096, the midrange 900 comes off, and
// lane 8 wants c = 4996 + 30200, which clamps.
void test_skew_clamp_limit() {
  Bench bench(false);
  const std::string name = "skew c clamp";
  alternating_source(bench, split_amplitude());
  bench.write(kCalCtrl, 0x0C05);
  bench.write(kSkewStep, 0x0C18);
  bench.write(skew_reg(8), 1800);
  bench.write(dtc_reg(8), static_cast<uint32_t>(-20));
  const uint64_t restart = commit_now(bench, 0) + 1;
  bench.run_to(restart + 10);
  expect_eq(bench.read(act_reg(8, 3)), trim_word(-20, 32000), name + " ACT_TRIM after commit");
  expect_eq(bench.read(kStatus) & 0x2u, 0, name + " no INT_LIMIT from the commit");

  const uint64_t land = restart + 5059;
  bench.run_to(land + 2);
  expect_eq(bench.read(act_reg(8, 3)), trim_word(-20, 32767), name + " ACT_TRIM lane 8");
  expect_eq(bench.read(act_reg(8, 2)), 2567, name + " ACT_SKEW lane 8");
  expect_eq(bench.read(act_reg(6, 2)), static_cast<uint32_t>(-4996), name + " ACT_SKEW lane 6");
  expect_eq(bench.read(act_reg(0, 2)), static_cast<uint32_t>(-900), name + " ACT_SKEW lane 0");
  expect_eq(bench.read(kStatus) & 0x6u, 0x2u, name + " INT_LIMIT without TRIM_LIMIT");
  for (uint64_t t = restart; t <= land; ++t) {
    expect_eq(bench.dtc(t).update, 0, name + " no strobe on " + std::to_string(t));
  }
}

// A start exponent of 31 with lanes 1 to 7 at T = -32768 and 8 to 15 at
// 20000 (TRIM_EN clear). The steps saturate both groups at 32 bits, so the
// midrange is -1 integrator LSB and lane 0 keeps c = 0. Without the
// saturation the midrange would be -6384 and lane 0 would move.
void test_skew_saturation() {
  Bench bench(false);
  const std::string name = "skew integrator saturation";
  alternating_source(bench, split_amplitude());
  bench.write(kCalCtrl, 0x0C05);
  bench.write(0x094, 0x0C1F);
  for (int k = 1; k < 16; ++k) bench.write(skew_reg(k), (k < 8 ? -32768 : 20000) & 0xFFFFF);
  const uint64_t restart = commit_now(bench, 0) + 1;
  bench.run_to(restart + 10);
  bench.write(kStatus, ~0u);
  expect_eq(bench.read(act_reg(9, 2)), 20000, name + " ACT_SKEW lane 9 after commit");

  bench.run_to(restart + 5059 + 2);
  expect_eq(bench.read(act_reg(0, 3)), trim_word(0, 0), name + " lane 0 keeps c = 0");
  expect_eq(bench.read(act_reg(3, 3)), trim_word(0, -32768), name + " lane 3 at the low clamp");
  expect_eq(bench.read(act_reg(12, 3)), trim_word(0, 32767), name + " lane 12 at the high clamp");
  expect_eq(bench.read(kStatus) & 0x2u, 0x2u, name + " INT_LIMIT");
}

// Lane 5 is committed to T = 2000 at code 0 on a constant input, so the loop
// is frozen and the first update hands over: q = 1, c = 490. An impulse on
// lane 4 gives lane 5 d = -15728 on the beats X - 1 and X. In hybrid mode
// trim-only hands over by the same rule.
void test_handover(bool trim_only) {
  const std::string name = std::string(trim_only ? "trim-only" : "corrector") + " handover";
  const uint32_t old_word = trim_word(0, 2000);
  const uint32_t new_word = trim_word(1, 490);
  const uint32_t in_flight = ~(old_word ^ new_word);

  // Reads acting from three cycles after the window's last beat up to X + 1
  // may see either word. One read per run, each on its own cycle.
  for (int probe = 0; probe < 6; ++probe) {
    Bench bench(trim_only);
    uint64_t land = ~0ull;
    bench.source = [&](uint64_t c, bdl::InBeat& in) {
      if (c + 1 == land || c == land) in.code[4] = 1000;
    };
    bench.write(kLApply, 7);
    bench.write(skew_reg(5), 2000);
    const uint64_t restart = commit_now(bench, 7) + 1;
    land = restart + 5059;
    const uint64_t last_beat = restart + 4095;
    const std::array<uint64_t, 6> when = {last_beat + 2, last_beat + 3, last_beat + 4,
                                          land,          land + 1,      land + 2};
    const std::array<const char*, 6> label = {"the last beat + 2", "the last beat + 3",
                                              "the last beat + 4", "X", "X + 1", "X + 2"};
    bench.run_to(when[probe]);
    const bdl::ApbResult result = bench.access(false, act_reg(5, 3));
    const bool either = probe >= 2 && probe <= 4;
    expect_eq(result.rdata_mask, either ? in_flight : ~0u,
              name + " mask on " + label[probe]);
    if (probe == 5) expect_eq(result.rdata, new_word, name + " ACT_TRIM");
  }
}

void test_handover_refused(bool trim_only) {
  Bench bench(trim_only);
  const std::string name = variant(bench) + " refused handover";
  const int total = 63 * 1510 + 1500;
  bench.write(skew_reg(2), static_cast<uint32_t>(total));
  bench.write(dtc_reg(2), 63);
  bench.write(skew_reg(3), static_cast<uint32_t>(-63 * 1510 - 1500));
  bench.write(dtc_reg(3), static_cast<uint32_t>(-63));
  const uint64_t restart = commit_now(bench, 0) + 1;
  const uint64_t land = restart + 5059;
  bench.run_to(restart + 10);
  bench.write(kStatus, ~0u);

  bench.run_to(land - 3);
  expect_eq(bench.read(kStatus) & 0x4u, 0, name + " TRIM_LIMIT not before the decision");
  expect_eq(bench.read(kStatus) & 0x4u, 0x4u, name + " TRIM_LIMIT after it");
  bench.run_to(land + 2);
  expect_eq(bench.read(act_reg(2, 3)), trim_word(63, 1500), name + " lane 2 keeps code +63");
  expect_eq(bench.read(act_reg(3, 3)), trim_word(-64, 10), name + " lane 3 steps from -63");
  for (uint64_t t = restart; t <= land; ++t) {
    const uint16_t want = t == land ? 1u << 3 : 0;
    expect_eq(bench.dtc(t).update, want, name + " strobe on " + std::to_string(t));
  }
}

// SOLVER REGISTERS AND MOMENT CLEAR
// Solver registers at reset and their field masks
void test_solver_registers(bool trim_only) {
  Bench bench(trim_only);
  const std::string name = variant(bench) + " solver registers";
  const std::array<std::pair<uint16_t, uint32_t>, 7> reset = {{{kCalCtrl, 0x0C2F},
                                                               {kGainStep, 0x0C15},
                                                               {0x090, 32},
                                                               {kSkewStep, 0x0F16},
                                                               {kSkewGear, 32},
                                                               {kSolverCfg, 0x08660A0F},
                                                               {kSolverStatus, 0}}};
  for (const auto& [addr, value] : reset) expect_eq(bench.read(addr), value, name + " reset " + std::to_string(addr));
  expect(bench.write(kSolverCfg, ~0u), name + " SOLVER_CFG write");
  expect_eq(bench.read(kSolverCfg), 0xFFF73F3F, name + " SOLVER_CFG fields");
  expect_eq(bench.read(0x070), 1u << 14, name + " SOLVER_CFG dirty bit");
  expect(bench.write(kCalCtrl, 0x0CFF), name + " CAL_CTRL write");
  expect_eq(bench.read(kCalCtrl), 0x0C7F, name + " CAL_CTRL fields");
  expect(!bench.write(kSolverStatus, 0), name + " SOLVER_STATUS is read-only");
}

// Patterns fall back until the moment average holds WARM_UP windows, which
// on broadband input is the only fallback. A commit that lands CAL_CTRL
// clears the average, and the count starts again.
int fallback_windows(Bench& bench, int windows, uint64_t* from) {
  int count = 0;
  for (int w = 0; w < windows; ++w) {
    const uint64_t land = next_update(bench, *from);
    bench.run_to(land + 2);
    const uint32_t status = bench.read(kSolverStatus);
    expect(status == 0 || status == 0x1FE, "SOLVER_STATUS all or nothing, got " + std::to_string(status));
    if (status == 0x1FE) ++count;
    *from = land;
  }
  return count;
}

void test_solver_clear(bool trim_only) {
  Bench bench(trim_only);
  const std::string name = variant(bench) + " moment clear";
  uint32_t state = 777;
  bench.source = [&](uint64_t, bdl::InBeat& in) {
    for (int k = 0; k < 16; ++k) {
      state = state * 1664525u + 1013904223u;
      in.code[k] = static_cast<int16_t>(static_cast<int>((state >> 16) % 1601) - 800);
    }
  };
  uint64_t from = 0;
  expect_eq(fallback_windows(bench, 10, &from), 7, name + " windows falling back after reset");
  bench.write(kCalCtrl, 0x0C2F);
  const uint64_t land = commit_now(bench, 0);
  from = land;
  expect_eq(fallback_windows(bench, 10, &from), 7, name + " windows falling back after the commit");
}

// BAND TEST
// Every averaged P0_m must reach (sum of the averaged P0) >>> 7. With one
// band at 7000 and the others making the sum 896,000 the band is just at
// the threshold, and at 6999 just under it, for each band in turn. The
// same at the top of the 56-bit range, where the sum takes 58 bits.
void test_band_threshold() {
  const std::string name = "band test";
  for (int m = 1; m <= 8; ++m) {
    const std::string band = name + " band " + std::to_string(m);
    std::array<int64_t, 9> p0{};
    for (int n = 1; n <= 8; ++n) p0[n] = 127000;
    p0[m] = 7000;
    expect(bdl::every_band_filled(p0), band + " at 7000 of 896,000");
    p0[m] = 6999;
    p0[m % 8 + 1] = 127001;
    expect(!bdl::every_band_filled(p0), band + " at 6999 of 896,000");

    const int64_t top = (int64_t{1} << 55) - 1;
    for (int n = 1; n <= 8; ++n) p0[n] = top;
    p0[m] = 1985839205769667;
    expect(bdl::every_band_filled(p0), band + " just at the threshold under full bands");
    p0[m] = 1985839205769666;
    expect(!bdl::every_band_filled(p0), band + " just under the threshold under full bands");
  }
  std::array<int64_t, 9> full{};
  for (int n = 1; n <= 8; ++n) full[n] = (int64_t{1} << 55) - 1;
  expect(bdl::every_band_filled(full), name + " every band at the top");
}

// RESOLUTION TEST
// Q[m] and R[m] of the fallback tests, pattern m's threshold shifts below
// DET_SHIFT
constexpr std::array<int, 9> kCondition = {0, 3, 4, 4, 4, 4, 4, 4, 4};
constexpr std::array<int, 9> kResolution = {0, 0, 2, 2, 3, 4, 5, 7, 9};
constexpr int kDetShift = 15;
constexpr int kP2Shift = 10;

// Averaged moments with p1 = 0 and the given P0 and P2 in every pattern
bdl::Moments flat_moments(int64_t p0, int64_t p2) {
  bdl::Moments average;
  for (int m = 1; m <= 8; ++m) {
    average.p0[m] = p0;
    average.p2[m] = p2;
  }
  return average;
}

// p1 of pattern m in the real part for even m and the imaginary part for odd
// m, and the other part
int64_t& p1_main(bdl::Moments& average, int m) { return m % 2 == 0 ? average.p1_re[m] : average.p1_im[m]; }
int64_t& p1_other(bdl::Moments& average, int m) { return m % 2 == 0 ? average.p1_im[m] : average.p1_re[m]; }

// With t = DET_SHIFT - R[m] and r = 2^22 - 2^(25 - t), pattern m takes
// p0 = p1 = r and p2 = 2^22, so det = r 2^(25 - t). Every P0 is r, so C0 = 8r
// and the bound is (2^22 8r) >> t, det exactly. A 1 in the other part of p1
// takes det one below. The other patterns have p2 = r and p1 = 0, so they
// pass with det = r^2 against 8r^2 >> t. Every sum is scaled by 2^20, which
// the normalizing shifts take off again. For pattern 1, sigma = 8 p0 and
// R[1] = Q[1] - 3 put the conditioning bound (p0 p2) >> 12 on det as well, so
// one below leaves pattern 1 unconditioned and every pattern falls back.
void test_resolution_threshold() {
  const std::string name = "resolution test";
  for (int m = 1; m <= 8; ++m) {
    const std::string pattern = name + " pattern " + std::to_string(m);
    const int t = kDetShift - kResolution[m];
    const int64_t root = (int64_t{1} << 22) - (int64_t{1} << (25 - t));
    bdl::Moments at = flat_moments(root << 20, root << 20);
    at.p2[m] = int64_t{1} << 42;
    p1_main(at, m) = root << 20;
    bdl::Moments under = at;
    p1_other(under, m) = int64_t{1} << 20;

    const bdl::BandSums sums = bdl::band_sums(at);
    expect_eq(static_cast<long long>(sums.capped_p0), (8 * root) << 20, pattern + " C0");
    const bdl::PatternTest test = bdl::pattern_test(at, sums.capped_p0, m, kDetShift);
    expect_eq(test.moments.shift, 20, pattern + " s_m");
    expect_eq(test.sigma, 8 * root, pattern + " sigma");
    expect_eq(test.bound, root << (25 - t), pattern + " bound");
    expect_eq(test.det, root << (25 - t), pattern + " det at the bound");
    expect_eq(bdl::pattern_test(under, sums.capped_p0, m, kDetShift).det, (root << (25 - t)) - 1,
              pattern + " det one below");

    expect_eq(test.condition, (root << 22) >> (kDetShift - kCondition[m]), pattern + " conditioning bound");
    expect(test.conditioned, pattern + " conditioned at the bound");

    const int alone = m == 1 ? 0x1FE : 1 << m;
    expect_eq(bdl::fallback_bits(at, true, kDetShift, kP2Shift), 0, pattern + " at the bound");
    expect_eq(bdl::fallback_bits(under, true, kDetShift, kP2Shift), alone, pattern + " one below");
    expect_eq(bdl::fallback_bits(at, false, kDetShift, kP2Shift), 0x1FE, pattern + " during the warm-up");
  }
}

// Pattern 1 alone on its resolution test. With a = 2^22 - 2^11, pattern 1
// takes p0 = p1 = a and p2 = 2^22, so det = a 2^11. Pattern 2 takes P0 = 11a
// and the six others 2a, so S0 = 24a, the cap 3a and C0 = 16a. The
// resolution bound (2^22 16a) >> 15 is det exactly and the conditioning
// bound (2^22 a) >> 12 half of it, so det one below falls back on pattern 1
// only. Every sum is scaled by 2^20.
void test_resolution_pattern_one() {
  const std::string name = "resolution test pattern 1 under a conditioned det";
  const int64_t a = (int64_t{1} << 22) - (int64_t{1} << 11);
  bdl::Moments at = flat_moments((2 * a) << 20, int64_t{1} << 42);
  at.p0[1] = a << 20;
  at.p1_im[1] = a << 20;
  at.p0[2] = (11 * a) << 20;
  bdl::Moments under = at;
  under.p1_re[1] = int64_t{1} << 20;

  const bdl::BandSums sums = bdl::band_sums(at);
  expect_eq(static_cast<long long>(sums.capped_p0), (16 * a) << 20, name + " C0");
  const bdl::PatternTest test = bdl::pattern_test(at, sums.capped_p0, 1, kDetShift);
  expect_eq(test.sigma, 16 * a, name + " sigma");
  expect_eq(test.det, a << 11, name + " det");
  expect_eq(test.bound, a << 11, name + " resolution bound");
  expect_eq(test.condition, a << 10, name + " conditioning bound");
  const bdl::PatternTest below = bdl::pattern_test(under, sums.capped_p0, 1, kDetShift);
  expect(below.conditioned && !below.resolved, name + " det one below conditioned, not resolved");
  expect_eq(bdl::fallback_bits(at, true, kDetShift, kP2Shift), 0, name + " at the bound");
  expect_eq(bdl::fallback_bits(under, true, kDetShift, kP2Shift), 0x002, name + " one below falls back alone");
}

// The case above with the P0 moved between patterns: the next pattern d
// takes 28r and the six others r/2. S0 is 32r, the cap 4r, and C0 again 8r,
// so pattern m stays exactly at its bound. Against S0 its bound would be
// four times higher. Pattern 1 one below is again unconditioned.
void test_resolution_capped() {
  const std::string name = "capped C0";
  for (int m = 1; m <= 8; ++m) {
    const std::string pattern = name + " pattern " + std::to_string(m);
    const int t = kDetShift - kResolution[m];
    const int64_t root = (int64_t{1} << 22) - (int64_t{1} << (25 - t));
    const int dominant = m % 8 + 1;
    bdl::Moments at = flat_moments((root / 2) << 16, root << 16);
    at.p0[m] = root << 16;
    at.p2[m] = int64_t{1} << 38;
    p1_main(at, m) = root << 16;
    at.p0[dominant] = (28 * root) << 16;
    bdl::Moments under = at;
    p1_other(under, m) = int64_t{1} << 16;

    const bdl::BandSums sums = bdl::band_sums(at);
    expect_eq(static_cast<long long>(sums.p0), (32 * root) << 16, pattern + " S0");
    expect_eq(static_cast<long long>(sums.capped_p0), (8 * root) << 16, pattern + " C0");
    const bdl::PatternTest test = bdl::pattern_test(at, sums.capped_p0, m, kDetShift);
    expect_eq(test.sigma, 8 * root, pattern + " sigma");
    expect_eq(test.det, test.bound, pattern + " det at the bound");
    expect(test.det < ((int64_t{1} << 22) * 32 * root) >> t, pattern + " under the bound of S0");
    const int alone = m == 1 ? 0x1FE : 1 << m;
    expect_eq(bdl::fallback_bits(at, true, kDetShift, kP2Shift), 0, pattern + " at the bound");
    expect_eq(bdl::fallback_bits(under, true, kDetShift, kP2Shift), alone, pattern + " one below");
  }
}

// sigma_m stops at 2^31 - 1. At t = 12, pattern m with p0 = 2^19, p1 = 32
// and p2 = 2^22 has det = 2^41 - 2^10, which is (2^22 (2^31 - 1)) >> 12.
// Its sums are scaled by 2^5, so C0 = 2^36 gives sigma = 2^31 before the
// clamp. Whenever every band holds input, C0 >> s_m stays under 2^30, so
// the clamp can only act on a pattern that falls back on the band test.
void test_resolution_sigma_limit() {
  const std::string name = "sigma limit";
  const int64_t bound = (int64_t{1} << 41) - (int64_t{1} << 10);
  for (int m = 1; m <= 8; ++m) {
    const std::string pattern = name + " pattern " + std::to_string(m);
    const int det_shift = kResolution[m] + 12;
    bdl::Moments at;
    at.p0[m] = int64_t{1} << 24;
    at.p1_re[m] = int64_t{32} << 5;
    at.p2[m] = int64_t{1} << 27;
    bdl::Moments under = at;
    under.p1_im[m] = int64_t{1} << 5;

    for (const int exponent : {36, 50}) {
      const std::string when = pattern + " C0 2^" + std::to_string(exponent);
      const uint64_t c0 = uint64_t{1} << exponent;
      const bdl::PatternTest test = bdl::pattern_test(at, c0, m, det_shift);
      expect_eq(test.moments.shift, 5, when + " s_m");
      expect_eq(test.sigma, (int64_t{1} << 31) - 1, when + " sigma");
      expect_eq(test.bound, bound, when + " bound");
      expect(test.resolved, when + " det at the bound");
      expect(!bdl::pattern_test(under, c0, m, det_shift).resolved, when + " det one below");
    }

    // Just under the clamp the bound drops by 2^10, so one below passes
    const bdl::PatternTest below = bdl::pattern_test(under, ((uint64_t{1} << 31) - 2) << 5, m, det_shift);
    expect_eq(below.sigma, (int64_t{1} << 31) - 2, pattern + " sigma under the clamp");
    expect_eq(below.bound, (int64_t{1} << 41) - (int64_t{1} << 11), pattern + " bound under the clamp");
    expect(below.resolved, pattern + " det one below, sigma under the clamp");
  }
}

// DET_SHIFT at or below R[m] leaves a shift of 0, so det must reach p2 sigma.
// Pattern m takes P0 = 9y, p1 = 0 and p2 = 2^22, and the others P0 = P2 = y
// with y = 2^19: S0 = 16y, the cap 2y, C0 = 9y, and det = p2 sigma exactly.
// The others have det = y^2 against 9y^2 >> t and pass from t = 4 on. det
// one below is also under p0 p2, the conditioning bound while DET_SHIFT <=
// Q[m], and every pattern falls back there.
void test_resolution_no_shift() {
  const std::string name = "resolution without shift";
  constexpr int64_t y = int64_t{1} << 19;
  for (int m = 1; m <= 8; ++m) {
    const std::string pattern = name + " pattern " + std::to_string(m);
    bdl::Moments at = flat_moments(y, y);
    at.p0[m] = 9 * y;
    at.p2[m] = int64_t{1} << 22;
    bdl::Moments under = at;
    under.p1_im[m] = 1;
    expect_eq(static_cast<long long>(bdl::band_sums(at).capped_p0), 9 * y, pattern + " C0");

    for (int det_shift = 0; det_shift <= kResolution[m] + 1; ++det_shift) {
      const std::string when = pattern + " DET_SHIFT " + std::to_string(det_shift);
      unsigned others = 0;
      for (int n = 1; n <= 8; ++n) {
        if (n != m && det_shift - kResolution[n] < 4) others |= 1u << n;
      }
      const unsigned own = det_shift <= kResolution[m] ? 1u << m : 0u;
      const unsigned below = det_shift <= kCondition[m] ? 0x1FEu : others | own;
      expect_eq(bdl::fallback_bits(at, true, det_shift, kP2Shift), others, when + " det = p2 sigma");
      expect_eq(bdl::fallback_bits(under, true, det_shift, kP2Shift), below, when + " det one below");
    }
  }
}

// Pattern m with P0 = 2^30 and P2 = 255 has s_m = 8 and p2 = 0, so det = 0
// reaches both its bounds of 0 and only p2 > 0 and p0 p2 > 0 fail. The
// conditioning test makes every pattern fall back. P2_SHIFT 63 keeps the P2
// test out. At P2 = 256, p2 = 1 and the pattern passes.
void test_resolution_empty_p2() {
  const std::string name = "p2 = 0";
  for (int m = 1; m <= 8; ++m) {
    const std::string pattern = name + " pattern " + std::to_string(m);
    bdl::Moments average = flat_moments(int64_t{1} << 30, int64_t{1} << 30);
    average.p2[m] = 255;
    const bdl::PatternTest test = bdl::pattern_test(average, bdl::band_sums(average).capped_p0, m, kDetShift);
    expect_eq(test.moments.p2, 0, pattern + " p2");
    expect_eq(test.det, 0, pattern + " det");
    expect_eq(test.bound, 0, pattern + " bound");
    expect_eq(test.condition, 0, pattern + " conditioning bound");
    expect(!test.resolved && !test.conditioned, pattern + " neither resolved nor conditioned");
    expect_eq(bdl::fallback_bits(average, true, kDetShift, 63), 0x1FE, pattern + " every pattern falls back");
    average.p2[m] = 256;
    expect_eq(bdl::fallback_bits(average, true, kDetShift, 63), 0, pattern + " p2 = 1");
  }
}

// Every pattern at P0 = P2 = 2^22 and p1 = 0 except band n at P0 = v. The
// band test needs v >= (7 2^22 + v) >> 7, so 231,182 just passes and 231,181
// fails. There S0 = 29,591,309, the cap 3,698,913, C0 = 26,123,572, and every
// pattern passes its own tests, pattern n because 231,181 2^t >= C0 for
// t >= 7, but every pattern falls back.
void test_band_common() {
  const std::string name = "band test common";
  for (int n = 1; n <= 7; ++n) {
    const std::string band = name + " band " + std::to_string(n);
    bdl::Moments average = flat_moments(int64_t{1} << 22, int64_t{1} << 22);
    average.p0[n] = 231182;
    expect_eq(bdl::fallback_bits(average, true, kDetShift, kP2Shift), 0, band + " at the threshold");
    average.p0[n] = 231181;
    const bdl::BandSums sums = bdl::band_sums(average);
    expect_eq(static_cast<long long>(sums.capped_p0), 26123572, band + " C0");
    for (int m = 1; m <= 8; ++m) {
      expect(bdl::pattern_test(average, sums.capped_p0, m, kDetShift).resolved,
             band + " pattern " + std::to_string(m) + " resolved");
    }
    expect_eq(bdl::fallback_bits(average, true, kDetShift, kP2Shift), 0x1FE, band + " one under the threshold");
  }
}

// P2 test against C2. Every P0 is 2^22 and p1 = 0, pattern d = m + 1 takes
// P2 = 2^30, the six others 2^22 and pattern m x. At x = 158,894, S2 is
// 1,099,066,542, the cap 137,383,317 and C2 = 162,708,035, so x is exactly
// C2 >> 10. At x = 158,893, C2 >> 10 stays 158,894 and pattern m falls back
// alone. S2 >> 10 would be 1,073,307.
void test_p2_capped() {
  const std::string name = "capped P2 test";
  for (int m = 1; m <= 8; ++m) {
    const std::string pattern = name + " pattern " + std::to_string(m);
    bdl::Moments average = flat_moments(int64_t{1} << 22, int64_t{1} << 22);
    average.p2[m % 8 + 1] = int64_t{1} << 30;
    average.p2[m] = 158894;
    const bdl::BandSums sums = bdl::band_sums(average);
    expect_eq(static_cast<long long>(sums.p2), 1099066542, pattern + " S2");
    expect_eq(static_cast<long long>(sums.capped_p2), 162708035, pattern + " C2");
    expect_eq(bdl::fallback_bits(average, true, kDetShift, kP2Shift), 0, pattern + " at C2 >> P2_SHIFT");
    average.p2[m] = 158893;
    expect_eq(bdl::fallback_bits(average, true, kDetShift, kP2Shift), 1 << m, pattern + " one under falls back alone");
  }
}

// CONDITIONING TEST
// With t = DET_SHIFT - Q[m] and r = 2^22 - 2^(22 - t), pattern m takes
// p0 = p1 = r and p2 = 2^22, so det = r 2^(22 - t), exactly (p0 p2) >> t. A 1
// in the other part of p1 takes det one below. The others take P0 = y = 2^16,
// P2 = 2^22 and p1 = 0, so C0 = ((r + 7y) >> 3) + 7y, about r/4. Patterns 1
// to 6 are resolved at their conditioning bound, and one below makes every
// pattern fall back. Patterns 7 and 8 cannot be resolved there, because with
// every band filled C0 is at least about 23/128 of P0_m, which puts their
// resolution bound above the conditioning bound. At the bound they fall back
// alone. Every sum is scaled by 2^16.
void test_condition_threshold() {
  const std::string name = "conditioning test";
  constexpr int64_t y = int64_t{1} << 16;
  for (int m = 1; m <= 8; ++m) {
    const std::string pattern = name + " pattern " + std::to_string(m);
    const int t = kDetShift - kCondition[m];
    const int64_t root = (int64_t{1} << 22) - (int64_t{1} << (22 - t));
    bdl::Moments at = flat_moments(y << 16, int64_t{1} << 38);
    at.p0[m] = root << 16;
    p1_main(at, m) = root << 16;
    bdl::Moments under = at;
    p1_other(under, m) = int64_t{1} << 16;

    const int64_t c0 = ((root + 7 * y) >> 3) + 7 * y;
    const bdl::BandSums sums = bdl::band_sums(at);
    expect_eq(static_cast<long long>(sums.capped_p0), c0 << 16, pattern + " C0");
    const bdl::PatternTest test = bdl::pattern_test(at, sums.capped_p0, m, kDetShift);
    expect_eq(test.moments.shift, 16, pattern + " s_m");
    expect_eq(test.sigma, c0, pattern + " sigma");
    expect_eq(test.product, root << 22, pattern + " p0 p2");
    expect_eq(test.condition, root << (22 - t), pattern + " conditioning bound");
    expect_eq(test.det, root << (22 - t), pattern + " det at the bound");
    expect(test.conditioned, pattern + " conditioned at the bound");
    expect_eq(test.resolved, m <= 6, pattern + " resolved at the bound");

    const bdl::PatternTest below = bdl::pattern_test(under, sums.capped_p0, m, kDetShift);
    expect_eq(below.det, (root << (22 - t)) - 1, pattern + " det one below");
    expect(!below.conditioned, pattern + " unconditioned one below");
    expect_eq(below.resolved, m <= 6, pattern + " resolved one below");
    for (int n = 1; n <= 8; ++n) {
      if (n == m) continue;
      const bdl::PatternTest other = bdl::pattern_test(under, sums.capped_p0, n, kDetShift);
      expect(other.conditioned && other.resolved, pattern + " pattern " + std::to_string(n) + " passes its tests");
    }
    expect(bdl::every_band_filled(under.p0), pattern + " every band filled");

    const int own = m <= 6 ? 0 : 1 << m;
    expect_eq(bdl::fallback_bits(at, true, kDetShift, kP2Shift), own, pattern + " at the bound");
    expect_eq(bdl::fallback_bits(under, true, kDetShift, kP2Shift), 0x1FE, pattern + " one below");
  }
}

// DET_SHIFT <= Q[m] leaves a shift of 0, so det must reach p0 p2, and any
// p1 fails. Pattern m takes P0 = 9y, p1 = 0 and p2 = 2^22, and the others
// P0 = P2 = y with y = 2^19, as in the resolution case without shift, so
// pattern m is resolved and the others fall back while DET_SHIFT - R[n] < 4.
// A 1 in p1 leaves pattern m unconditioned up to DET_SHIFT = Q[m], and at
// Q[m] + 1 the bound halves and it passes again.
void test_condition_no_shift() {
  const std::string name = "conditioning without shift";
  constexpr int64_t y = int64_t{1} << 19;
  const int64_t product = (9 * y) << 22;
  for (int m = 1; m <= 8; ++m) {
    const std::string pattern = name + " pattern " + std::to_string(m);
    bdl::Moments at = flat_moments(y, y);
    at.p0[m] = 9 * y;
    at.p2[m] = int64_t{1} << 22;
    bdl::Moments under = at;
    under.p1_re[m] = 1;
    const uint64_t c0 = bdl::band_sums(at).capped_p0;

    for (int det_shift = 0; det_shift <= kCondition[m] + 1; ++det_shift) {
      const std::string when = pattern + " DET_SHIFT " + std::to_string(det_shift);
      const bool clamped = det_shift <= kCondition[m];
      const bdl::PatternTest test = bdl::pattern_test(at, c0, m, det_shift);
      expect_eq(test.condition, clamped ? product : product >> 1, when + " conditioning bound");
      expect(test.conditioned, when + " conditioned with p1 = 0");
      expect_eq(bdl::pattern_test(under, c0, m, det_shift).conditioned, !clamped, when + " conditioned with p1 = 1");

      unsigned others = 0;
      for (int n = 1; n <= 8; ++n) {
        if (n != m && det_shift - kResolution[n] < 4) others |= 1u << n;
      }
      const unsigned own = det_shift <= kResolution[m] ? 1u << m : 0u;
      expect_eq(bdl::fallback_bits(at, true, det_shift, kP2Shift), others, when + " p1 = 0");
      expect_eq(bdl::fallback_bits(under, true, det_shift, kP2Shift), clamped ? 0x1FEu : others | own,
                when + " p1 = 1");
    }
  }
}

// p0 p2 must be positive. The others take P0 = 2^12, P2 = 2^30 and p1 = 0,
// with s = 8. Pattern m with P0 = 255 and P2 = 2^30 has p0 = 0, so det and
// both bounds are 0 and only p0 p2 > 0 fails the conditioning test, which
// makes every pattern fall back, where its resolution test alone would take
// only pattern m out. At P0 = 256, p0 = 1, det = 2^22 passes the
// conditioning test, C0 = 25,568 gives sigma = 99, and the resolution bound
// (2^22 99) >> (15 - R[m]) is under det except for pattern 8.
void test_condition_empty_p0() {
  const std::string name = "p0 = 0";
  for (int m = 1; m <= 8; ++m) {
    const std::string pattern = name + " pattern " + std::to_string(m);
    bdl::Moments average = flat_moments(int64_t{1} << 12, int64_t{1} << 30);
    average.p0[m] = 255;
    expect(bdl::every_band_filled(average.p0), pattern + " every band filled");
    const bdl::PatternTest test = bdl::pattern_test(average, bdl::band_sums(average).capped_p0, m, kDetShift);
    expect_eq(test.moments.p0, 0, pattern + " p0");
    expect_eq(test.moments.p2, int64_t{1} << 22, pattern + " p2");
    expect_eq(test.det, 0, pattern + " det");
    expect_eq(test.condition, 0, pattern + " conditioning bound");
    expect(!test.conditioned, pattern + " unconditioned");
    expect_eq(bdl::fallback_bits(average, true, kDetShift, kP2Shift), 0x1FE, pattern + " every pattern falls back");

    average.p0[m] = 256;
    const bdl::PatternTest one = bdl::pattern_test(average, bdl::band_sums(average).capped_p0, m, kDetShift);
    expect_eq(one.sigma, 99, pattern + " P0 = 256 sigma");
    expect(one.conditioned, pattern + " P0 = 256 conditioned");
    expect_eq(bdl::fallback_bits(average, true, kDetShift, kP2Shift), m == 8 ? 0x100 : 0, pattern + " P0 = 256");
  }
}

// A tone at 100.1 MHz with lane gain and timing errors leaves only images in
// the bands of patterns 1 to 6. From the end of the warm-up every pattern
// falls back, although some pattern passes its own tests on the images.
void test_band_fallback(bool trim_only) {
  Bench bench(trim_only);
  const std::string name = variant(bench) + " band fallback";
  std::array<double, 16> gain{}, delay{};
  for (int k = 0; k < 16; ++k) {
    gain[k] = 0.02 * std::cos(2.0 * M_PI * (3 * k + 1) / 16.0);
    delay[k] = 0.0144 * std::sin(2.0 * M_PI * (5 * k + 2) / 16.0);  // 2 ps in samples
  }
  const double cycles = 911.0 / 65536.0;  // per sample
  bench.source = [=](uint64_t c, bdl::InBeat& in) {
    for (int k = 0; k < 16; ++k) {
      const double n = 16.0 * static_cast<double>(c) + k + delay[k];
      const double turns = std::fmod(cycles * n, 1.0);
      in.code[k] = static_cast<int16_t>(std::lround(1700.0 * (1.0 + gain[k]) * std::sin(2.0 * M_PI * turns)));
    }
  };
  uint64_t from = 0;
  int warm = 0, passing = 0;
  for (int w = 0; w < 12; ++w) {
    const uint64_t land = next_update(bench, from);
    bench.run_to(land + 2);
    const std::string when = name + " window " + std::to_string(w);
    expect_eq(bench.read(kSolverStatus) & 0x1FEu, 0x1FE, when + " SOLVER_STATUS FALLBACK");
    const bdl::SolverReport report = bench.solver_report();
    if (report.averaged >= 8) {
      ++warm;
      expect(!report.bands_filled, when + " bands of patterns 1 to 6 short");
      for (int m = 1; m <= 8; ++m) {
        const bool resolved = report.sigma_ratio[m] >= std::ldexp(1.0, kResolution[m] - kDetShift + 1);
        if (resolved && report.p2_share[m] >= std::ldexp(1.0, -9)) {
          ++passing;
          break;
        }
      }
    }
    from = land;
  }
  expect(warm >= 4, name + " windows after the warm-up");
  expect_eq(passing, warm, name + " windows on which a pattern passes its own tests");
}

// Four tones at bins 1911, 10285, 18113 and 26123 of 65,536 samples
// (210, 1130, 1990 and 2870 MHz) at -13.3 dBFS, with the lane errors of the
// band case, fill every band. The bands of patterns 1 to 7 each hold one
// tone, which leaves them more than a bit under their resolution bounds,
// while pattern 8 is real and is resolved by its own tone. Patterns 1 to 6
// also sit more than a bit under their conditioning bounds, so every
// pattern falls back, before and after the warm-up.
void test_four_tones(bool trim_only) {
  Bench bench(trim_only);
  const std::string name = variant(bench) + " four tones";
  std::array<double, 16> gain{}, delay{};
  for (int k = 0; k < 16; ++k) {
    gain[k] = 0.02 * std::cos(2.0 * M_PI * (3 * k + 1) / 16.0);
    delay[k] = 0.0144 * std::sin(2.0 * M_PI * (5 * k + 2) / 16.0);  // 2 ps in samples
  }
  const std::array<double, 4> bins = {1911.0, 10285.0, 18113.0, 26123.0};
  const double amplitude = 2048.0 * std::pow(10.0, -13.3 / 20.0);
  bench.source = [=](uint64_t c, bdl::InBeat& in) {
    for (int k = 0; k < 16; ++k) {
      const double n = 16.0 * static_cast<double>(c) + k + delay[k];
      double value = 0.0;
      for (size_t i = 0; i < bins.size(); ++i) {
        const double turns = std::fmod(bins[i] / 65536.0 * n, 1.0);
        value += std::sin(2.0 * M_PI * turns + 0.7 + 1.3 * static_cast<double>(i));
      }
      in.code[k] = static_cast<int16_t>(std::lround(amplitude * (1.0 + gain[k]) * value));
    }
  };
  uint64_t from = 0;
  int warm = 0;
  for (int w = 0; w < 12; ++w) {
    const uint64_t land = next_update(bench, from);
    bench.run_to(land + 2);
    const std::string when = name + " window " + std::to_string(w);
    const bdl::SolverReport report = bench.solver_report();
    expect_eq(bench.read(kSolverStatus) & 0x1FEu, 0x1FE, when + " SOLVER_STATUS FALLBACK");
    if (report.averaged >= 8) {
      ++warm;
      expect(report.bands_filled, when + " every band filled");
      expect(!report.conditioned, when + " not every pattern conditioned");
      for (int m = 1; m <= 8; ++m) {
        const double bound = std::ldexp(1.0, kCondition[m] - kDetShift);
        const std::string pattern = when + " pattern " + std::to_string(m);
        if (m <= 6) {
          expect(report.det_ratio[m] < bound / 2.0, pattern + " unconditioned");
        } else {
          expect(report.det_ratio[m] >= bound * 2.0, pattern + " conditioned");
        }
      }
      for (int m = 1; m <= 7; ++m) {
        expect(report.sigma_ratio[m] < std::ldexp(1.0, kResolution[m] - kDetShift - 1),
               when + " pattern " + std::to_string(m) + " unresolved");
      }
      expect(report.sigma_ratio[8] >= std::ldexp(1.0, kResolution[8] - kDetShift + 1), when + " pattern 8 resolved");
      expect(report.p2_share[8] >= std::ldexp(1.0, -9), when + " pattern 8 P2 test");
    }
    from = land;
  }
  expect(warm >= 4, name + " windows after the warm-up");
}

// L_APPLY REFUSAL BEFORE A LANDING
// Lane 5 is committed to T = 2000 with L_apply = 7 on a zero input, so the
// first update or restart reload that lands hands over lane 5 with a strobe
// at E_{X - L_apply}. A write of L_APPLY = 127 acting on t is refused when X
// is in t to t + 132.
struct LApplyCase {
  uint64_t land = 0;        // X
  bool refused = false;
  uint64_t strobe = 0;      // strobe cycle of lane 5's handover
  uint32_t l_apply = 0;     // read back after the write
  uint32_t status = 0;      // STATUS read back after the write
};

LApplyCase l_apply_case(bool trim_only, bool restart, int lead) {
  Bench bench(trim_only);
  bench.write(kLApply, 7);
  bench.write(skew_reg(5), 2000);
  const uint64_t schedule = commit_now(bench, 7) + 1;
  LApplyCase result;
  result.land = schedule + 5059;
  if (restart) {
    bench.run_to(schedule + 2000);
    expect(bench.write(kCtrl, 1), variant(bench) + " CAL_RESTART accepted");
    result.land = bench.last_cycle + 1024;
  }
  bench.run_to(bench.next_access() + 2);
  bench.write(kStatus, ~0u);
  const uint64_t t = result.land - static_cast<uint64_t>(lead);
  bench.run_to(t);
  const bdl::ApbResult write = bench.access(true, kLApply, 127);
  expect_eq(static_cast<long long>(bench.last_cycle), static_cast<long long>(t),
            variant(bench) + " L_APPLY write acting on X - " + std::to_string(lead));
  result.refused = write.slverr;
  result.l_apply = bench.read(kLApply);
  result.status = bench.read(kStatus);
  bench.run_past(result.land + 2);
  result.strobe = 0;
  for (uint64_t c = result.land - 130; c <= result.land; ++c) {
    if (bench.dtc(c).update != 0) {
      expect_eq(bench.dtc(c).update, 1u << 5, variant(bench) + " only lane 5 strobed");
      result.strobe = c;
    }
  }
  expect_eq(bench.beat(result.land).tuser & kTuUpdate, kTuUpdate, variant(bench) + " update beat on X");
  return result;
}

void test_l_apply_guard(bool trim_only) {
  constexpr uint32_t kApbErr = 1u << 17;
  for (const bool restart : {false, true}) {
    const std::string name = variant(Bench(trim_only)) + (restart ? " L_APPLY before a restart reload"
                                                                   : " L_APPLY before an update");
    for (const int lead : {133, 132, 0, -1}) {
      const LApplyCase result = l_apply_case(trim_only, restart, lead);
      const std::string when = name + " on X - " + std::to_string(lead);
      const bool refused = lead >= 0 && lead <= 132;
      expect_eq(result.refused, refused, when + " PSLVERR");
      expect_eq(result.status & kApbErr, refused ? kApbErr : 0, when + " APB_ERR");
      expect_eq(result.l_apply, refused ? 7 : 127, when + " L_APPLY read back");
      // The landing keeps the value under which it was decided and strobed
      const uint64_t l_apply = lead == 133 ? 127 : 7;
      expect_eq(static_cast<long long>(result.strobe), static_cast<long long>(result.land - l_apply),
                when + " handover strobe");
    }
  }
}

// An update that a restart drops is no longer due, and one that lands
// after the restart's stop still is. Window 0 ends on 5119 and its update
// would land on 6083 with L_apply = 0.
void test_l_apply_after_restart(bool trim_only) {
  const std::string name = variant(Bench(trim_only)) + " L_APPLY after a restart";
  {
    Bench bench(trim_only);
    bench.run_to(5200);
    expect(bench.write(kCtrl, 1), name + " restart on 5200");
    bench.run_to(6083 - 132);
    expect(bench.write(kLApply, 20), name + " update of 6083 dropped, write on X - 132 taken");
    expect_eq(bench.read(kLApply), 20, name + " L_APPLY after the dropped update");
    expect_eq(bench.read(kCounter + 4 * 7), 1, name + " UPDATE_DROPPED counter");
  }
  {
    Bench bench(trim_only);
    bench.run_to(6080);
    expect(bench.write(kCtrl, 1), name + " restart on X - 3");
    expect_eq(static_cast<long long>(bench.next_access()), 6082, name + " next access on X - 1");
    expect(!bench.write(kLApply, 20), name + " update of 6083 still lands, write on X - 1 refused");
    expect_eq(bench.read(kLApply), 0, name + " L_APPLY unchanged");
    bench.run_past(6084);
    expect_eq(bench.beat(6083).tuser & kTuUpdate, kTuUpdate, name + " update lands on 6083");
  }
}

// SNAPSHOT BUFFER
constexpr uint16_t kSnapCtrl = 0x0E8;
constexpr uint16_t kSnapStatus = 0x0EC;
constexpr uint16_t kSnapNLo = 0x0F0;
constexpr uint16_t kSnapFirstLo = 0x0F8;
constexpr uint32_t kSnapRaw = 1;
constexpr uint32_t kSnapArm = 1u << 8;
constexpr uint32_t kSnapCancel = 1u << 9;
constexpr uint32_t kStSnapReadErr = 1u << 16;
constexpr uint32_t kStApbErr = 1u << 17;
constexpr uint32_t kStSnapDone = 1u << 19;
constexpr uint32_t kStSnapCancelled = 1u << 20;

constexpr uint32_t snap_trigger(int trigger) { return static_cast<uint32_t>(trigger) << 1; }
constexpr uint16_t snap_word(int beat, int pair) {
  return static_cast<uint16_t>(0x8000 + 32 * beat + 4 * pair);
}

int16_t snap_code(uint64_t c, int k) {
  return static_cast<int16_t>(((c * 2654435761u + 977u * static_cast<uint64_t>(k)) % 4096) - 2048);
}

uint32_t pack(int16_t low, int16_t high) {
  return static_cast<uint16_t>(low) | (static_cast<uint32_t>(static_cast<uint16_t>(high)) << 16);
}

void snap_index(Bench& bench, uint64_t n_index) {
  bench.write(kSnapNLo, static_cast<uint32_t>(n_index));
  bench.write(kSnapNLo + 4, static_cast<uint32_t>(n_index >> 32));
}

bdl::ApbResult snap_read(Bench& bench, int beat, int pair) {
  return bench.access(false, snap_word(beat, pair));
}

// Expected word of a capture fired on s
uint32_t snap_expected(Bench& bench, bool raw, uint64_t s, int beat, int pair) {
  if (raw) return pack(snap_code(s + beat, 2 * pair), snap_code(s + beat, 2 * pair + 1));
  bench.run_past(s + beat);
  const bdl::OutBeat& out = bench.beat(s + beat);
  return pack(out.sample[2 * pair], out.sample[2 * pair + 1]);
}

void test_snapshot_immediate(bool trim_only, bool raw) {
  Bench bench(trim_only);
  const std::string name = variant(bench) + (raw ? " raw" : " output") + " snapshot";
  bench.source = [](uint64_t c, bdl::InBeat& in) {
    for (int k = 0; k < 16; ++k) in.code[k] = snap_code(c, k);
  };
  const int latency = raw ? 0 : (trim_only ? 6 : 16);

  // Undefined contents and idle status after reset
  bench.run_to(10);
  bdl::ApbResult first = snap_read(bench, 5, 3);
  expect(!first.slverr && first.wait_states == 2 && first.rdata_mask == 0,
         name + " read after reset served with undefined data");
  expect_eq(bench.read(kSnapStatus), 0, name + " idle after reset");

  bench.run_to(100);
  expect(bench.write(kSnapCtrl, kSnapArm | (raw ? kSnapRaw : 0)), name + " armed");
  const uint64_t s = 100;
  const uint64_t done = s + 1025 + latency;
  expect_eq(bench.read(kSnapStatus), 2, name + " capturing on the cycle after arming");
  expect_eq(static_cast<long long>(bench.read64(kSnapFirstLo)), 16 * s, name + " SNAP_FIRST");
  expect_eq(bench.read(kSnapCtrl), raw ? 1 : 0, name + " SNAP_CTRL reads SOURCE");

  // Refused read while busy, refused arming
  const bdl::ApbResult refused = snap_read(bench, 0, 0);
  expect(refused.slverr && refused.wait_states == 0 && refused.rdata == 0,
         name + " busy read refused without wait state");
  uint32_t status = bench.read(kStatus);
  expect((status & kStSnapReadErr) != 0 && (status & kStApbErr) == 0,
         name + " SNAP_READ_ERR without APB_ERR");
  bench.write(kStatus, ~0u);
  expect(!bench.write(kSnapCtrl, kSnapArm), name + " arming while busy refused");
  expect_eq(bench.read(kStatus) & kStApbErr, kStApbErr, name + " APB_ERR on refused arming");
  expect(!bench.write(kSnapCtrl, 1), name + " SOURCE write while busy refused");
  expect_eq(bench.read(kSnapCtrl), raw ? 1 : 0, name + " SNAP_CTRL unchanged");
  bench.write(kStatus, ~0u);

  // Completion edge
  bench.run_to(done - 2);
  expect(snap_read(bench, 0, 0).slverr, name + " read on D - 2 refused");
  expect_eq(bench.read(kStatus) & kStSnapDone, 0, name + " SNAP_DONE not yet seen on D");
  expect_eq(bench.read(kStatus) & kStSnapDone, kStSnapDone, name + " SNAP_DONE seen on D + 2");
  expect_eq(bench.read(kSnapStatus), 4, name + " DONE");
  bench.run_to(done + 4);

  for (const int beat : {0, 1, 2, 511, 1022, 1023}) {
    for (int pair = 0; pair < 8; ++pair) {
      const bdl::ApbResult word = snap_read(bench, beat, pair);
      expect(!word.slverr && word.wait_states == 2 && word.rdata_mask == ~0u,
             name + " served read");
      expect_eq(word.rdata, snap_expected(bench, raw, s, beat, pair),
                name + " beat " + std::to_string(beat) + " pair " + std::to_string(pair));
    }
  }

  // A read that ends while idle for the cycle before but busy three cycles
  // before fits no access
  bench.write(kSnapCtrl, kSnapArm | (raw ? kSnapRaw : 0));
  const uint64_t second_done = bench.last_cycle + 1025 + latency;
  bench.run_to(second_done);
  expect(snap_read(bench, 0, 0).slverr, name + " read on D refused");
  expect_eq(snap_read(bench, 0, 0).wait_states, -1, name + " read that cannot have begun");
  expect_eq(snap_read(bench, 0, 0).wait_states, 2, name + " read after D");

  // Reset leaves the contents undefined
  bench.reset();
  bench.run_to(20);
  expect_eq(snap_read(bench, 0, 0).rdata_mask, 0, name + " undefined after reset");
  expect_eq(static_cast<long long>(bench.read64(kSnapFirstLo)), 0, name + " SNAP_FIRST reset");
}

void test_snapshot_triggers(bool trim_only) {
  Bench bench(trim_only);
  const std::string name = variant(bench) + " snapshot trigger";
  bench.source = [](uint64_t c, bdl::InBeat& in) {
    for (int k = 0; k < 16; ++k) in.code[k] = snap_code(c, k);
  };

  // Index at every N mod 16, counter equal to the cycle number
  for (int f = 0; f < 16; ++f) {
    const uint64_t target = bench.cycle() + 50 + f;
    snap_index(bench, 16 * target + f);
    expect(bench.write(kSnapCtrl, kSnapRaw | snap_trigger(1) | kSnapArm), name + " index armed");
    bench.run_to(target - 1);
    expect_eq(bench.read(kSnapStatus), 1, name + " armed before the index");
    bench.run_to(target + 2);
    expect_eq(bench.read(kSnapStatus), 2, name + " capturing from the index");
    expect_eq(static_cast<long long>(bench.read64(kSnapFirstLo)), 16 * target,
              name + " SNAP_FIRST at N mod 16 = " + std::to_string(f));
    bench.run_to(target + 1026);
    expect_eq(snap_read(bench, 7, f & 7).rdata, snap_expected(bench, true, target, 7, f & 7),
              name + " index capture data");
  }

  // An index already passed fires on the arming cycle
  snap_index(bench, 16);
  bench.write(kSnapCtrl, snap_trigger(1) | kSnapArm);
  const uint64_t passed = bench.last_cycle;
  expect_eq(static_cast<long long>(bench.read64(kSnapFirstLo)), 16 * passed,
            name + " passed index fires on arming");

  // Marker every fourth beat
  bench.run_to(passed + 1100);
  bench.write(kMarkerShift, 6);
  bench.run_to(bench.cycle() + (4 - bench.cycle() % 4) % 4 + 1);
  bench.write(kSnapCtrl, kSnapRaw | snap_trigger(2) | kSnapArm);
  const uint64_t marker = (bench.last_cycle + 3) & ~3ull;
  bench.run_to(marker + 2);
  expect_eq(static_cast<long long>(bench.read64(kSnapFirstLo)), 16 * marker,
            name + " marker capture starts on the next marker");
  bench.run_to(marker + 1030);
  expect_eq(snap_read(bench, 1023, 7).rdata, snap_expected(bench, true, marker, 1023, 7),
            name + " marker capture data");
}

void test_snapshot_cancel(bool trim_only) {
  Bench bench(trim_only);
  const std::string name = variant(bench) + " snapshot cancel";
  uint64_t pulse = ~0ull;
  bench.source = [&](uint64_t c, bdl::InBeat& in) {
    for (int k = 0; k < 16; ++k) in.code[k] = snap_code(c, k);
    in.sysref = c >= pulse && c < pulse + 2;
  };

  // A completed raw capture whose contents must survive the cancels below
  bench.write(kSnapCtrl, kSnapRaw | kSnapArm);
  const uint64_t s = bench.last_cycle;
  bench.run_to(s + 1030);
  const uint32_t kept = snap_expected(bench, true, s, 9, 4);

  // CANCEL of an armed index capture keeps the buffer busy through its cycle
  snap_index(bench, 16 * (bench.cycle() + 500));
  expect(bench.write(kSnapCtrl, snap_trigger(1) | kSnapArm), name + " armed");
  expect_eq(bench.read(kSnapStatus), 1, name + " ARMED, DONE cleared by arming");
  expect(bench.write(kSnapCtrl, kSnapCancel | 1), name + " CANCEL accepted while busy");
  expect_eq(bench.read(kSnapCtrl), snap_trigger(1), name + " CANCEL keeps SOURCE and TRIGGER");
  expect_eq(bench.read(kSnapStatus), 0, name + " idle after CANCEL");
  expect_eq(snap_read(bench, 9, 4).rdata, kept, name + " contents kept after CANCEL");
  expect_eq(bench.read(kStatus) & (kStSnapCancelled | kStApbErr), 0, name + " no status");

  // Refused writes
  expect(!bench.write(kSnapCtrl, kSnapArm | kSnapCancel), name + " ARM with CANCEL refused");
  expect(!bench.write(kSnapCtrl, snap_trigger(3) | kSnapArm), name + " TRIGGER 3 refused");
  expect(bench.write(kSnapCtrl, snap_trigger(3) | 1), name + " TRIGGER 3 stored");
  expect_eq(bench.read(kSnapCtrl), 7, name + " SNAP_CTRL reads back");
  expect(!bench.write(kSnapCtrl, kSnapArm, 0x2), name + " stored TRIGGER 3 used by ARM");
  expect_eq(bench.read(kSnapStatus), 0, name + " nothing armed");
  bench.write(kStatus, ~0u);

  // Realignment cancels a marker capture
  bench.write(kSysrefCtrl, 2);
  bench.write(kSysrefPeriod, 1000);
  bench.write(kMarkerShift, 40);
  expect(bench.write(kSnapCtrl, snap_trigger(2) | kSnapArm), name + " marker armed");
  pulse = bench.cycle() + 10;
  bench.run_to(pulse);
  expect_eq(bench.read(kSnapStatus), 1, name + " armed on the realigning cycle");
  expect_eq(bench.read(kSnapStatus), 0, name + " idle after the realigning cycle");
  expect_eq(bench.read(kStatus) & kStSnapCancelled, kStSnapCancelled, name + " SNAP_CANCELLED");
  expect_eq(snap_read(bench, 9, 4).rdata, kept, name + " contents kept after realignment");

  // CANCEL and a realignment on one cycle: the CANCEL wins
  bench.write(kStatus, ~0u);
  bench.write(kSnapCtrl, snap_trigger(2) | kSnapArm);
  pulse = bench.cycle() + 10;
  bench.run_to(pulse);
  bench.write(kSnapCtrl, kSnapCancel);
  expect_eq(bench.read(kStatus) & kStSnapCancelled, 0, name + " CANCEL on the realigning cycle");
  bench.run_past(pulse);
  expect_eq(bench.beat(pulse).tuser & kTuRealign, kTuRealign, name + " realigned with CANCEL");

  // CANCEL after firing, and a realignment during the capture, change nothing
  bench.write(kSnapCtrl, kSnapRaw | kSnapArm);
  const uint64_t fired = bench.last_cycle;
  expect(bench.write(kSnapCtrl, kSnapCancel), name + " CANCEL after firing accepted");
  pulse = bench.cycle() + 5;
  bench.run_to(fired + 1024);
  expect_eq(bench.read(kSnapStatus), 2, name + " capturing on D - 1");
  expect_eq(bench.read(kSnapStatus), 4, name + " capture completed on D");
  expect_eq(snap_read(bench, 900, 1).rdata, snap_expected(bench, true, fired, 900, 1),
            name + " capture across a realignment");
  expect_eq(bench.beat(pulse).tuser & kTuRealign, kTuRealign, name + " realigned in capture");
  expect_eq(bench.read(kStatus) & kStSnapCancelled, 0, name + " fired capture not cancelled");
}
}  // namespace

// APB TIMING
constexpr uint16_t kIrqEn = 0x010;
constexpr uint32_t kStRealign = 1u << 10;
constexpr uint32_t kStCancelled = 1u << 11;
constexpr uint32_t kStRefused = 1u << 12;
constexpr uint32_t kStApbError = 1u << 17;

// Reads acting on the realigning cycle r and the next three cycles, one read
// per run, with a commit armed before r and REALIGN enabled for irq
void test_realign_reads(bool trim_only) {
  const std::string name = std::string(trim_only ? "trim-only" : "corrector") + " realign reads";
  const uint64_t reload = 0x00000ABC00001237ull;
  const uint64_t base = reload & ~15ull;
  const uint64_t r = 200;
  const std::array<uint16_t, 4> regs = {kTbCountLo, kSysrefCaptLo, kStatus, kCommitCtrl};
  for (const uint16_t reg : regs) {
    for (uint64_t d = 0; d <= 3; ++d) {
      Bench bench(trim_only);
      bench.source = [&](uint64_t c, bdl::InBeat& in) { in.sysref = c >= r && c < r + 2; };
      bench.write(kReloadLo, static_cast<uint32_t>(reload));
      bench.write(kReloadLo + 4, static_cast<uint32_t>(reload >> 32));
      bench.write(kSysrefCtrl, 0x11);
      bench.write(kIrqEn, kStRealign);
      commit_now(bench, 0);
      bench.run_to(r + d);
      const bool after = d >= 2;
      const std::string what = name + " " + std::to_string(reg) + " on r + " + std::to_string(d);
      const bdl::ApbResult result = bench.access(false, reg);
      expect_eq(result.rdata_mask, ~0u, what + " mask");
      switch (reg) {
        case kTbCountLo:
          expect_eq(result.rdata, static_cast<uint32_t>(after ? base + 16 * (d - 2) : 16 * (r + d - 2)),
                    what);
          break;
        case kSysrefCaptLo:
          expect_eq(result.rdata, after ? 16 * r : 0, what);
          break;
        case kStatus:
          expect_eq(result.rdata, after ? kStRealign | kStCancelled : 0, what);
          break;
        default:
          expect_eq(result.rdata & 3, after ? 0 : 1, what);
          break;
      }
      if (reg == kTbCountLo) {
        bench.run_to(r - 1);
        for (uint64_t c = bench.cycle(); c <= r + 4; ++c) {
          bench.run_to(c);
          expect_eq(bench.irq(), c >= r + 2 ? 1 : 0, name + " irq at E_" + std::to_string(c - r));
        }
      }
    }
  }
}

// ARM and NOW acting one to five cycles after a realignment on r
void test_commit_after_realign(bool trim_only) {
  const std::string name =
      std::string(trim_only ? "trim-only" : "corrector") + " commit after realign";
  const uint64_t reload = 0x40000ull;
  const uint64_t r = 300;
  for (const uint32_t op : {1u, 2u}) {
    for (uint64_t d = 1; d <= 5; ++d) {
      Bench bench(trim_only);
      bench.source = [&](uint64_t c, bdl::InBeat& in) { in.sysref = c >= r && c < r + 2; };
      bench.write(kReloadLo, static_cast<uint32_t>(reload));
      bench.write(kSysrefCtrl, 0x11);
      bench.write(kCommitNLo, static_cast<uint32_t>(reload + 16 * 5000));
      bench.run_to(r + d);
      const bdl::ApbResult result = bench.access(true, kCommitCtrl, op);
      const std::string what =
          name + (op == 1 ? " ARM" : " NOW") + " on r + " + std::to_string(d);

      // now = cyc(t - 2) + 2, from before the realignment for d = 1
      const uint64_t now = d == 1 ? r + 1 : (reload >> 4) + d;
      const bool refused = d >= 2 && d <= 4;
      expect_eq(result.slverr, refused, what + " PSLVERR");
      expect_eq(result.wait_states, 3, what + " wait states");
      bench.run_to(r + d + 10);
      const uint32_t status = bench.read(kStatus);
      expect_eq(status & (kStRefused | kStCancelled), refused ? kStRefused : d == 1 ? kStCancelled : 0,
                what + " STATUS");
      expect_eq(bench.read(kCounter + 4 * 9), d == 1 ? 1 : 0, what + " COMMIT_CANCELLED counter");
      expect_eq(bench.read(kCommitCtrl) & 1, d == 5 ? 1 : 0, what + " armed");
      const uint64_t n_index = bench.read(kCommitNLo);
      const uint64_t written = 16 * (now + 1024 + 8);
      expect_eq(n_index, op == 2 && !refused ? written : reload + 16 * 5000, what + " COMMIT_N_LO");
    }
  }

  // The cancelled arming leaves the schedule running
  Bench bench(trim_only);
  bench.source = [&](uint64_t c, bdl::InBeat& in) { in.sysref = c >= 1000 && c < 1002; };
  bench.write(kSysrefCtrl, 0x11);
  bench.run_to(1001);
  expect(bench.write(kCommitCtrl, 2), name + " NOW on the cycle after the realignment");
  bench.run_past(1030);
  expect_eq(bench.beat(1024).tuser & kTuWinStart, kTuWinStart, name + " first window starts");
  bench.run_to(1024 + 4096 + 100);
  expect_eq(bench.read(kWindowCount), 1, name + " first window completes");
}

// irq follows STATUS AND IRQ_EN after cycle c - 2 at the edge of cycle c
void test_irq(bool trim_only) {
  Bench bench(trim_only);
  const std::string name = variant(bench) + " irq";
  bench.run_to(20);
  expect(!bench.write(0x000, 1), name + " write to ID refused");
  const uint64_t error = bench.last_cycle;
  bench.run_to(error + 6);
  expect_eq(bench.irq(), 0, name + " low while disabled");
  bench.write(kIrqEn, kStApbError);
  const uint64_t enable = bench.last_cycle;
  expect_eq(bench.irq(), 0, name + " low on the edge after the enable");
  bench.run_to(enable + 2);
  expect_eq(bench.irq(), 1, name + " high two edges after the enable");
  bench.write(kStatus, kStApbError);
  const uint64_t clear = bench.last_cycle;
  expect_eq(bench.irq(), 1, name + " high on the edge after the clear");
  bench.run_to(clear + 2);
  expect_eq(bench.irq(), 0, name + " low two edges after the clear");

  // A bit set by an access on cycle a raises irq at E_{a+2}
  expect(!bench.write(0x000, 1), name + " second write to ID refused");
  const uint64_t again = bench.last_cycle;
  expect_eq(bench.irq(), 0, name + " low on the edge after the error");
  bench.run_to(again + 2);
  expect_eq(bench.irq(), 1, name + " high two edges after the error");

  // Low at E_0 and E_1 after reset
  bench.reset();
  expect_eq(bench.irq(), 0, name + " low at E_0");
  bench.run(1);
  expect_eq(bench.irq(), 0, name + " low at E_1");
}

int main() {
  for (const bool trim_only : {false, true}) {
    test_front(trim_only);
    test_schedule(trim_only);
    test_commit_split(trim_only);
    test_refusals(trim_only);
    test_offset_window(trim_only);
    test_gain_window(trim_only);
    test_gain_fallback(trim_only);
    test_solver_window(trim_only);
    test_solver_registers(trim_only);
    test_solver_clear(trim_only);
    test_band_fallback(trim_only);
    test_four_tones(trim_only);
    test_l_apply_guard(trim_only);
    test_l_apply_after_restart(trim_only);
    test_timebase(trim_only);
    test_restart(trim_only);
    test_offset_gear(trim_only);
    test_ofs_delta(trim_only);
    test_restart_discard(trim_only, 5120);
    test_restart_discard(trim_only, 5200);
    test_commit_stop(trim_only);
    test_trim_clamp(trim_only);
    test_skew_running_sum(trim_only);
    test_skew_overrange(trim_only);
    test_handover(trim_only);
    test_handover_refused(trim_only);
    test_snapshot_immediate(trim_only, true);
    test_snapshot_immediate(trim_only, false);
    test_snapshot_triggers(trim_only);
    test_snapshot_cancel(trim_only);
    test_realign_reads(trim_only);
    test_commit_after_realign(trim_only);
    test_irq(trim_only);
  }
  test_band_threshold();
  test_resolution_threshold();
  test_resolution_pattern_one();
  test_resolution_capped();
  test_resolution_sigma_limit();
  test_resolution_no_shift();
  test_resolution_empty_p2();
  test_band_common();
  test_p2_capped();
  test_condition_threshold();
  test_condition_no_shift();
  test_condition_empty_p0();
  test_skew_recentre();
  test_trim_bracket();
  test_trim_limits();
  test_trim_dropped();
  test_skew_clamp_limit();
  test_skew_saturation();
  test_skew_filter();
  test_skew_clamp();

  std::printf("%s: %d checks, %d failed\n", failures == 0 ? "PASS" : "FAIL", checks, failures);
  return failures == 0 ? 0 : 1;
}

#endif
