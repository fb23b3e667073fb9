#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <array>
#include <memory>
#include <random>
#include <string>

#include "Vbdl_stats.h"
#include "sol_chain.h"
#include "stats_model.h"
#include "verilated.h"

using stats::Beat;
using stats::kFields;
using stats::kLanes;
using stats::WindowResult;

namespace {

constexpr int kWindowLog2 = 12;
constexpr int kWindow = 1 << kWindowLog2;
constexpr int kDoneLatencyMax = 64;
constexpr int kMinGap = 48;  // beats from a window's last beat to the bank copy, and some
constexpr int kEventSpacing = 48;  // beats between a coefficient write and an event

enum DataMode { kUniform, kExtremes, kSmall, kTone, kQuarterRate, kModes };

struct Read {
  bool en = false;
  int lane = 0;
  int field = 0;
  uint64_t expected = 0;
};

struct Pending {
  WindowResult result;
  sol::Result solver;
  uint64_t last_cycle;
};

uint64_t plusarg(const char* name, uint64_t fallback) {
  std::string match = Verilated::commandArgsPlusMatch(name);
  std::string prefix = std::string("+") + name + "=";
  if (match.rfind(prefix, 0) != 0) return fallback;
  return std::strtoull(match.c_str() + prefix.size(), nullptr, 0);
}

class Bench {
 public:
  Bench(const std::unique_ptr<VerilatedContext>& context, uint64_t seed, bool trim_only)
      : context_(context.get()), dut_(new Vbdl_stats(context.get())), rng_(seed), trim_only_(trim_only),
        chain_(trim_only) {}
  ~Bench() { dut_->final(); }

  void reset() {
    dut_->rst_n = 0;
    dut_->egress_stats_valid = 0;
    dut_->loop_stats_rd_en = 0;
    dut_->regs_stats_rd_en = 0;
    dut_->loop_stats_sol_rd_en = 0;
    dut_->clk = 0;
    dut_->eval();
    for (int i = 0; i < 3; i++) clock();
    dut_->rst_n = 1;
    model_.reset();
    chain_.reset();
    expected_.clear();
    bank_valid_ = false;
    sweep_ = -1;
    sol_sweep_ = -1;
    c_pending_.fill(false);
    c_active_.fill(0);
    since_write_ = kEventSpacing;
    since_event_ = kEventSpacing;
    int fill = int(rng_() % 20);
    for (int i = 0; i < fill; i++) cycle(false, Beat{});
  }

  // One valid beat per call from here on
  void beat(bool start, bool last, bool abort) {
    Beat b = make_beat();
    b.win_start = start;
    b.win_last = last;
    b.win_abort = abort;
    cycle(true, b);
  }

  void gap(int beats) {
    for (int i = 0; i < beats; i++) beat(false, false, false);
  }

  void window(int length, bool abort_first, bool closed = true) {
    for (int i = 0; i < length; i++) beat(i == 0, closed && i == length - 1, i == 0 && abort_first);
  }

  void set_mode(DataMode mode, int ovr_shift) {
    mode_ = mode;
    ovr_shift_ = ovr_shift;
    tone_step_ = std::uniform_real_distribution<double>(0.01, 0.49)(rng_);
  }

  // Held values for the next window start, some lanes zero
  void set_held() {
    for (int lane = 0; lane < kLanes; lane++) {
      const int kind = int(rng_() % 4);
      held_gain_[lane] = kind == 0 ? 0 : int64_t(int16_t(rng_())) >> (kind == 1 ? 0 : 6);
      held_skew_[lane] = kind == 0 ? 0 : int64_t(int16_t(rng_())) >> (kind == 1 ? 0 : 4);
    }
  }

  void drain() {
    gap(2 * kDoneLatencyMax + 2 * kLanes * kFields);
    if (!expected_.empty()) fail("a completed window never signalled window_done");
  }

  uint64_t random(uint64_t range) { return rng_() % range; }
  bool solver_checked() const { return solver_windows_ > 0; }

  // Windows of 2^23 beats are too long to keep for the solver's sums, which
  // are then not formed and not compared.
  void skip_solver() { solver_modeled_ = false; }

