#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>

#include "Vbdl_stats_sol_sums.h"
#include "sol_model.h"
#include "verilated.h"

namespace {

constexpr int kSwapLatency = 0;  // cycles from the last beat to the bank swap
constexpr int kUBits = 21;
constexpr int kUkBits = 10;
constexpr int kVkBits = 12;

enum DataMode { kUniform, kSmall, kCorrelated, kExtreme };

uint64_t plusarg(const char* name, uint64_t fallback) {
  std::string match = Verilated::commandArgsPlusMatch(name);
  std::string prefix = std::string("+") + name + "=";
  if (match.rfind(prefix, 0) != 0) return fallback;
  return std::strtoull(match.c_str() + prefix.size(), nullptr, 0);
}

template <typename Wide>
void put_bits(Wide& words, int bit, int width, int64_t value) {
  for (int i = 0; i < width; ++i) {
    const int at = bit + i;
    const uint32_t mask = uint32_t(1) << (at % 32);
    if ((value >> i) & 1) {
      words[at / 32] |= mask;
    } else {
      words[at / 32] &= ~mask;
    }
  }
}

template <typename Wide>
uint64_t get_bits(const Wide& words, int bit, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    const int at = bit + i;
    value |= uint64_t((words[at / 32] >> (at % 32)) & 1) << i;
  }
  return value;
}

