#include "model_state.h"

namespace bdl {

// Cycle number that a comparison made for the next input cycle uses
uint64_t ModelState::now() const {
  if (cycle == 0) return 0;
  return ((index_ >> 4) + 1) & kCycleMask;
}

uint32_t ModelState::timebase_step(bool sysref) {
  const uint64_t c = cycle;
  const uint64_t nominal = c == 0 ? 0 : index_ + 16;

  uint32_t phase = 0;
  if (c != 0 && sysref_period_ > 1 && phase_ < sysref_period_ - 1) phase = phase_ + 1;

  // SYSREF edge
  const bool rising = sysref && !last_sysref_;
  last_sysref_ = sysref;
  bool realign = false;
  if (rising) {
    capture_ = nominal;
    if (sysref_mode_ == 1 && sysref_arm_) {
      realign = true;
      sysref_arm_ = false;
    } else if (sysref_mode_ == 2 && phase != 0) {
      realign = true;
    }
  }

  uint32_t side = 0;
  if (realign) {
    index_ = reload_ & ~0xFull;
    phase_ = 0;
    last_realign_ = c;
    side |= kTuRealign;
    count_event(kCntRealign, kStRealign);
    if (commit_.armed) cancel_commit();
  } else {
    index_ = nominal;
    phase_ = phase;
  }

  // Marker
  const uint64_t marker_mask = (1ull << marker_shift_) - 1;
  if ((index_ & marker_mask) == 0) side |= kTuMarker;
  return side;
}

}  // namespace bdl
