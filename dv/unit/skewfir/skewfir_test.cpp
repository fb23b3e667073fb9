#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <vector>

#include "Vbdl_skewfir.h"
#include "verilated.h"

namespace {

constexpr int kLanes = 16;
constexpr int kLatency = 10;    // stage 5 to stage 15
constexpr int kUseDelay = 7;    // stage 5 to the coefficient stage
constexpr int kWriteLead = 13;  // earliest take after a write
constexpr int kCycles = 200000;
constexpr int kResetAt = 120000;
constexpr int64_t kTaps[8] = {0, 32210, -15289, 9333, -6174, 4228, -3383, 1648};

constexpr int kUpdLand = 16;  // side bit above the commit mask

class Random {
 public:
  explicit Random(uint64_t seed) : state_(seed) {}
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

int64_t floor_shift(int64_t value, int shift) {
  const int64_t scale = int64_t{1} << shift;
  return value >= 0 ? value / scale : -((-value + scale - 1) / scale);
}

int64_t clamp(int64_t value, int64_t lo, int64_t hi, bool* clamped) {
  *clamped = value < lo || value > hi;
  return value < lo ? lo : (value > hi ? hi : value);
}

// A beat whose lane 8 sum lands inside the rounding interval of the given
// derivative, so that d equals a clamp bound without being clamped. The
// differences are chosen from the largest tap down, and the last tap leaves
// a remainder well inside the interval.
constexpr int kEdgeLane = 8;

std::array<int32_t, kLanes> edge_samples(int64_t target) {
  std::array<int32_t, kLanes> sample{};
  int64_t remaining = target << 15;
  for (int i = 1; i <= 7; i++) {
    int64_t difference = (remaining + (remaining >= 0 ? 1 : -1) * (std::llabs(kTaps[i]) / 2)) /
                         kTaps[i];
    difference = std::max<int64_t>(-65535, std::min<int64_t>(65535, difference));
    remaining -= kTaps[i] * difference;
    const int64_t after = difference >= 0 ? difference - 32768 : difference + 32767;
    sample[kEdgeLane + i] = static_cast<int32_t>(after);
    sample[kEdgeLane - i] = static_cast<int32_t>(after - difference);
  }
  return sample;
}

struct Beat {
  std::array<int32_t, kLanes> sample{};
  uint16_t ovr = 0;
  uint32_t side = 0;
};

struct Expected {
  std::array<int32_t, kLanes> sample{};
  std::array<int32_t, kLanes> deriv{};
  uint16_t tuser_ovr = 0;
  uint16_t own_ovr = 0;
  uint32_t side = 0;
};

// Input patterns, switched every few hundred beats
enum class Pattern { kUniform, kSmall, kRails, kFlipped, kZero };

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

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vbdl_skewfir>(context.get());
  Random random(0x5EED0001);

  // STREAM AND MODEL STATE
  std::vector<Beat> stream;  // valid beats since the last reset
  std::vector<int> beat_of_cycle(kCycles + kLatency + 1, -1);
  std::vector<uint32_t> side_of_cycle(kCycles + kLatency + 1, 0);
  std::array<int32_t, kLanes> pending_value{};
  std::array<int32_t, kLanes> active{};
  std::array<bool, kLanes> pending{};
  std::vector<std::array<int32_t, kLanes>> coefficient_of_beat;

  Pattern pattern = Pattern::kUniform;
  int segment_left = 0;
  int start_cycle = 5;
  int32_t rail_level = 32767;
  int phase = 0;
  std::vector<bool> edge_of_beat;
  const std::array<int32_t, kLanes> edge_low = edge_samples(-131072);
  const std::array<int32_t, kLanes> edge_high = edge_samples(131071);

  // Side stream drawn ahead, so the writer can keep clear of coming events
  for (int cycle = 0; cycle < kCycles; cycle++) {
    uint32_t side = static_cast<uint32_t>(random.next()) & 0x3E0000u;
    if (random.chance(25)) side |= 1u << kUpdLand;
    for (int k = 0; k < kLanes; k++) {
      if (random.chance(15)) side |= 1u << k;
    }
    side_of_cycle[cycle] = side;
  }
  auto event_for = [&](int cycle, int k) {
    const uint32_t side = side_of_cycle[cycle];
    return ((side >> kUpdLand) & 1) || ((side >> k) & 1);
  };

  auto draw_coefficient = [&]() -> int32_t {
    switch (random.range(0, 5)) {
      case 0:
        return 0;
      case 1:
        return random.chance(500) ? 32767 : -32768;
      case 2:
        return static_cast<int32_t>(random.range(-300, 300));
      default:
        return static_cast<int32_t>(random.range(-32768, 32767));
    }
  };

