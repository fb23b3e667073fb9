#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "Vbdl_stats_sol_front.h"
#include "verilated.h"

#ifndef SOL_FRONT_TRIM_ONLY
#error "SOL_FRONT_TRIM_ONLY must be 0 or 1"
#endif

namespace {

constexpr bool kTrimOnly = SOL_FRONT_TRIM_ONLY != 0;
constexpr int kLanes = 16;
constexpr int kLatency = kTrimOnly ? 17 : 9;  // tap to front_parts, in cycles
constexpr int kTakeStage = 5;                 // trim-only coefficient stage

constexpr std::array<int64_t, 7> kSkewTap = {32210, -15289, 9333, -6174, 4228, -3383, 1648};
constexpr std::array<int64_t, 16> kStatTap = {32473, -15801, 10064, -7076, 5203, -3903, 2946, -2215,
                                              1648,  -1204,  859,   -591,  389,   -239,  130,   -42};

// Side bits, as bdl_side_t packs them
constexpr int kUpdLand = 16;
constexpr int kWinAbort = 17;
constexpr int kWinLast = 18;
constexpr int kWinStart = 19;
constexpr int kRealign = 20;
constexpr int kMarker = 21;

// Deliberate faults of the reference, to show that the checks fire
enum Fault { kNoFault = 0, kTruncateSkew = 1, kLateTake = 2, kTapOff = 3, kEarlyHeld = 4 };

class Random {
 public:
  explicit Random(uint64_t seed) : state_(seed * 0x9E3779B97F4A7C15ull + 1) {}
  uint64_t next() {
    state_ += 0x9E3779B97F4A7C15ull;
    uint64_t z = state_;
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
  }
  int64_t range(int64_t lo, int64_t hi) {
    return lo + static_cast<int64_t>(next() % static_cast<uint64_t>(hi - lo + 1));
  }
  bool chance(int per_thousand) { return static_cast<int>(next() % 1000) < per_thousand; }

 private:
  uint64_t state_;
};

template <typename Wide>
void put_bits(Wide& wide, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; b++) {
    const int bit = lsb + b;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1) {
      wide[bit / 32] |= mask;
    } else {
      wide[bit / 32] &= ~mask;
    }
  }
}

template <typename Wide>
uint64_t get_bits(const Wide& wide, int lsb, int width) {
  uint64_t value = 0;
  for (int b = 0; b < width; b++) {
    const int bit = lsb + b;
    value |= static_cast<uint64_t>((wide[bit / 32] >> (bit % 32)) & 1) << b;
  }
  return value;
}

int64_t sign_extend(uint64_t value, int width) {
  const uint64_t sign = uint64_t{1} << (width - 1);
  return static_cast<int64_t>((value ^ sign) - sign);
}

// Cases the stimulus must reach in every run
struct Reached {
  uint64_t sample_clamp = 0;
  uint64_t deriv_clamp = 0;
  uint64_t skew_deriv_clamp = 0;  // trim-only d_f
  uint64_t held_beats = 0;
  uint64_t takes = 0;
};

Reached reached;

int64_t saturate(int64_t value, int width, uint64_t* clamps = nullptr) {
  const int64_t high = (int64_t{1} << (width - 1)) - 1;
  if (clamps != nullptr && (value > high || value < -high - 1)) ++*clamps;
  return std::max(-high - 1, std::min(high, value));
}

int64_t round_shift(int64_t value, int shift) { return (value + (int64_t{1} << (shift - 1))) >> shift; }

uint64_t plusarg(const char* name, uint64_t fallback) {
  const std::string match = Verilated::commandArgsPlusMatch(name);
  const std::string prefix = std::string("+") + name + "=";
  if (match.rfind(prefix, 0) != 0) return fallback;
  return std::strtoull(match.c_str() + prefix.size(), nullptr, 0);
}

// One input cycle as driven on the ports
struct Cycle {
  bool valid = false;
  std::array<int64_t, kLanes> y{};
  std::array<int64_t, kLanes> d{};
  uint32_t side = 0;
  std::array<int64_t, kLanes> held_gain{};
  std::array<int64_t, kLanes> held_skew{};
  uint16_t write = 0;
  std::array<int64_t, kLanes> write_value{};
};

