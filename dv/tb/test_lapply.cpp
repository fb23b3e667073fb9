#include <string>
#include <vector>

#include "ops.h"
#include "tests.h"

namespace tb {

namespace {

constexpr int kLane = 3;
constexpr int kTotal = 5000;
constexpr int kTrimWin = 900;
constexpr int kQ = 1510;  // TRIM_Q reset value
constexpr int kFirstLApply = 40;
constexpr int kSecondLApply = 100;
constexpr int kWindowBeats = 4096;
constexpr int kRefusalSpan = 132;
constexpr uint16_t kLfsrReset = 0xACE1;
constexpr uint32_t kCalCtrl = 0x0C28;  // TRIM_EN, hybrid, WIN_LOG2 12, loops off
constexpr int64_t kNoWrite = 1000000;

// Update landing of the window that starts on `start`. The gap LFSR steps at
// every window start.
uint64_t landing_after(uint64_t start, uint16_t& lfsr) {
  lfsr = lfsr_step(lfsr);
  return start + kWindowBeats + 512 + (lfsr & 511u);
}

struct Change {
  uint64_t cycle;
  int code;
};

// The second L_APPLY write acts on X - offset, where X is the landing of the
// first update after the commit
struct Outcome {
  uint64_t first = 0;   // X
  uint64_t second = 0;  // landing of the update after X
  bool refused = false;
};

// WRITE AND LANDINGS

class LApplyCase {
 public:
  explicit LApplyCase(Bench& bench) : bench_(bench) {
    bench.observer = [this](const Observed& beat) {
      if ((beat.tuser >> reg::kTuserUpdate) & 1u) landings_.push_back(beat.cycle);
    };
    bench.source = [this](uint64_t cycle, bdl::InBeat& in) {
      const int code = bench_.dtc.code(kLane);
      if (code != analog_code_) analog_.push_back({cycle, code});
      analog_code_ = code;
      bench_.adc.sample(cycle, bench_.dtc, in);
    };
  }

  Outcome run(int64_t offset) {
    const std::string name = "L_APPLY write at X - " + std::to_string(offset);
    landings_.clear();
    analog_.clear();
    analog_code_ = -1000;
    bench_.hardware_reset();

    // Lane 3 at T = 5000 with code 0, three handovers away from its window
    bench_.write(reg::kCalCtrl, kCalCtrl);
    bench_.write(reg::kTrimWin, kTrimWin);
    bench_.write(reg::shadow_skew(kLane), kTotal);
    const CommitTicket ticket = commit_now(bench_);
    bench_.check(ticket.accepted, "commit refused");
    bench_.check(ticket.arm_cycle < 1024, "commit armed after the first window started");
    finish_commit(bench_, ticket);
    const ActiveCoefficients committed = read_active(bench_);
    bench_.check(committed.code[kLane] == 0 && committed.digital[kLane] == kTotal,
                 "lane 3 committed at q " + std::to_string(committed.code[kLane]) + ", c " +
                     std::to_string(committed.digital[kLane]));

    // The commit stopped the schedule before X_0, so the gap LFSR is still at
    // its reset state when the schedule restarts after the landing
    uint16_t lfsr = kLfsrReset;
    Outcome outcome;
    outcome.first = landing_after(ticket.last_landing + 1, lfsr);
    outcome.second = landing_after(outcome.first, lfsr);

    const ApbRecord first = write_l_apply(kFirstLApply);
    bench_.check(!first.result.slverr, "L_APPLY = 40 refused on input cycle " +
                                           std::to_string(first.cycle));
    clear_status(bench_);
    strobes_since_ = bench_.dtc.log.size();
    std::vector<std::pair<uint64_t, int>> settings = {{first.cycle, kFirstLApply}};
    bool meets = false;

    if (offset != kNoWrite) {
      const uint64_t act = outcome.first - offset;
      const uint64_t queue_at = act - 1 - static_cast<uint64_t>(first.result.wait_states);
      bench_.check(bench_.cycle() < queue_at, name + " comes too early for the case");
      while (bench_.cycle() < queue_at) bench_.step();
      const ApbRecord second = write_l_apply(kSecondLApply);
      bench_.check(second.cycle == act, name + " acted on input cycle " +
                                            std::to_string(second.cycle) + ", not " +
                                            std::to_string(act));
      outcome.refused = second.result.slverr;
      meets = act <= outcome.first && outcome.first <= act + kRefusalSpan;
      if (!outcome.refused) settings.push_back({act, kSecondLApply});
    }

    // Through the handover on X, then the next one
    const uint64_t after_first = outcome.first + bench_.latency() + 8;
    while (bench_.cycle() < after_first) bench_.step();
    expect_trim(1, name + ", after X");
    while (bench_.cycle() < outcome.second + bench_.latency() + 8) bench_.step();
    expect_trim(2, name + ", after the second update");

    const uint32_t l_apply = bench_.read(reg::kLApply);
    const bool apb_err = (read_status(bench_) >> reg::kStApbErr) & 1u;
    check_landings(outcome, settings, name);

    // Refusal from the rule itself, after the strobes so that a misplaced
    // strobe shows first
    bench_.check(outcome.refused == meets, name + (meets ? " accepted" : " refused") +
                                               ", update lands on " +
                                               std::to_string(outcome.first));
    const bool raised = offset != kNoWrite && !outcome.refused;
    bench_.check(l_apply == static_cast<uint32_t>(raised ? kSecondLApply : kFirstLApply),
                 name + ": L_APPLY reads " + std::to_string(l_apply));
    bench_.check(apb_err == outcome.refused, name + ": APB_ERR " + std::to_string(apb_err));
    return outcome;
  }