  auto draw_beat = [&](Beat* beat) {
    if (segment_left-- <= 0) {
      pattern = static_cast<Pattern>(random.range(0, 4));
      segment_left = static_cast<int>(random.range(50, 400));
      rail_level = static_cast<int32_t>(random.range(20000, 32767));
    }
    for (int k = 0; k < kLanes; k++) {
      int32_t value = 0;
      switch (pattern) {
        case Pattern::kUniform:
          value = static_cast<int32_t>(random.range(-32768, 32767));
          break;
        case Pattern::kSmall:
          value = static_cast<int32_t>(random.range(-64, 64));
          break;
        case Pattern::kRails:
          value = random.chance(500) ? 32767 : -32768;
          break;
        case Pattern::kFlipped: {
          // Alternating full scale with random phase flips drives d to its clamp
          if (random.chance(80)) phase ^= 1;
          phase ^= 1;
          value = phase ? rail_level : -rail_level - 1;
          break;
        }
        case Pattern::kZero:
          value = 0;
          break;
      }
      beat->sample[k] = value;
    }
    beat->ovr = 0;
    for (int k = 0; k < kLanes; k++) {
      if (random.chance(4)) beat->ovr |= 1u << k;
    }
  };

  auto expect = [&](int index) {
    Expected out;
    auto sample_at = [&](int64_t n) -> int64_t {
      return n < 0 ? 0 : stream[n / kLanes].sample[n % kLanes];
    };
    auto flag_at = [&](int64_t n) -> bool {
      return n >= 0 && ((stream[n / kLanes].ovr >> (n % kLanes)) & 1);
    };
    out.side = stream[index].side;
    for (int k = 0; k < kLanes; k++) {
      const int64_t n = int64_t{index} * kLanes + k;
      int64_t acc = 0;
      bool window_flag = false;
      for (int i = 1; i <= 7; i++) acc += kTaps[i] * (sample_at(n + i) - sample_at(n - i));
      for (int i = -7; i <= 7; i++) window_flag = window_flag || flag_at(n + i);
      bool deriv_clamped = false;
      bool out_clamped = false;
      const int64_t c = coefficient_of_beat[index][k];
      const int64_t d = clamp(floor_shift(acc + (1 << 14), 15), -131072, 131071, &deriv_clamped);
      const int64_t correction = floor_shift(c * d + (1 << 21), 22);
      const int64_t value = clamp(sample_at(n) - correction, -32768, 32767, &out_clamped);
      const bool extra = (deriv_clamped && c != 0) || out_clamped;
      out.sample[k] = static_cast<int32_t>(value);
      out.deriv[k] = static_cast<int32_t>(d);
      if (flag_at(n) || extra) out.own_ovr |= 1u << k;
      if (window_flag || extra) out.tuser_ovr |= 1u << k;
    }
    return out;
  };

  // RESET
  dut->clk = 0;
  dut->rst_n = 0;
  dut->eval();

  int errors = 0;
  int checked = 0;
  int deriv_clamps = 0;
  int out_clamps = 0;
  int takes = 0;
  int exact_bounds = 0;
  int reset_base = 0;  // first cycle of the current run