// Statistics-path beat expected at front_parts
struct Expected {
  std::array<int64_t, kLanes> y{};
  std::array<int64_t, kLanes> d{};
  uint32_t window = 0;
};

enum class Pattern { kUniform, kSmall, kRails, kTone, kZero, kCount };

class Bench {
 public:
  // A start gap below 9 beats or a write to a pending lane breaks the
  // protocol, which the bound checker must flag.
  Bench(VerilatedContext* context, uint64_t seed, int fault, int start_gap, bool write_pending)
      : dut_(new Vbdl_stats_sol_front(context)),
        random_(seed),
        fault_(fault),
        start_gap_(start_gap),
        write_pending_(write_pending) {}
  ~Bench() { dut_->final(); }

  // Runs one stream from reset and returns the number of mismatches
  int run(int cycles) {
    reset();
    cycles_.clear();
    corrected_.clear();
    coefficient_.clear();
    held_.clear();
    pending_.fill(false);
    pending_value_.fill(0);
    active_.fill(0);
    next_start_ = static_cast<int>(random_.range(0, 40));
    next_out_ = 0;
    const int idle = static_cast<int>(random_.range(1, 20));

    for (int cycle = 0; cycle < cycles; cycle++) {
      Cycle in = draw(cycle, cycle >= idle);
      cycles_.push_back(in);
      coefficient_.emplace_back();
      held_.emplace_back();
      track_held(cycle);
      drive(in);
      if (kTrimOnly) track_coefficient(cycle);
      tick();
      check_pending(cycle);
      check_output(cycle);
      if (errors_ > 0) break;
    }
    return errors_;
  }

  uint64_t compared() const { return compared_; }

 private:
  void reset() {
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->egress_stats_valid = 0;
    dut_->eval();
    for (int i = 0; i < 3; i++) tick();
    dut_->rst_n = 1;
    dut_->eval();
  }

  void tick() {
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
  }

  int64_t sample(int lane) {
    switch (pattern_) {
      case Pattern::kUniform:
        return random_.range(-32768, 32767);
      case Pattern::kSmall:
        return random_.range(-600, 600);
      case Pattern::kRails:
        return random_.chance(500) ? 32767 : -32768;
      case Pattern::kTone: {
        const double angle = tone_step_ * (16.0 * tone_beat_ + lane) + tone_phase_;
        return static_cast<int64_t>(std::lround(tone_level_ * std::sin(angle)));
      }
      default:
        return 0;
    }
  }

  int64_t derivative() {
    switch (random_.next() % 4) {
      case 0:
        return random_.range(-131072, 131071);
      case 1:
        return random_.range(-3000, 3000);
      case 2:
        return random_.chance(500) ? 131071 : -131072;
      default:
        return random_.range(-40000, 40000);
    }
  }

  int64_t coefficient() {
    switch (random_.next() % 4) {
      case 0:
        return random_.range(-32768, 32767);
      case 1:
        return random_.range(-300, 300);
      case 2:
        return random_.chance(500) ? 32767 : -32768;
      default:
        return 0;
    }
  }

