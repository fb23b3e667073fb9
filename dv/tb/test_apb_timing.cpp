#include <map>
#include <string>
#include <vector>

#include "ops.h"
#include "tests.h"

namespace tb {

namespace {

bool bit(uint32_t value, int index) { return ((value >> index) & 1u) != 0; }

bdl::ApbAccess read_access(uint16_t addr) {
  bdl::ApbAccess access;
  access.addr = addr;
  access.strb = 0;
  return access;
}

bdl::ApbAccess write_access(uint16_t addr, uint32_t data, uint8_t strb = 0xF) {
  bdl::ApbAccess access;
  access.write = true;
  access.addr = addr;
  access.wdata = data;
  access.strb = strb;
  return access;
}

// An access with the given wait states that completes on the edge of input
// cycle t. It starts on t - 1 - waits from an idle bus.
ApbRecord complete_at(Bench& bench, uint64_t t, const bdl::ApbAccess& access, int waits) {
  bench.apb_wait();
  const uint64_t start = t - 1 - static_cast<uint64_t>(waits);
  bench.check(bench.cycle() <= start, "access wanted on input cycle " + std::to_string(t) +
                                          ", already at " + std::to_string(bench.cycle()));
  while (bench.cycle() < start) bench.step();
  const ApbRecord record = bench.apb(access);
  bench.check(record.cycle == t && record.result.wait_states == waits,
              "access to " + hex(access.addr, 4) + " completed on input cycle " +
                  std::to_string(record.cycle) + " after " +
                  std::to_string(record.result.wait_states) + " wait states, planned " +
                  std::to_string(t) + " after " + std::to_string(waits));
  return record;
}

struct Sysref {
  explicit Sysref(Bench& bench) {
    bench.sysref = [this](uint64_t cycle) { return cycle >= rise && cycle < rise + 3; };
  }
  uint64_t rise = ~0ull;
};

void arm_one_shot(Bench& bench) {
  bench.write(reg::kSysrefCtrl, reg::kSysrefOneShot | reg::kSysrefArm);
}

// Level of irq at every edge, one edge at a time
class IrqLog {
 public:
  explicit IrqLog(Bench& bench) : bench_(bench) {}

  // Steps until the edge of input cycle `cycle` is logged
  void step_to(uint64_t cycle) {
    while (bench_.cycle() <= cycle) {
      const uint64_t edge = bench_.cycle();
      bench_.step();
      levels_[edge] = bench_.irq();
    }
  }

  // Queues an access so that its setup phase is on the edge of `start`
  ApbRecord* start_at(uint64_t start, const bdl::ApbAccess& access) {
    bench_.check(bench_.apb_idle() && bench_.cycle() <= start, "bus busy before input cycle " +
                                                                   std::to_string(start));
    if (start > 0) step_to(start - 1);
    return bench_.apb_queue(access);
  }

  void expect(uint64_t cycle, bool high, const std::string& what) {
    step_to(cycle);
    const bool level = levels_.at(cycle);
    bench_.check(level == high, what + ": irq " + (level ? "high" : "low") +
                                    " at the edge of input cycle " + std::to_string(cycle));
  }

