#pragma once

#include <array>
#include <cstdint>

#include "bdl_model.h"
#include "model_solver.h"

namespace bdl {

// CONSTANTS
constexpr uint64_t kNever = ~0ull;
constexpr int kConfigRegs = 15;
constexpr int kCounters = 11;
constexpr int kBlockCounters = 10;  // at 0x0C0, the last counter sits at 0x074
constexpr int kStatusBits = 22;
constexpr uint32_t kStatusMask = (1u << kStatusBits) - 1;
constexpr uint64_t kCycleMask = (1ull << 60) - 1;
constexpr int kLatencyCorrector = 16;
constexpr int kLatencyTrimOnly = 6;
constexpr int kRestartLead = 1024;
constexpr int kCommitMinLead = 1024;
constexpr int kCommitPrep = 8;
constexpr int kFirstWindow = 1024;
constexpr int kPostingSlack = 64;
constexpr int kActiveSettle = 4;
// A write of L_APPLY acting on t is refused while an update or restart
// reload is due to land on X with t <= X <= t + 132
constexpr uint64_t kLApplyGuard = 132;
constexpr int kPendingUpdates = 4;
constexpr int64_t kIntegratorOne = 4096;  // 12 fraction bits
constexpr int kDtcMin = -64;
constexpr int kDtcMax = 63;

// The trim cannot move before the window's statistics exist, which is never
// before the second cycle after its last beat
constexpr uint64_t kTrimSettle = 2;

enum ConfigReg {
  kCalCtrl,
  kOfsStep,
  kOfsGear,
  kGainStep,
  kGainGear,
  kSkewStep,
  kSkewGear,
  kPwrFloor,
  kQualShift,
  kMeanSpread,
  kOfsDelta,
  kTrimWin,
  kTrimQ,
  kTrimHold,
  kSolverCfg
};

enum CalibrationMode { kModeStatistics = 0, kModeHybrid = 1, kModeOutOfBand = 2 };

enum StatusBit : uint32_t {
  kStAccSat = 1u << 0,
  kStIntLimit = 1u << 1,
  kStTrimLimit = 1u << 2,
  kStFrzOvr = 1u << 3,
  kStFrzSat = 1u << 4,
  kStFrzPower = 1u << 5,
  kStFrzSens = 1u << 6,
  kStFrzMeanSpread = 1u << 7,
  kStFrzPwrSpread = 1u << 8,
  kStFrzOfsDelta = 1u << 9,
  kStRealign = 1u << 10,
  kStCommitCancelled = 1u << 11,
  kStCommitRefused = 1u << 12,
  kStCommitLanded = 1u << 13,
  kStWindowDone = 1u << 14,
  kStUpdateDropped = 1u << 15,
  kStSnapReadErr = 1u << 16,
  kStApbErr = 1u << 17,
  kStRestartRefused = 1u << 18,
  kStSnapDone = 1u << 19,
  kStSnapCancelled = 1u << 20,
  kStFrzGuard = 1u << 21
};
constexpr int kFreezeShift = 3;  // freeze reasons sit at status bits 3 to 9
constexpr uint32_t kStFreezeAll = 0x7Fu << kFreezeShift;
constexpr uint32_t kStWindowResult = kStAccSat | kStIntLimit | kStFreezeAll | kStFrzGuard | kStWindowDone;

enum Counter {
  kCntFrzOvr = 0,
  kCntUpdateDropped = 7,
  kCntRealign = 8,
  kCntCommitCancelled = 9,
  kCntFrzGuard = 10
};

enum TuserBit : uint32_t {
  kTuMarker = 1u << 16,
  kTuRealign = 1u << 17,
  kTuUpdate = 1u << 18,
  kTuCommit = 1u << 19,
  kTuWinStart = 1u << 20
};

enum SatFlag : uint8_t {
  kSatSum = 1,
  kSatPower = 2,
  kSatMsd = 4,
  kSatSens = 8,
  kSatSolver = 16,  // B or C of the solver statistics, every lane
  kSatMoment = 32   // a moment sum, every lane
};

// STATUS
// Sticky bits whose hardware set can fall anywhere in a range of cycles. A
// bit is unknown while such a range is open, and stays unknown after it if
// software cleared it inside the range.
class StatusRegister {
 public:
  void set(uint32_t bits);
  void set_within(uint32_t bits, uint64_t first, uint64_t last, bool certain, bool from_loop);
  void make_uncertain(uint32_t bits, uint64_t from);
  void clear(uint32_t bits, uint64_t cycle);
  void retire(uint64_t cycle);
  bool busy() const { return count_ != 0; }
  uint32_t value() const { return value_; }
  uint32_t fixed(uint64_t read_cycle) const;

