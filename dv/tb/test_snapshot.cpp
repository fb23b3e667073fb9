#include <algorithm>
#include <string>
#include <vector>

#include "ops.h"
#include "tests.h"

namespace tb {

namespace {

using Lanes = std::array<int16_t, kLanes>;

// Keeps the codes driven and the output beats observed since the last reset,
// indexed by input cycle, so that a capture can be checked without the model
class Recorder {
 public:
  explicit Recorder(Bench& bench) : bench_(bench) {
    bench.source = [this](uint64_t cycle, bdl::InBeat& in) {
      bench_.adc.sample(cycle, bench_.dtc, in);
      if (cycle == 0) codes_.clear();
      if (codes_.size() != cycle) bench_.fail("recorder lost the input at cycle " + std::to_string(cycle));
      codes_.push_back(in.code);
    };
    bench.observer = [this](const Observed& beat) {
      if (beat.cycle == 0) beats_.clear();
      if (beats_.size() != beat.cycle) bench_.fail("recorder lost the output beat " + std::to_string(beat.cycle));
      beats_.push_back(beat);
    };
  }

  const Lanes& code(uint64_t cycle) const {
    if (cycle >= codes_.size()) bench_.fail("no input recorded for cycle " + std::to_string(cycle));
    return codes_[cycle];
  }
  const Observed& beat(uint64_t cycle) const {
    if (cycle >= beats_.size()) bench_.fail("no output beat seen for cycle " + std::to_string(cycle));
    return beats_[cycle];
  }

  // Word p of the beat of one input cycle, as the buffer should hold it
  uint32_t word(bool raw, uint64_t cycle, int pair) const {
    const Lanes& lanes = raw ? code(cycle) : beat(cycle).sample;
    return static_cast<uint16_t>(lanes[2 * pair]) |
           (static_cast<uint32_t>(static_cast<uint16_t>(lanes[2 * pair + 1])) << 16);
  }

