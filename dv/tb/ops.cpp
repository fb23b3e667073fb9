#include "ops.h"

namespace tb {

int32_t sign_extend(uint32_t value, int width) {
  const uint32_t mask = width >= 32 ? 0xFFFFFFFFu : ((1u << width) - 1);
  const uint32_t sign = 1u << (width - 1);
  return static_cast<int32_t>(((value & mask) ^ sign) - sign);
}

uint16_t lfsr_step(uint16_t state) {
  const uint16_t feedback =
      ((state >> 15) ^ (state >> 13) ^ (state >> 12) ^ (state >> 10)) & 1u;
  return static_cast<uint16_t>((state << 1) | feedback);
}

ActiveCoefficients read_active(Bench& bench) {
  ActiveCoefficients result;
  for (int k = 0; k < kLanes; ++k) {
    result.offset[k] = static_cast<int32_t>(bench.read(reg::active_ofs(k)));
    result.gain[k] = static_cast<int32_t>(bench.read(reg::active_gain(k)));
    result.total[k] = static_cast<int32_t>(bench.read(reg::active_skew(k)));
    const uint32_t trim = bench.read(reg::active_trim(k));
    result.code[k] = sign_extend(trim & 0xFFFFu, 16);
    result.digital[k] = sign_extend(trim >> 16, 16);
  }
  return result;
}

void set_l_apply(Bench& bench, int cycles) {
  // A write within 132 cycles before a landing is refused, so try again
  // after the landing
  for (int attempt = 0; attempt < 4; attempt++) {
    if (bench.write_ok(reg::kLApply, static_cast<uint32_t>(cycles))) break;
    bench.step(64);
  }
  bench.check(bench.l_apply == cycles, "L_APPLY write not taken");
}

int64_t counter_delta(Bench& bench) {
  bdl::ApbAccess access;
  access.addr = reg::kTbCountLo;
  access.strb = 0;
  const ApbRecord low = bench.apb(access);
  const uint64_t high = bench.read(reg::kTbCountHi);
  const uint64_t index = (high << 32) | low.result.rdata;
  // TB_COUNT read on input cycle t returns idx(t - 2), and the reset value
  // on cycle 1, before any realignment can have happened
  if (low.cycle < 2) return 0;
  return static_cast<int64_t>(index / 16) - static_cast<int64_t>(low.cycle - 2);
}

static CommitTicket arm(Bench& bench, uint32_t command) {
  bdl::ApbAccess access;
  access.write = true;
  access.addr = reg::kCommitCtrl;
  access.wdata = command;
  const ApbRecord record = bench.apb(access);
  CommitTicket ticket;
  ticket.accepted = !record.result.slverr;
  ticket.arm_cycle = record.cycle;
  return ticket;
}

static void place(CommitTicket& ticket, int64_t delta) {
  ticket.first_landing = static_cast<uint64_t>(static_cast<int64_t>(ticket.n_index / 16) - delta);
  ticket.last_landing = ticket.first_landing + ((ticket.n_index & 15) ? 1 : 0);
}

CommitTicket commit_now(Bench& bench) {
  const int64_t delta = counter_delta(bench);
  CommitTicket ticket = arm(bench, reg::kNow);
  if (ticket.accepted) {
    ticket.n_index = bench.read64(reg::kCommitNLo);
    place(ticket, delta);
    const uint64_t lead = reg::kMinimumLead + bench.l_apply + reg::kCommitPrep;
    bench.check(ticket.first_landing == ticket.arm_cycle + lead,
                "commit-now index " + std::to_string(ticket.n_index) + " is not " +
                    std::to_string(lead) + " cycles after the arming cycle");
  }
  return ticket;
}

CommitTicket commit_at(Bench& bench, uint64_t n_index) {
  bench.write64(reg::kCommitNLo, n_index);
  const int64_t delta = counter_delta(bench);
  CommitTicket ticket = arm(bench, reg::kArm);
  ticket.n_index = n_index;
  if (ticket.accepted) place(ticket, delta);
  return ticket;
}

void finish_commit(Bench& bench, const CommitTicket& ticket) {
  while (bench.cycle() <= ticket.last_landing + static_cast<uint64_t>(bench.latency()) + 4) {
    bench.step();
  }
  const uint32_t state = bench.read(reg::kCommitCtrl);
  bench.check((state & (reg::kArmed | reg::kFired)) == 0,
              "commit still armed or fired after its landing, COMMIT_CTRL " + hex(state));
}

void commit_config(Bench& bench, uint16_t addr, uint32_t value) {
  bench.write(addr, value);
  const CommitTicket ticket = commit_now(bench);
  bench.check(ticket.accepted, "commit-now refused");
  finish_commit(bench, ticket);
}

void wait_windows(Bench& bench, uint32_t count) {
  const uint32_t start = bench.read(reg::kWindowCount);
  while (bench.read(reg::kWindowCount) - start < count) bench.step(256);
}

uint32_t read_status(Bench& bench) { return bench.read(reg::kStatus); }

void clear_status(Bench& bench) { bench.write(reg::kStatus, 0xFFFFFFFFu); }

uint32_t read_counter(Bench& bench, int index) {
  return bench.read(static_cast<uint16_t>(reg::kCounterBase + 4 * index));
}

}  // namespace tb
