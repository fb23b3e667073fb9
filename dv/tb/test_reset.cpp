#include "ops.h"
#include "tests.h"

namespace tb {

namespace {

void busy_input(Bench& bench) {
  Random& random = bench.random();
  for (int k = 0; k < kLanes; ++k) {
    bench.adc.lane[k].offset_lsb = random.uniform(-15.0, 15.0);
    bench.adc.lane[k].gain = random.uniform(-0.015, 0.015);
    bench.adc.lane[k].noise_rms = 0.5;
  }
  bench.adc.tones = {{random.uniform(0.2e9, 3.1e9), -2.0, 0.0}, {0.61e9, -20.0, 1.0}};
}

// Random accesses queued back to back with random gaps
void queue_traffic(Bench& bench, int count) {
  Random& random = bench.random();
  static const uint16_t kAddresses[] = {reg::kId,         reg::kStatus,    reg::kWindowCount,
                                        reg::kTbCountLo,  reg::kTbCountHi, reg::kCalCtrl,
                                        reg::kIrqEn,      reg::kOfsStep,   reg::kCommitCtrl};
  for (int i = 0; i < count; ++i) {
    bdl::ApbAccess access;
    if (random.chance(0.3)) {
      access.write = true;
      access.addr = reg::shadow_ofs(static_cast<int>(random.below(16)));
      access.wdata = random.bits32();
      access.strb = static_cast<uint8_t>(random.below(16));
    } else {
      access.addr = random.chance(0.5) ? kAddresses[random.below(9)]
                                       : reg::active_gain(static_cast<int>(random.below(16)));
      access.strb = 0;
    }
    bench.apb_queue(access);
  }
}

}  // namespace

// Hardware resets in mid-traffic with calibration, APB traffic and commits in
// flight, each followed by an access that completes on the first edge
TB_TEST(reset_midtraffic) {
  busy_input(bench);
  bench.apb_gap_max = 3;
  bench.random_pprot = true;
  bench.hardware_reset();
  Random& random = bench.random();

  for (int round = 0; round < 6; ++round) {
    queue_traffic(bench, 40);
    if (round % 2 == 1) {
      bench.apb_wait();
      bench.write(reg::shadow_gain(4), 0x1234);
      const CommitTicket ticket = commit_now(bench);
      bench.check(ticket.accepted, "commit-now refused");
      // Reset before firing, or between firing and landing
      const uint64_t target = round == 1 ? ticket.first_landing - 600 : ticket.first_landing - 4;
      while (bench.cycle() < target) bench.step();
      queue_traffic(bench, 10);
    }
    bench.step(random.range(1, 20000));

    bench.assert_reset();
    bench.step(random.range(1, 10));
    // The first access after release starts in reset and completes on E_1
    ApbRecord* first = bench.apb_queue({false, random.chance(0.5) ? reg::kId : reg::kCalCtrl, 0, 0});
    bench.release_reset();
    while (!first->done) bench.step();
    bench.check(first->cycle == 1 && first->result.wait_states == 1,
                "first access completed on input cycle " + std::to_string(first->cycle) +
                    " after " + std::to_string(first->result.wait_states) +
                    " wait states, not on 1 after 1");
    const uint32_t expected = first->access.addr == reg::kId ? 0x42444C01u : reg::kCalCtrlReset;
    bench.check(first->result.rdata == expected, "register not at its reset value after reset");
    bench.check(bench.read(reg::kDirtyGain) == 0, "dirty bits survived reset");
    bench.check(bench.read(reg::active_gain(4)) == 0, "coefficient survived reset");
  }
  bench.apb_wait();
  wait_windows(bench, 2);
  bench.figure("accesses", std::to_string(bench.apb_count()));
}

// Calibration restart alone, in mid-traffic: integrators return to their
// committed values on the window that starts 1024 cycles later
TB_TEST(cal_restart) {
  busy_input(bench);
  bench.hardware_reset();

  // Commit one lane so that the reload value is not zero everywhere
  bench.write(reg::shadow_ofs(2), 0x40);
  bench.write(reg::shadow_gain(2), static_cast<uint32_t>(-300) & 0xFFFFu);
  CommitTicket ticket = commit_now(bench);
  bench.check(ticket.accepted, "commit refused");
  finish_commit(bench, ticket);
  wait_windows(bench, 10);
  ActiveCoefficients before = read_active(bench);
  int moved = 0;
  for (int k = 1; k < kLanes; ++k) moved += before.offset[k] != (k == 2 ? 0x40 : 0);
  bench.check(moved > 8, "loops did not move before the restart");

  for (int round = 0; round < 2; ++round) {
    const uint32_t windows = bench.read(reg::kWindowCount);
    // Back to back: the restart, then an access on the next cycles
    ApbRecord* restart = bench.apb_queue({true, reg::kCtrl, 1u << 0, 0xF});
    ApbRecord* next = bench.apb_queue({false, reg::kStatus, 0, 0});
    while (!next->done) bench.step();
    bench.check(!restart->result.slverr, "CAL_RESTART refused");
    bench.check(next->cycle == restart->cycle + 2, "access after the restart delayed");
    const uint64_t restart_cycle = restart->cycle;
    if (round == 1) {
      // A second restart while the first is pending restarts the schedule again
      bench.step(500);
      const ApbRecord again = bench.apb({true, reg::kCtrl, 1u << 0, 0xF});
      bench.check(!again.result.slverr, "second CAL_RESTART refused");
      while (bench.cycle() < again.cycle + 1024 + 40) bench.step();
    } else {
      while (bench.cycle() < restart_cycle + 1024 + 40) bench.step();
      bench.check(bench.read(reg::kWindowCount) - windows <= 1,
                  "windows completed while the restart was pending");
    }
    const ActiveCoefficients after = read_active(bench);
    for (int k = 0; k < kLanes; ++k) {
      bench.check(after.offset[k] == (k == 2 ? 0x40 : 0) && after.gain[k] == (k == 2 ? -300 : 0),
                  "lane " + std::to_string(k) + " not back at its committed values after restart");
    }
    wait_windows(bench, 6);
  }
}

}  // namespace tb

namespace tb {

// Calibration on noise and tones with mismatch, compared beat by beat
TB_TEST(soak) {
  busy_input(bench);
  Random& random = bench.random();
  bench.adc.set_noise(random.uniform(50.0, 300.0), random.next());
  for (int k = 0; k < kLanes; ++k) bench.adc.lane[k].skew_fs = random.uniform(-1500.0, 1500.0);
  bench.hardware_reset();
  const uint64_t cycles = static_cast<uint64_t>(bench.options().integer("cycles", 200000));
  bench.step(cycles);
  bench.figure("windows", std::to_string(bench.read(reg::kWindowCount)));
}

}  // namespace tb