 private:
  Bench& bench_;
  std::vector<Lanes> codes_;
  std::vector<Observed> beats_;
};

// Busy input with every lane different, and the loops running
void stimulus(Bench& bench) {
  Random& random = bench.random();
  for (int k = 0; k < kLanes; ++k) {
    bench.adc.lane[k].offset_lsb = random.uniform(-12.0, 12.0);
    bench.adc.lane[k].gain = random.uniform(-0.01, 0.01);
    bench.adc.lane[k].noise_rms = 0.7;
  }
  bench.adc.tones = {{random.uniform(0.3e9, 3.1e9), -2.0, 0.0}, {0.41e9, -18.0, 1.0}};
}

struct Capture {
  bool accepted = false;
  bool raw = false;
  uint64_t arm = 0;    // cycle the arming write acted on
  uint64_t fire = 0;   // s
  uint64_t done = 0;   // D
};

uint64_t completion(const Bench& bench, bool raw, uint64_t fire) {
  return fire + reg::kSnapBeats + 1 + (raw ? 0 : static_cast<uint64_t>(bench.latency()));
}

bdl::ApbAccess snap_write_access(uint32_t value, uint8_t strb = 0xF) {
  bdl::ApbAccess access;
  access.write = true;
  access.addr = reg::kSnapCtrl;
  access.wdata = value;
  access.strb = strb;
  return access;
}

bdl::ApbAccess read_access(uint16_t addr) {
  bdl::ApbAccess access;
  access.addr = addr;
  access.strb = 0;
  return access;
}

Capture arm(Bench& bench, bool raw, int trigger) {
  const uint32_t value = reg::kSnapArm | reg::snap_trigger(trigger) | (raw ? reg::kSnapRaw : 0u);
  const ApbRecord record = bench.apb(snap_write_access(value));
  Capture capture;
  capture.accepted = !record.result.slverr;
  capture.raw = raw;
  capture.arm = record.cycle;
  return capture;
}

void fired_on(Bench& bench, Capture& capture, uint64_t fire) {
  capture.fire = fire;
  capture.done = completion(bench, capture.raw, fire);
}

// An access whose access phase is first seen at the edge of input cycle t0,
// so that it starts on t0 - 1. It needs an idle bus.
ApbRecord access_at(Bench& bench, uint64_t t0, const bdl::ApbAccess& access) {
  bench.apb_wait();
  bench.check(bench.cycle() + 1 <= t0, "access wanted on cycle " + std::to_string(t0) +
                                            ", already at " + std::to_string(bench.cycle()));
  while (bench.cycle() + 1 < t0) bench.step();
  return bench.apb(access);
}

void expect_refused_read(Bench& bench, const ApbRecord& record, uint64_t t0, const std::string& what) {
  bench.check(record.result.slverr, what + ": read not refused");
  bench.check(record.result.wait_states == 0 && record.cycle == t0,
              what + ": refused read took " + std::to_string(record.result.wait_states) +
                  " wait states");
  bench.check(record.result.rdata == 0, what + ": refused read returned " + hex(record.result.rdata));
}

void expect_served_read(Bench& bench, const ApbRecord& record, uint64_t t0, const std::string& what) {
  bench.check(!record.result.slverr, what + ": read refused");
  bench.check(record.result.wait_states == 2 && record.cycle == t0 + 2,
              what + ": served read took " + std::to_string(record.result.wait_states) +
                  " wait states");
}

uint32_t status_and_clear(Bench& bench) {
  const uint32_t status = read_status(bench);
  clear_status(bench);
  return status;
}

bool bit(uint32_t value, int index) { return ((value >> index) & 1u) != 0; }

// The interrupt pin on the edge after a STATUS read, as reg_random checks it
void expect_irq(Bench& bench, bool high, const std::string& what) {
  const uint32_t status = read_status(bench);
  bench.step();
  bench.check(bench.irq() == high, what + ": irq " + (bench.irq() ? "high" : "low") +
                                       " with STATUS " + hex(status));
}

// Reads the listed beats back to back and checks every word against the
// recorder. The model checks each response on its own.
int check_beats(Bench& bench, const Recorder& recorder, const Capture& capture,
                const std::vector<int>& beats) {
  constexpr size_t kChunk = 64;
  bench.apb_wait();
  bench.check(bench.cycle() >= capture.done, "readback before the capture completed");
  int words = 0;
  for (size_t first = 0; first < beats.size(); first += kChunk) {
    std::vector<std::pair<int, ApbRecord*>> records;
    for (size_t i = first; i < std::min(beats.size(), first + kChunk); ++i) {
      for (int pair = 0; pair < 8; ++pair) {
        records.emplace_back(beats[i] * 8 + pair,
                             bench.apb_queue(read_access(reg::snap_data(beats[i], pair))));
      }
    }
    bench.apb_wait();
    uint64_t previous = 0;
    for (const auto& [slot, record] : records) {
      const int beat = slot / 8;
      const int pair = slot % 8;
      const std::string what = std::string(capture.raw ? "raw" : "output") + " capture from " +
                               std::to_string(capture.fire) + ", beat " + std::to_string(beat) +
                               " pair " + std::to_string(pair);
      bench.check(!record->result.slverr && record->result.wait_states == 2,
                  what + ": read refused or wrong wait states");
      const uint32_t expected = recorder.word(capture.raw, capture.fire + beat, pair);
      bench.check(record->result.rdata == expected,
                  what + ": expected " + hex(expected) + ", got " + hex(record->result.rdata));
      if (previous != 0) {
        bench.check(record->cycle == previous + 4,
                    what + ": back-to-back read completed " +
                        std::to_string(record->cycle - previous) + " cycles after the last one");
      }
      previous = record->cycle;
      ++words;
    }
  }
  return words;
}

std::vector<int> every_beat() {
  std::vector<int> beats(reg::kSnapBeats);
  for (int b = 0; b < reg::kSnapBeats; ++b) beats[b] = b;
  return beats;
}

std::vector<int> some_beats(Random& random) {
  return {0, 1, static_cast<int>(random.range(2, 1021)), 1022, 1023};
}

void wait_past(Bench& bench, uint64_t cycle) {
  bench.apb_wait();
  while (bench.cycle() <= cycle) bench.step();
}

}  // namespace

// Immediate captures from both sources, refused reads and arming while busy,
// the completion cycle, and every word read back to back
TB_TEST(snap_immediate) {
  Recorder recorder(bench);
  stimulus(bench);
  bench.hardware_reset();
  int words = 0;

  bench.check(bench.read(reg::kSnapStatus) == 0, "SNAP_STATUS not idle after reset");
  bench.write(reg::kIrqEn, (1u << reg::kStSnapDone) | (1u << reg::kStSnapReadErr));
  const uint64_t early_start = bench.cycle() + 3;
  const ApbRecord early = access_at(bench, early_start, read_access(reg::snap_data(3, 2)));
  expect_served_read(bench, early, early_start, "read before any capture");

  for (const bool raw : {false, true}) {
    bench.step(bench.random().range(100, 3000));
    const int64_t delta = counter_delta(bench);
    Capture capture = arm(bench, raw, reg::kSnapImmediate);
    bench.check(capture.accepted, "immediate arming refused");
    fired_on(bench, capture, capture.arm);
    const std::string name = raw ? "raw capture" : "output capture";

    const uint32_t state = bench.read(reg::kSnapStatus);
    bench.check(state == reg::kSnapCapturing, name + ": SNAP_STATUS " + hex(state) + " while capturing");
    bench.check(bench.read(reg::kSnapCtrl) == (raw ? reg::kSnapRaw : 0u), name + ": SNAP_CTRL readback");
    const uint64_t first = bench.read64(reg::kSnapFirstLo);
    bench.check(first == 16 * static_cast<uint64_t>(capture.fire + delta),
                name + ": SNAP_FIRST " + hex(first, 16) + " is not idx of the arming cycle");

    // Refused while busy, without APB_ERR
    clear_status(bench);
    expect_irq(bench, false, name + " before refused reads");
    for (int i = 0; i < 4; ++i) {
      const uint64_t t0 = bench.cycle() + 1 + bench.random().range(0, 200);
      const ApbRecord record = access_at(bench, t0, read_access(reg::snap_data(static_cast<int>(bench.random().below(1024)), i)));
      expect_refused_read(bench, record, t0, name + " during capture");
    }
    expect_irq(bench, true, name + " after refused reads");
    uint32_t status = status_and_clear(bench);
    bench.check(bit(status, reg::kStSnapReadErr) && !bit(status, reg::kStApbErr),
                name + ": STATUS " + hex(status) + " after refused reads");
    bench.check(!arm(bench, !raw, reg::kSnapImmediate).accepted, name + ": arming while busy taken");
    bench.check(!bench.write_ok(reg::kSnapCtrl, raw ? 0u : reg::kSnapRaw),
                name + ": SOURCE write while busy taken");
    status = status_and_clear(bench);
    bench.check(bit(status, reg::kStApbErr) && !bit(status, reg::kStSnapReadErr),
                name + ": STATUS " + hex(status) + " after refused writes");

    // Completion on D. A read that starts on D - 1 is refused and one that
    // starts on D is served. A refused read ends on the edge after its start,
    // so the next one can start two cycles later at the earliest.
    const uint64_t busy_start = raw ? capture.done - 1 : capture.done;
    const ApbRecord last_busy = access_at(bench, busy_start, read_access(reg::snap_data(0, 0)));
    expect_refused_read(bench, last_busy, busy_start, name + " started before D");
    const ApbRecord ready = access_at(bench, busy_start + 2, read_access(reg::snap_data(0, 0)));
    expect_served_read(bench, ready, busy_start + 2, name + " started from D");
    expect_irq(bench, true, name + " after completion");
    status = status_and_clear(bench);
    bench.check(bit(status, reg::kStSnapDone), name + ": SNAP_DONE not set");
    expect_irq(bench, false, name + " after clearing SNAP_DONE");
    bench.check(bench.read(reg::kSnapStatus) == reg::kSnapDone, name + ": SNAP_STATUS not DONE");

    words += check_beats(bench, recorder, capture, every_beat());
    bench.check(bench.read(reg::kSnapStatus) == reg::kSnapDone, name + ": DONE lost by reads");
  }

  // The status bit is set on D - 1, so a STATUS read acting on D + 1 sees it
  // and one acting on D does not
  clear_status(bench);
  Capture capture = arm(bench, true, reg::kSnapImmediate);
  fired_on(bench, capture, capture.arm);
  const ApbRecord before = access_at(bench, capture.done, read_access(reg::kStatus));
  bench.check(!bit(before.result.rdata, reg::kStSnapDone), "SNAP_DONE seen on D");
  const ApbRecord after = access_at(bench, capture.done + 2, read_access(reg::kStatus));
  bench.check(bit(after.result.rdata, reg::kStSnapDone), "SNAP_DONE not seen on D + 2");
  words += check_beats(bench, recorder, capture, some_beats(bench.random()));
  bench.figure("words", std::to_string(words));
}

// Index triggers at every value of N mod 16, alternating the source, an index
// already passed, and one far ahead that never fires
TB_TEST(snap_index) {
  Recorder recorder(bench);
  stimulus(bench);
  bench.hardware_reset();
  Random& random = bench.random();
  int words = 0;

  for (int f = 0; f < 16; ++f) {
    const bool raw = (f & 1) != 0;
    const int64_t delta = counter_delta(bench);
    const uint64_t target = bench.cycle() + random.range(60, 400);
    const uint64_t n_index = 16 * static_cast<uint64_t>(target + delta) + static_cast<uint64_t>(f);
    bench.write64(reg::kSnapNLo, n_index);
    Capture capture = arm(bench, raw, reg::kSnapIndex);
    bench.check(capture.accepted, "index arming refused");
    fired_on(bench, capture, target);
    const std::string name = "index N mod 16 = " + std::to_string(f);

    const ApbRecord armed = access_at(bench, target, read_access(reg::kSnapStatus));
    bench.check(armed.result.rdata == reg::kSnapArmed, name + ": SNAP_STATUS " + hex(armed.result.rdata) + " on the firing cycle");
    const ApbRecord capturing = access_at(bench, target + 2, read_access(reg::kSnapStatus));
    bench.check(capturing.result.rdata == reg::kSnapCapturing, name + ": not capturing after the index");
    const uint64_t first = bench.read64(reg::kSnapFirstLo);
    bench.check(first == (n_index & ~15ull), name + ": SNAP_FIRST " + hex(first, 16));

    wait_past(bench, capture.done);
    words += check_beats(bench, recorder, capture, some_beats(random));
    bench.check((recorder.beat(capture.fire).sample != recorder.beat(capture.fire + 1).sample),
                name + ": output did not move between beats");
  }

  // An index already passed fires on the arming cycle
  {
    const int64_t delta = counter_delta(bench);
    bench.write64(reg::kSnapNLo, 16 * static_cast<uint64_t>(bench.cycle() + delta) - 16 * 5000 + 9);
    Capture capture = arm(bench, false, reg::kSnapIndex);
    fired_on(bench, capture, capture.arm);
    bench.check(bench.read64(reg::kSnapFirstLo) == 16 * static_cast<uint64_t>(capture.arm + delta),
                "a passed index did not fire on the arming cycle");
    wait_past(bench, capture.done);
    words += check_beats(bench, recorder, capture, some_beats(random));
  }

  // An index 2^58 cycles ahead does not fire, and is cancelled
  {
    const int64_t delta = counter_delta(bench);
    bench.write64(reg::kSnapNLo, 16 * (static_cast<uint64_t>(bench.cycle() + delta) + (1ull << 58)));
    const Capture capture = arm(bench, true, reg::kSnapIndex);
    bench.check(capture.accepted, "far index arming refused");
    bench.step(3000);
    bench.check(bench.read(reg::kSnapStatus) == reg::kSnapArmed, "far index capture fired");
    bench.write(reg::kSnapCtrl, reg::kSnapCancel);
    bench.check(bench.read(reg::kSnapStatus) == 0, "far index capture not cancelled");
  }
  bench.figure("words", std::to_string(words));
}

// Marker triggers at several marker spacings from both sources
TB_TEST(snap_marker) {
  Recorder recorder(bench);
  stimulus(bench);
  bench.hardware_reset();
  Random& random = bench.random();
  int words = 0;

  const int shifts[] = {4, 7, 10, 6};
  for (int round = 0; round < 4; ++round) {
    const int shift = shifts[round];
    const bool raw = (round & 1) != 0;
    bench.write(reg::kMarkerShift, static_cast<uint32_t>(shift));
    bench.step(random.range(1, 300));
    const int64_t delta = counter_delta(bench);
    Capture capture = arm(bench, raw, reg::kSnapMarker);
    bench.check(capture.accepted, "marker arming refused");

    // The first beat at or after the arming cycle with idx a multiple of 2^shift
    const uint64_t spacing = 1ull << (shift - 4);
    const uint64_t number = static_cast<uint64_t>(capture.arm + delta);
    const uint64_t marked = (number + spacing - 1) / spacing * spacing;
    fired_on(bench, capture, marked - static_cast<uint64_t>(delta));
    const std::string name = "marker shift " + std::to_string(shift);

    wait_past(bench, capture.fire + bench.latency() + 2);
    bench.check(bench.read64(reg::kSnapFirstLo) == 16 * marked, name + ": SNAP_FIRST");
    bench.check(bit(recorder.beat(capture.fire).tuser, reg::kTuserMarker),
                name + ": first captured beat carries no marker");
    wait_past(bench, capture.done);
    words += check_beats(bench, recorder, capture, some_beats(random));
  }
  bench.figure("words", std::to_string(words));
}

// Captures across a realignment and a commit landing, triggers cancelled by a
// realignment, and an immediate capture on a realigning cycle
TB_TEST(snap_realign) {
  Recorder recorder(bench);
  stimulus(bench);
  uint64_t rise = ~0ull;
  bench.sysref = [&rise](uint64_t cycle) { return cycle >= rise && cycle < rise + 3; };
  bench.hardware_reset();
  Random& random = bench.random();
  const uint64_t reload = 0x0123456789ABC00Dull;
  bench.write64(reg::kReloadLo, reload);
  int words = 0;

  // Fired before a realignment, the capture runs on
  for (const bool raw : {false, true}) {
    const int64_t delta = counter_delta(bench);
    bench.write(reg::kSysrefCtrl, reg::kSysrefOneShot | reg::kSysrefArm);
    Capture capture = arm(bench, raw, reg::kSnapImmediate);
    fired_on(bench, capture, capture.arm);
    rise = capture.fire + random.range(5, 1000);
    wait_past(bench, capture.done);
    bench.check(bit(recorder.beat(rise).tuser, reg::kTuserRealign), "no realignment in the capture");
    bench.check(bench.read(reg::kSnapStatus) == reg::kSnapDone, "capture across a realignment not done");
    bench.check(bench.read64(reg::kSnapFirstLo) == 16 * static_cast<uint64_t>(capture.fire + delta),
                "SNAP_FIRST moved by a later realignment");
    const uint32_t status = status_and_clear(bench);
    bench.check(!bit(status, reg::kStSnapCancelled), "fired capture cancelled");
    const int around = static_cast<int>(rise - capture.fire);
    words += check_beats(bench, recorder, capture, {0, around - 1, around, around + 1, 1023});
  }
  // Index and marker captures cancelled by a realignment before they fire,
  // and one on the cycle it would fire. The buffer is busy through the
  // realigning cycle and keeps its contents.
  Capture previous = arm(bench, true, reg::kSnapImmediate);
  fired_on(bench, previous, previous.arm);
  wait_past(bench, previous.done);
  for (int round = 0; round < 3; ++round) {
    const int trigger = round == 1 ? reg::kSnapMarker : reg::kSnapIndex;
    const int64_t delta = counter_delta(bench);
    const uint64_t fire = bench.cycle() + random.range(200, 400);
    bench.write64(reg::kSnapNLo, 16 * static_cast<uint64_t>(fire + delta) + random.below(16));
    bench.write(reg::kMarkerShift, 40);
    bench.write(reg::kSysrefCtrl, reg::kSysrefOneShot | reg::kSysrefArm);
    const uint64_t first_before = bench.read64(reg::kSnapFirstLo);
    const Capture capture = arm(bench, round == 2, trigger);
    bench.check(capture.accepted, "arming refused");
    rise = round == 2 ? fire : capture.arm + random.range(20, 150);
    const std::string name = "realignment on cycle " + std::to_string(rise) + " round " + std::to_string(round);

    // Busy through the realigning cycle, idle from the next, so a read that
    // starts on the realigning cycle is refused and one that starts on the
    // next cycle is served. The status bits of the realignment are seen by a
    // read acting two cycles after it.
    uint64_t start = rise + 2;
    if (round == 0) {
      const ApbRecord busy = access_at(bench, rise + 1, read_access(reg::snap_data(5, 5)));
      expect_refused_read(bench, busy, rise + 1, name);
      start = rise + 3;
    } else if (round == 1) {
      const ApbRecord seen = access_at(bench, rise + 2, read_access(reg::kStatus));
      bench.check(bit(seen.result.rdata, reg::kStSnapCancelled) && bit(seen.result.rdata, reg::kStRealign),
                  name + ": STATUS " + hex(seen.result.rdata) + " two cycles after the realignment");
      start = rise + 4;
    }
    const ApbRecord idle = access_at(bench, start, read_access(reg::snap_data(5, 5)));
    expect_served_read(bench, idle, start, name);
    bench.check(idle.result.rdata == recorder.word(true, previous.fire + 5, 5),
                name + ": contents changed by a cancelled capture");
    const uint32_t status = status_and_clear(bench);
    bench.check(bit(status, reg::kStSnapCancelled), name + ": SNAP_CANCELLED not set");
    bench.check(bench.read(reg::kSnapStatus) == 0, name + ": SNAP_STATUS not idle");
    wait_past(bench, rise + bench.latency() + 2);
    bench.check(bit(recorder.beat(rise).tuser, reg::kTuserRealign), name + ": no realignment");
    bench.check(bench.read64(reg::kSnapFirstLo) == first_before,
                name + ": SNAP_FIRST loaded by a cancelled capture");
  }

  // Immediate capture armed on a realigning cycle starts at the reload value
  bench.write(reg::kSysrefCtrl, reg::kSysrefOneShot | reg::kSysrefArm);
  rise = bench.cycle() + 20;
  const ApbRecord write = access_at(bench, rise, snap_write_access(reg::kSnapArm));
  bench.check(write.cycle == rise && !write.result.slverr, "arming on the realigning cycle");
  Capture capture;
  capture.arm = rise;
  fired_on(bench, capture, rise);
  wait_past(bench, capture.done);
  bench.check(bench.read64(reg::kSnapFirstLo) == (reload & ~15ull),
              "immediate capture on a realignment: SNAP_FIRST not the reload value");
  bench.check(!bit(status_and_clear(bench), reg::kStSnapCancelled), "immediate capture cancelled");
  words += check_beats(bench, recorder, capture, some_beats(random));

  // A capture across a commit landing, from the output
  for (int k = 0; k < kLanes; k += 3) bench.write(reg::shadow_ofs(k), static_cast<uint32_t>(random.range(-600, 600)));
  const CommitTicket ticket = commit_now(bench);
  bench.check(ticket.accepted, "commit refused");
  while (bench.cycle() + 400 < ticket.first_landing) bench.step();
  capture = arm(bench, false, reg::kSnapImmediate);
  fired_on(bench, capture, capture.arm);
  wait_past(bench, capture.done);
  const int landing = static_cast<int>(ticket.first_landing - capture.fire);
  bench.check(landing > 0 && landing < reg::kSnapBeats, "commit did not land inside the capture");
  bench.check(bit(recorder.beat(ticket.first_landing).tuser, reg::kTuserCommit), "no commit beat");
  std::vector<int> beats;
  for (int b = landing - 20; b <= landing + 20; ++b) beats.push_back(b);
  words += check_beats(bench, recorder, capture, beats);
  bench.figure("words", std::to_string(words));
}

// CANCEL, refused and partial SNAP_CTRL writes, and CANCEL against a
// realignment on one cycle
TB_TEST(snap_cancel) {
  Recorder recorder(bench);
  stimulus(bench);
  uint64_t rise = ~0ull;
  bench.sysref = [&rise](uint64_t cycle) { return cycle >= rise && cycle < rise + 3; };
  bench.hardware_reset();
  Random& random = bench.random();

  Capture previous = arm(bench, false, reg::kSnapImmediate);
  fired_on(bench, previous, previous.arm);
  wait_past(bench, previous.done);
  int words = check_beats(bench, recorder, previous, {17});

  // CANCEL of an armed index capture
  const int64_t delta = counter_delta(bench);
  bench.write64(reg::kSnapNLo, 16 * static_cast<uint64_t>(bench.cycle() + delta + 2000));
  bench.check(arm(bench, true, reg::kSnapIndex).accepted, "index arming refused");
  bench.check(bench.read(reg::kSnapStatus) == reg::kSnapArmed, "not ARMED, or DONE kept after arming");
  bench.check(!bench.write_ok(reg::kSnapCtrl, reg::kSnapArm | reg::snap_trigger(reg::kSnapIndex)),
              "arming while armed taken");
  bench.check(!bench.write_ok(reg::kSnapCtrl, 0), "SNAP_CTRL write while armed taken");
  bench.check(bit(status_and_clear(bench), reg::kStApbErr), "refused write while armed set no APB_ERR");
  bench.write64(reg::kSnapNLo, 0x1111222233334444ull);
  bench.check(bench.read64(reg::kSnapNLo) == 0x1111222233334444ull, "SNAP_N readback");
  bench.check(bench.write_ok(reg::kSnapCtrl, reg::kSnapCancel | reg::snap_trigger(2)),
              "CANCEL refused while armed");
  bench.check(bench.read(reg::kSnapCtrl) == (reg::kSnapRaw | reg::snap_trigger(reg::kSnapIndex)),
              "CANCEL changed SOURCE or TRIGGER");
  bench.check(bench.read(reg::kSnapStatus) == 0, "SNAP_STATUS not idle after CANCEL");
  const ApbRecord kept = bench.apb(read_access(reg::snap_data(17, 3)));
  bench.check(!kept.result.slverr && kept.result.rdata == recorder.word(false, previous.fire + 17, 3),
              "contents changed by a cancelled capture");
  uint32_t status = status_and_clear(bench);
  bench.check(!bit(status, reg::kStSnapCancelled) && !bit(status, reg::kStApbErr),
              "CANCEL set STATUS " + hex(status));

  // Refused writes change nothing
  bench.check(bench.write_ok(reg::kSnapCtrl, reg::kSnapRaw), "SOURCE write refused");
  bench.check(!bench.write_ok(reg::kSnapCtrl, reg::kSnapArm | reg::kSnapCancel), "ARM with CANCEL taken");
  bench.check(!bench.write_ok(reg::kSnapCtrl, reg::kSnapArm | reg::snap_trigger(3)), "TRIGGER 3 armed");
  bench.check(bench.read(reg::kSnapCtrl) == reg::kSnapRaw, "refused write changed SNAP_CTRL");
  bench.check(bench.read(reg::kSnapStatus) == 0, "refused write armed a capture");
  status = status_and_clear(bench);
  bench.check(bit(status, reg::kStApbErr), "refused write did not set APB_ERR");
  bench.check(bench.write_ok(reg::kSnapCtrl, reg::snap_trigger(3) | 1), "TRIGGER 3 not stored");
  bench.check(bench.read(reg::kSnapCtrl) == 7, "TRIGGER 3 readback");
  bench.check(!bench.write_ok(reg::kSnapCtrl, reg::kSnapArm, 0x2), "stored TRIGGER 3 armed");
  bench.check(bench.write_ok(reg::kSnapCtrl, reg::kSnapArm | reg::snap_trigger(1), 0x1),
              "write without byte 1 refused");
  bench.check(bench.read(reg::kSnapCtrl) == reg::snap_trigger(1) && bench.read(reg::kSnapStatus) == 0,
              "ARM without its byte strobe armed a capture");
  bench.check(!bench.write_ok(reg::snap_data(0, 0), 0), "write to SNAP_DATA taken");
  bench.check(!bench.write_ok(reg::kSnapStatus, 0), "write to SNAP_STATUS taken");
  bench.check(!bench.write_ok(reg::kSnapFirstLo, 0), "write to SNAP_FIRST taken");
  status = status_and_clear(bench);
  bench.check(bit(status, reg::kStApbErr) && !bit(status, reg::kStSnapReadErr), "APB_ERR after bad writes");

  // ARM with only byte 1 strobed uses the stored SOURCE and TRIGGER
  bench.write(reg::kSnapCtrl, reg::kSnapRaw | reg::snap_trigger(reg::kSnapImmediate));
  Capture capture;
  capture.raw = true;
  const ApbRecord armed = bench.apb(snap_write_access(reg::kSnapArm | reg::snap_trigger(1), 0x2));
  bench.check(!armed.result.slverr, "ARM on byte 1 refused");
  capture.arm = armed.cycle;
  fired_on(bench, capture, armed.cycle);

  // CANCEL after firing does nothing
  bench.check(bench.write_ok(reg::kSnapCtrl, reg::kSnapCancel), "CANCEL while capturing refused");
  bench.check(bench.read(reg::kSnapStatus) == reg::kSnapCapturing, "CANCEL stopped a fired capture");
  wait_past(bench, capture.done);
  bench.check(bench.read(reg::kSnapStatus) == reg::kSnapDone, "capture after CANCEL not done");
  words += check_beats(bench, recorder, capture, some_beats(random));
  bench.check(bench.write_ok(reg::kSnapCtrl, reg::kSnapCancel), "CANCEL while idle refused");
  bench.check(bench.read(reg::kSnapStatus) == reg::kSnapDone, "CANCEL while idle cleared DONE");

  // CANCEL and a realignment on one cycle: dropped without SNAP_CANCELLED
  bench.write(reg::kMarkerShift, 40);
  bench.write(reg::kSysrefCtrl, reg::kSysrefOneShot | reg::kSysrefArm);
  bench.check(arm(bench, false, reg::kSnapMarker).accepted, "marker arming refused");
  clear_status(bench);
  rise = bench.cycle() + 30;
  const ApbRecord cancel = access_at(bench, rise, snap_write_access(reg::kSnapCancel));
  bench.check(cancel.cycle == rise && !cancel.result.slverr, "CANCEL on the realigning cycle");
  status = status_and_clear(bench);
  bench.check(bit(status, reg::kStRealign), "no realignment with the CANCEL");
  bench.check(!bit(status, reg::kStSnapCancelled), "SNAP_CANCELLED set with a CANCEL on the same cycle");
  bench.check(bench.read(reg::kSnapStatus) == 0, "capture not dropped");
  bench.check(bench.read(reg::kSnapCtrl) == reg::snap_trigger(reg::kSnapMarker), "SNAP_CTRL after CANCEL");
  bench.figure("words", std::to_string(words));
}

// Hardware reset in the middle of a capture and while armed, with an access
// in the first cycle after each reset
TB_TEST(snap_reset) {
  Recorder recorder(bench);
  stimulus(bench);
  bench.hardware_reset();
  Random& random = bench.random();
  int words = 0;

  for (int round = 0; round < 4; ++round) {
    const bool raw = (round & 1) != 0;
    if (round == 2) {
      const int64_t delta = counter_delta(bench);
      bench.write64(reg::kSnapNLo, 16 * static_cast<uint64_t>(bench.cycle() + delta + 500));
    }
    const Capture capture = arm(bench, raw, round == 2 ? reg::kSnapIndex : reg::kSnapImmediate);
    bench.check(capture.accepted, "arming refused");
    bench.step(random.range(2, 1000));

    bench.assert_reset();
    bench.step(random.range(1, 8));
    const uint16_t first_addr =
        round % 2 == 0 ? reg::kSnapStatus : reg::snap_data(static_cast<int>(random.below(1024)), 0);
    ApbRecord* first = bench.apb_queue(read_access(first_addr));
    bench.release_reset();
    while (!first->done) bench.step();
    // Started in reset, so the block sees the access start on E_0 and adds a
    // wait state
    if (first_addr == reg::kSnapStatus) {
      bench.check(first->cycle == 1 && first->result.wait_states == 1,
                  "first access completed on cycle " + std::to_string(first->cycle));
      bench.check(first->result.rdata == 0, "SNAP_STATUS " + hex(first->result.rdata) + " after reset");
    } else {
      bench.check(first->cycle == 3 && first->result.wait_states == 3 && !first->result.slverr,
                  "first SNAP_DATA read after reset completed on cycle " + std::to_string(first->cycle));
    }
    bench.check(bench.read64(reg::kSnapFirstLo) == 0, "SNAP_FIRST survived reset");
    bench.check(bench.read(reg::kSnapCtrl) == 0, "SNAP_CTRL survived reset");
    bench.check(bench.read64(reg::kSnapNLo) == 0, "SNAP_N survived reset");
    const uint32_t status = read_status(bench);
    bench.check((status & ((1u << reg::kStSnapDone) | (1u << reg::kStSnapReadErr))) == 0,
                "snapshot status survived reset");

    // Nothing fires after the reset
    bench.step(1200);
    bench.check(bench.read(reg::kSnapStatus) == 0, "capture survived reset");
  }

  // A new capture after reset
  Capture capture = arm(bench, false, reg::kSnapImmediate);
  fired_on(bench, capture, capture.arm);
  wait_past(bench, capture.done);
  words += check_beats(bench, recorder, capture, some_beats(random));
  bench.figure("words", std::to_string(words));
}

}  // namespace tb