  Cycle draw(int cycle, bool streaming) {
    Cycle in;
    if (segment_left-- <= 0) {
      pattern_ = static_cast<Pattern>(random_.next() % static_cast<int>(Pattern::kCount));
      segment_left = static_cast<int>(random_.range(20, 400));
      tone_step_ = 0.05 + 2.9 * static_cast<double>(random_.next() % 1000) / 1000.0;
      tone_phase_ = static_cast<double>(random_.next() % 6283) / 1000.0;
      tone_level_ = static_cast<double>(random_.range(1000, 33500));
    }
    tone_beat_++;

    in.valid = streaming;
    for (int k = 0; k < kLanes; k++) {
      const int64_t y = sample(k);
      in.y[k] = saturate(y, 16);
      in.d[k] = derivative();
    }

    if (streaming) {
      if (cycle >= next_start_) {
        in.side |= 1u << kWinStart;
        next_start_ = cycle + static_cast<int>(random_.range(start_gap_, start_gap_ + 300));
      } else if (cycle + 1 == next_start_ && random_.chance(700)) {
        in.side |= 1u << kWinLast;
      }
      if (random_.chance(5)) in.side |= 1u << kWinAbort;
      if (random_.chance(20)) in.side |= 1u << kUpdLand;
      if (random_.chance(20)) in.side |= static_cast<uint32_t>(random_.next() & 0xFFFF);
      if (random_.chance(10)) in.side |= 1u << kMarker;
      if (random_.chance(10)) in.side |= 1u << kRealign;
    }

    // Held values move at any time, also inside a window
    if (cycle == 0 || random_.chance(25)) {
      const bool one_lane = random_.chance(300);
      const int lane = static_cast<int>(random_.next() % kLanes);
      for (int k = 0; k < kLanes; k++) {
        held_gain_port_[k] = (!one_lane || k == lane) ? coefficient() : held_gain_port_[k];
        held_skew_port_[k] = (!one_lane || k == lane) ? coefficient() : held_skew_port_[k];
      }
    }
    in.held_gain = held_gain_port_;
    in.held_skew = held_skew_port_;

    // Coefficient writes only to lanes with nothing pending, as the trim does
    for (int k = 0; k < kLanes; k++) {
      if ((!kTrimOnly || !pending_[k] || write_pending_) && random_.chance(60)) {
        in.write |= static_cast<uint16_t>(1u << k);
        in.write_value[k] = coefficient();
      }
    }
    return in;
  }

  void drive(const Cycle& in) {
    dut_->egress_stats_valid = in.valid;
    for (int k = 0; k < kLanes; k++) {
      put_bits(dut_->egress_stats_beat, 16 * k, 16, static_cast<uint64_t>(in.y[k]));
      put_bits(dut_->egress_stats_deriv, 18 * k, 18, static_cast<uint64_t>(in.d[k]));
      put_bits(dut_->loop_stats_held_gain, 16 * k, 16, static_cast<uint64_t>(in.held_gain[k]));
      put_bits(dut_->loop_stats_held_skew, 16 * k, 16, static_cast<uint64_t>(in.held_skew[k]));
      put_bits(dut_->trim_skewfir_c_val, 16 * k, 16, static_cast<uint64_t>(in.write_value[k]));
    }
    put_bits(dut_->egress_stats_beat, 16 * kLanes, 16, random_.next() & 0xFFFF);
    dut_->egress_stats_side = in.side;
    dut_->trim_skewfir_c_wr = in.write;
    dut_->eval();
  }

  // Held values of a beat: the port values on a window's first beat, kept
  // until the next one
  void track_held(int cycle) {
    const Cycle& in = cycles_[cycle];
    const int source = fault_ == kEarlyHeld && cycle > 0 ? cycle - 1 : cycle;
    const bool start = in.valid && ((in.side >> kWinStart) & 1u);
    if (start) {
      held_.back().gain = cycles_[source].held_gain;
      held_.back().skew = cycles_[source].held_skew;
    } else if (cycle > 0) {
      held_.back() = held_[cycle - 1];
    }
  }

  // Coefficient protocol of the skew filter, on the beat at the take stage
  void track_coefficient(int cycle) {
    const Cycle& in = cycles_[cycle];
    const int stage = kTakeStage + (fault_ == kLateTake ? 1 : 0);
    const int beat = cycle - stage;
    for (int k = 0; k < kLanes; k++) {
      bool take = false;
      if (beat >= 0 && cycles_[beat].valid) {
        const uint32_t side = cycles_[beat].side;
        const bool event = ((side >> kUpdLand) & 1u) || ((side >> k) & 1u);
        take = pending_[k] && event;
        if (take && pending_value_[k] != active_[k]) reached.takes++;
        coefficient_[beat][k] = take ? pending_value_[k] : active_[k];
      }
      const bool write = (in.write >> k) & 1u;
      if (take) active_[k] = pending_value_[k];
      if (write || take) pending_[k] = write;
      if (write) pending_value_[k] = in.write_value[k];
    }
  }

  void check_pending(int cycle) {
    const uint16_t got = dut_->skewfir_trim_c_pending;
    uint16_t expected = 0;
    for (int k = 0; k < kLanes; k++) {
      if (kTrimOnly && pending_[k]) expected |= static_cast<uint16_t>(1u << k);
    }
    if (got != expected && errors_++ == 0) {
      std::printf("FAIL cycle %d: skewfir_trim_c_pending expected 0x%04x got 0x%04x\n", cycle, expected,
                  got);
    }
  }

