#include <chrono>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vbdl_stats_sol_parts.h"
#include "model_solver_taps.h"
#include "verilated.h"

namespace {

constexpr int kLanes = 16;
constexpr int kMargin = 9;
constexpr int kYBits = 16;
constexpr int kDBits = 18;
constexpr int kUBits = 21;
constexpr int kUkBits = 10;
constexpr int kVkBits = 12;

enum Fault { kNoFault, kTruncatedTerms, kLaneOrder };

enum DataMode { kUniform, kAlternating, kSmall, kMixed, kModes };

struct Beat {
  int32_t y[kLanes];
  int32_t d[kLanes];
  bool start = false;
  bool last = false;
  bool abort = false;
};

struct Digit {
  int sign;
  int position;
};

struct Parts {
  int64_t total = 0;
  int64_t uk[kLanes] = {};
  int64_t vk[kLanes] = {};
};

uint64_t plusarg(const char* name, uint64_t fallback) {
  std::string match = Verilated::commandArgsPlusMatch(name);
  std::string prefix = std::string("+") + name + "=";
  if (match.rfind(prefix, 0) != 0) return fallback;
  return std::strtoull(match.c_str() + prefix.size(), nullptr, 0);
}

int64_t floor_div(int64_t value, int64_t divisor) {
  int64_t quotient = value / divisor;
  if ((value % divisor != 0) && ((value < 0) != (divisor < 0))) --quotient;
  return quotient;
}

int64_t sign_extend(uint64_t value, int bits) {
  const uint64_t sign = uint64_t{1} << (bits - 1);
  value &= (sign << 1) - 1;
  return static_cast<int64_t>(value ^ sign) - static_cast<int64_t>(sign);
}

// PACKED PORTS

template <typename Wide>
void put_field(Wide& wide, int lsb, int bits, int64_t value) {
  for (int i = 0; i < bits; ++i) {
    const int bit = lsb + i;
    const uint32_t mask = uint32_t{1} << (bit % 32);
    if ((static_cast<uint64_t>(value) >> i) & 1) {
      wide[bit / 32] |= mask;
    } else {
      wide[bit / 32] &= ~mask;
    }
  }
}

template <typename Wide>
int64_t get_field(const Wide& wide, int lsb, int bits) {
  uint64_t value = 0;
  for (int i = 0; i < bits; ++i) {
    const int bit = lsb + i;
    value |= static_cast<uint64_t>((wide[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return sign_extend(value, bits);
}

// REFERENCE

// Non-adjacent form of a tap from the x ^ 3x rule, lowest digit first
std::vector<Digit> canonic_digits(int64_t tap) {
  const int sign = tap < 0 ? -1 : 1;
  const uint64_t x = static_cast<uint64_t>(tap < 0 ? -tap : tap);
  const uint64_t x3 = 3 * x;
  const uint64_t changed = (x3 ^ x) >> 1;
  std::vector<Digit> digits;
  for (int position = 0; position < 40; ++position) {
    if (((changed >> position) & 1) == 0) continue;
    const int digit = ((x3 >> (position + 1)) & 1) ? 1 : -1;
    digits.push_back({sign * digit, position});
  }
  return digits;
}

class Reference {
 public:
  Reference(const std::vector<Beat>& beats, Fault fault) : beats_(beats), fault_(fault) {
    for (size_t t = 0; t < bdl::kSolverTap.size(); ++t) {
      digits_.push_back(canonic_digits(bdl::kSolverTap[t]));
      int64_t sum = 0;
      for (const Digit& digit : digits_.back()) sum += digit.sign * (int64_t{1} << digit.position);
      if (sum != bdl::kSolverTap[t]) {
        std::printf("FAIL: signed digits of tap %zu give %lld, not %lld\n", t,
                    static_cast<long long>(sum), static_cast<long long>(bdl::kSolverTap[t]));
        std::exit(1);
      }
    }
  }

  // Parts of the instant at lane phase of beat
  Parts instant(int64_t beat, int phase) const {
    int64_t u[kLanes] = {};
    int64_t v[kLanes] = {};
    const int64_t j = beat * kLanes + phase;
    for (int t = -bdl::kSolverHalf; t <= bdl::kSolverHalf; ++t) {
      const int64_t n = j + t;
      const Beat& source = beats_[static_cast<size_t>(n / kLanes)];
      const int lane = static_cast<int>(n % kLanes);
      const int64_t y = floor_div(source.y[lane] + 2, 4);
      const int64_t d = floor_div(source.d[lane] + 2, 4);
      for (const Digit& digit : digits_[static_cast<size_t>(t + bdl::kSolverHalf)]) {
        u[lane] += term(y, digit);
        v[lane] += term(d, digit);
      }
    }
    Parts parts;
    for (int k = 0; k < kLanes; ++k) {
      const int from = fault_ == kLaneOrder ? (k + 1) % kLanes : k;
      const int64_t uk = floor_div(u[from] + 8, 16);
      const int64_t vk = floor_div(v[from] + 8, 16);
      parts.total += uk;
      parts.uk[k] = floor_div(uk + 128, 256);
      parts.vk[k] = floor_div(vk + 128, 256);
    }
    return parts;
  }

 private:
  int64_t term(int64_t operand, const Digit& digit) const {
    const int64_t scaled = digit.sign * operand * (int64_t{1} << digit.position);
    return floor_div(scaled + (fault_ == kTruncatedTerms ? 0 : 32), 64);
  }

  const std::vector<Beat>& beats_;
  Fault fault_;
  std::vector<std::vector<Digit>> digits_;
};

// STIMULUS

struct Stimulus {
  std::vector<Beat> beats;
  std::vector<int64_t> first;  // latest window start at or before each beat, -1 before any
  int short_windows = 0;
  int long_windows = 0;
};

int32_t random_value(std::mt19937_64& rng, int bits, DataMode mode, int64_t n, int polarity) {
  const int32_t high = (1 << (bits - 1)) - 1;
  const int32_t low = -high - 1;
  switch (mode) {
    case kAlternating:
      return (((n & 1) ? 1 : -1) * polarity > 0) ? high : low;
    case kSmall:
      return static_cast<int32_t>(rng() % 9) - 4;
    case kMixed:
      if (rng() % 4 == 0) return rng() % 2 ? high : low;
      [[fallthrough]];
    default:
      return static_cast<int32_t>(sign_extend(rng(), bits));
  }
}

Stimulus make_stimulus(std::mt19937_64& rng, int64_t count) {
  Stimulus stimulus;
  stimulus.beats.resize(static_cast<size_t>(count));
  stimulus.first.assign(static_cast<size_t>(count), -1);

  // Window starts, spaced short (about 20 beats) or as in operation (512 and more)
  int64_t start = static_cast<int64_t>(rng() % 24);
  std::vector<int64_t> starts;
  while (start < count) {
    const bool short_spacing = rng() % 3 == 0;
    const int64_t spacing = short_spacing ? 18 + static_cast<int64_t>(rng() % 23)
                                          : 512 + static_cast<int64_t>(rng() % 700);
    const int64_t length = spacing - static_cast<int64_t>(rng() % (spacing / 2 + 1));
    Beat& opening = stimulus.beats[static_cast<size_t>(start)];
    opening.start = true;
    if (start + length - 1 < count) {
      Beat& closing = stimulus.beats[static_cast<size_t>(start + length - 1)];
      closing.last = true;
      closing.abort = rng() % 8 == 0;
    }
    starts.push_back(start);
    if (short_spacing) {
      ++stimulus.short_windows;
    } else {
      ++stimulus.long_windows;
    }
    start += spacing;
  }

  // Data, one mode a window
  DataMode mode = kUniform;
  int polarity = 1;
  int64_t latest = -1;
  for (int64_t b = 0; b < count; ++b) {
    Beat& beat = stimulus.beats[static_cast<size_t>(b)];
    if (beat.start) {
      latest = b;
      mode = static_cast<DataMode>(rng() % kModes);
    }
    stimulus.first[static_cast<size_t>(b)] = latest;
    if (rng() % 64 == 0) polarity = -polarity;
    for (int k = 0; k < kLanes; ++k) {
      const int64_t n = b * kLanes + k;
      beat.y[k] = random_value(rng, kYBits, mode, n, polarity);
      beat.d[k] = random_value(rng, kDBits, mode, n, polarity);
    }
  }
  return stimulus;
}

// BENCH

class Bench {
 public:
  Bench(VerilatedContext* context, const Stimulus& stimulus, Fault fault, int gap_percent,
        uint64_t seed)
      : dut_(new Vbdl_stats_sol_parts(context)),
        stimulus_(stimulus),
        reference_(stimulus.beats, fault),
        gap_percent_(gap_percent),
        rng_(seed ^ 0x5eed) {}

  ~Bench() { dut_->final(); }

  // Returns the number of mismatches, stopping at the first one
  int run() {
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->front_parts_valid = 0;
    dut_->eval();
    for (int i = 0; i < 4; ++i) clock();
    dut_->rst_n = 1;
    clock();

    const size_t count = stimulus_.beats.size();
    size_t fed = 0;
    int idle = 0;
    while (idle < 64) {
      const bool send = fed < count && static_cast<int>(rng_() % 100) >= gap_percent_;
      dut_->front_parts_valid = send;
      if (send) {
        drive(stimulus_.beats[fed]);
        sent_.push_back(cycles_);
        ++fed;
      }
      if (fed >= count) ++idle;
      clock();
      if (dut_->parts_sums_valid) {
        const int64_t latency = cycles_ - sent_[static_cast<size_t>(outputs_)];
        if (latency < latency_[0] || outputs_ == 0) latency_[0] = latency;
        if (latency > latency_[1]) latency_[1] = latency;
        if (check(outputs_++)) return 1;
      }
    }
    return 0;
  }

  int64_t outputs() const { return outputs_; }
  int64_t instants() const { return instants_; }
  int64_t cycles() const { return cycles_; }
  int windows_checked() const { return static_cast<int>(windows_.size()); }
  const int64_t* largest() const { return largest_; }
  const int64_t* latency() const { return latency_; }

 private:
  void clock() {
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
    ++cycles_;
  }

  void drive(const Beat& beat) {
    for (int k = 0; k < kLanes; ++k) {
      put_field(dut_->front_parts_y, k * kYBits, kYBits, beat.y[k]);
      put_field(dut_->front_parts_d, k * kDBits, kDBits, beat.d[k]);
    }
    dut_->front_parts_window = static_cast<uint8_t>((beat.start << 2) | (beat.last << 1) | beat.abort);
  }

  bool mismatch(int64_t beat, const char* what, int part, const std::string& lane, int64_t expected,
                int64_t got) {
    if (expected == got) return false;
    std::printf("MISMATCH beat %lld part %d lane %s (%s): expected %lld, got %lld\n",
                static_cast<long long>(beat), part, lane.c_str(), what,
                static_cast<long long>(expected), static_cast<long long>(got));
    return true;
  }

  // Output k is beat k, the history reads beats up to six later
  bool check(int64_t beat) {
    if (beat >= static_cast<int64_t>(stimulus_.beats.size())) {
      std::printf("FAIL: output for beat %lld beyond the %zu beats fed\n", static_cast<long long>(beat),
                  stimulus_.beats.size());
      return true;
    }
    const Beat& source = stimulus_.beats[static_cast<size_t>(beat)];
    const int window = (source.start << 2) | (source.last << 1) | source.abort;
    if (mismatch(beat, "window flags", 0, "-", window, dut_->parts_sums_window)) return true;

    const int64_t first = stimulus_.first[static_cast<size_t>(beat)];
    if (first < 0) return false;
    const int phase = static_cast<int>(((beat - first - kMargin) % kLanes + kLanes) % kLanes);
    if (mismatch(beat, "phase", 0, "-", phase, dut_->parts_sums_phase)) return true;
    if (beat < first + kMargin) return false;

    windows_.insert(first);
    for (int part = 0; part < 2; ++part) {
      const Parts parts = reference_.instant(beat, (phase + 8 * part) % kLanes);
      note_largest(0, parts.total);
      const int64_t total = sign_extend(dut_->parts_sums_u >> (part * kUBits), kUBits);
      if (mismatch(beat, "u", part, "all", parts.total, total)) return true;
      for (int k = 0; k < kLanes; ++k) {
        const int64_t uk = get_field(dut_->parts_sums_uk, (part * kLanes + k) * kUkBits, kUkBits);
        const int64_t vk = get_field(dut_->parts_sums_vk, (part * kLanes + k) * kVkBits, kVkBits);
        note_largest(1, parts.uk[k]);
        note_largest(2, parts.vk[k]);
        if (mismatch(beat, "u_k", part, std::to_string(k), parts.uk[k], uk)) return true;
        if (mismatch(beat, "v_k", part, std::to_string(k), parts.vk[k], vk)) return true;
      }
      ++instants_;
    }
    return false;
  }

  void note_largest(int field, int64_t value) {
    const int64_t magnitude = value < 0 ? -value : value;
    if (magnitude > largest_[field]) largest_[field] = magnitude;
  }

  std::unique_ptr<Vbdl_stats_sol_parts> dut_;
  const Stimulus& stimulus_;
  Reference reference_;
  int gap_percent_;
  std::mt19937_64 rng_;
  int64_t outputs_ = 0;
  int64_t instants_ = 0;
  int64_t cycles_ = 0;
  std::set<int64_t> windows_;
  int64_t largest_[3] = {};  // |u|, |u_k'|, |v_k'|
  int64_t latency_[2] = {};  // cycles from a beat in to its parts out, least and most
  std::vector<int64_t> sent_;  // cycle of each beat in
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const uint64_t seed = plusarg("seed", 1);
  const int64_t beats = static_cast<int64_t>(plusarg("beats", 20000));
  const int gaps = static_cast<int>(plusarg("gaps", 0));
  const Fault fault = static_cast<Fault>(plusarg("fault", kNoFault));
  const bool expect_mismatch = plusarg("expect_mismatch", 0) != 0;

  std::mt19937_64 rng(seed);
  const Stimulus stimulus = make_stimulus(rng, beats);
  const auto begin = std::chrono::steady_clock::now();
  Bench bench(context.get(), stimulus, fault, gaps, seed);
  const int failed = bench.run();
  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();

  std::printf("seed %llu: %lld beats out, %lld instants checked in %d windows "
              "(%d short, %d long spacings scheduled), %lld cycles, %.1f s\n",
              static_cast<unsigned long long>(seed), static_cast<long long>(bench.outputs()),
              static_cast<long long>(bench.instants()), bench.windows_checked(),
              stimulus.short_windows, stimulus.long_windows, static_cast<long long>(bench.cycles()),
              seconds);
  std::printf("latency from a beat in to its parts out: %lld to %lld cycles\n",
              static_cast<long long>(bench.latency()[0]), static_cast<long long>(bench.latency()[1]));
  std::printf("largest |u| %lld of %lld, |u_k'| %lld of %lld, |v_k'| %lld of %lld\n",
              static_cast<long long>(bench.largest()[0]), (1LL << (kUBits - 1)) - 1,
              static_cast<long long>(bench.largest()[1]), (1LL << (kUkBits - 1)) - 1,
              static_cast<long long>(bench.largest()[2]), (1LL << (kVkBits - 1)) - 1);

  if (expect_mismatch) {
    if (failed) {
      std::printf("PASS: the faulty reference was caught\n");
      return 0;
    }
    std::printf("FAIL: the faulty reference matched the RTL\n");
    return 1;
  }
  if (failed) return 1;
  if (bench.instants() == 0 || stimulus.short_windows == 0 || stimulus.long_windows == 0) {
    std::printf("FAIL: nothing or too little was checked\n");
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