  void report() const {
    std::printf("cycles %llu, windows done %d (%d saturated, %d solved), reads checked %llu "
                "(%llu of the solver bank), coefficient takes %d, window_done %llu cycles after the "
                "last beat, errors %d\n",
                (unsigned long long)cycle_, windows_done_, sat_windows_, solver_windows_,
                (unsigned long long)reads_checked_, (unsigned long long)sol_reads_checked_, c_takes_,
                (unsigned long long)done_latency_, errors_);
  }

  int errors() const { return errors_; }
  int windows_done() const { return windows_done_; }
  int sat_windows() const { return sat_windows_; }
  const WindowResult& bank() const { return bank_; }

 private:
  void fail(const char* what) {
    if (errors_ < 20) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle_, what);
    errors_++;
  }

  void clock() {
    dut_->clk = 0;
    dut_->eval();
    context_->timeInc(1);
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    cycle_++;
  }

  int16_t sample(int lane) {
    switch (mode_) {
      case kUniform:
        return int16_t(rng_());
      case kExtremes: {
        static const int16_t values[] = {-32768, 32767, 0, -1, 1};
        return values[rng_() % 5];
      }
      case kSmall:
        return int16_t(int(rng_() % 128) - 64);
      case kTone:
        return int16_t(std::lround(32767.0 * std::sin(tone_step_ * double(index_ + lane))));
      default:
        return ((index_ + lane) & 2) ? int16_t(-32768) : int16_t(32767);
    }
  }

  // The derivative is random, full range or small
  int32_t deriv() {
    int32_t value = int32_t(rng_() & 0x3FFFF) - (1 << 17);
    return rng_() % 4 == 0 ? value >> 10 : value;
  }

  Beat make_beat() {
    Beat b;
    for (int lane = 0; lane < kLanes; lane++) {
      b.sample[lane] = sample(lane);
      b.deriv[lane] = deriv();
      if (ovr_shift_ > 0 && rng_() % (1u << ovr_shift_) == 0) b.ovr |= 1u << lane;
    }
    // Marker and realign are noise. Update and commit events come one every
    // few hundred beats and never near a coefficient write, so that the
    // stage at which the statistics take the coefficient does not matter.
    uint32_t noise = uint32_t(rng_());
    b.side = ((noise >> 20) & 3u) << 20;
    if (since_write_ >= kEventSpacing && rng_() % 256 == 0) {
      b.side |= rng_() % 2 ? (1u << 16) : (uint32_t(rng_()) & 0xFFFFu);
    }
    index_ += kLanes;
    return b;
  }

  // Trim-only coefficients, written well away from any event
  void write_coefficients() {
    dut_->trim_skewfir_c_wr = 0;
    if (!trim_only_ || since_event_ < kEventSpacing || rng_() % 64 != 0) return;
    uint32_t mask = uint32_t(rng_()) & 0xFFFFu;
    for (int lane = 0; lane < kLanes; lane++) {
      if (((mask >> lane) & 1) == 0) continue;
      const int64_t value = int64_t(int16_t(rng_())) >> int(rng_() % 8);
      c_pending_[lane] = true;
      c_value_[lane] = value;
      put_bits(dut_->trim_skewfir_c_val, 16 * lane, 16, uint64_t(value));
    }
    dut_->trim_skewfir_c_wr = mask;
    if (mask != 0) since_write_ = 0;
  }

  // Coefficients in effect for a beat at the tap
  void take_coefficients(const Beat& b) {
    const bool land = (b.side >> 16) & 1;
    for (int lane = 0; lane < kLanes; lane++) {
      if (!c_pending_[lane] || !(land || ((b.side >> lane) & 1))) continue;
      c_pending_[lane] = false;
      c_active_[lane] = c_value_[lane];
      c_takes_++;
    }
    if (b.side & 0x1FFFFu) since_event_ = 0;
  }

  template <typename Wide>
  static void put_bits(Wide& words, int bit, int width, uint64_t value) {
    for (int i = 0; i < width; i++) {
      const int at = bit + i;
      const uint32_t mask = uint32_t(1) << (at % 32);
      if ((value >> i) & 1) {
        words[at / 32] |= mask;
      } else {
        words[at / 32] &= ~mask;
      }
    }
  }

