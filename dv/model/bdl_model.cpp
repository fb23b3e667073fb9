#include "bdl_model.h"

#include "model_state.h"

namespace bdl {

namespace {

constexpr std::array<uint32_t, kConfigRegs> kConfigReset = {
    0x0C2F, 0x0812, 8, 0x0C15, 32, 0x0F16, 32, 65536, 0x0306, 1024, 3, 1000, 1510, 4, 0x08660A0F};

}  // namespace

// MODEL API

Model::Model(bool trim_only) : state_(std::make_unique<ModelState>(trim_only)) {}

Model::~Model() = default;

void Model::reset() { state_ = std::make_unique<ModelState>(state_->trim_only); }

ApbResult Model::apb(const ApbAccess& access) { return state_->access(access); }

int Model::irq() const { return state_->irq(); }

OutBeat Model::cycle(const InBeat& in, DtcDrive* dtc) { return state_->step(in, dtc); }

int Model::latency() const { return state_->latency(); }

uint64_t Model::cycle_count() const { return state_->cycle; }

// RESET

ModelState::ModelState(bool trim_only_variant) : trim_only(trim_only_variant) {
  shadow_config_ = kConfigReset;
  config_ = kConfigReset;
  restart_gear(ofs_gear_, kOfsStep);
  restart_gear(gain_gear_, kGainStep);
  restart_gear(skew_gear_, kSkewStep);
  record_view();
  views_[0] = views_[1];
}

// ONE INPUT CYCLE

OutBeat ModelState::step(const InBeat& in, DtcDrive* dtc) {
  const uint64_t c = cycle;
  const uint64_t number = now();
  uint32_t side = timebase_step(in.sysref);
  snapshot_step(number, side, in);

  if (c == next_start_) {
    start_window();
    side |= kTuWinStart;
  }

  decide_updates();

  // Stops. A window due on the stop cycle has already started, so the stop
  // abandons it and the gap LFSR has stepped for it.
  if (restart_request_) {
    restart_request_ = false;
    calibration_restart();
  }
  if (commit_.armed && c == commit_.stop_cycle) {
    stop_schedule(kNever);
    commit_.stopped_schedule = true;
  }
  if (commit_.armed && c == commit_.fire_cycle) fire_commit();

  // Window membership of this beat
  FrontBeat& beat = front_[c & 3];
  beat.window = window_active_ ? window_seq_ : 0;
  beat.window_first = window_active_ && c == window_first_;
  beat.window_last = window_active_ && c == window_last_;
  if (window_active_ && c == window_last_) complete_window();

  // DTC port
  uint16_t strobes = 0;
  if (c == 1) {
    dtc_code_.fill(0);
    strobes = 0xFFFF;
  }
  if (commit_.fired && commit_.dirty_dtc != 0) {
    const uint16_t upper = static_cast<uint16_t>(0xFFFFu << commit_.split);
    uint16_t lanes = 0;
    if (c == commit_.fire_cycle + kCommitPrep) lanes = commit_.dirty_dtc & upper;
    if (c == commit_.fire_cycle + kCommitPrep + 1 && commit_.split != 0) {
      lanes = commit_.dirty_dtc & static_cast<uint16_t>(~upper);
    }
    for (int k = 0; k < kLanes; ++k) {
      if ((lanes >> k) & 1u) dtc_code_[k] = static_cast<int8_t>(commit_.dtc[k]);
    }
    strobes |= lanes;
  }
  for (int i = 0; i < update_count_; ++i) {
    const PendingUpdate& update = updates_[i];
    if (update.stepped == 0 || update.strobe != c) continue;
    for (int k = 0; k < kLanes; ++k) {
      if ((update.stepped >> k) & 1u) dtc_code_[k] = static_cast<int8_t>(update.dtc[k]);
    }
    strobes |= update.stepped;
  }
  if (dtc != nullptr) {
    dtc->update = strobes;
    dtc->code = dtc_code_;
  }

  // Coefficient events
  const bool commit_lands = land_commit(&side);
  if (land_updates(commit_lands)) side |= kTuUpdate;

  // Data path
  front_stage(in, beat);
  beat.side = side;

  OutBeat out;
  if (trim_only) {
    correct_beat(c, &out);
    snapshot_output(c, out);
    solver_feed(c);
    if (c >= 1) accumulate(c - 1);
  } else if (c >= 1) {
    correct_beat(c - 1, &out);
    snapshot_output(c - 1, out);
    solver_feed(c - 1);
    if (c >= 2) accumulate(c - 2);
  }

  if (status_.busy()) status_.retire(c);
  snapshot_history();
  ++cycle;
  record_view();
  return out;
}

}  // namespace bdl