  // Sample of the flattened three-beat window around beat b, zero before the stream
  template <typename Lookup>
  int64_t window(int beat, int position, Lookup lookup) const {
    int index = beat;
    if (position < 0) {
      index--;
      position += kLanes;
    } else if (position >= kLanes) {
      index++;
      position -= kLanes;
    }
    if (index < 0 || !cycles_[index].valid) return 0;
    return lookup(index, position);
  }

  int64_t held_correction(int64_t y, int64_t d, int64_t gain, int64_t skew) const {
    const int skew_round = fault_ == kTruncateSkew ? 0 : (1 << 21);
    return saturate(y + round_shift(y * gain, 20) - ((skew * d + skew_round) >> 22), 16, &reached.sample_clamp);
  }

  // Corrected samples y_s of a beat, formed once
  int64_t corrected_y(int beat, int lane) {
    if (static_cast<int>(corrected_.size()) <= beat) corrected_.resize(static_cast<size_t>(beat) + 1);
    if (!corrected_[beat].first) {
      const Cycle& in = cycles_[beat];
      for (int k = 0; k < kLanes; k++) {
        if (kTrimOnly) {
          const int64_t d = trim_d(beat, k);
          const int64_t c = coefficient_[beat][k];
          const int64_t y = saturate(in.y[k] - round_shift(c * d, 22), 16, &reached.sample_clamp);
          corrected_[beat].second[k] = held_correction(y, d, held_[beat].gain[k], held_[beat].skew[k]);
        } else {
          corrected_[beat].second[k] =
              held_correction(in.y[k], in.d[k], held_[beat].gain[k], held_[beat].skew[k]);
        }
      }
      corrected_[beat].first = true;
    }
    return corrected_[beat].second[lane];
  }

  int64_t trim_d(int beat, int lane) const {
    auto raw = [this](int index, int position) { return cycles_[index].y[position]; };
    int64_t sum = 0;
    for (int i = 1; i <= 7; i++) {
      sum += kSkewTap[i - 1] * (window(beat, lane + i, raw) - window(beat, lane - i, raw));
    }
    return saturate(round_shift(sum, 15), 18, &reached.skew_deriv_clamp);
  }

  Expected expected(int beat) {
    Expected result;
    const uint32_t side = cycles_[beat].side;
    result.window = (((side >> kWinStart) & 1u) << 2) | (((side >> kWinLast) & 1u) << 1) |
                    ((side >> kWinAbort) & 1u);
    // The skew regressor is the same 33-tap differentiator of y_s in both variants
    auto corrected = [this](int index, int position) { return corrected_y(index, position); };
    for (int k = 0; k < kLanes; k++) {
      int64_t sum = 0;
      for (int i = 1; i <= 16; i++) {
        const int64_t tap = kStatTap[i - 1] + (fault_ == kTapOff && i == 16 ? 1 : 0);
        sum += tap * (window(beat, k + i, corrected) - window(beat, k - i, corrected));
      }
      result.y[k] = corrected_y(beat, k);
      result.d[k] = saturate(round_shift(sum, 15), 18, &reached.deriv_clamp);
    }
    return result;
  }

  void check_output(int cycle) {
    if (!dut_->front_parts_valid) return;
    while (next_out_ < static_cast<int>(cycles_.size()) && !cycles_[next_out_].valid) next_out_++;
    const int beat = next_out_++;
    if (beat != cycle - (kLatency - 1)) {
      if (errors_++ == 0) {
        std::printf("FAIL cycle %d: output of beat %d, expected a latency of %d cycles\n", cycle, beat,
                    kLatency);
      }
      return;
    }
    const Expected want = expected(beat);
    for (int k = 0; k < kLanes; k++) {
      if (held_[beat].gain[k] != 0 && held_[beat].skew[k] != 0) {
        reached.held_beats++;
        break;
      }
    }
    const uint32_t window = dut_->front_parts_window;
    if (window != want.window && errors_++ == 0) {
      std::printf("FAIL beat %d: window flags expected %u got %u\n", beat, want.window, window);
    }
    for (int k = 0; k < kLanes; k++) {
      const int64_t y = sign_extend(get_bits(dut_->front_parts_y, 16 * k, 16), 16);
      const int64_t d = sign_extend(get_bits(dut_->front_parts_d, 18 * k, 18), 18);
      if (y != want.y[k] && errors_++ == 0) {
        std::printf("FAIL beat %d lane %d: y_s expected %lld got %lld\n", beat, k,
                    static_cast<long long>(want.y[k]), static_cast<long long>(y));
      }
      if (d != want.d[k] && errors_++ == 0) {
        std::printf("FAIL beat %d lane %d: d_s expected %lld got %lld\n", beat, k,
                    static_cast<long long>(want.d[k]), static_cast<long long>(d));
      }
      compared_++;
    }
  }