  // Lane fields with the solver's B, C and flags, as the bank shows them
  uint64_t lane_read(int lane, int field) const {
    if (field == stats::kOobB || field == stats::kOobC) {
      if (!solver_.valid) return ~uint64_t(0);  // not defined, not compared
      return solver_.read((field == stats::kOobB ? sol::kAddrB : sol::kAddrC) + lane);
    }
    if (field == stats::kSat) {
      uint64_t flags = bank_[lane].read(field);
      if (solver_.valid) flags |= (uint64_t(solver_.bc_sat) << 4) | (uint64_t(solver_.moment_sat) << 5);
      return flags;
    }
    return bank_[lane].read(field);
  }

  Read pick_read(bool sweep, int percent) {
    Read r;
    if (sweep && sweep_ >= 0) {
      r.en = true;
      r.lane = sweep_ / kFields;
      r.field = sweep_ % kFields;
      sweep_ = sweep_ + 1 < kLanes * kFields ? sweep_ + 1 : -1;
    } else if (int(rng_() % 100) < percent) {
      r.en = true;
      r.lane = int(rng_() % kLanes);
      r.field = int(rng_() % kFields);
    }
    r.expected = bank_valid_ ? lane_read(r.lane, r.field) : 0;
    return r;
  }

  struct SolverRead {
    bool en = false;
    int address = 0;
    uint64_t expected = 0;
    bool defined = true;
  };

  SolverRead pick_solver_read() {
    SolverRead r;
    if (sol_sweep_ >= 0) {
      r.en = true;
      r.address = sol_sweep_;
      sol_sweep_ = sol_sweep_ + 1 < sol::kAddrs ? sol_sweep_ + 1 : -1;
    } else if (rng_() % 4 == 0) {
      r.en = true;
      r.address = int(rng_() % sol::kAddrs);
    }
    // A window with fewer than N instants is never solved, and only its
    // flags and count are defined
    r.defined = !bank_valid_ || solver_.valid || (r.address == sol::kAddrCount && solver_modeled_);
    r.expected = bank_valid_ ? solver_.read(r.address) : 0;
    return r;
  }

  void drive(bool valid, const Beat& b, const Read& loop, const Read& regs, const SolverRead& solver) {
    dut_->egress_stats_valid = valid;
    for (int word = 0; word < kLanes / 2; word++) {
      dut_->egress_stats_beat[word] =
          uint32_t(uint16_t(b.sample[2 * word])) | (uint32_t(uint16_t(b.sample[2 * word + 1])) << 16);
    }
    dut_->egress_stats_beat[kLanes / 2] = b.ovr;
    // commit_mask[15:0], upd_land, win_abort, win_last, win_start, realign, marker
    dut_->egress_stats_side = (valid ? b.side : 0u) | (uint32_t(b.win_abort) << 17) |
                              (uint32_t(b.win_last) << 18) | (uint32_t(b.win_start) << 19);
    // 18 bits per lane, lane 0 in the low bits
    std::array<uint32_t, 9> words{};
    for (int lane = 0; lane < kLanes; lane++) {
      uint64_t value = uint64_t(uint32_t(valid ? b.deriv[lane] : int32_t(rng_()))) & 0x3FFFF;
      int bit = 18 * lane;
      words[bit / 32] |= uint32_t(value << (bit % 32));
      if (bit % 32 > 32 - 18) words[bit / 32 + 1] |= uint32_t(value >> (32 - bit % 32));
    }
    for (int word = 0; word < 9; word++) dut_->egress_stats_deriv[word] = words[word];
    dut_->loop_stats_rd_en = loop.en;
    dut_->loop_stats_rd_lane = loop.lane;
    dut_->loop_stats_rd_field = loop.field;
    dut_->regs_stats_rd_en = regs.en;
    dut_->regs_stats_rd_lane = regs.lane;
    dut_->regs_stats_rd_field = regs.field;
    dut_->loop_stats_sol_rd_en = solver.en;
    dut_->loop_stats_sol_rd_addr = uint32_t(solver.address);
    dut_->regs_stats_win_log2 = kWindowLog2;
    for (int lane = 0; lane < kLanes; lane++) {
      put_bits(dut_->loop_stats_held_gain, 16 * lane, 16, uint64_t(held_gain_[lane]));
      put_bits(dut_->loop_stats_held_skew, 16 * lane, 16, uint64_t(held_skew_[lane]));
    }
  }