 private:
  struct Pending {
    uint32_t bits;
    uint32_t cleared;
    uint64_t first;
    uint64_t last;
    bool certain;
    bool from_loop;
  };
  static constexpr int kSlots = 8;

  uint32_t value_ = 0;
  uint32_t unknown_ = 0;
  std::array<Pending, kSlots> pending_{};
  int count_ = 0;
  std::array<uint64_t, kStatusBits> last_clear_{};
};

// A register value that may hold either its old or its new value after the
// input cycles first to last - 1, so mask() takes the cycle after them.
struct Ambiguity {
  uint32_t fixed = ~0u;
  uint64_t first = 0;
  uint64_t last = 0;

  void note(uint32_t old_value, uint32_t new_value, uint64_t from, uint64_t to);
  void note_mask(uint32_t same, uint64_t from, uint64_t to);
  uint32_t mask(uint64_t read_cycle) const {
    return (read_cycle > first && read_cycle <= last) ? fixed : ~0u;
  }
};

// DATA
struct LaneStats {
  int64_t sum = 0;
  int64_t power = 0;
  int64_t msd = 0;
  int64_t sens = 0;
  int64_t oob_b = 0;
  int64_t oob_c = 0;
  uint32_t ovr = 0;
  uint8_t sat = 0;
};
using StatsBank = std::array<LaneStats, kLanes>;
using LaneValues = std::array<int32_t, kLanes>;

// One input beat after the offset and gain stage
struct FrontBeat {
  LaneValues y{};
  LaneValues skew{};
  uint16_t flag = 0;
  uint32_t side = 0;    // TUSER bits 20:16
  uint32_t window = 0;  // window sequence number, 0 outside a window
  bool window_first = false;
  bool window_last = false;
};

struct CorrectedBeat {
  LaneValues out{};
  LaneValues deriv{};  // d of the skew filter, corrector only
  uint16_t own = 0;
  uint32_t window = 0;
  bool window_first = false;
  bool window_last = false;
};

struct Gear {
  int exp = 0;
  uint32_t count = 0;
};

struct PendingUpdate {
  uint64_t land = 0;
  uint64_t trim_from = 0;  // first cycle on which the trim may move for it
  uint64_t strobe = kNever;
  bool decided = false;
  uint16_t stepped = 0;  // lanes with a handover
  LaneValues ofs{};
  LaneValues gain{};
  LaneValues skew{};
  LaneValues dtc{};

  // Trim-only skew loop input from the window
  bool seek = false;  // loop qualified
  std::array<int64_t, kLanes> error{};
  std::array<int64_t, kLanes> sens{};
};

// Bracket-and-hold state of one lane in trim-only
struct SeekLane {
  bool hold = false;
  bool valid = false;
  int side = 1;  // the record belongs to code q + side
  int64_t error = 0;
  int64_t sens = 0;
  int run_sign = 1;
  int run_count = 0;
};

// A completed window whose statistics are not yet in the readout bank
struct CompletingWindow {
  bool valid = false;
  uint32_t seq = 0;
  int log2 = 12;
  uint64_t last_beat = 0;
  uint64_t next_start = 0;
  bool discard = false;
};

struct Commit {
  bool armed = false;
  bool fired = false;
  bool stopped_schedule = false;
  int split = 0;  // N mod 16
  uint64_t stop_cycle = kNever;
  uint64_t fire_cycle = kNever;
  uint64_t land_first = kNever;
  uint64_t land_last = kNever;