struct Expected {
  sol::Result result;
  uint64_t last_cycle;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed)
      : context_(context), dut_(new Vbdl_stats_sol_sums(context)), rng_(seed) {}
  ~Bench() { dut_->final(); }

  void reset() {
    dut_->rst_n = 0;
    dut_->parts_sums_valid = 0;
    dut_->loop_stats_sol_rd_en = 0;
    dut_->clk = 0;
    dut_->eval();
    for (int i = 0; i < 3; ++i) clock();
    dut_->rst_n = 1;
    model_.reset();
    expected_.clear();
    bank_valid_ = false;
    sweep_ = -1;
    for (int i = 0; i < 5; ++i) cycle(false, false, false, false);
  }

  void set_mode(DataMode mode) { mode_ = mode; }
  void set_log2(int log2) { log2_ = log2; }

  void beat(bool start, bool last, bool abort) { cycle(true, start, last, abort); }

  void gap(int beats) {
    for (int i = 0; i < beats; ++i) beat(false, false, false);
  }

  void window(int length) {
    for (int i = 0; i < length; ++i) beat(i == 0, i == length - 1, false);
  }

  void drain() {
    gap(kSwapLatency + 2 * sol::kAddrs + 8);
    if (!expected_.empty()) fail("a completed window never swapped the bank");
  }

  uint64_t random(uint64_t range) { return rng_() % range; }
  int errors() const { return errors_; }
  int swaps() const { return swaps_; }
  int valid_swaps() const { return valid_swaps_; }
  const sol::Result& bank() const { return bank_; }

  void report() const {
    std::printf("cycles %llu, swaps %d (%d valid, %d with B or C saturated, %d with moments saturated), "
                "reads checked %llu, errors %d\n",
                (unsigned long long)cycle_, swaps_, valid_swaps_, bc_sat_swaps_, moment_sat_swaps_,
                (unsigned long long)reads_checked_, errors_);
  }

 private:
  void fail(const std::string& what) {
    if (errors_ < 60) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
    ++errors_;
  }

  void clock() {
    dut_->clk = 0;
    dut_->eval();
    context_->timeInc(1);
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    ++cycle_;
  }

  int64_t signed_random(int bits) {
    const int64_t value = int64_t(rng_() & ((uint64_t(1) << bits) - 1));
    return value - (int64_t(1) << (bits - 1));
  }

  sol::Parts make_parts() {
    sol::Parts parts;
    for (int part = 0; part < 2; ++part) {
      int64_t total = 0;
      for (int k = 0; k < sol::kLanes; ++k) {
        switch (mode_) {
          case kSmall:
            parts.uk[part][k] = int64_t(random(17)) - 8;
            parts.vk[part][k] = int64_t(random(65)) - 32;
            break;
          case kExtreme:
            parts.uk[part][k] = -(int64_t(1) << (kUkBits - 1));
            parts.vk[part][k] = (k & 1) ? (int64_t(1) << (kVkBits - 1)) - 1 : -(int64_t(1) << (kVkBits - 1));
            break;
          default:
            parts.uk[part][k] = signed_random(kUkBits);
            parts.vk[part][k] = signed_random(kVkBits);
            break;
        }
        total += parts.uk[part][k];
      }
      switch (mode_) {
        case kSmall:
          parts.u[part] = int64_t(random(2001)) - 1000;
          break;
        case kCorrelated:
          // u as the sum of its own lane parts, with the rounding the lane
          // drop leaves
          parts.u[part] = total * 128 + int64_t(random(4096)) - 2048;
          break;
        case kExtreme:
          parts.u[part] = -(int64_t(1) << (kUBits - 1));
          break;
        default:
          parts.u[part] = signed_random(kUBits);
          break;
      }
    }
    return parts;
  }

  void drive(bool valid, bool start, bool last, bool abort, const sol::Parts& parts) {
    dut_->parts_sums_valid = valid;
    dut_->parts_sums_window = (uint32_t(start) << 2) | (uint32_t(last) << 1) | uint32_t(abort);
    dut_->parts_sums_phase = uint32_t(random(16));
    uint64_t u = 0;
    for (int part = 0; part < 2; ++part) {
      u |= (uint64_t(parts.u[part]) & ((uint64_t(1) << kUBits) - 1)) << (kUBits * part);
    }
    dut_->parts_sums_u = u;
    for (int part = 0; part < 2; ++part) {
      for (int k = 0; k < sol::kLanes; ++k) {
        put_bits(dut_->parts_sums_uk, (part * sol::kLanes + k) * kUkBits, kUkBits, parts.uk[part][k]);
        put_bits(dut_->parts_sums_vk, (part * sol::kLanes + k) * kVkBits, kVkBits, parts.vk[part][k]);
      }
    }
    dut_->regs_stats_win_log2 = uint32_t(log2_);
  }

  void cycle(bool valid, bool start, bool last, bool abort) {
    const sol::Parts parts = valid ? make_parts() : sol::Parts{};
    drive(valid, start, last, abort, parts);

    // A sweep of the whole map follows every swap, and random reads fill in
    int address = -1;
    if (sweep_ >= 0) {
      address = sweep_;
      sweep_ = sweep_ + 1 < sol::kAddrs ? sweep_ + 1 : -1;
    } else if (random(4) == 0) {
      address = int(random(sol::kAddrs));
    }
    dut_->loop_stats_sol_rd_en = address >= 0;
    dut_->loop_stats_sol_rd_addr = uint32_t(address < 0 ? 0 : address);
    // A window with fewer than N instants is never solved, and only its
    // flags and count are defined
    const bool defined = !bank_valid_ || bank_.valid || address == sol::kAddrCount;
    const uint64_t expected_read = bank_valid_ && address >= 0 ? bank_.read(address) : 0;
    const uint64_t arrival = cycle_;
    dut_->eval();
    const bool swap = dut_->sol_swap;
    clock();

    if (address >= 0 && defined) {
      ++reads_checked_;
      if (dut_->stats_loop_sol_rd_data != expected_read) {
        char text[160];
        std::snprintf(text, sizeof text, "read %d: got %014llx, expected %014llx", address,
                      (unsigned long long)dut_->stats_loop_sol_rd_data, (unsigned long long)expected_read);
        fail(text);
      }
    }

    if (valid) {
      sol::Result result;
      if (model_.push(start, last, abort, log2_, parts, &result)) expected_.push_back({result, arrival});
    }

    // The bank takes the window at the edge that ends the swap cycle
    if (swap) {
      if (expected_.empty()) {
        fail("swap without a completed window");
        return;
      }
      const Expected done = expected_.front();
      expected_.pop_front();
      if (arrival - done.last_cycle != kSwapLatency) fail("swap latency");
      bank_ = done.result;
      bank_valid_ = true;
      if (std::getenv("SOL_TRACE") != nullptr) {
        std::printf("swap %d at cycle %llu: valid %d, count %lld\n", swaps_, (unsigned long long)cycle_,
                    int(done.result.valid), (long long)done.result.count);
      }
      ++swaps_;
      valid_swaps_ += done.result.valid;
      bc_sat_swaps_ += done.result.bc_sat;
      moment_sat_swaps_ += done.result.moment_sat;
      sweep_ = 0;
    }

    // Flags and the B and C words of the lane bank, from the cycle after a swap
    if (bank_valid_) {
      if (bool(dut_->stats_loop_sol_valid) != bank_.valid) fail("valid flag");
      const uint32_t sat = (uint32_t(bank_.moment_sat) << 1) | uint32_t(bank_.bc_sat);
      if (bank_.valid && dut_->stats_loop_sol_sat != sat) fail("saturation flags");
      for (int k = 0; k < sol::kLanes && bank_.valid; ++k) {
        if (get_bits(dut_->sol_bank_b, 56 * k, 56) != bank_.read(sol::kAddrB + k)) fail("lane bank B");
        if (get_bits(dut_->sol_bank_c, 56 * k, 56) != bank_.read(sol::kAddrC + k)) fail("lane bank C");
      }
    }
  }

  VerilatedContext* context_;
  std::unique_ptr<Vbdl_stats_sol_sums> dut_;
  std::mt19937_64 rng_;
  sol::Sums model_;
  std::deque<Expected> expected_;
  sol::Result bank_{};
  bool bank_valid_ = false;
  int sweep_ = -1;
  DataMode mode_ = kUniform;
  int log2_ = 12;
  uint64_t cycle_ = 0;
  uint64_t reads_checked_ = 0;
  int swaps_ = 0;
  int valid_swaps_ = 0;
  int bc_sat_swaps_ = 0;
  int moment_sat_swaps_ = 0;
  int errors_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const uint64_t seed = plusarg("seed", 1);
  const int windows = int(plusarg("windows", 6));

  Bench bench(context.get(), seed);
  bench.reset();
  int expected_swaps = 0;
  int expected_valid = 0;

  // Full windows of every kind of data, with gaps down to the swap and a
  // full read sweep
  for (int w = 0; w < windows; ++w) {
    bench.set_mode(DataMode(w % 3));
    bench.set_log2(12);
    bench.gap(int(bench.random(300)) + 2 * sol::kAddrs);
    bench.window(1 << 12);
    ++expected_swaps;
    ++expected_valid;
  }

  // An aborted window, and a start on an abort beat, open nothing
  bench.gap(300);
  for (int i = 0; i < 2000; ++i) bench.beat(i == 0, false, i == 1999);
  bench.beat(true, false, true);
  bench.gap(300);

  // A window right behind an abort, while the moment engine still works on
  // the aborted one
  for (int i = 0; i < 1500 + int(bench.random(16)); ++i) bench.beat(i == 0, false, false);
  bench.beat(false, false, true);
  bench.window(1 << 12);
  ++expected_swaps;
  ++expected_valid;
  bench.gap(300);

  // A window that ends before its 2^w beats takes fewer than N instants
  bench.set_log2(13);
  bench.window(1 << 12);
  ++expected_swaps;
  bench.gap(300);
  bench.window(1 << 13);
  ++expected_swaps;
  ++expected_valid;

  // Full-scale parts saturate the moments of pattern 8 within 2^14 beats,
  // and B and C within 2^18
  bench.gap(300);
  bench.set_mode(kExtreme);
  bench.set_log2(14);
  bench.window(1 << 14);
  ++expected_swaps;
  ++expected_valid;
  bench.gap(2 * kSwapLatency);
  const bool moment_sat = bench.bank().moment_sat;
  bench.gap(300);
  bench.set_log2(18);
  bench.window(1 << 18);
  ++expected_swaps;
  ++expected_valid;
  bench.gap(2 * kSwapLatency + 2);
  const bool bc_sat = bench.bank().bc_sat;

  // A reset in the middle of a window, then one more window
  bench.set_mode(kCorrelated);
  bench.set_log2(12);
  bench.gap(300);
  for (int i = 0; i < 1000; ++i) bench.beat(i == 0, false, false);
  const int swaps_before = bench.swaps();
  const int valid_before = bench.valid_swaps();
  bench.reset();
  bench.gap(20);
  bench.window(1 << 12);
  bench.drain();
  const int swaps_after = bench.swaps() - swaps_before;

  bench.report();
  bool pass = bench.errors() == 0;
  if (swaps_before != expected_swaps || swaps_after != 1 || valid_before != expected_valid) {
    std::printf("ERROR: %d and %d swaps (%d valid), %d and 1 expected (%d valid)\n", swaps_before, swaps_after,
                valid_before, expected_swaps, expected_valid);
    pass = false;
  }
  if (!moment_sat || !bc_sat) {
    std::printf("ERROR: the full-scale window did not saturate as planned\n");
    pass = false;
  }
  std::printf("%s\n", pass ? "PASS" : "FAIL");
  return pass ? 0 : 1;
}
