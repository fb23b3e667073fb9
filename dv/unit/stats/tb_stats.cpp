#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <array>
#include <memory>
#include <random>
#include <string>

#include "Vbdl_stats.h"
#include "stats_model.h"
#include "verilated.h"

using stats::Beat;
using stats::kFields;
using stats::kLanes;
using stats::WindowResult;

namespace {

constexpr int kWindow = 4096;
constexpr int kDoneLatencyMax = 64;
constexpr int kMinGap = 32;

enum DataMode { kUniform, kExtremes, kSmall, kTone, kQuarterRate, kModes };

struct Read {
  bool en = false;
  int lane = 0;
  int field = 0;
  uint64_t expected = 0;
};

struct Pending {
  WindowResult result;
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
  Bench(const std::unique_ptr<VerilatedContext>& context, uint64_t seed, bool oob)
      : context_(context.get()), dut_(new Vbdl_stats(context.get())), rng_(seed), model_(oob) {}
  ~Bench() { dut_->final(); }

  void reset() {
    dut_->rst_n = 0;
    dut_->egress_stats_valid = 0;
    dut_->loop_stats_rd_en = 0;
    dut_->regs_stats_rd_en = 0;
    dut_->clk = 0;
    dut_->eval();
    for (int i = 0; i < 3; i++) clock();
    dut_->rst_n = 1;
    model_.reset();
    expected_.clear();
    bank_valid_ = false;
    sweep_ = -1;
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

  void drain() {
    gap(2 * kDoneLatencyMax + 2 * kLanes * kFields);
    if (!expected_.empty()) fail("a completed window never signalled window_done");
  }

  uint64_t random(uint64_t range) { return rng_() % range; }

  void report() const {
    std::printf("cycles %llu, windows done %d (%d saturated), reads checked %llu, errors %d\n",
                (unsigned long long)cycle_, windows_done_, sat_windows_,
                (unsigned long long)reads_checked_, errors_);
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
    index_ += kLanes;
    return b;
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
    r.expected = bank_valid_ ? bank_[r.lane].read(r.field) : 0;
    return r;
  }

  void drive(bool valid, const Beat& b, const Read& loop, const Read& regs) {
    dut_->egress_stats_valid = valid;
    for (int word = 0; word < kLanes / 2; word++) {
      dut_->egress_stats_beat[word] =
          uint32_t(uint16_t(b.sample[2 * word])) | (uint32_t(uint16_t(b.sample[2 * word + 1])) << 16);
    }
    dut_->egress_stats_beat[kLanes / 2] = b.ovr;
    // commit_mask[15:0], upd_land, win_abort, win_last, win_start, realign, marker
    uint32_t noise = uint32_t(rng_());
    dut_->egress_stats_side = (noise & 0x1FFFF) | (uint32_t(b.win_abort) << 17) |
                              (uint32_t(b.win_last) << 18) | (uint32_t(b.win_start) << 19) |
                              ((noise >> 20) & 3u) << 20;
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
  }

  void check_read(const char* port, const Read& r, uint64_t data) {
    if (!r.en) return;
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
    drive(valid, b, loop, regs);
    uint64_t arrival = cycle_;
    clock();

    check_read("loop", loop, dut_->stats_loop_rd_data);
    check_read("regs", regs, dut_->stats_regs_rd_data);

    if (valid) {
      WindowResult result;
      uint64_t last_arrival = 0;
      if (model_.push(b, arrival, &result, &last_arrival)) {
        expected_.push_back({result, last_arrival});
      }
    }

    if (dut_->stats_loop_window_done) {
      if (expected_.empty()) {
        fail("window_done without a completed window");
        return;
      }
      Pending done = expected_.front();
      expected_.pop_front();
      if (cycle_ - done.last_cycle > kDoneLatencyMax) fail("window_done too late");
      bank_ = done.result;
      bank_valid_ = true;
      windows_done_++;
      sweep_ = 0;
      bool any_sat = false;
      for (const auto& lane : bank_) any_sat = any_sat || lane.read(stats::kSat) != 0;
      sat_windows_ += any_sat;
      if (bool(dut_->stats_regs_acc_sat) != any_sat) fail("acc_sat does not match the flags");
    } else if (dut_->stats_regs_acc_sat) {
      fail("acc_sat without window_done");
    }
  }

  VerilatedContext* context_;
  std::unique_ptr<Vbdl_stats> dut_;
  std::mt19937_64 rng_;
  stats::Model model_;
  std::deque<Pending> expected_;
  WindowResult bank_{};
  bool bank_valid_ = false;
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
  bool oob = plusarg("oob", 1) != 0;

  Bench bench(context, seed, oob);
  random_windows(bench, windows);
  if (sat) saturation(bench);
  bench.report();
  if (bench.errors() != 0 || bench.windows_done() == 0) {
    std::printf("FAIL\n");
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
