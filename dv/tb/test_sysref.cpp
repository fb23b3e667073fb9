#include "ops.h"
#include "tests.h"

namespace tb {

namespace {

struct SysrefDriver {
  explicit SysrefDriver(Bench& bench) {
    bench.sysref = [this](uint64_t cycle) { return cycle >= rise && cycle < rise + width; };
  }
  uint64_t rise = ~0ull;
  uint64_t width = 4;
};

// Counts TUSER commit and realign beats per input cycle
struct BeatLog {
  explicit BeatLog(Bench& bench) {
    bench.observer = [this](const Observed& beat) {
      if ((beat.tuser >> reg::kTuserCommit) & 1u) commits.push_back(beat.cycle);
      if ((beat.tuser >> reg::kTuserRealign) & 1u) realigns.push_back(beat.cycle);
    };
  }
  std::vector<uint64_t> commits, realigns;
};

}  // namespace

// SYSREF against armed and fired commits, jumps both ways, low reload bits
TB_TEST(sysref_commit) {
  SysrefDriver sysref(bench);
  BeatLog log(bench);
  bench.adc.tones = {{0.77e9, -6.0, 0.0}};
  bench.hardware_reset();
  set_l_apply(bench, 100);

  // Armed commit, backward jump to a reload with its low bits set
  const uint64_t backward = 0x0000000000000007ull;
  const uint64_t forward = 0xFFFFFFF000000019ull;
  int cancels = 0;
  for (const uint64_t reload : {backward, forward}) {
    bench.write(reg::shadow_ofs(3), 0x50);
    bench.write64(reg::kReloadLo, reload);
    bench.write(reg::kSysrefCtrl, reg::kSysrefOneShot | reg::kSysrefArm);
    const CommitTicket ticket = commit_now(bench);
    bench.check(ticket.accepted, "commit-now refused");
    sysref.rise = bench.cycle() + 300;
    while (bench.cycle() < sysref.rise + 40) bench.step();
    ++cancels;
    bench.check(!log.realigns.empty() && log.realigns.back() == sysref.rise,
                "no realignment on the SYSREF edge");
    const uint64_t count = bench.read64(reg::kTbCountLo);
    // The LO read acts three cycles back and returns idx two cycles before that
    const uint64_t expected = (reload & ~15ull) + 16 * (bench.cycle() - 5 - sysref.rise);
    bench.check(count == expected, "TB_COUNT " + hex(count, 16) + " after realignment, expected " +
                                       hex(expected, 16));
    bench.check((bench.read(reg::kCommitCtrl) & (reg::kArmed | reg::kFired)) == 0,
                "commit survived the realignment");
    bench.check(read_counter(bench, reg::kCntCommitCancelled) == static_cast<uint32_t>(cancels),
                "cancel counter");
    bench.check(bench.read(reg::kDirtyOfs) == (1u << 3), "cancelled commit consumed its shadow");
    while (bench.cycle() < ticket.last_landing + 40) bench.step(8);
    bench.check(bench.read(reg::active_ofs(3)) == 0, "cancelled commit landed");
    bench.check(log.commits.empty(), "TUSER commit from a cancelled commit");
  }
  bench.check(read_counter(bench, reg::kCntRealign) == 2, "realign counter");

  // A realignment between firing and landing leaves the commit alone
  bench.write64(reg::kReloadLo, 0x123450ull);
  bench.write(reg::kSysrefCtrl, reg::kSysrefOneShot | reg::kSysrefArm);
  const CommitTicket ticket = commit_now(bench);
  bench.check(ticket.accepted, "commit-now refused");
  sysref.rise = ticket.first_landing - 50;  // fired 58 cycles before landing
  finish_commit(bench, ticket);
  bench.check(log.commits.size() == 1 && log.commits[0] == ticket.first_landing,
              "commit did not land on its beat after a realignment");
  bench.check(static_cast<int32_t>(bench.read(reg::active_ofs(3))) == 0x50, "offset not landed");

  // Arming two to four cycles after a realignment is refused
  bench.write(reg::kSysrefCtrl, reg::kSysrefOneShot | reg::kSysrefArm);
  bench.write(reg::shadow_ofs(4), 0x30);
  const uint64_t acts = bench.cycle() + 4;
  sysref.rise = acts - 2;
  const ApbRecord refused = bench.apb({true, reg::kCommitCtrl, reg::kNow, 0xF});
  bench.check(refused.cycle == acts, "arming timing");
  bench.check(refused.result.slverr, "arming two cycles after a realignment was taken");
  const ApbRecord taken = bench.apb({true, reg::kCommitCtrl, reg::kNow, 0xF});
  bench.check(taken.cycle == acts + 5, "second arming timing");
  bench.check(!taken.result.slverr, "arming seven cycles after a realignment was refused");
  bench.step(2000);
  bench.figure("realigns", std::to_string(log.realigns.size()));
}

}  // namespace tb