  void check_read(const char* port, const Read& r, uint64_t data) {
    if (!r.en || r.expected == ~uint64_t(0)) return;
    // The solver's flags of a window it did not solve are not defined
    if (r.field == stats::kSat && bank_valid_ && !solver_.valid) data &= 0xFu;
    reads_checked_++;
    if (data == r.expected) return;
    char text[160];
    std::snprintf(text, sizeof text, "%s read lane %d field %d: got %014llx, expected %014llx",
                  port, r.lane, r.field, (unsigned long long)data,
                  (unsigned long long)r.expected);
    fail(text);
  }

  void cycle(bool valid, const Beat& b) {
    Read loop = pick_read(true, 50);
    Read regs = pick_read(false, 30);
    SolverRead solver = pick_solver_read();
    drive(valid, b, loop, regs, solver);
    write_coefficients();
    if (valid) take_coefficients(b);
    uint64_t arrival = cycle_;
    clock();
    since_write_++;
    since_event_++;

    check_read("loop", loop, dut_->stats_loop_rd_data);
    check_read("regs", regs, dut_->stats_regs_rd_data);
    if (solver.en && solver.defined) {
      reads_checked_++;
      sol_reads_checked_++;
      if (dut_->stats_loop_sol_rd_data != solver.expected) {
        char text[160];
        std::snprintf(text, sizeof text, "solver read %d: got %014llx, expected %014llx", solver.address,
                      (unsigned long long)dut_->stats_loop_sol_rd_data,
                      (unsigned long long)solver.expected);
        fail(text);
      }
    }
    if (!trim_only_ && dut_->skewfir_trim_c_pending != 0) fail("coefficient pending in the corrector");

    if (valid) {
      WindowResult result;
      uint64_t last_arrival = 0;
      if (model_.push(b, arrival, &result, &last_arrival)) {
        expected_.push_back({result, sol::Result{}, last_arrival});
        if (!solver_modeled_) solver_done_.push_back(sol::Result{});
      }
      sol::TapBeat tap;
      for (int lane = 0; lane < kLanes; lane++) {
        tap.y[lane] = b.sample[lane];
        tap.deriv[lane] = b.deriv[lane];
        tap.c[lane] = c_active_[lane];
        tap.held_gain[lane] = held_gain_[lane];
        tap.held_skew[lane] = held_skew_[lane];
      }
      tap.start = b.win_start;
      tap.last = b.win_last;
      tap.abort = b.win_abort;
      tap.log2 = kWindowLog2;
      sol::Result solved;
      if (solver_modeled_ && chain_.push(tap, &solved)) solver_done_.push_back(solved);
    }

    if (dut_->stats_loop_window_done) {
      if (expected_.empty()) {
        fail("window_done without a completed window");
        return;
      }
      if (solver_done_.empty()) {
        fail("window_done without a window of the solver");
        return;
      }
      Pending done = expected_.front();
      expected_.pop_front();
      if (cycle_ - done.last_cycle > kDoneLatencyMax) fail("window_done too late");
      done_latency_ = cycle_ - done.last_cycle;
      bank_ = done.result;
      solver_ = solver_done_.front();
      solver_done_.pop_front();
      bank_valid_ = true;
      windows_done_++;
      solver_windows_ += solver_.valid;
      sweep_ = 0;
      sol_sweep_ = 0;
      bool any_sat = false;
      for (int lane = 0; lane < kLanes; lane++) any_sat = any_sat || lane_read(lane, stats::kSat) != 0;
      sat_windows_ += any_sat;
      if (solver_.valid && bool(dut_->stats_regs_acc_sat) != any_sat) {
        fail("acc_sat does not match the flags");
      }
      if (solver_modeled_ && bool(dut_->stats_loop_sol_valid) != solver_.valid) fail("solver valid flag");
      const uint32_t sat = (uint32_t(solver_.moment_sat) << 1) | uint32_t(solver_.bc_sat);
      if (solver_.valid && dut_->stats_loop_sol_sat != sat) fail("solver saturation flags");
    } else if (dut_->stats_regs_acc_sat) {
      fail("acc_sat without window_done");
    }
  }