  // Contents frozen at firing
  uint16_t dirty_ofs = 0;
  uint16_t dirty_gain = 0;
  uint16_t dirty_trim = 0;  // SKEW or DTC dirty
  uint16_t dirty_dtc = 0;
  uint16_t dirty_cfg = 0;
  LaneValues ofs{};
  LaneValues gain{};
  LaneValues skew{};
  LaneValues dtc{};
  std::array<uint32_t, kConfigRegs> config{};
};

// SNAPSHOT BUFFER
constexpr int kSnapBeats = 1024;
using SnapBeat = std::array<int16_t, kLanes>;

struct Snapshot {
  enum class Phase { kIdle, kArmed, kCapturing };

  // Registers
  uint32_t control = 0;  // [0] SOURCE, [2:1] TRIGGER
  uint64_t n_index = 0;
  uint64_t first = 0;  // SNAP_FIRST

  // Capture in flight, or the last one
  Phase phase = Phase::kIdle;
  bool raw = false;
  uint32_t trigger = 0;
  uint64_t target = 0;  // floor(N / 16)
  uint64_t arm_cycle = kNever;
  uint64_t fire_cycle = kNever;
  uint64_t done_cycle = kNever;  // D
  uint64_t cancel_cycle = kNever;
  bool done = false;   // SNAP_STATUS DONE
  bool valid = false;  // contents defined
  uint32_t busy_history = 0;  // bit i: busy for cycle - 1 - i

  bool busy(uint64_t t) const;
  uint32_t status_word(uint64_t t) const;  // SNAP_STATUS for the buffer on cycle t
  std::array<SnapBeat, kSnapBeats> data{};
  std::array<SnapBeat, kSnapBeats> fill{};
};

// REGISTER VIEW
// The registers as recorded after input cycle c, which a read acting on
// c + 2 returns. Each mask marks the bits that read the same either way.
struct RegisterView {
  uint32_t status = 0;
  uint32_t status_fixed = ~0u;
  uint32_t irq_enable = 0;
  uint32_t window_count = 0;
  uint32_t window_count_fixed = ~0u;
  std::array<uint32_t, kCounters> counters{};
  std::array<uint32_t, kCounters> counters_fixed{};
  uint32_t l_apply = 0;
  uint32_t sysref_control = 0;
  uint32_t sysref_period = 0;
  uint64_t reload = 0;
  uint32_t marker_shift = 0;
  uint64_t commit_n = 0;
  uint32_t commit_state = 0;  // COMMIT_CTRL read word
  std::array<uint64_t, kPendingUpdates> landings{};  // updates and restart reloads due to land
  int landing_count = 0;
  uint64_t last_realign = kNever;
  uint64_t index = 0;
  uint64_t capture = 0;
  std::array<uint32_t, kConfigRegs> shadow_config{};
  uint16_t dirty_cfg = 0;
  std::array<LaneValues, 4> shadow_lanes{};  // OFS, GAIN, SKEW, DTC
  std::array<uint16_t, 4> dirty_lanes{};
  std::array<uint32_t, 4 * kLanes> active{};  // 0x200 to 0x2FC
  std::array<uint32_t, 4 * kLanes> active_fixed{};
  StatsBank bank{};
  StatsBank old_bank{};
  bool posting = false;   // either bank may be read
  bool unposted = false;  // a completed window the model has not posted
  uint32_t snap_control = 0;
  uint32_t snap_status = 0;
  uint64_t snap_n = 0;
  uint64_t snap_first = 0;
  uint32_t high_latch = 0;
  uint32_t high_latch_fixed = ~0u;
  uint32_t solver_status = 0;
  uint32_t solver_status_fixed = ~0u;
};

// MODEL STATE
class ModelState {
 public:
  explicit ModelState(bool trim_only_variant);