 private:
  ApbRecord write_l_apply(int value) {
    bdl::ApbAccess access;
    access.write = true;
    access.addr = reg::kLApply;
    access.wdata = static_cast<uint32_t>(value);
    return bench_.apb(access);
  }

  void expect_trim(int handovers, const std::string& phase) {
    const ActiveCoefficients active = read_active(bench_);
    const int code = handovers;
    const int digital = kTotal - handovers * kQ;
    bench_.check(active.code[kLane] == code && active.digital[kLane] == digital,
                 "lane 3 at q " + std::to_string(active.code[kLane]) + ", c " +
                     std::to_string(active.digital[kLane]) + ", expected " +
                     std::to_string(code) + ", " + std::to_string(digital) + " " + phase);
    bench_.check(active.total[kLane] == kTotal,
                 "lane 3 ACT_SKEW " + std::to_string(active.total[kLane]) + " " + phase);
  }

  // Every strobe of lane 3 must lead the update that lands its code by the
  // L_APPLY in effect at the strobe, and the harness DTC must switch on the
  // landing cycle itself
  void check_landings(const Outcome& outcome, const std::vector<std::pair<uint64_t, int>>& settings,
                      const std::string& name) {
    std::vector<uint64_t> landings;
    for (const uint64_t cycle : landings_) {
      if (cycle > settings.front().first) landings.push_back(cycle);
    }
    bench_.check(landings.size() >= 2 && landings[0] == outcome.first &&
                     landings[1] == outcome.second,
                 name + ": updates landed on " +
                     (landings.empty() ? std::string("none") : std::to_string(landings[0])) +
                     ", expected " + std::to_string(outcome.first) + " and " +
                     std::to_string(outcome.second));

    std::vector<Change> strobes;
    for (size_t i = strobes_since_; i < bench_.dtc.log.size(); ++i) {
      const auto& strobe = bench_.dtc.log[i];
      if (strobe.lane == kLane) strobes.push_back({strobe.cycle, strobe.code});
    }
    bench_.check(strobes.size() == 2, name + ": " + std::to_string(strobes.size()) +
                                          " strobes of lane 3 over two handovers");
    for (size_t i = 0; i < strobes.size(); ++i) {
      const uint64_t landing = landings[i];
      int l_apply = 0;
      for (const auto& setting : settings) {
        if (setting.first <= strobes[i].cycle) l_apply = setting.second;
      }
      const std::string which = name + ", handover " + std::to_string(i + 1);
      bench_.check(strobes[i].code == static_cast<int>(i) + 1,
                   which + ": strobed code " + std::to_string(strobes[i].code));
      bench_.check(strobes[i].cycle + l_apply == landing,
                   which + ": strobe on input cycle " + std::to_string(strobes[i].cycle) +
                       " with L_APPLY " + std::to_string(l_apply) + ", update lands on " +
                       std::to_string(landing));
    }

    std::vector<Change> moves;
    for (const Change& change : analog_) {
      if (change.cycle > settings.front().first) moves.push_back(change);
    }
    bench_.check(moves.size() == 2 && moves[0].cycle == landings[0] &&
                     moves[1].cycle == landings[1],
                 name + ": DTC of lane 3 switched on input cycle " +
                     (moves.empty() ? std::string("none") : std::to_string(moves[0].cycle)) +
                     ", c lands on " + std::to_string(landings[0]));
  }

  Bench& bench_;
  std::vector<uint64_t> landings_;
  std::vector<Change> analog_;
  int analog_code_ = -1000;
  size_t strobes_since_ = 0;
};

}  // namespace

// L_APPLY raised from 40 to 100 by a write acting at offsets around the
// landing X of a handover. Writes acting within 132 cycles before X, or on X,
// must be refused, and every DTC strobe must lead its landing by the L_apply
// in effect. The first case writes nothing, and +offset=n runs one case only.
TB_TEST(lapply_near_landing) {
  std::vector<int64_t> offsets = {kNoWrite, 133, 132, 131, 106, 48, 43, 42, 3, 0, -1};
  if (bench.options().has("offset")) offsets = {bench.options().integer("offset", 0)};

  LApplyCase lapply(bench);
  std::string refused;
  for (const int64_t offset : offsets) {
    const Outcome outcome = lapply.run(offset);
    if (offset == kNoWrite) continue;
    refused += (refused.empty() ? "" : ",") + std::to_string(offset) + (outcome.refused ? "r" : "a");
  }
  bench.figure("offsets", refused);
}

}  // namespace tb