 private:
  Bench& bench_;
  std::map<uint64_t, bool> levels_;
};

}  // namespace

// REALIGNMENT AND READS
// Reads of TB_COUNT, SYSREF_CAPT, STATUS and COMMIT_CTRL that complete on a
// realigning cycle r and on the two cycles after it, with a commit armed
// before r. A read acting on t returns the state after t - 2, so only the read
// on r + 2 sees the new counter, the captured edge, the status bits and the
// cancelled commit. The HI words are read back to back.
TB_TEST(apb_realign_reads) {
  Sysref sysref(bench);
  bench.adc.tones = {{0.91e9, -6.0, 0.0}};
  bench.hardware_reset();
  bench.write(reg::kIrqEn, (1u << reg::kStRealign) | (1u << reg::kStCommitCancelled));

  uint64_t reload = 0x0000012345678009ull;
  uint64_t last_edge = 0;
  int rounds = 0;
  for (const uint16_t addr : {reg::kTbCountLo, reg::kSysrefCaptLo, reg::kStatus, reg::kCommitCtrl}) {
    for (uint64_t d = 0; d <= 2; ++d) {
      reload += 0x0000000110000000ull;
      bench.write64(reg::kReloadLo, reload);
      arm_one_shot(bench);
      const int64_t delta = counter_delta(bench);
      const CommitTicket ticket = commit_now(bench);
      bench.check(ticket.accepted, "commit-now refused");
      clear_status(bench);
      const uint64_t rise = bench.cycle() + 30;
      sysref.rise = rise;

      const ApbRecord low = complete_at(bench, rise + d, read_access(addr), 0);
      const bool after = d == 2;
      const uint32_t got = low.result.rdata;
      const std::string what = hex(addr, 4) + " read on r + " + std::to_string(d);
      if (addr == reg::kTbCountLo || addr == reg::kSysrefCaptLo) {
        const ApbRecord high = bench.apb(read_access(static_cast<uint16_t>(addr + 4)));
        bench.check(high.cycle == low.cycle + 2, what + ": HI read not back to back");
        const uint64_t value = (static_cast<uint64_t>(high.result.rdata) << 32) | got;
        uint64_t expected = 0;
        if (addr == reg::kTbCountLo) {
          expected = after ? reload & ~15ull
                           : 16 * static_cast<uint64_t>(static_cast<int64_t>(rise + d - 2) + delta);
        } else {
          expected = after ? 16 * static_cast<uint64_t>(static_cast<int64_t>(rise) + delta)
                           : last_edge;
        }
        bench.check(value == expected, what + ": " + hex(value, 16) + ", expected " +
                                           hex(expected, 16));
      } else if (addr == reg::kStatus) {
        const uint32_t bits = (1u << reg::kStRealign) | (1u << reg::kStCommitCancelled);
        bench.check((got & bits) == (after ? bits : 0u), what + ": STATUS " + hex(got));
      } else {
        bench.check(((got & reg::kArmed) != 0) == !after, what + ": COMMIT_CTRL " + hex(got));
      }
      last_edge = 16 * static_cast<uint64_t>(static_cast<int64_t>(rise) + delta);

      bench.step(8);
      bench.check((bench.read(reg::kCommitCtrl) & reg::kArmed) == 0,
                  what + ": commit survived the realignment");
      ++rounds;
    }
  }
  bench.check(read_counter(bench, reg::kCntRealign) == static_cast<uint32_t>(rounds),
              "REALIGN counter");
  bench.figure("realignments", std::to_string(rounds));
}

// BACK-TO-BACK ACCESSES
// A write followed at once by a read of the same register, which must see
// the write, for every kind of writable register and with partial strobes.
// Back-to-back reads complete two edges apart plus their wait states, and a
// LO read loads the latch with the HI half of the same value, also when the
// counter crosses 2^32 between the two reads.
TB_TEST(apb_back_to_back) {
  Sysref sysref(bench);
  bench.adc.tones = {{1.37e9, -4.0, 0.0}};
  bench.hardware_reset();
  Random& random = bench.random();

  struct Target {
    uint16_t addr;
    uint32_t fields;
    int sign_width;  // read sign-extended from this width, 0 for none
  };
  std::vector<Target> targets = {
      {reg::kIrqEn, 0x1FFFFFu, 0},      {reg::kSysrefPeriod, 0xFFFFFFu, 0},
      {reg::kReloadLo, ~0u, 0},          {reg::kReloadHi, ~0u, 0},
      {reg::kMarkerShift, 0x3Fu, 0},     {reg::kCommitNLo, ~0u, 0},
      {reg::kCommitNHi, ~0u, 0},         {reg::kSnapNLo, ~0u, 0},
      {reg::kSnapNHi, ~0u, 0},           {reg::kOfsGear, 0xFFFFu, 0},
      {reg::kPwrFloor, ~0u, 0},          {reg::kTrimQ, 0xFFFu, 0},
      {reg::kMeanSpread, 0xFFFFu, 0},    {reg::kSnapCtrl, 0x7u, 0},
      {reg::kLApply, 0x7Fu, 0}};
  for (int k = 0; k < kLanes; k += 5) {
    targets.push_back({reg::shadow_ofs(k), 0xFFFu, 12});
    targets.push_back({reg::shadow_gain(k), 0xFFFFu, 16});
    targets.push_back({reg::shadow_skew(k), 0xFFFFFu, 20});
    targets.push_back({reg::shadow_dtc(k), 0x7Fu, 7});
  }
  std::map<uint16_t, uint32_t> held;
  for (const Target& target : targets) held[target.addr] = bench.read(target.addr);

  int pairs = 0;
  for (int round = 0; round < 120; ++round) {
    const Target& target = targets[random.below(targets.size())];
    uint32_t data = random.bits32();
    if (target.addr == reg::kMarkerShift) data = static_cast<uint32_t>(random.range(4, 63));
    if (target.addr == reg::kSnapCtrl) data &= 0x7u;
    const bool whole = target.addr == reg::kMarkerShift || target.addr == reg::kSnapCtrl;
    const uint8_t strb =
        static_cast<uint8_t>(whole || random.chance(0.6) ? 0xF : random.range(1, 15));
    uint32_t byte_mask = 0;
    for (int b = 0; b < 4; ++b) byte_mask |= ((strb >> b) & 1u) ? 0xFFu << (8 * b) : 0u;
    const uint32_t old_field = held[target.addr] & target.fields;
    const uint32_t field = ((old_field & ~byte_mask) | (data & byte_mask)) & target.fields;
    const uint32_t expected =
        target.sign_width ? static_cast<uint32_t>(sign_extend(field, target.sign_width)) : field;

    ApbRecord* write = bench.apb_queue(write_access(target.addr, data, strb));
    ApbRecord* read = bench.apb_queue(read_access(target.addr));
    bench.apb_wait();
    const std::string what = "write of " + hex(data) + " with strobes " + hex(strb, 1) + " to " +
                             hex(target.addr, 4);
    bench.check(!write->result.slverr, what + " refused");
    bench.check(read->cycle == write->cycle + 2, what + ": read not back to back");
    bench.check(read->result.rdata == expected, what + ": read " + hex(read->result.rdata) +
                                                    ", expected " + hex(expected));
    held[target.addr] = expected;
    if (target.addr == reg::kLApply) bench.check(bench.l_apply == static_cast<int>(field), "L_APPLY");
    ++pairs;
  }

  // Dirty bits and a STATUS clear, each read at once
  bench.check(!bench.write_ok(reg::kDirtyOfs, 0), "write to DIRTY_OFS taken");
  ApbRecord* shadow = bench.apb_queue(write_access(reg::shadow_ofs(9), 0x123));
  ApbRecord* dirty = bench.apb_queue(read_access(reg::kDirtyOfs));
  ApbRecord* clear = bench.apb_queue(write_access(reg::kStatus, 1u << reg::kStApbErr));
  ApbRecord* status = bench.apb_queue(read_access(reg::kStatus));
  bench.apb_wait();
  bench.check(dirty->cycle == shadow->cycle + 2 && bit(dirty->result.rdata, 9),
              "DIRTY_OFS " + hex(dirty->result.rdata) + " right after the shadow write");
  bench.check(status->cycle == clear->cycle + 2 && !bit(status->result.rdata, reg::kStApbErr),
              "APB_ERR still set right after its clear");

  // Back-to-back reads of mixed wait states
  const uint16_t sum_high = static_cast<uint16_t>(reg::stat(3, reg::kStatSum) + 4);
  const std::vector<uint16_t> reads = {reg::kTbCountLo,    reg::kTbCountHi,
                                       reg::kStatus,       reg::active_gain(3),
                                       reg::stat(3, reg::kStatSum), sum_high,
                                       reg::kId,           reg::active_ofs(0),
                                       reg::kWindowCount};
  std::vector<ApbRecord*> records;
  const int64_t delta = counter_delta(bench);
  for (const uint16_t addr : reads) records.push_back(bench.apb_queue(read_access(addr)));
  bench.apb_wait();
  for (size_t i = 1; i < records.size(); ++i) {
    const uint16_t addr = records[i]->access.addr;
    const int waits = (addr >= 0x200 && addr < 0x300) || (addr >= 0x400 && addr < 0x800) ? 1 : 0;
    bench.check(records[i]->cycle == records[i - 1]->cycle + 2 + static_cast<uint64_t>(waits),
                "read of " + hex(addr, 4) + " not back to back");
  }
  const uint64_t count = (static_cast<uint64_t>(records[1]->result.rdata) << 32) | records[0]->result.rdata;
  const uint64_t expected_count =
      16 * static_cast<uint64_t>(static_cast<int64_t>(records[0]->cycle - 2) + delta);
  bench.check(count == expected_count, "TB_COUNT " + hex(count, 16) + ", expected " +
                                           hex(expected_count, 16));

  // The latch holds the HI half of the value the LO read returned
  const uint64_t reload = 0x00000000FFFFFF00ull;
  bench.write64(reg::kReloadLo, reload);
  arm_one_shot(bench);
  sysref.rise = bench.cycle() + 20;
  for (const uint64_t ahead : {15u, 19u, 40u}) {
    const ApbRecord low = complete_at(bench, sysref.rise + ahead + 2, read_access(reg::kTbCountLo), 0);
    const ApbRecord high = bench.apb(read_access(reg::kTbCountHi));
    const uint64_t value = (static_cast<uint64_t>(high.result.rdata) << 32) | low.result.rdata;
    const uint64_t expected = reload + 16 * ahead;
    bench.check(high.cycle == low.cycle + 2 && value == expected,
                "TB_COUNT " + hex(value, 16) + " across 2^32, expected " + hex(expected, 16));
  }
  bench.figure("pairs", std::to_string(pairs));
}

// INTERRUPT TIMING
// irq at the edge of input cycle c follows STATUS AND IRQ_EN after cycle
// c - 2, for IRQ_EN writes, STATUS clears, bits set by an access, bits set by
// a realignment, and a clear that meets a set on one cycle.
TB_TEST(apb_irq) {
  Sysref sysref(bench);
  bench.adc.tones = {{0.53e9, -3.0, 0.0}};
  bench.hardware_reset();
  IrqLog log(bench);
  clear_status(bench);
  const uint32_t apb_err = 1u << reg::kStApbErr;
  const uint32_t realign = 1u << reg::kStRealign;

  // A write to ID acting on a sets APB_ERR, not enabled yet
  uint64_t start = bench.cycle() + 4;
  ApbRecord* error = log.start_at(start, write_access(reg::kId, 0));
  const uint64_t a = start + 1;
  log.expect(a + 6, false, "APB_ERR set but not enabled");
  bench.check(error->done && error->cycle == a && error->result.slverr, "write to ID");

  // Enabling it on e raises irq at E_{e+2}
  start = bench.cycle() + 3;
  log.start_at(start, write_access(reg::kIrqEn, apb_err));
  const uint64_t e = start + 1;
  log.expect(e + 1, false, "the edge after the IRQ_EN write");
  log.expect(e + 2, true, "two edges after the IRQ_EN write");

  // Clearing it on k drops irq at E_{k+2}
  start = bench.cycle() + 3;
  log.start_at(start, write_access(reg::kStatus, apb_err));
  const uint64_t k = start + 1;
  log.expect(k + 1, true, "the edge after the STATUS clear");
  log.expect(k + 2, false, "two edges after the STATUS clear");

  // Set again by an access on a2
  start = bench.cycle() + 3;
  log.start_at(start, write_access(reg::kId, 0));
  const uint64_t a2 = start + 1;
  log.expect(a2 + 1, false, "the edge after the second APB error");
  log.expect(a2 + 2, true, "two edges after the second APB error");

  // Disabled on e2
  start = bench.cycle() + 3;
  log.start_at(start, write_access(reg::kIrqEn, 0));
  const uint64_t e2 = start + 1;
  log.expect(e2 + 1, true, "the edge after IRQ_EN cleared");
  log.expect(e2 + 2, false, "two edges after IRQ_EN cleared");

  // A realignment on r with REALIGN enabled
  bench.write(reg::kIrqEn, realign);
  clear_status(bench);
  arm_one_shot(bench);
  sysref.rise = bench.cycle() + 10;
  const uint64_t r = sysref.rise;
  log.expect(r, false, "the realigning edge");
  log.expect(r + 1, false, "the edge after the realignment");
  log.expect(r + 2, true, "two edges after the realignment");

  // A clear acting on the next realigning cycle loses against the set
  clear_status(bench);
  arm_one_shot(bench);
  sysref.rise = bench.cycle() + 12;
  const uint64_t r2 = sysref.rise;
  log.start_at(r2 - 1, write_access(reg::kStatus, realign));
  log.expect(r2 + 1, false, "the edge after a realignment met by a clear");
  log.expect(r2 + 2, true, "two edges after a realignment met by a clear");
  log.expect(r2 + 8, true, "a realignment met by a clear, later");
  bench.check(bit(read_status(bench), reg::kStRealign), "REALIGN lost to a clear on its cycle");

  // IRQ_EN written on the cycle of a realignment that sets the bit
  bench.write(reg::kIrqEn, 0);
  clear_status(bench);
  arm_one_shot(bench);
  sysref.rise = bench.cycle() + 12;
  const uint64_t r3 = sysref.rise;
  log.start_at(r3 - 1, write_access(reg::kIrqEn, realign));
  log.expect(r3 + 1, false, "the edge after a realignment and an enable on one cycle");
  log.expect(r3 + 2, true, "two edges after a realignment and an enable on one cycle");
  bench.figure("realignments", std::to_string(read_counter(bench, reg::kCntRealign)));
}

// COMMIT_CTRL AFTER A REALIGNMENT
// ARM and NOW completing one to five cycles after a realignment on r. On r + 1
// the access completes without PSLVERR and its commit is cancelled as it
// arms, with a NOW still writing its N. From r + 2 to r + 4 it is refused,
// and on r + 5 it arms. now is cyc(t - 2) + 2.
TB_TEST(apb_commit_after_realign) {
  Sysref sysref(bench);
  bench.adc.tones = {{2.05e9, -5.0, 0.0}};
  bench.hardware_reset();
  set_l_apply(bench, 3);
  const uint64_t lead = 1024 + 3 + reg::kCommitPrep;
  while (bench.cycle() < reg::kFirstWindow + 100) bench.step(16);

  struct Trial {
    uint32_t command;
    uint64_t distance;
  };
  const Trial trials[] = {{reg::kNow, 1}, {reg::kArm, 1}, {reg::kArm, 2}, {reg::kNow, 2},
                          {reg::kArm, 3}, {reg::kNow, 3}, {reg::kArm, 4}, {reg::kArm, 5},
                          {reg::kNow, 5}};
  uint32_t cancels = 0;
  for (const Trial& trial : trials) {
    // A jump of about 3000 cycles, so that N is far enough ahead of both counts
    const int64_t delta = counter_delta(bench);
    const int64_t number = static_cast<int64_t>(bench.cycle()) + delta;
    const uint64_t reload = 16 * static_cast<uint64_t>(number + 3000) + 5;
    const uint64_t far = 16 * static_cast<uint64_t>(number + 20000);
    bench.write64(reg::kReloadLo, reload);
    arm_one_shot(bench);
    bench.write64(reg::kCommitNLo, far);
    clear_status(bench);
    const uint64_t rise = bench.cycle() + 30;
    sysref.rise = rise;
    const uint64_t t = rise + trial.distance;
    const ApbRecord record = complete_at(bench, t, write_access(reg::kCommitCtrl, trial.command), 3);
    const std::string what = std::string(trial.command == reg::kNow ? "NOW" : "ARM") + " " +
                             std::to_string(trial.distance) + " cycles after a realignment";

    const bool refused = trial.distance >= 2 && trial.distance <= 4;
    const bool cancelled = trial.distance == 1;
    bench.check(record.result.slverr == refused, what + ": PSLVERR " +
                                                     std::to_string(record.result.slverr));
    const uint32_t status = read_status(bench);
    bench.check(bit(status, reg::kStCommitRefused) == refused &&
                    bit(status, reg::kStCommitCancelled) == cancelled,
                what + ": STATUS " + hex(status));
    if (cancelled) ++cancels;
    bench.check(read_counter(bench, reg::kCntCommitCancelled) == cancels,
                what + ": COMMIT_CANCELLED counter");
    const uint32_t state = bench.read(reg::kCommitCtrl);
    bench.check(((state & reg::kArmed) != 0) == (trial.distance == 5),
                what + ": COMMIT_CTRL " + hex(state));
    if (cancelled) bench.check((state & reg::kStopped) == 0, what + ": the schedule stopped");

    // now from the counter two cycles back: before the jump on r + 1
    const uint64_t base = trial.distance == 1
                              ? static_cast<uint64_t>(static_cast<int64_t>(rise - 1) + delta)
                              : (reload >> 4) + (t - 2 - rise);
    const uint64_t written = 16 * (base + 2 + lead);
    const uint64_t n_index = bench.read64(reg::kCommitNLo);
    const uint64_t expected = trial.command == reg::kNow && !refused ? written : far;
    bench.check(n_index == expected, what + ": COMMIT_N " + hex(n_index, 16) + ", expected " +
                                         hex(expected, 16));
    if (trial.distance == 5) {
      bench.write(reg::kCommitCtrl, reg::kCancel);
      ++cancels;
    }
    bench.step(40);
  }
  bench.figure("trials", std::to_string(sizeof trials / sizeof trials[0]));
}

// FIRST ACCESS AFTER A RESET
// Each access is the first after a reset in mid-traffic, started either on
// E_0 or on the last synchronizer edge while the block is still in reset,
// in which case the block sees it start on E_0 and it takes one more wait
// state. Either way it completes on E_{1 + waits}.
TB_TEST(apb_first_access) {
  bench.adc.tones = {{1.79e9, -5.0, 0.0}};
  for (int k = 0; k < kLanes; ++k) bench.adc.lane[k].offset_lsb = k - 7.5;
  bench.hardware_reset();
  Random& random = bench.random();

  struct First {
    bdl::ApbAccess access;
    int waits;
  };
  const First firsts[] = {{read_access(reg::kId), 0},
                          {read_access(reg::kTbCountLo), 0},
                          {read_access(reg::kStatus), 0},
                          {read_access(reg::stat(5, reg::kStatPower)), 1},
                          {read_access(reg::active_gain(2)), 1},
                          {read_access(reg::snap_data(7, 3)), 2},
                          {write_access(reg::kIrqEn, 1u << reg::kStApbErr), 0},
                          {write_access(reg::kCommitCtrl, reg::kNow), 3}};
  int resets = 0;
  for (const bool in_reset : {false, true}) {
    for (const First& first : firsts) {
      // Traffic and a capture in flight, then the reset
      bench.write(reg::shadow_gain(2), static_cast<uint32_t>(random.range(-3000, 3000)));
      bench.write(reg::kSnapCtrl, reg::kSnapArm | reg::kSnapRaw);
      for (int i = 0; i < 6; ++i) bench.apb_queue(read_access(reg::kStatus));
      bench.step(random.range(20, 400));
      bench.assert_reset();
      bench.step(random.range(1, 6));
      bench.apb_start_in_reset = in_reset;
      ApbRecord* record = bench.apb_queue(first.access);
      bench.release_reset();
      while (!record->done) bench.step();
      bench.apb_start_in_reset = true;
      ++resets;

      const std::string what = std::string(record->access.write ? "write " : "read ") +
                               hex(record->access.addr, 4) +
                               (in_reset ? " started in reset" : " started on E_0");
      const int waits = first.waits + (in_reset ? 1 : 0);
      bench.check(record->cycle == static_cast<uint64_t>(1 + first.waits) &&
                      record->result.wait_states == waits,
                  what + ": completed on input cycle " + std::to_string(record->cycle) +
                      " after " + std::to_string(record->result.wait_states) + " wait states");
      bench.check(!record->result.slverr, what + ": PSLVERR");
      const uint16_t addr = record->access.addr;
      if (addr == reg::kId) bench.check(record->result.rdata == 0x42444C01u, what + ": ID");
      if (addr == reg::kTbCountLo || addr == reg::kStatus || addr == reg::active_gain(2) ||
          addr == reg::stat(5, reg::kStatPower)) {
        bench.check(record->result.rdata == 0, what + ": " + hex(record->result.rdata) +
                                                   ", not the reset value");
      }
      if (addr == reg::kIrqEn) {
        bench.check(bench.read(reg::kIrqEn) == (1u << reg::kStApbErr), what + ": IRQ_EN");
      }
      if (addr == reg::kCommitCtrl) {
        // now = cyc(2) + 2 = 4 on the cycle the write acts on
        const uint64_t n_index = bench.read64(reg::kCommitNLo);
        bench.check(n_index == 16 * (4 + 1024 + reg::kCommitPrep),
                    what + ": COMMIT_N " + hex(n_index, 16));
        bench.write(reg::kCommitCtrl, reg::kCancel);
      }
      bench.check(bench.read(reg::kSnapStatus) == 0, what + ": capture survived the reset");
    }
  }
  bench.figure("resets", std::to_string(resets));
}

// READS AT A WINDOW END
// Statistics and snapshot reads, with their wait states, complete on the
// last beat of the first two windows and back to back through the copy into
// the readout bank. Once WINDOW_COUNT has moved, SUM and POWER of lane 3
// equal the sums of the output samples of the window, and the snapshot words
// equal the codes driven.
TB_TEST(apb_window_end) {
  // Windows 0 and 1 of 4096 beats, placed by the gap LFSR
  const uint64_t width = 4096;
  std::vector<uint64_t> first(2), last(2);
  first[0] = reg::kFirstWindow;
  last[0] = first[0] + width - 1;
  first[1] = last[0] + 1 + 512 + (lfsr_step(0xACE1) & 511u);
  last[1] = first[1] + width - 1;

  std::vector<bdl::InBeat> codes(last[1] + 1000);
  bench.source = [&bench, &codes](uint64_t cycle, bdl::InBeat& in) {
    bench.adc.sample(cycle, bench.dtc, in);
    if (cycle < codes.size()) codes[cycle] = in;
  };
  std::vector<int64_t> sum(2), power(2);
  bench.observer = [&](const Observed& beat) {
    for (int j = 0; j < 2; ++j) {
      if (beat.cycle < first[j] || beat.cycle > last[j]) continue;
      sum[j] += beat.sample[3];
      power[j] += static_cast<int64_t>(beat.sample[3]) * beat.sample[3];
    }
  };
  for (int k = 0; k < kLanes; ++k) bench.adc.lane[k].offset_lsb = 0.5 * k;
  bench.adc.tones = {{0.77e9, -2.0, 0.0}};
  bench.adc.lane[3].noise_rms = 0.8;
  bench.hardware_reset();

  // A raw capture to read back
  const ApbRecord arm = bench.apb(write_access(reg::kSnapCtrl, reg::kSnapArm | reg::kSnapRaw));
  const uint64_t fired = arm.cycle;
  auto snap_word = [&](int beat, int pair) {
    const bdl::InBeat& in = codes[fired + static_cast<uint64_t>(beat)];
    return static_cast<uint32_t>(static_cast<uint16_t>(in.code[2 * pair])) |
           (static_cast<uint32_t>(static_cast<uint16_t>(in.code[2 * pair + 1])) << 16);
  };

  int reads = 0;
  for (int j = 0; j < 2; ++j) {
    const std::string window = "window " + std::to_string(j);
    const uint32_t count = bench.read(reg::kWindowCount);
    bench.check(count == static_cast<uint32_t>(j), window + ": WINDOW_COUNT " + std::to_string(count));

    // On the last beat: a statistic in window 0, a snapshot word in window 1
    if (j == 0) {
      complete_at(bench, last[j], read_access(reg::stat(3, reg::kStatSum)), 1);
    } else {
      const int beat = static_cast<int>(bench.random().below(reg::kSnapBeats));
      const ApbRecord word = complete_at(bench, last[j], read_access(reg::snap_data(beat, 2)), 2);
      bench.check(word.result.rdata == snap_word(beat, 2),
                  window + ": snapshot word " + hex(word.result.rdata) + " on the last beat");
    }
    ++reads;

    // Back to back through the copy, alternating the two kinds
    const uint64_t until = last[j] + bench.latency() + 64 + 12;
    while (bench.cycle() < until) {
      const int beat = static_cast<int>(bench.random().below(reg::kSnapBeats));
      ApbRecord* word = bench.apb_queue(read_access(reg::snap_data(beat, 6)));
      bench.apb_queue(read_access(reg::stat(3, reg::kStatPower)));
      bench.apb_queue(read_access(reg::stat(3, reg::kStatPower) + 4));
      bench.apb_wait();
      bench.check(word->result.rdata == snap_word(beat, 6), window + ": snapshot word " +
                                                                hex(word->result.rdata));
      reads += 3;
    }

    // The bank now holds the window
    bench.check(bench.read(reg::kWindowCount) == static_cast<uint32_t>(j + 1),
                window + ": not counted");
    const uint64_t got_sum = bench.read64(reg::stat(3, reg::kStatSum));
    const uint64_t got_power = bench.read64(reg::stat(3, reg::kStatPower));
    bench.check(got_sum == static_cast<uint64_t>(sum[j]),
                window + ": SUM_3 " + hex(got_sum, 16) + ", summed " + hex(sum[j], 16));
    bench.check(got_power == static_cast<uint64_t>(power[j]),
                window + ": POWER_3 " + hex(got_power, 16) + ", summed " + hex(power[j], 16));
    if (j == 0) {
      while (bench.cycle() + 100 < last[1]) bench.step(64);
    }
  }
  bench.figure("reads", std::to_string(reads));
}

}  // namespace tb