  OutBeat step(const InBeat& in, DtcDrive* dtc);
  ApbResult access(const ApbAccess& access);
  int irq() const;
  void record_view();
  int latency() const { return trim_only ? kLatencyTrimOnly : kLatencyCorrector; }

  const bool trim_only;
  uint64_t cycle = 0;  // next input cycle

  // SOLVER STUDY HOOKS
  const SolverReport& solver_report() const { return solver_.report; }
  void keep_solver_window(bool keep) { solver_stats_.keep = keep; }
  void check_gradient();

 private:
  // TIMEBASE
  uint32_t timebase_step(bool sysref);
  uint64_t now() const;

  // SCHEDULE AND LOOPS
  void start_window();
  void decide_updates();
  void stop_schedule(uint64_t restart);
  void calibration_restart();
  void complete_window();
  bool land_updates(bool commit_lands);
  void run_loops(const CompletingWindow& window, uint64_t first, uint64_t deadline);
  bool run_skew_loop(bool frozen, uint64_t first, uint64_t land);
  std::array<int64_t, kLanes> skew_errors() const;
  void seek_codes(PendingUpdate& update, bool apply);
  void hand_over(PendingUpdate& update, bool apply);
  void restart_gear(Gear& gear, ConfigReg step_reg);
  void count_event(int counter, uint32_t status_bit);

  // COMMITS
  void fire_commit();
  bool land_commit(uint32_t* side);
  void cancel_commit();
  void change_trim(int lane, int q, int c, int q_step, uint64_t first, uint64_t last);
  void note_trim_move(int lane, int q, int c, uint64_t first, uint64_t last);
  void move_trim(int lane, int q, int64_t c_fine, uint64_t first, uint64_t last);
  int64_t trim_total(int lane) const;

  // SNAPSHOT
  void snapshot_step(uint64_t number, uint32_t side, const InBeat& in);
  void snapshot_output(uint64_t beat, const OutBeat& out);
  void snapshot_history();
  bool write_snapshot_register(uint16_t addr, uint32_t data, uint32_t byte_mask);
  ApbResult read_snapshot_data(uint16_t addr);

  // SOLVER
  int calibration_mode() const;
  bool solver_active() const;
  void solver_clear();
  void solver_feed(uint64_t index);
  void solver_instant(uint64_t beat, int phase, bool moment);
  void post_solver_stats(uint32_t seq);
  bool run_solver(const CompletingWindow& window, const std::array<int64_t, kLanes>& power,
                  bool gain_frozen, bool skew_frozen, bool gain_final, bool overrange, uint64_t first,
                  uint64_t deadline);

  // DATA PATH
  void front_stage(const InBeat& in, FrontBeat& beat) const;
  void correct_beat(uint64_t beat, OutBeat* out);
  void accumulate(uint64_t beat);
  void post_window();
  void set_active(int lane, int ofs, int gain, int skew);

  // REGISTERS
  const RegisterView& view() const { return views_[cycle & 1]; }
  bool read_register(uint16_t addr, uint32_t* data, uint32_t* mask, int* waits);
  bool write_register(uint16_t addr, uint32_t data, uint32_t byte_mask, uint8_t strb,
                      int* waits, bool* quiet_error);
  void write_commit_ctrl(uint32_t op, bool* refused);
  uint64_t stat_value(const StatsBank& bank, int lane, int field) const;
  uint32_t config_field(ConfigReg reg, int lsb, int width) const;

  // Timebase
  uint64_t index_ = 0;  // idx of the last input cycle
  uint32_t phase_ = 0;
  bool last_sysref_ = false;
  uint64_t last_realign_ = kNever;
  uint64_t capture_ = 0;