  struct Held {
    std::array<int64_t, kLanes> gain{};
    std::array<int64_t, kLanes> skew{};
  };

  std::unique_ptr<Vbdl_stats_sol_front> dut_;
  Random random_;
  int fault_;
  int start_gap_;
  bool write_pending_;
  int errors_ = 0;
  uint64_t compared_ = 0;

  std::vector<Cycle> cycles_;
  std::vector<std::pair<bool, std::array<int64_t, kLanes>>> corrected_;
  std::vector<std::array<int64_t, kLanes>> coefficient_;
  std::vector<Held> held_;
  std::array<bool, kLanes> pending_{};
  std::array<int64_t, kLanes> pending_value_{};
  std::array<int64_t, kLanes> active_{};
  std::array<int64_t, kLanes> held_gain_port_{};
  std::array<int64_t, kLanes> held_skew_port_{};
  int next_start_ = 0;
  int next_out_ = 0;

  Pattern pattern_ = Pattern::kUniform;
  int segment_left = 0;
  int tone_beat_ = 0;
  double tone_step_ = 0.1;
  double tone_phase_ = 0.0;
  double tone_level_ = 1000.0;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const uint64_t seed = plusarg("seed", 1);
  const int cycles = static_cast<int>(plusarg("cycles", 100000));
  const int fault = static_cast<int>(plusarg("fault", kNoFault));
  const int start_gap = static_cast<int>(plusarg("start_gap", 12));
  const bool write_pending = plusarg("write_pending", 0) != 0;

  // Two streams, the second after a reset in the middle of the first
  Bench bench(context.get(), seed, fault, start_gap, write_pending);
  int errors = bench.run(cycles);
  if (errors == 0) errors = bench.run(cycles);
  const uint64_t compared = bench.compared();

  const char* variant = kTrimOnly ? "trim-only" : "corrector";
  if (errors != 0) {
    std::printf("sol_front %s seed %llu: FAIL, %d mismatches\n", variant, static_cast<unsigned long long>(seed),
                errors);
    return 1;
  }
  if (compared == 0 || reached.sample_clamp == 0 || reached.deriv_clamp == 0 || reached.held_beats == 0 ||
      (kTrimOnly && (reached.takes == 0 || reached.skew_deriv_clamp == 0))) {
    std::printf("sol_front %s seed %llu: FAIL, a case was never reached (beats %llu, y clamps %llu, "
                "d clamps %llu, d_f clamps %llu, held beats %llu, coefficient takes %llu)\n",
                variant, static_cast<unsigned long long>(seed), static_cast<unsigned long long>(compared / kLanes),
                static_cast<unsigned long long>(reached.sample_clamp),
                static_cast<unsigned long long>(reached.deriv_clamp),
                static_cast<unsigned long long>(reached.skew_deriv_clamp),
                static_cast<unsigned long long>(reached.held_beats), static_cast<unsigned long long>(reached.takes));
    return 1;
  }
  std::printf("sol_front %s seed %llu: PASS, %llu beats, %llu y clamps, %llu d clamps, %llu d_f clamps, "
              "%llu held beats, %llu coefficient takes\n",
              variant, static_cast<unsigned long long>(seed), static_cast<unsigned long long>(compared / kLanes),
              static_cast<unsigned long long>(reached.sample_clamp),
              static_cast<unsigned long long>(reached.deriv_clamp),
              static_cast<unsigned long long>(reached.skew_deriv_clamp),
              static_cast<unsigned long long>(reached.held_beats), static_cast<unsigned long long>(reached.takes));
  return 0;
}