  for (int cycle = 0; cycle < kCycles; cycle++) {
    // Hold reset for a few cycles in mid-stream, then restart the stream
    if (cycle == 2 || cycle == kResetAt + 4) dut->rst_n = 1;
    if (cycle == kResetAt) {
      dut->rst_n = 0;
      stream.clear();
      coefficient_of_beat.clear();
      edge_of_beat.clear();
      pending.fill(false);
      pending_value.fill(0);
      active.fill(0);
      start_cycle = kResetAt + 9;
      reset_base = kResetAt;
    }
    const bool in_reset = !dut->rst_n;

    // Beat at stage 5
    Beat beat;
    const bool valid = !in_reset && cycle >= start_cycle;
    if (valid) {
      draw_beat(&beat);
      // Exact bounds replace a drawn beat, so the random stream stays as it was
      const bool edge = cycle % 1000 == 500;
      if (edge) beat.sample = (cycle / 1000) % 2 ? edge_high : edge_low;
      edge_of_beat.push_back(edge);
      beat.side = side_of_cycle[cycle];
      beat_of_cycle[cycle] = static_cast<int>(stream.size());
      stream.push_back(beat);
      coefficient_of_beat.emplace_back();
    }
    dut->front_skewfir_valid_s5 = valid;
    dut->front_skewfir_side_s5 = valid ? beat.side : 0;
    for (int k = 0; k < kLanes; k++) {
      put_bits(dut->front_skewfir_beat_s5, 16 * k, 16, static_cast<uint16_t>(beat.sample[k]));
    }
    put_bits(dut->front_skewfir_beat_s5, 16 * kLanes, 16, beat.ovr);

    // Coefficient events of the beat at the coefficient stage
    const int use_cycle = cycle - kUseDelay;
    std::array<bool, kLanes> take{};
    if (!in_reset && use_cycle >= reset_base && beat_of_cycle[use_cycle] >= 0) {
      const int index = beat_of_cycle[use_cycle];
      for (int k = 0; k < kLanes; k++) {
        take[k] = pending[k] && event_for(use_cycle, k);
        coefficient_of_beat[index][k] = take[k] ? pending_value[k] : active[k];
        if (take[k]) takes++;
      }
    }

    // Writes keep clear of events that would find them too young
    uint16_t write = 0;
    for (int k = 0; k < kLanes; k++) {
      bool clear = !in_reset && !pending[k] && random.chance(150);
      for (int c = cycle - kUseDelay + 1; clear && c <= cycle - kUseDelay + kWriteLead - 1; c++) {
        if (c >= 0 && c < kCycles && event_for(c, k)) clear = false;
      }
      if (clear) {
        const int32_t value = draw_coefficient();
        write |= 1u << k;
        put_bits(dut->trim_skewfir_c_val, 16 * k, 16, static_cast<uint16_t>(value));
        pending_value[k] = value;
      }
    }
    dut->trim_skewfir_c_wr = write;

    // Pending outputs before the edge
    for (int k = 0; k < kLanes && !in_reset; k++) {
      if (((dut->skewfir_trim_c_pending >> k) & 1) != pending[k]) {
        if (errors++ < 10) std::printf("cycle %d lane %d: pending mismatch\n", cycle, k);
      }
    }

    // Settle the inputs before the edge, so the assertions sample them
    dut->eval();
    context->timeInc(1);
    dut->clk = 1;
    dut->eval();
    context->timeInc(1);
    dut->clk = 0;
    dut->eval();

    for (int k = 0; k < kLanes; k++) {
      if (take[k]) {
        active[k] = pending_value[k];
        pending[k] = false;
      }
      if ((write >> k) & 1) pending[k] = true;
    }

    // Output of the beat that was at stage 5 nine edges ago
    const int out_cycle = cycle - kLatency + 1;
    const int index = (!in_reset && out_cycle >= reset_base) ? beat_of_cycle[out_cycle] : -1;
    const bool expect_valid = index >= 0 && dut->rst_n;
    if (dut->skewfir_egress_valid_s15 != expect_valid) {
      if (errors++ < 10) std::printf("cycle %d: valid %d, expected %d\n", cycle,
                                     dut->skewfir_egress_valid_s15, expect_valid);
      continue;
    }
    if (!expect_valid || index + 1 >= static_cast<int>(stream.size())) continue;
    const Expected want = expect(index);
    Expected got;
    for (int k = 0; k < kLanes; k++) {
      got.sample[k] =
          static_cast<int32_t>(sign_extend(get_bits(dut->skewfir_egress_beat_s15, 16 * k, 16), 16));
      got.deriv[k] =
          static_cast<int32_t>(sign_extend(get_bits(dut->skewfir_egress_deriv_s15, 18 * k, 18), 18));
      if (want.deriv[k] == 131071 || want.deriv[k] == -131072) deriv_clamps++;
      if (want.sample[k] != stream[index].sample[k] &&
          (want.sample[k] == 32767 || want.sample[k] == -32768)) {
        out_clamps++;
      }
    }
    if (edge_of_beat[index] && coefficient_of_beat[index][kEdgeLane] != 0 &&
        (want.deriv[kEdgeLane] == 131071 || want.deriv[kEdgeLane] == -131072)) {
      exact_bounds++;
    }
    got.tuser_ovr = static_cast<uint16_t>(get_bits(dut->skewfir_egress_beat_s15, 16 * kLanes, 16));
    got.own_ovr = dut->skewfir_egress_own_ovr_s15;
    got.side = dut->skewfir_egress_side_s15;
    checked++;
    bool same = want.side == got.side && want.tuser_ovr == got.tuser_ovr &&
                want.own_ovr == got.own_ovr;
    for (int k = 0; k < kLanes; k++) {
      same = same && want.sample[k] == got.sample[k] && want.deriv[k] == got.deriv[k];
    }
    if (!same && errors++ < 10) {
      std::printf("cycle %d beat %d: mismatch\n", cycle, index);
      for (int k = 0; k < kLanes; k++) {
        std::printf("  lane %2d c %6d out %6d/%6d d %7d/%7d\n", k, coefficient_of_beat[index][k],
                    got.sample[k], want.sample[k], got.deriv[k], want.deriv[k]);
      }
      std::printf("  tuser %04x/%04x own %04x/%04x side %06x/%06x\n", got.tuser_ovr,
                  want.tuser_ovr, got.own_ovr, want.own_ovr, got.side, want.side);
    }
  }
  dut->final();

  // A run that never saturates or never switches a coefficient proves little
  std::printf(
      "beats %d, coefficient takes %d, d clamps %d, exact bounds %d, output clamps %d, errors %d\n",
      checked, takes, deriv_clamps, exact_bounds, out_clamps, errors);
  const bool covered = checked > kCycles / 2 && takes > 1000 && deriv_clamps > 100 &&
                       exact_bounds > 20 && out_clamps > 100;
  if (!covered) std::printf("FAIL: coverage too low\n");
  if (errors == 0 && covered) {
    std::printf("PASS\n");
    return 0;
  }
  std::printf("FAIL\n");
  return 1;
}