  // Registers
  uint32_t irq_enable_ = 0;
  uint32_t window_count_ = 0;
  int l_apply_ = 0;
  uint32_t sysref_mode_ = 0;
  bool sysref_arm_ = false;
  uint32_t sysref_period_ = 64;
  uint64_t reload_ = 0;
  int marker_shift_ = 16;
  uint64_t commit_n_ = 0;
  std::array<uint32_t, kConfigRegs> shadow_config_{};
  std::array<uint32_t, kConfigRegs> config_{};
  uint16_t dirty_cfg_ = 0;
  LaneValues shadow_ofs_{};
  LaneValues shadow_gain_{};
  LaneValues shadow_skew_{};
  LaneValues shadow_dtc_{};
  uint16_t dirty_ofs_ = 0;
  uint16_t dirty_gain_ = 0;
  uint16_t dirty_skew_ = 0;
  uint16_t dirty_dtc_ = 0;
  std::array<uint32_t, kCounters> counters_{};
  std::array<Ambiguity, kCounters> counter_ambiguity_{};
  Ambiguity window_count_ambiguity_;
  uint32_t high_latch_ = 0;
  uint32_t high_latch_mask_ = ~0u;
  StatusRegister status_;
  bool restart_request_ = false;
  std::array<RegisterView, 2> views_{};  // after cycle - 2 at [cycle & 1]

  // Coefficients in effect at the front and skew stages
  LaneValues active_ofs_{};
  LaneValues active_gain_{};
  LaneValues active_skew_{};
  std::array<Ambiguity, kLanes> active_ofs_ambiguity_{};
  std::array<Ambiguity, kLanes> active_gain_ambiguity_{};

  // Trim
  LaneValues trim_q_{};
  LaneValues trim_c_{};
  LaneValues trim_fraction_{};  // 12 bits below c
  int q_step_ = 1510;
  LaneValues committed_total_{};  // T' of the last commit that landed SKEW or DTC
  std::array<Ambiguity, kLanes> trim_ambiguity_{};
  std::array<Ambiguity, kLanes> skew_ambiguity_{};
  std::array<int8_t, kLanes> dtc_code_{};
  std::array<SeekLane, kLanes> seek_{};

  // Loops
  std::array<int64_t, kLanes> ofs_integrator_{};
  std::array<int64_t, kLanes> gain_integrator_{};
  LaneValues committed_ofs_{};
  LaneValues committed_gain_{};
  Gear ofs_gear_;
  Gear gain_gear_;
  Gear skew_gear_;
  std::array<int64_t, kLanes> previous_dm_{};
  bool previous_dm_held_ = false;

  // Schedule
  bool schedule_stopped_ = true;
  uint64_t next_start_ = kFirstWindow;
  bool window_active_ = false;
  uint32_t window_seq_ = 0;
  uint64_t window_first_ = 0;
  uint64_t window_last_ = 0;
  uint64_t window_next_ = 0;
  int window_log2_ = 12;
  uint16_t lfsr_ = 0xACE1;
  CompletingWindow completing_;
  std::array<PendingUpdate, kPendingUpdates> updates_{};
  int update_count_ = 0;

  // Commit
  Commit commit_;

  // Snapshot
  Snapshot snapshot_;

  // Statistics
  StatsBank accumulator_{};
  uint32_t accumulator_window_ = 0;
  uint64_t accumulator_first_ = 0;
  StatsBank bank_{};
  StatsBank old_bank_{};
  uint64_t bank_first_ = 0;
  uint64_t bank_last_ = 0;

  // Solver
  SolverStats solver_stats_;
  SolverLoop solver_;
  uint32_t solver_status_ = 0;  // SOLVER_STATUS
  Ambiguity solver_status_ambiguity_;

  // Beat rings
  std::array<FrontBeat, 4> front_{};
  std::array<CorrectedBeat, 8> corrected_{};
};

}  // namespace bdl
