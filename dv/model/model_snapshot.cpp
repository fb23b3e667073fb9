#include "model_state.h"

namespace bdl {

namespace {

constexpr uint32_t kSourceRaw = 1;
constexpr uint32_t kControlFields = 7;
constexpr uint32_t kOpArm = 1u << 8;
constexpr uint32_t kOpCancel = 1u << 9;
constexpr uint32_t kTriggerImmediate = 0;
constexpr uint32_t kTriggerIndex = 1;
constexpr uint32_t kTriggerMarker = 2;
constexpr uint32_t kTriggerReserved = 3;
constexpr uint32_t kStatusArmed = 1;
constexpr uint32_t kStatusCapturing = 2;
constexpr uint32_t kStatusDone = 4;
constexpr int kDataWaits = 2;

int64_t difference60(uint64_t a, uint64_t b) {
  const uint64_t sign = 1ull << 59;
  return static_cast<int64_t>((((a - b) & kCycleMask) ^ sign) - sign);
}

int16_t widen(int16_t code) {
  const uint32_t field = static_cast<uint32_t>(code) & 0xFFFu;
  return static_cast<int16_t>((field ^ 0x800u) - 0x800u);
}

uint64_t set_word(uint64_t value, bool high, uint32_t data, uint32_t byte_mask) {
  const int shift = high ? 32 : 0;
  const uint32_t old_word = static_cast<uint32_t>(value >> shift);
  const uint32_t word = (old_word & ~byte_mask) | (data & byte_mask);
  return (value & ~(0xFFFFFFFFull << shift)) | (uint64_t{word} << shift);
}

}  // namespace

// A capture armed on a keeps the buffer busy from a + 1 up to its
// completion, or up to and including its cancelling cycle
bool Snapshot::busy(uint64_t t) const {
  if (arm_cycle == kNever || t <= arm_cycle) return false;
  if (cancel_cycle != kNever) return t <= cancel_cycle;
  if (fire_cycle != kNever) return t < done_cycle;
  return true;
}

// TRIGGER AND CAPTURE

void ModelState::snapshot_step(uint64_t number, uint32_t side, const InBeat& in) {
  const uint64_t c = cycle;
  Snapshot& snap = snapshot_;

  if (snap.phase == Snapshot::Phase::kArmed) {
    if (snap.trigger != kTriggerImmediate && (side & kTuRealign) != 0) {
      snap.phase = Snapshot::Phase::kIdle;
      snap.cancel_cycle = c;
      status_.set(kStSnapCancelled);
    } else {
      bool fire = true;
      if (snap.trigger == kTriggerIndex) fire = difference60(number, snap.target) >= 0;
      if (snap.trigger == kTriggerMarker) fire = (side & kTuMarker) != 0;
      if (fire) {
        snap.phase = Snapshot::Phase::kCapturing;
        snap.fire_cycle = c;
        snap.done_cycle = c + kSnapBeats + 1 + (snap.raw ? 0 : latency());
        snap.first = index_;
      }
    }
  }

  if (snap.phase != Snapshot::Phase::kCapturing) return;
  if (snap.raw && c - snap.fire_cycle < kSnapBeats) {
    SnapBeat& beat = snap.fill[c - snap.fire_cycle];
    for (int k = 0; k < kLanes; ++k) beat[k] = widen(in.code[k]);
  }
  if (c + 1 == snap.done_cycle) {
    snap.data = snap.fill;
    snap.valid = true;
    snap.done = true;
    snap.phase = Snapshot::Phase::kIdle;
    status_.set(kStSnapDone);
  }
}

// Output beats reach the model after their input cycle, always before D - 1
void ModelState::snapshot_output(uint64_t beat, const OutBeat& out) {
  Snapshot& snap = snapshot_;
  if (snap.phase != Snapshot::Phase::kCapturing || snap.raw || beat < snap.fire_cycle) return;
  if (beat - snap.fire_cycle >= kSnapBeats) return;
  snap.fill[beat - snap.fire_cycle] = out.sample;
}

void ModelState::snapshot_history() {
  snapshot_.busy_history = (snapshot_.busy_history << 1) | (snapshot_.busy(cycle) ? 1u : 0u);
}

// REGISTERS

// Taken from the state after cycle t - 1, as the buffer stands for cycle t
uint32_t Snapshot::status_word(uint64_t t) const {
  uint32_t value = 0;
  if (busy(t)) value = phase == Phase::kArmed ? kStatusArmed : kStatusCapturing;
  if (done) value |= kStatusDone;
  return value;
}

bool ModelState::write_snapshot_register(uint16_t addr, uint32_t data, uint32_t byte_mask) {
  const uint64_t t = cycle;
  Snapshot& snap = snapshot_;
  switch (addr) {
    case 0x0F0:
    case 0x0F4:
      snap.n_index = set_word(snap.n_index, addr == 0x0F4, data, byte_mask);
      return true;
    case 0x0E8:
      break;
    default:
      return false;
  }

  const uint32_t op = data & byte_mask;
  const bool arm = (op & kOpArm) != 0;
  const bool cancel = (op & kOpCancel) != 0;
  const uint32_t control = ((snap.control & ~byte_mask) | op) & kControlFields;
  const uint32_t trigger = control >> 1;
  if (arm && cancel) return false;
  if (snap.busy(t - 1) && !cancel) return false;
  if (arm && trigger == kTriggerReserved) return false;

  // CANCEL leaves SOURCE and TRIGGER alone
  if (cancel) {
    if (snap.phase == Snapshot::Phase::kArmed) {
      snap.phase = Snapshot::Phase::kIdle;
      snap.cancel_cycle = t;
    }
    return true;
  }

  snap.control = control;
  if (!arm) return true;
  snap.phase = Snapshot::Phase::kArmed;
  snap.raw = (control & kSourceRaw) != 0;
  snap.trigger = trigger;
  snap.target = (snap.n_index >> 4) & kCycleMask;
  snap.arm_cycle = t;
  snap.fire_cycle = kNever;
  snap.done_cycle = kNever;
  snap.cancel_cycle = kNever;
  snap.done = false;
  return true;
}

// The bench hands an access to the model on its completion edge t. A refused
// read started on t - 1, a served one on t - 3. A read that completes on t
// while the buffer is idle for t - 1 but was busy for t - 3 fits neither, so
// it returns a wait-state count that no access can have.
ApbResult ModelState::read_snapshot_data(uint16_t addr) {
  const uint64_t t = cycle;
  const Snapshot& snap = snapshot_;
  ApbResult result;
  if (snap.busy(t - 1)) {
    result.slverr = true;
    status_.set(kStSnapReadErr);
    return result;
  }

  result.wait_states = (snap.busy_history & 4u) != 0 ? -1 : kDataWaits;
  const int beat = (addr - 0x8000) >> 5;
  const int pair = (addr >> 2) & 7;
  const SnapBeat& word = snap.data[beat];
  result.rdata = (static_cast<uint32_t>(static_cast<uint16_t>(word[2 * pair]))) |
                 (static_cast<uint32_t>(static_cast<uint16_t>(word[2 * pair + 1])) << 16);
  result.rdata_mask = snap.valid ? ~0u : 0u;
  return result;
}

}  // namespace bdl