  VerilatedContext* context_;
  std::unique_ptr<Vbdl_stats> dut_;
  std::mt19937_64 rng_;
  bool trim_only_;
  stats::Model model_;
  sol::Chain chain_;
  std::deque<Pending> expected_;
  std::deque<sol::Result> solver_done_;
  WindowResult bank_{};
  sol::Result solver_{};
  bool bank_valid_ = false;
  int sol_sweep_ = -1;
  std::array<int64_t, kLanes> held_gain_{};
  std::array<int64_t, kLanes> held_skew_{};
  std::array<bool, kLanes> c_pending_{};
  std::array<int64_t, kLanes> c_value_{};
  std::array<int64_t, kLanes> c_active_{};
  int since_write_ = kEventSpacing;
  int since_event_ = kEventSpacing;
  int c_takes_ = 0;
  int solver_windows_ = 0;
  uint64_t sol_reads_checked_ = 0;
  uint64_t done_latency_ = 0;
  bool solver_modeled_ = true;
  uint64_t cycle_ = 0;
  uint64_t index_ = 0;
  int sweep_ = -1;
  DataMode mode_ = kUniform;
  int ovr_shift_ = 0;
  double tone_step_ = 0.1;
  uint64_t reads_checked_ = 0;
  int windows_done_ = 0;
  int sat_windows_ = 0;
  int errors_ = 0;
};

// Windows of 2^12 beats with random gaps, aborts and data, and one reset
// in the middle of a window
void random_windows(Bench& bench, int windows) {
  bench.reset();
  int expected_done = 0;
  for (int w = 0; w < windows; w++) {
    bench.set_mode(DataMode(bench.random(kModes)), int(bench.random(3)) * 3);
    bench.set_held();
    // The schedule keeps 512 beats between windows. The statistics need
    // kMinGap of them, so shorter gaps are tried down to that.
    bool first_beat = w == 0 || w == windows / 2 + 1;
    if (!first_beat) {
      static const int gaps[] = {kMinGap, kMinGap + 1, kMinGap + 15, 512};
      bench.gap(gaps[bench.random(4)]);
    }

    if (w == windows / 2) {
      bench.window(int(bench.random(kWindow - 1)) + 1, false, false);
      bench.reset();
      continue;
    }

    // An abort beat that also carries a start opens nothing
    if (bench.random(4) == 0) {
      bench.window(int(bench.random(kWindow - 1)) + 1, false, false);
      bool with_start = bench.random(2) == 0;
      bench.beat(with_start, !with_start && bench.random(2) == 0, true);
      bench.gap(int(bench.random(20)));
    }
    bench.window(kWindow, false);
    expected_done++;
  }
  bench.drain();
  if (bench.windows_done() != expected_done) {
    std::printf("ERROR: %d windows done, %d expected\n", bench.windows_done(), expected_done);
    std::exit(1);
  }
}

// Full-scale pattern at a quarter of the sample rate, whose SENS terms and
// even-lane MSD terms are all 65535^2. The first window stops one beat short
// of the bound and the second is one beat longer, which crosses it.
void saturation(Bench& bench) {
  const __int128 term = __int128(65535) * 65535;
  const int crossing = int((stats::kAccMax + 1 + term - 1) / term);
  bench.skip_solver();
  bench.reset();
  bench.set_mode(kQuarterRate, 0);
  int done_before = bench.windows_done();
  bench.gap(4);
  bench.window(crossing - 1, false);
  bench.gap(600);
  uint64_t below = bench.bank()[0].read(stats::kSens);
  bench.window(crossing, false);
  bench.drain();
  uint64_t flags_even = bench.bank()[0].read(stats::kSat);
  uint64_t flags_odd = bench.bank()[1].read(stats::kSat);
  std::printf("saturation: %d beats give SENS %014llx, %d beats give flags %llx and %llx\n",
              crossing - 1, (unsigned long long)below, crossing,
              (unsigned long long)flags_even, (unsigned long long)flags_odd);
  bool covered = bench.windows_done() - done_before == 2 && below == uint64_t((crossing - 1) * term) &&
                 flags_even == ((1u << stats::kMsd) | (1u << stats::kSens)) &&
                 flags_odd == (1u << stats::kSens);
  if (!covered) {
    std::printf("ERROR: the saturation case did not reach the bound as planned\n");
    std::exit(1);
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  uint64_t seed = plusarg("seed", 1);
  int windows = int(plusarg("windows", 40));
  bool sat = plusarg("sat", 0) != 0;
  bool trim_only = plusarg("trim_only", 0) != 0;

  Bench bench(context, seed, trim_only);
  random_windows(bench, windows);
  if (sat) saturation(bench);
  bench.report();
  if (bench.errors() != 0 || bench.windows_done() == 0 || !bench.solver_checked()) {
    std::printf("FAIL\n");
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
