#include <vector>

#include "ops.h"
#include "tests.h"

namespace tb {

namespace {

std::vector<uint16_t> mapped_addresses() {
  std::vector<uint16_t> list;
  for (uint16_t a = 0x000; a <= 0x018; a += 4) list.push_back(a);
  for (uint16_t a = 0x020; a <= 0x040; a += 4) list.push_back(a);
  for (uint16_t a = 0x050; a <= 0x058; a += 4) list.push_back(a);
  for (uint16_t a = 0x060; a <= 0x070; a += 4) list.push_back(a);
  list.push_back(reg::kSolverStatus);
  for (uint16_t a = 0x080; a <= 0x0B8; a += 4) list.push_back(a);
  for (uint16_t a = 0x0C0; a < 0x0C0 + 4 * reg::kCounters; a += 4) list.push_back(a);
  for (uint16_t a = reg::kSnapCtrl; a <= reg::kSnapFirstHi; a += 4) list.push_back(a);
  for (uint16_t a = 0x100; a < 0x300; a += 4) list.push_back(a);
  for (int k = 0; k < kLanes; ++k) {
    for (uint16_t o = 0; o <= 0x34; o += 4) list.push_back(static_cast<uint16_t>(0x400 + 64 * k + o));
  }
  for (const uint16_t a : {0x8000, 0x8004, 0xC01C, 0xFFFC}) list.push_back(a);
  return list;
}

const uint16_t kUnmapped[] = {0x01C, 0x044, 0x048, 0x04C, 0x05C, 0x074, 0x07C, 0x0BC,
                              0x300, 0x3FC, 0x438, 0x43C, 0x7FC, 0x800, 0x1000, 0x4000, 0x7FFC};

}  // namespace

// Random reads and writes of every mapped and some unmapped addresses with
// random strobes, against the model, with the interrupt level checked
TB_TEST(reg_random) {
  Random& random = bench.random();
  for (int k = 0; k < kLanes; ++k) bench.adc.lane[k].offset_lsb = random.uniform(-4.0, 4.0);
  bench.adc.tones = {{2.2e9, -4.0, 0.0}};
  bench.hardware_reset();
  bench.random_pprot = true;

  const std::vector<uint16_t> mapped = mapped_addresses();
  const int accesses = static_cast<int>(bench.options().integer("accesses", 12000));
  int irq_checks = 0;
  for (int i = 0; i < accesses; ++i) {
    bench.apb_gap_max = random.chance(0.5) ? 0 : 4;
    bdl::ApbAccess access;
    access.addr = random.chance(0.95) ? mapped[random.below(mapped.size())]
                                      : kUnmapped[random.below(sizeof kUnmapped / 2)];
    if (random.chance(0.1)) access.addr = static_cast<uint16_t>(access.addr | random.below(4));
    access.write = random.chance(0.5);
    if (access.write) {
      access.wdata = random.bits32();
      access.strb = static_cast<uint8_t>(random.chance(0.6) ? 0xF : random.below(16));
      // Keep restarts, commits and L_APPLY changes rare enough for windows to finish
      const uint16_t word = access.addr & ~3u;
      if ((word == reg::kCtrl || word == reg::kCommitCtrl || word == reg::kLApply) &&
          random.chance(0.8)) {
        access.write = false;
      }
      if (word == reg::kCommitCtrl && access.write && random.chance(0.5)) {
        access.wdata = reg::kCancel;
      }
    } else {
      access.strb = 0;
    }
    bench.apb_queue(access);
    if (random.chance(0.7)) bench.apb_wait();

    // STATUS and IRQ_EN read back to back, then the pin on the next edge
    if (i % 200 == 199) {
      bench.apb_wait();
      const uint32_t enable = bench.read(reg::kIrqEn);
      const uint32_t status = bench.read(reg::kStatus);
      bench.step();
      if ((status & enable) != 0) {
        bench.check(bench.irq(), "irq low with STATUS " + hex(status) + " and IRQ_EN " + hex(enable));
        ++irq_checks;
      }
      if (random.chance(0.3)) bench.write(reg::kIrqEn, random.bits32());
    }
  }
  bench.apb_wait();
  bench.figure("accesses", std::to_string(bench.apb_count()));
  bench.figure("irq_checks", std::to_string(irq_checks));
}

// Reset values and read-only behaviour of every mapped register
TB_TEST(reg_reset_values) {
  bench.hardware_reset();
  const std::vector<uint16_t> mapped = mapped_addresses();
  for (const uint16_t addr : mapped) bench.read(addr);
  bench.check(bench.read(reg::kId) == 0x42444C01u, "ID");
  bench.check(bench.read(reg::kVariant) == (bench.trim_only() ? 1u : 0u), "VARIANT");
  bench.check(bench.read(reg::kCalCtrl) == reg::kCalCtrlReset, "CAL_CTRL reset value");
  bench.check(bench.read(reg::kSolverCfg) == reg::kSolverCfgReset, "SOLVER_CFG reset value");
  bench.check(bench.read(reg::kSolverStatus) == 0, "SOLVER_STATUS reset value");
  bench.check(!bench.write_ok(reg::kSolverStatus, 0xFFFFFFFFu), "write to SOLVER_STATUS taken");
  for (const uint16_t addr : kUnmapped) {
    bench.check(!bench.write_ok(addr, 0xFFFFFFFFu), "write to unmapped " + hex(addr, 4) + " taken");
    bench.check(bench.read(addr) == 0, "unmapped read not zero");
  }
  bench.check((read_status(bench) >> reg::kStApbErr) & 1u, "APB_ERR not set");
  bench.check(!bench.write_ok(reg::kId, 0), "write to ID taken");
  bench.check(!bench.write_ok(reg::kCalCtrl, reg::win_log2(11)), "WIN_LOG2 of 11 taken");
  bench.check(!bench.write_ok(reg::kMarkerShift, 3), "MARKER_SHIFT of 3 taken");
  bench.figure("registers", std::to_string(mapped.size()));
}

}  // namespace tb
