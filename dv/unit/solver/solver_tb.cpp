#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "solver_ref.h"
#include "solver_scene.h"

#ifdef SOLVER_RTL
#include "Vbdl_loop_solver_tb.h"
#include "verilated.h"
#endif

#ifndef UNIT_TRIM_ONLY
#define UNIT_TRIM_ONLY 0
#endif

namespace solver {

namespace {

constexpr bool kTrimOnly = UNIT_TRIM_ONLY != 0;
constexpr int kWindowCycles = 700;  // cycles run for each window
constexpr int kBusyBudget = 256;    // cycles from the start pulse to the last output
constexpr int kInstants = 7936;     // N of a window of 2^12 beats
constexpr int kChoiceLimit = 10;    // undecided signs enumerated per loop

struct Failure : std::runtime_error {
  using std::runtime_error::runtime_error;
};

[[noreturn]] void fail(const std::string& text) { throw Failure(text); }

std::string format(const char* pattern, ...) __attribute__((format(printf, 1, 2)));
std::string format(const char* pattern, ...) {
  char text[512];
  va_list args;
  va_start(args, pattern);
  std::vsnprintf(text, sizeof text, pattern, args);
  va_end(args);
  return text;
}

// DEVICE PORTS

struct Command {
  bool load = false;
  bool recentre = false;
  int lane = 0;
  i64 delta = 0;
};

struct Outputs {
  int gain_writes = 0;
  std::array<i64, kLanes> gain_value{};
  int gain_advanced = 0;
  int skew_advanced = 0;
  std::vector<Command> commands;
  std::array<i64, kLanes> held_gain{};
  std::array<i64, kLanes> held_skew{};
  uint32_t fallback = 0;  // bits 1 to 8
  uint32_t held = 0;
  int limit = 0;
  int busy_cycles = 0;
};

// Range that the trim leaves a lane's total in
struct Limits {
  std::array<i64, kLanes> low{}, high{};
  Limits() {
    low.fill(-(i64{1} << 31));
    high.fill((i64{1} << 31) - 1);
  }
};

// The solver and its neighbours: the gain integrators take a written value,
// the trim loads a total and clamps it
class Device {
 public:
  virtual ~Device() = default;
  virtual void reset() = 0;
  virtual void configure(const Settings& settings) = 0;
  virtual void clear() = 0;
  virtual Outputs window(const Window& window, std::array<i64, kLanes>& gain,
                         std::array<i64, kLanes>& total, const Limits& limits) = 0;
};

// REFERENCE DEVICE
// Takes every sign from the double precision, for a run of the scenarios
// without the RTL

class ReferenceDevice : public Device {
 public:
  void reset() override {
    state_ = State{};
    last_ = Outputs{};
  }
  void configure(const Settings& settings) override { settings_ = settings; }
  void clear() override { state_.clear(); }

  Outputs window(const Window& window, std::array<i64, kLanes>& gain, std::array<i64, kLanes>& total,
                 const Limits& limits) override {
    Outputs out = last_;
    out.gain_writes = out.gain_advanced = out.skew_advanced = out.limit = 0;
    out.commands.clear();
    out.busy_cycles = 0;
    if (settings_.mode == kStatistics || window.discard) return out;

    for (int k = 0; k < kLanes; ++k) {
      if (!state_.wanted_valid || state_.written_gain[k] != gain[k]) state_.wanted_gain[k] = gain[k];
      if (!state_.wanted_valid || state_.written_skew[k] != total[k]) state_.wanted_skew[k] = total[k];
    }
    state_.wanted_valid = true;
    const Expectation expected = solve(state_, settings_, window);
    out.fallback = expected.fallback;
    auto values = [](const Signs& signs) {
      SignValues result{};
      for (int m = 1; m <= kPatterns; ++m) result[m] = {signs[m][0].value, signs[m][1].value};
      return result;
    };
    if (expected.gain_update) {
      const Update update = integrate(state_.wanted_gain, values(expected.gain), window.gain_exp,
                                      settings_.gain_leak, -1, kGainWidth);
      state_.wanted_gain = update.wanted;
      gain = update.applied;
      out.gain_value = update.applied;
      out.gain_writes = out.gain_advanced = 1;
      out.limit |= update.limit;
    }
    if (expected.skew_update) {
      const Update update = integrate(state_.wanted_skew, values(expected.skew), window.skew_exp,
                                      settings_.skew_leak, 1, kTotalWidth);
      state_.wanted_skew = update.wanted;
      for (int k = 0; k < kLanes; ++k) {
        out.commands.push_back({true, false, k, update.applied[k]});
        total[k] = std::clamp(update.applied[k], limits.low[k], limits.high[k]);
      }
      out.skew_advanced = 1;
      out.limit |= update.limit;
    }
    out.held = 0;
    for (int k = 0; k < kLanes; ++k) {
      bool ignored = false;
      out.held_gain[k] = saturate((state_.wanted_gain[k] - gain[k]) >> 12, kHeldWidth, &ignored);
      out.held_skew[k] = saturate((state_.wanted_skew[k] - total[k]) >> 12, kHeldWidth, &ignored);
      if (state_.wanted_gain[k] != gain[k] || state_.wanted_skew[k] != total[k]) out.held |= 1u << k;
    }
    state_.written_gain = gain;
    state_.written_skew = total;
    last_ = out;
    return out;
  }

 private:
  Settings settings_;
  State state_;
  Outputs last_;
};

#ifdef SOLVER_RTL

// RTL DEVICE

i64 sign_extend(uint64_t value, int width) {
  return static_cast<i64>(value << (64 - width)) >> (64 - width);
}

uint64_t field(i64 value, int width) {
  return width >= 64 ? static_cast<uint64_t>(value) : static_cast<uint64_t>(value) & ((uint64_t{1} << width) - 1);
}

class RtlDevice : public Device {
 public:
  RtlDevice(int argc, char** argv) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    context_->fatalOnError(false);
    top_ = std::make_unique<Vbdl_loop_solver_tb>(context_.get(), "top");
  }
  ~RtlDevice() override { top_->final(); }

  void reset() override {
    Vbdl_loop_solver_tb& top = *top_;
    top.start = top.discard = top.clear = 0;
    top.clk = 0;
    top.rst_n = 0;
    top.eval();
    for (int i = 0; i < 4; ++i) tick();
    top.rst_n = 1;
    for (int i = 0; i < 4; ++i) tick();
  }

  void configure(const Settings& settings) override {
    Vbdl_loop_solver_tb& top = *top_;
    top.mode = static_cast<uint8_t>(settings.mode);
    top.gain_en = settings.gain_enable;
    top.skew_en = settings.skew_enable;
    top.trim_en = settings.trim_enable;
    top.gain_start_exp = 21;
    top.gain_final_exp = 12;
    top.gain_leak = static_cast<uint8_t>(settings.gain_leak);
    top.skew_start_exp = 22;
    top.skew_final_exp = 15;
    top.skew_leak = static_cast<uint8_t>(settings.skew_leak);
    top.det_shift = static_cast<uint8_t>(settings.det_shift);
    top.p2_shift = static_cast<uint8_t>(settings.p2_shift);
    top.moment_leak = static_cast<uint8_t>(settings.moment_leak);
    top.gear_slack = static_cast<uint8_t>(settings.gear_slack);
    top.warm_up = static_cast<uint8_t>(settings.warm_up);
  }

  void clear() override {
    top_->clear = 1;
    tick();
    top_->clear = 0;
    tick();
  }

  Outputs window(const Window& window, std::array<i64, kLanes>& gain, std::array<i64, kLanes>& total,
                 const Limits& limits) override {
    Vbdl_loop_solver_tb& top = *top_;
    const Bank& bank = window.bank;
    auto put = [&](int address, i64 value) { top.bank[address] = field(value, 56); };
    for (int k = 0; k < kLanes; ++k) {
      put(0 + k, bank.b[k]);
      put(16 + k, bank.c[k]);
      put(32 + k, bank.alt_b[k]);
      put(48 + k, bank.alt_c[k]);
    }
    put(64, bank.alt_u);
    put(65, bank.count);
    for (int m = 1; m <= kPatterns; ++m) {
      put(72 + 4 * (m - 1) + 0, bank.p0[m]);
      put(72 + 4 * (m - 1) + 1, bank.p1_re[m]);
      put(72 + 4 * (m - 1) + 2, bank.p1_im[m]);
      put(72 + 4 * (m - 1) + 3, bank.p2[m]);
    }
    top.bank_valid = window.valid;
    top.bank_sat = static_cast<uint8_t>(window.sat);
    top.discard = window.discard;
    top.gain_frozen = window.gain_frozen;
    top.skew_frozen = window.skew_frozen;
    top.overrange = window.overrange;
    top.gain_final = window.gain_final;
    for (int k = 0; k < kLanes; ++k) {
      top.variance[k] = field(window.variance[k], 57);
      top.msd[k] = field(window.msd[k], 60);
    }
    top.gain_exp = static_cast<uint8_t>(window.gain_exp);
    top.skew_exp = static_cast<uint8_t>(window.skew_exp);
    drive_applied(gain, total);

    Outputs out;
    top.start = 1;
    tick();
    top.start = 0;
    int last_activity = 0;

    // The gain integrators take a write on the next edge, and the trim
    // applies a loaded total two edges after its command
    std::vector<std::pair<int, Command>> trim_queue;
    for (int cycle = 1; cycle <= kWindowCycles; ++cycle) {
      const bool busy = top.busy;
      if (top.gain_wr) {
        ++out.gain_writes;
        for (int k = 0; k < kLanes; ++k) {
          out.gain_value[k] = sign_extend(top.gain_value[k], kGainWidth);
          gain[k] = out.gain_value[k];
        }
      }
      if (top.cmd_valid) {
        const Command command{top.cmd_load != 0, top.cmd_recentre != 0, top.cmd_lane,
                              sign_extend(top.cmd_delta, 33)};
        out.commands.push_back(command);
        trim_queue.emplace_back(cycle + 1, command);
      }
      out.gain_advanced += top.gain_advanced;
      out.skew_advanced += top.skew_advanced;
      out.limit += top.int_limit;
      if (busy || top.gain_wr || top.cmd_valid || top.gain_advanced || top.skew_advanced) {
        last_activity = cycle;
      }
      for (auto& [due, command] : trim_queue) {
        if (due != cycle || !command.load) continue;
        const int k = command.lane;
        total[k] = std::clamp(command.delta, limits.low[k], limits.high[k]);
      }
      drive_applied(gain, total);
      tick();
      if (context_->gotError()) fail(format("assertion failed in the solver at window cycle %d", cycle));
    }
    out.busy_cycles = last_activity;
    for (int k = 0; k < kLanes; ++k) {
      out.held_gain[k] = sign_extend(top.held_gain[k], kHeldWidth);
      out.held_skew[k] = sign_extend(top.held_skew[k], kHeldWidth);
    }
    out.fallback = static_cast<uint32_t>(top.fallback) << 1;
    out.held = top.held;
    return out;
  }

 private:
  void tick() {
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
  }

  void drive_applied(const std::array<i64, kLanes>& gain, const std::array<i64, kLanes>& total) {
    for (int k = 0; k < kLanes; ++k) {
      top_->gain_applied[k] = static_cast<uint32_t>(field(gain[k], kGainWidth));
      top_->total_applied[k] = static_cast<uint32_t>(field(total[k], kTotalWidth));
    }
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbdl_loop_solver_tb> top_;
};

#endif

// HARNESS
// Keeps its own reference state, runs one window on the device and checks
// every output against the reference

struct Totals {
  int windows = 0;
  int solved_signs_compared = 0;
  int undecided = 0;
  int fallback_compared = 0;
  int worst_busy = 0;
  std::array<int, kPatterns + 1> fell_back{};  // windows in which pattern m fell back
  std::array<int, kPatterns + 1> solved{};
  // Signs taken per pattern and part (Re, Im): gain -, gain +, skew -, skew +
  std::array<std::array<std::array<int, 4>, 2>, kPatterns + 1> seen{};
  int held_windows = 0;
  int resolution_alone = 0;          // patterns that fell back on their own resolution test alone
  int resolution_alone_windows = 0;  // windows with at least one such pattern
  int near_bound_solved = 0;         // patterns solved with det under twice their threshold
};

struct Taken {
  SignValues gain{}, skew{};
  bool gain_update = false;
  bool skew_update = false;
  uint32_t fallback = 0;
  bool warm = false;  // the reference's reasons
  Tests tests;
  Outputs out;
};

// Signs from a step vector, for the report of a mismatch
std::string decode(const std::array<i64, kLanes>& step, int exponent) {
  std::array<double, kLanes> raw{};
  double mean = 0.0;
  for (int k = 0; k < kLanes; ++k) mean += static_cast<double>(step[k]) / kLanes;
  for (int k = 0; k < kLanes; ++k) raw[k] = (static_cast<double>(step[k]) - mean) / std::ldexp(1.0, exponent);
  std::string text;
  for (int m = 1; m <= kPatterns; ++m) {
    const Complex value = dft(raw, m) / (m == kPatterns ? 16.0 : 8.0);
    text += format(" m%d(%+.2f%+.2fi)", m, value.real(), -value.imag());
  }
  return text;
}

std::string describe(const Signs& signs) {
  std::string text;
  for (int m = 1; m <= kPatterns; ++m) {
    text += format(" m%d(", m);
    for (int part = 0; part < 2; ++part) {
      const Sign& sign = signs[m][part];
      text += sign.decided ? format("%+d", sign.value) : std::string("?");
      if (part == 0) text += ",";
    }
    text += ")";
  }
  return text;
}

class Harness {
 public:
  Harness(Device& device, uint64_t seed) : generator(seed), device_(device) {}

  Generator generator;
  Settings settings;
  Limits limits;
  std::array<i64, kLanes> gain{}, total{};
  Totals totals;
  int gain_exp = 21, skew_exp = 22;

  void reset() {
    device_.reset();
    device_.configure(settings);
    state_ = State{};
    gain.fill(0);
    total.fill(0);
    limits = Limits{};
    last_fallback_ = 0;
    last_held_gain_.fill(0);
    last_held_skew_.fill(0);
    gain_exp = 21;
    skew_exp = 22;
  }

  void configure() { device_.configure(settings); }

  void clear() {
    device_.clear();
    state_.clear();
  }

  // A change of the applied values from outside the solver, as a commit or
  // restart makes
  void load(int lane, i64 gain_value, i64 total_value) {
    gain[lane] = gain_value;
    total[lane] = total_value;
  }

  // The in-band errors follow the scene's errors against lane 0, with noise
  Window window(const Scene& scene) {
    Window result;
    result.bank = generator.window(scene, kInstants);
    for (int k = 0; k < kLanes; ++k) {
      const double noise_gain = 2e7 * generator.gauss(), noise_skew = 2e7 * generator.gauss();
      result.variance[k] = k == 0 ? 0 : std::llround(1e12 * (scene.gain_error[k] - scene.gain_error[0]) + noise_gain);
      result.msd[k] = k == 0 ? 0 : std::llround(1e12 * (scene.skew_error[k] - scene.skew_error[0]) + noise_skew);
    }
    result.gain_exp = gain_exp;
    result.skew_exp = skew_exp;
    result.gain_final = gain_exp <= 12 + settings.gear_slack;
    return result;
  }

  // Effective errors of a scene after the corrections the statistics see,
  // applied plus held
  Scene corrected(const Scene& scene, double skew_scale) const {
    Scene result = scene;
    for (int k = 0; k < kLanes; ++k) {
      const double wanted_gain = static_cast<double>(gain[k]) + 4096.0 * last_held_gain_[k];
      const double wanted_total = static_cast<double>(total[k]) + 4096.0 * last_held_skew_[k];
      result.gain_error[k] = scene.gain_error[k] + wanted_gain * std::ldexp(1.0, -32);
      result.skew_error[k] = scene.skew_error[k] - wanted_total * skew_scale;
    }
    return result;
  }

  Taken run(const Window& window, const std::string& tag) {
    Taken taken;
    const std::array<i64, kLanes> gain_before = gain, total_before = total;
    const bool active = settings.mode != kStatistics && !window.discard;

    State reference = state_;
    if (active) {
      for (int k = 0; k < kLanes; ++k) {
        if (!reference.wanted_valid || reference.written_gain[k] != gain[k]) reference.wanted_gain[k] = gain[k];
        if (!reference.wanted_valid || reference.written_skew[k] != total[k]) reference.wanted_skew[k] = total[k];
      }
      reference.wanted_valid = true;
    }
    const Expectation expected = solve(reference, settings, window);

    const Outputs out = device_.window(window, gain, total, limits);
    taken.out = out;
    const std::string where = format("%s window %d", tag.c_str(), totals.windows);
    ++totals.windows;
    if (out.busy_cycles > kBusyBudget) {
      fail(format("%s: solver busy for %d cycles, budget %d", where.c_str(), out.busy_cycles, kBusyBudget));
    }
    totals.worst_busy = std::max(totals.worst_busy, out.busy_cycles);

    if (!active) {
      if (out.gain_writes != 0 || !out.commands.empty() || out.gain_advanced != 0 || out.skew_advanced != 0) {
        fail(where + ": the solver acted in statistics-only mode or on a discarded window");
      }
      if (window.discard && out.fallback != last_fallback_) {
        fail(format("%s: discarded window changed the fallback mask to 0x%03x", where.c_str(), out.fallback));
      }
      state_ = reference;
      return taken;
    }

    // Fallback mask
    if (out.fallback != expected.fallback) {
      fail(format("%s: fallback mask 0x%03x, expected 0x%03x", where.c_str(), out.fallback, expected.fallback));
    }
    totals.fallback_compared += kPatterns;
    taken.fallback = out.fallback;
    taken.warm = expected.warm;
    taken.tests = expected.tests;
    last_fallback_ = out.fallback;
    const Tests& tests = expected.tests;
    bool alone = false;
    for (int m = 1; m <= kPatterns; ++m) {
      const uint32_t bit = 1u << m;
      if (out.fallback & bit) {
        ++totals.fell_back[m];
      } else {
        ++totals.solved[m];
      }
      const bool others_pass = expected.warm && tests.band_short == 0 && (tests.blind & bit) == 0;
      if (others_pass && (tests.unresolved & bit) != 0) {
        ++totals.resolution_alone;
        alone = true;
      }
      if (others_pass && (tests.unresolved & bit) == 0 && tests.det[m] < 2 * tests.threshold[m]) {
        ++totals.near_bound_solved;
      }
    }
    totals.resolution_alone_windows += alone;

    // Gain update
    bool limit = false;
    check_count(where + " gain writes", out.gain_writes, expected.gain_update);
    check_count(where + " gain_advanced", out.gain_advanced, expected.gain_update);
    if (out.gain_writes == 1) {
      const std::vector<SignValues> choices = sign_choices(expected.gain, kChoiceLimit);
      if (choices.empty()) fail(where + ": too many undecided gain signs:" + describe(expected.gain));
      bool found = false;
      for (const SignValues& choice : choices) {
        const Update update = integrate(reference.wanted_gain, choice, window.gain_exp, settings.gain_leak, -1,
                                        kGainWidth);
        if (update.applied != out.gain_value) continue;
        reference.wanted_gain = update.wanted;
        limit |= update.limit;
        taken.gain = choice;
        found = true;
        break;
      }
      if (!found) {
        std::array<i64, kLanes> step{};
        for (int k = 0; k < kLanes; ++k) {
          step[k] = -((out.gain_value[k] - out.gain_value[0]) - (reference.wanted_gain[k] - reference.wanted_gain[0]));
        }
        fail(where + ": gain integrators match no allowed sign set. Expected" + describe(expected.gain) +
             ", RTL step decodes to" + decode(step, window.gain_exp));
      }
      taken.gain_update = true;
      totals.solved_signs_compared += expected.compared_gain;
      note_signs(taken.gain, 0);
    }

    // Skew update, one load command per lane
    check_count(where + " skew_advanced", out.skew_advanced, expected.skew_update);
    if (!out.commands.empty() && !expected.skew_update) {
      fail(format("%s: %zu trim commands without a skew update", where.c_str(), out.commands.size()));
    }
    if (out.skew_advanced == 1) {
      std::array<bool, kLanes> commanded{};
      std::array<i64, kLanes> loaded = total_before;
      for (const Command& command : out.commands) {
        if (!command.load || command.recentre) fail(where + ": trim command without load or with recentre");
        if (commanded[command.lane]) fail(format("%s: lane %d commanded twice", where.c_str(), command.lane));
        commanded[command.lane] = true;
        loaded[command.lane] = command.delta;
      }
      const std::vector<SignValues> choices = sign_choices(expected.skew, kChoiceLimit);
      if (choices.empty()) fail(where + ": too many undecided skew signs:" + describe(expected.skew));
      bool found = false;
      for (const SignValues& choice : choices) {
        const Update update = integrate(reference.wanted_skew, choice, window.skew_exp, settings.skew_leak, 1,
                                        kTotalWidth);
        bool match = true;
        for (int k = 0; k < kLanes && match; ++k) {
          match = commanded[k] ? loaded[k] == update.applied[k]
                               : (update.applied[k] == total_before[k] || update.applied[k] == last_loaded_[k]);
        }
        if (!match) continue;
        reference.wanted_skew = update.wanted;
        limit |= update.limit;
        taken.skew = choice;
        found = true;
        break;
      }
      if (!found) {
        std::array<i64, kLanes> step{};
        for (int k = 0; k < kLanes; ++k) {
          step[k] = (loaded[k] - loaded[0]) - (reference.wanted_skew[k] - reference.wanted_skew[0]);
        }
        fail(where + ": loaded totals match no allowed sign set. Expected" + describe(expected.skew) +
             ", RTL step decodes to" + decode(step, window.skew_exp));
      }
      for (int k = 0; k < kLanes; ++k) last_loaded_[k] = loaded[k];
      taken.skew_update = true;
      totals.solved_signs_compared += expected.compared_skew;
      note_signs(taken.skew, 2);
    }
    totals.undecided += expected.undecided;
    if ((out.limit != 0) != limit) {
      fail(format("%s: solver_int_limit %s, expected %s", where.c_str(), out.limit ? "pulsed" : "quiet",
                  limit ? "a pulse" : "none"));
    }

    // Held corrections against the values applied after the update
    uint32_t held = 0;
    for (int k = 0; k < kLanes; ++k) {
      bool ignored = false;
      const i64 held_gain = saturate((reference.wanted_gain[k] - gain[k]) >> 12, kHeldWidth, &ignored);
      const i64 held_skew = saturate((reference.wanted_skew[k] - total[k]) >> 12, kHeldWidth, &ignored);
      if (out.held_gain[k] != held_gain || out.held_skew[k] != held_skew) {
        fail(format("%s: lane %d held gain %lld skew %lld, expected %lld and %lld", where.c_str(), k,
                    static_cast<long long>(out.held_gain[k]), static_cast<long long>(out.held_skew[k]),
                    static_cast<long long>(held_gain), static_cast<long long>(held_skew)));
      }
      if (reference.wanted_gain[k] != gain[k] || reference.wanted_skew[k] != total[k]) held |= 1u << k;
    }
    if (out.held != held) fail(format("%s: held lanes 0x%04x, expected 0x%04x", where.c_str(), out.held, held));
    if (held != 0) ++totals.held_windows;
    last_held_gain_ = out.held_gain;
    last_held_skew_ = out.held_skew;

    reference.written_gain = gain;
    reference.written_skew = total;
    state_ = reference;
    (void)gain_before;
    return taken;
  }

  // Emulated gears: one step finer every gear_windows windows that moved
  void advance_gears(const Taken& taken, int gear_windows) {
    gain_count_ += taken.gain_update;
    skew_count_ += taken.skew_update;
    if (gain_count_ >= gear_windows) {
      gain_count_ = 0;
      gain_exp = std::max(12, gain_exp - 1);
    }
    if (skew_count_ >= gear_windows) {
      skew_count_ = 0;
      skew_exp = std::max(15, skew_exp - 1);
    }
  }

 private:
  void check_count(const std::string& what, int count, bool expected) {
    if (count > 1) fail(format("%s: %d pulses in one window", what.c_str(), count));
    if ((count == 1) != expected) fail(format("%s: %d, expected %d", what.c_str(), count, expected ? 1 : 0));
  }

  void note_signs(const SignValues& signs, int base) {
    for (int m = 1; m <= kPatterns; ++m) {
      for (int part = 0; part < 2; ++part) {
        if (signs[m][part] < 0) ++totals.seen[m][part][base];
        if (signs[m][part] > 0) ++totals.seen[m][part][base + 1];
      }
    }
  }

  Device& device_;
  State state_;
  uint32_t last_fallback_ = 0;
  std::array<i64, kLanes> last_held_gain_{}, last_held_skew_{};
  std::array<i64, kLanes> last_loaded_{};
  int gain_count_ = 0, skew_count_ = 0;
};

// SCENARIOS

using Scenario = std::function<void(Harness&)>;

double rms_without_mean(const std::array<double, kLanes>& values) {
  double mean = 0.0;
  for (double value : values) mean += value / kLanes;
  double sum = 0.0;
  for (double value : values) sum += (value - mean) * (value - mean);
  return std::sqrt(sum / kLanes);
}

constexpr double kSkewScale = 0x1.0p-32;  // t_k per total-skew integrator unit

void warm(Harness& harness, const Scene& scene, int windows) {
  for (int w = 0; w < windows; ++w) harness.run(harness.window(scene), "warm-up");
}

// Every pattern falls back for the first WARM_UP windows after a clear,
// and not after them on broadband statistics
void scenario_warm_up(Harness& harness) {
  harness.reset();
  const Scene scene = Scene::broadband();
  for (int clear = 0; clear < 2; ++clear) {
    for (int w = 0; w < 12; ++w) {
      const Taken taken = harness.run(harness.window(scene), "warm-up");
      // The window that brings the count to WARM_UP is solved
      const uint32_t want = w < harness.settings.warm_up - 1 ? 0x1FEu : 0u;
      if (taken.fallback != want) {
        fail(format("warm-up window %d after clear %d: fallback 0x%03x, expected 0x%03x", w, clear,
                    taken.fallback, want));
      }
    }
    harness.clear();
  }
}

// A pure gain or skew error on one pattern, real and imaginary, both signs.
// The solved sign of that degree of freedom must oppose the error.
void scenario_pure_patterns(Harness& harness) {
  harness.reset();
  Scene scene = Scene::broadband();
  warm(harness, scene, harness.settings.warm_up);
  for (int m = 1; m <= kPatterns; ++m) {
    for (int skew = 0; skew < 2; ++skew) {
      for (int sine = 0; sine < (m == kPatterns ? 1 : 2); ++sine) {
        for (const double sign : {1.0, -1.0}) {
          Scene error = scene;
          error.gain_error.fill(0.0);
          error.skew_error.fill(0.0);
          const auto profile = pattern(m, sine != 0, sign * 2e-3);
          (skew ? error.skew_error : error.gain_error) = profile;
          const std::string tag = format("pure %s m=%d %s %+.0f", skew ? "skew" : "gain", m, sine ? "sin" : "cos", sign);
          const Taken taken = harness.run(harness.window(error), tag);
          if (taken.fallback >> m & 1u) fail(tag + ": the pattern fell back");
          // A cos error is the real part of the pattern and a sin error minus
          // its imaginary part
          const int part = sine ? 1 : 0;
          const int want = static_cast<int>(sign) * (sine ? -1 : 1);
          const int got = skew ? taken.skew[m][part] : taken.gain[m][part];
          if (!(skew ? taken.skew_update : taken.gain_update)) fail(tag + ": no update");
          if (got != want) fail(format("%s: took sign %+d, expected %+d", tag.c_str(), got, want));
        }
      }
    }
  }
}

// A pattern whose moments are singular (W_m = Z_m), or that sees no skew at
// all (W_m = 0, so p2 = 0), fails its own resolution test, and a pattern
// whose skew is weak but uncorrelated (W_m at 50) fails the P2 share test.
// Each falls back alone while the other patterns are solved, in every mode
// that uses the solver. The lanes' rounding leaves W_m a few LSB where it
// should be zero, so the no-skew case clears its moment sums in the bank.
void scenario_singular_blind(Harness& harness) {
  enum Kind { kSingular, kNoSkew, kBlind };
  const char* const names[] = {"singular", "no skew", "blind"};
  for (const int mode : {kHybrid, kOutOfBand, kHybridAlias}) {
    harness.settings.mode = mode;
    for (int m = 1; m <= kPatterns; ++m) {
      for (const Kind kind : {kSingular, kNoSkew, kBlind}) {
        harness.reset();
        Scene scene = Scene::broadband();
        scene.coupling[m] = kind == kSingular ? 1.0 : 0.0;
        scene.independent[m] = kind == kBlind ? 50.0 : 0.0;
        if (kind == kSingular) scene.z_scale[m] = 2000.0;
        scene.gain_error = pattern(m, false, 1e-3);
        const std::string tag = format("%s m=%d mode %d", names[kind], m, mode);
        Taken taken;
        for (int w = 0; w < harness.settings.warm_up + 2; ++w) {
          Window window = harness.window(scene);
          auto crafted = [m](int k, double amplitude, double phase) {
            return std::llround(amplitude * (std::cos(2.0 * kPi * m * k / kLanes + phase) - std::cos(phase)));
          };
          for (int k = 1; k < kLanes; ++k) {
            window.variance[k] += crafted(k, 1e9, 0.4);
            window.msd[k] += crafted(k, -3e9, 1.2);
          }
          if (kind == kNoSkew) window.bank.p1_re[m] = window.bank.p1_im[m] = window.bank.p2[m] = 0;
          taken = harness.run(window, tag);
        }
        const uint32_t want = 1u << m;
        if (taken.fallback != want) {
          fail(format("%s: fallback 0x%03x, expected 0x%03x", tag.c_str(), taken.fallback, want));
        }
        const uint32_t reason = kind == kBlind ? taken.tests.blind : taken.tests.unresolved;
        if (reason != want) {
          fail(format("%s: the reference finds unresolved 0x%03x, blind 0x%03x", tag.c_str(), taken.tests.unresolved,
                      taken.tests.blind));
        }
        const bool stepped = taken.gain[m][0] != 0 || taken.gain[m][1] != 0;
        if (hybrid(mode) && !stepped) fail(tag + ": hybrid mode took no in-band step");
        if (!hybrid(mode) && (stepped || taken.skew[m][0] != 0 || taken.skew[m][1] != 0)) {
          fail(tag + ": out-of-band-only mode stepped a pattern that fell back");
        }
        if (!taken.gain_update) fail(tag + ": no gain update although seven patterns are solved");
      }
    }
  }
  harness.settings.mode = kHybrid;
}

// Moments on a broadband window that pass every test but the band test:
// P1 = P0 (3 + 2i) / 8 and P2 = P0 in every pattern
Window crafted_window(Harness& harness, const std::array<i64, kPatterns + 1>& p0) {
  Window window = harness.window(Scene::broadband());
  for (int m = 1; m <= kPatterns; ++m) {
    window.bank.p0[m] = p0[m];
    window.bank.p1_re[m] = p0[m] / 8 * 3;
    window.bank.p1_im[m] = p0[m] / 4;
    window.bank.p2[m] = p0[m];
  }
  return window;
}

void set_pattern(Window& window, int m, const std::array<i64, 4>& sums) {
  window.bank.p0[m] = sums[0];
  window.bank.p1_re[m] = sums[1];
  window.bank.p1_im[m] = sums[2];
  window.bank.p2[m] = sums[3];
}

// A scene of one tone in the bands of patterns 3 and 4, and mismatch images
// in the others at the given amplitude against the tone. The images' W is
// raised so that their moments have full rank and pass the P2 share test.
Scene tone_scene(double image) {
  Scene scene = Scene::broadband();
  for (int m = 1; m <= kPatterns; ++m) {
    if (m == 3 || m == 4) continue;
    scene.z_scale[m] = 3000.0 * image;
    scene.independent[m] = 2000.0 * std::min(1.0, 16.0 * image);
  }
  return scene;
}

// One band at the threshold passes and one below it sends every pattern to
// fallback, although each pattern passes its own tests. A window after a
// clear loads the average as it is, so with WARM_UP 1 the tests see its own
// moments. With 127 x < 7 A < 127 x + 128 the threshold (7 A + x) >> 7 is x,
// and (7 A + x - 1) >> 7 is x too. DET_SHIFT is raised to 18 because a band
// at 2^-7 of S0 cannot resolve pattern 8 at the reset value. Then a tone
// whose images would pass every other test falls back everywhere, and takes
// no step at all in out-of-band-only mode.
void scenario_band(Harness& harness) {
  harness.reset();
  harness.settings.warm_up = 1;
  harness.settings.det_shift = 18;
  harness.configure();
  const i64 sizes[3] = {1000, (i64{1} << 23) + 3, 7 * ((i64{1} << 55) - 1024) / 127};
  const int shorts[3] = {8, 3, 1};
  for (int i = 0; i < 3; ++i) {
    const i64 x = sizes[i];
    const i64 a = (127 * x + 64) / 7;
    if (!(127 * x < 7 * a && 7 * a < 127 * x + 128) || a >= (i64{1} << 55)) {
      fail(format("band case %d is not on the threshold", i));
    }
    for (const bool below : {false, true}) {
      std::array<i64, kPatterns + 1> p0{};
      p0.fill(a);
      p0[shorts[i]] = below ? x - 1 : x;
      const std::string tag = format("band of pattern %d %s %lld", shorts[i], below ? "one below" : "at",
                                     static_cast<long long>(x));
      harness.clear();
      const Taken taken = harness.run(crafted_window(harness, p0), tag);
      const uint32_t want = below ? 0x1FEu : 0u;
      if (taken.fallback != want) fail(format("%s: fallback 0x%03x, expected 0x%03x", tag.c_str(), taken.fallback, want));
      const uint32_t band = below ? 1u << shorts[i] : 0u;
      if (taken.tests.band_short != band || taken.tests.unresolved != 0 || taken.tests.blind != 0) {
        fail(format("%s: the reference finds band 0x%03x, unresolved 0x%03x, blind 0x%03x", tag.c_str(),
                    taken.tests.band_short, taken.tests.unresolved, taken.tests.blind));
      }
    }
  }

  harness.settings.det_shift = Settings{}.det_shift;
  harness.settings.warm_up = 4;
  for (const int mode : {kHybrid, kOutOfBand}) {
    for (const double image : {std::ldexp(1.0, -6), 0.5}) {
      harness.settings.mode = mode;
      harness.configure();
      harness.clear();
      const bool empty = image < 0.1;
      const Scene scene = tone_scene(image);
      const std::string tag = format("tone, images at %g, mode %d", image, mode);
      for (int w = 0; w < harness.settings.warm_up + 3; ++w) {
        const Taken taken = harness.run(harness.window(scene), tag);
        if (w < harness.settings.warm_up - 1) continue;
        const uint32_t want = empty ? 0x1FEu : 0u;
        if (taken.fallback != want) {
          fail(format("%s window %d: fallback 0x%03x, expected 0x%03x", tag.c_str(), w, taken.fallback, want));
        }
        if (empty && mode == kOutOfBand && (taken.gain_update || taken.skew_update)) {
          fail(tag + ": out-of-band-only mode stepped with every pattern fallen back");
        }
        if (empty && mode == kHybrid && !taken.gain_update) fail(tag + ": hybrid mode took no in-band step");
      }
    }
  }
  harness.settings = Settings{};
  harness.settings.trim_only = kTrimOnly;
  harness.configure();
}

// CRAFTED BOUNDS
// The cases below place pattern m's normalized moments, scaled by 2^20, on
// a bound of its own tests. The sums S and C are worked out here from the
// crafted words, apart from the reference, which must agree on the reasons.

constexpr int kScale = 20;

i64 floor_sqrt(i64 value) {
  i64 root = static_cast<i64>(std::sqrt(static_cast<double>(value)));
  while (root * root > value) --root;
  while ((root + 1) * (root + 1) <= value) ++root;
  return root;
}

// Sum of positive words below 2^56, and the same with each capped at an
// eighth of the sum
struct Sums {
  i64 total = 0;
  i64 capped = 0;
};

Sums sums_of(const std::array<i64, kPatterns + 1>& words) {
  Sums sums;
  for (int m = 1; m <= kPatterns; ++m) sums.total += words[m];
  for (int m = 1; m <= kPatterns; ++m) sums.capped += std::min(words[m], sums.total >> 3);
  return sums;
}

// Normalized moments p0 = x, p1 = a - i b and p2 whose det is exactly
// ((p2 sigma) >>> shift) + offset. p2 steps up from start until x p2 less
// that det is a square plus a small square.
std::array<i64, 4> threshold_moments(i64 x, i64 sigma, int shift, i64 offset, i64 start) {
  for (i64 p2 = start; p2 < std::min(start + 100000, i64{1} << 23); ++p2) {
    const i64 det = static_cast<i64>((i128{p2} * sigma) >> shift) + offset;
    const i64 rest = x * p2 - det;
    if (rest < 0) continue;
    const i64 root = floor_sqrt(rest);
    for (i64 a = root; a >= 0 && a > root - 64; --a) {
      const i64 b = floor_sqrt(rest - a * a);
      if (b * b == rest - a * a) return {x, a, -b, p2};
    }
  }
  return {0, 0, 0, 0};
}

// A window whose pattern m has p0 = x or a little more and det at its own
// threshold plus offset, and whose other patterns take the crafted moments
// of the given P0. x moves on when x p2 - det has a factor 4k + 3 to an odd
// power that few p2 can cancel.
Window bound_window(Harness& harness, std::array<i64, kPatterns + 1> p0, int m, i64 x, int det_shift,
                    i64 offset) {
  const int shift = std::max(0, det_shift - kResolutionMargin[m]);
  std::array<i64, 4> moments{};
  i64 sigma = 0;
  for (i64 candidate = x; candidate < x + 64 && moments[0] == 0; ++candidate) {
    p0[m] = candidate << kScale;
    sigma = std::min(sums_of(p0).capped >> kScale, kSigmaLimit);
    moments = threshold_moments(candidate, sigma, shift, offset, candidate - candidate / 4);
  }
  const i64 det = moments[0] * moments[3] - moments[1] * moments[1] - moments[2] * moments[2];
  if (moments[0] == 0 || det != static_cast<i64>((i128{moments[3]} * sigma) >> shift) + offset) {
    fail(format("no moments of pattern %d at its threshold at DET_SHIFT %d", m, det_shift));
  }
  Window window = crafted_window(harness, p0);
  std::array<i64, 4> sums{};
  for (int i = 0; i < 4; ++i) sums[i] = moments[i] * (i64{1} << kScale);
  set_pattern(window, m, sums);
  return window;
}

// Runs a window on its own after a clear and checks the mask and the
// reference's reasons
void expect_alone(Harness& harness, const Window& window, const std::string& tag, uint32_t want,
                  uint32_t unresolved, uint32_t blind = 0) {
  harness.configure();
  harness.clear();
  const Taken taken = harness.run(window, tag);
  if (taken.fallback != want) fail(format("%s: fallback 0x%03x, expected 0x%03x", tag.c_str(), taken.fallback, want));
  if (taken.tests.unresolved != unresolved || taken.tests.blind != blind || taken.tests.band_short != 0) {
    fail(format("%s: the reference finds unresolved 0x%03x, blind 0x%03x, band 0x%03x", tag.c_str(),
                taken.tests.unresolved, taken.tests.blind, taken.tests.band_short));
  }
}

// Pattern m with det exactly at its own threshold is solved, and one below
// it falls back alone while the other patterns are solved. The other bands
// hold twice pattern m's P0, which puts sigma near 14 p0 instead of the
// 8 p0 of equal bands.
void bounds_own(Harness& harness) {
  for (int m = 1; m <= kPatterns; ++m) {
    const i64 x = (i64{5} << 20) + 977 * m;
    std::array<i64, kPatterns + 1> p0{};
    p0.fill(x << (kScale + 1));
    for (const i64 offset : {i64{0}, i64{-1}}) {
      const std::string tag = format("pattern %d det %s its threshold at DET_SHIFT %d", m,
                                     offset == 0 ? "at" : "one below", harness.settings.det_shift);
      const uint32_t want = offset == 0 ? 0u : 1u << m;
      expect_alone(harness, bound_window(harness, p0, m, x, harness.settings.det_shift, offset), tag, want, want);
    }
  }
}

// One band holds 16 times the P0 of the others, so C0 is well under S0.
// Pattern m sits at the threshold that C0 gives, where one taken from S0
// would leave it unresolved.
void bounds_capped(Harness& harness) {
  for (int m = 1; m <= kPatterns; ++m) {
    const int loud = m % kPatterns + 1;
    const i64 x = (i64{5} << 20) + 1231 * m;
    std::array<i64, kPatterns + 1> p0{};
    p0.fill(x << kScale);
    p0[loud] = x << (kScale + 4);
    for (const i64 offset : {i64{0}, i64{-1}}) {
      const std::string tag = format("pattern %d det %s its threshold beside a loud band %d", m,
                                     offset == 0 ? "at" : "one below", loud);
      const Window window = bound_window(harness, p0, m, x, harness.settings.det_shift, offset);
      const int shift = std::max(0, harness.settings.det_shift - kResolutionMargin[m]);
      const i64 uncapped = std::min(sums_of(window.bank.p0).total >> kScale, kSigmaLimit);
      const i64 p0 = window.bank.p0[m] >> kScale, re = window.bank.p1_re[m] >> kScale;
      const i64 im = window.bank.p1_im[m] >> kScale, p2 = window.bank.p2[m] >> kScale;
      if (p0 * p2 - re * re - im * im >= static_cast<i64>((i128{p2} * uncapped) >> shift)) {
        fail(tag + ": S0 would resolve it as well");
      }
      const uint32_t want = offset == 0 ? 0u : 1u << m;
      expect_alone(harness, window, tag, want, want);
    }
  }
}

// DET_SHIFT at R[m] and below it leaves pattern m a shift of 0, so the
// threshold is p2 sigma itself, which only a dominant band can reach. The
// other bands hold 1/32 of its P0 with singular moments (det 0) and fall
// back. A shift that wrapped would resolve the case one below.
void bounds_low_shift(Harness& harness) {
  for (int m = 1; m <= kPatterns; ++m) {
    std::vector<int> shifts = {kResolutionMargin[m]};
    if (kResolutionMargin[m] > 0) shifts.push_back(kResolutionMargin[m] - 1);
    if (kResolutionMargin[m] > 1) shifts.push_back(0);
    for (const int det_shift : shifts) {
      harness.settings.det_shift = det_shift;
      const i64 x = (i64{3} << 21) + 131 * m;
      std::array<i64, kPatterns + 1> p0{};
      p0.fill(x << (kScale - 5));
      for (const i64 offset : {i64{0}, i64{-1}}) {
        Window window = bound_window(harness, p0, m, x, det_shift, offset);
        for (int other = 1; other <= kPatterns; ++other) {
          if (other != m) set_pattern(window, other, {p0[other], p0[other], 0, p0[other]});
        }
        const std::string tag = format("pattern %d det %s p2 sigma at DET_SHIFT %d", m,
                                       offset == 0 ? "at" : "one below", det_shift);
        const uint32_t want = offset == 0 ? 0x1FEu & ~(1u << m) : 0x1FEu;
        expect_alone(harness, window, tag, want, want);
      }
    }
  }
  harness.settings.det_shift = Settings{}.det_shift;
}

// p2 = 0 leaves det = 0 and a zero threshold, and a negative p2 at a shift
// of 3 gives a det above its threshold, so only p2 > 0 makes them fall
// back. P2_SHIFT 63 keeps the P2 share test out of the way. Then p0 = 0 in
// a window small enough that every band passes, at DET_SHIFT 63, where det
// = 0 meets the zero threshold.
void bounds_p2(Harness& harness) {
  harness.settings.p2_shift = 63;
  for (int m = 1; m <= kPatterns; ++m) {
    const i64 x = (i64{5} << 20) + 313 * m;
    std::array<i64, kPatterns + 1> p0{};
    p0.fill(x << kScale);
    Window window = crafted_window(harness, p0);
    set_pattern(window, m, {x << kScale, 0, 0, 0});
    expect_alone(harness, window, format("pattern %d with p2 = 0", m), 1u << m, 1u << m);
  }

  harness.settings.det_shift = 12;
  {
    const i64 x = (i64{5} << 20) + 5;
    std::array<i64, kPatterns + 1> p0{};
    p0.fill(x << kScale);
    p0[8] = x << (kScale - 1);
    Window window = crafted_window(harness, p0);
    set_pattern(window, 8, {p0[8], 0, 0, -p0[8]});
    expect_alone(harness, window, "pattern 8 with p2 < 0 at DET_SHIFT 12", 1u << 8, 1u << 8);
  }

  harness.settings.det_shift = 63;
  harness.settings.p2_shift = Settings{}.p2_shift;
  for (const int m : {1, 8}) {
    std::array<i64, kPatterns + 1> p0{};
    p0.fill(15);
    p0[m] = 0;
    Window window = crafted_window(harness, p0);
    set_pattern(window, m, {0, 0, 0, 15});
    expect_alone(harness, window, format("pattern %d with p0 = 0 at DET_SHIFT 63", m), 0u, 0u);
  }
  harness.settings.det_shift = Settings{}.det_shift;
}

// A negative P0 word reads as 2^56 less its magnitude in the sums, and the
// other bands are raised to pass the band test against it. sigma then
// saturates, and the negative det leaves pattern m unresolved whatever
// sigma is. With a non-negative P0 that passes the band test, C0 >> s_m
// stays under 2^30, so this is the only way to saturate sigma.
void bounds_saturated(Harness& harness) {
  harness.settings.p2_shift = 63;
  for (const int m : {1, 5, 8}) {
    const i64 x = (i64{5} << 20) + 71 * m;
    std::array<i64, kPatterns + 1> p0{};
    p0.fill(i64{1} << 52);
    Window window = crafted_window(harness, p0);
    set_pattern(window, m, {-(x << kScale), 0, 0, x << kScale});
    const std::string tag = format("pattern %d with a negative P0 and sigma saturated", m);
    const Tests tests = fallback_tests(window.bank.p0, window.bank.p1_re, window.bank.p1_im, window.bank.p2,
                                       harness.settings.det_shift, harness.settings.p2_shift);
    if (tests.sigma[m] != kSigmaLimit) fail(tag + ": sigma is not saturated");
    expect_alone(harness, window, tag, 1u << m, 1u << m);
  }
  harness.settings.p2_shift = Settings{}.p2_shift;
}

// One band's P2 is 64 times the others', so C2 is well under S2. Pattern m
// takes p1 = 0 and the least P2 that passes the share test against C2,
// which S2 would fail, and then one less.
void bounds_blind(Harness& harness) {
  for (int m = 1; m <= kPatterns; ++m) {
    const int loud = m % kPatterns + 1;
    const i64 x = (i64{5} << 20) + 523 * m;
    std::array<i64, kPatterns + 1> p0{};
    p0.fill(x << kScale);
    std::array<i64, kPatterns + 1> p2 = p0;
    p2[loud] = x << (kScale + 6);
    p2[m] = 0;
    for (int step = 0; step < 64; ++step) {
      const i64 next = sums_of(p2).capped >> harness.settings.p2_shift;
      if (next == p2[m]) break;
      p2[m] = next;
    }
    const i64 least = p2[m];
    if (least != sums_of(p2).capped >> harness.settings.p2_shift) fail(format("no P2 bound for pattern %d", m));
    if (least >= sums_of(p2).total >> harness.settings.p2_shift) fail(format("S2 passes pattern %d as well", m));
    for (const i64 offset : {i64{0}, i64{-1}}) {
      Window window = crafted_window(harness, p0);
      window.bank.p2[loud] = p2[loud];
      set_pattern(window, m, {p0[m], 0, 0, least + offset});
      const std::string tag = format("pattern %d P2 %s the capped share beside a loud band %d", m,
                                     offset == 0 ? "at" : "one below", loud);
      const uint32_t want = offset == 0 ? 0u : 1u << m;
      expect_alone(harness, window, tag, want, 0u, want);
    }
  }
}

void scenario_bounds(Harness& harness) {
  harness.reset();
  harness.settings.warm_up = 1;
  bounds_own(harness);
  bounds_capped(harness);
  bounds_low_shift(harness);
  bounds_p2(harness);
  bounds_saturated(harness);
  bounds_blind(harness);
  harness.settings = Settings{};
  harness.settings.trim_only = kTrimOnly;
  harness.configure();
}

// Bands a few bits apart, and in each run one or two patterns whose W_m
// leaves det / (p2 sigma_m) within a bit of the pattern's own threshold,
// so that its resolution test goes either way from window to window
void scenario_random_bounds(Harness& harness) {
  harness.reset();
  for (int run = 0; run < 12; ++run) {
    Scene scene = Scene::broadband();
    std::array<double, kPatterns + 1> power{};
    double total = 0.0;
    for (int m = 1; m <= kPatterns; ++m) {
      scene.z_scale[m] = 3000.0 * std::exp2(harness.generator.uniform(-1.5, 1.5));
      power[m] = scene.z_scale[m] * scene.z_scale[m];
      total += power[m];
    }
    double capped = 0.0;
    for (int m = 1; m <= kPatterns; ++m) capped += std::min(power[m], total / 8.0);
    const int targets = 1 + static_cast<int>(harness.generator.bits() % 2);
    for (int i = 0; i < targets; ++i) {
      const int m = 1 + static_cast<int>(harness.generator.bits() % kPatterns);
      const int shift = std::max(0, harness.settings.det_shift - kResolutionMargin[m]);
      const double ratio = std::exp2(-shift + harness.generator.uniform(-1.0, 1.0));
      const double unexplained = std::min(0.9, ratio * capped / power[m]);  // 1 - rho^2
      scene.coupling[m] = m == kPatterns ? 1.0 : std::polar(1.0, harness.generator.uniform(0.0, 2.0 * kPi));
      scene.independent[m] = scene.z_scale[m] * std::sqrt(unexplained / (1.0 - unexplained));
    }
    for (int k = 0; k < kLanes; ++k) {
      scene.gain_error[k] = harness.generator.uniform(-2e-3, 2e-3);
      scene.skew_error[k] = harness.generator.uniform(-2e-3, 2e-3);
    }
    harness.clear();
    for (int w = 0; w < 20; ++w) {
      const Taken taken = harness.run(harness.window(harness.corrected(scene, kSkewScale)), "random bounds");
      harness.advance_gears(taken, 16);
    }
  }
  const Totals& totals = harness.totals;
  std::printf("random bounds: %d windows with a pattern fallen back on its resolution alone (%d patterns), "
              "%d patterns solved with det under twice their threshold\n",
              totals.resolution_alone_windows, totals.resolution_alone, totals.near_bound_solved);
  if (totals.resolution_alone_windows == 0 || totals.near_bound_solved == 0) {
    fail("random bounds: the resolution test did not go both ways near the bound");
  }
}

// Broadband statistics in a closed loop with random errors, gears running,
// and now and then a frozen, overrange, invalid, saturated or discarded window
void scenario_closed_loop(Harness& harness) {
  harness.reset();
  Scene scene = Scene::broadband();
  for (int k = 0; k < kLanes; ++k) {
    scene.gain_error[k] = harness.generator.uniform(-5e-3, 5e-3);
    scene.skew_error[k] = harness.generator.uniform(-5e-3, 5e-3);
  }
  double initial_gain = 0.0, initial_skew = 0.0;
  {
    const Scene start = harness.corrected(scene, kSkewScale);
    initial_gain = rms_without_mean(start.gain_error);
    initial_skew = rms_without_mean(start.skew_error);
  }
  const int windows = 240;
  for (int w = 0; w < windows; ++w) {
    Window window = harness.window(harness.corrected(scene, kSkewScale));
    const uint64_t draw = harness.generator.bits() % 40;
    if (w > 20) {
      switch (draw) {
        case 0: window.gain_frozen = window.skew_frozen = true; break;
        case 1: window.overrange = window.gain_frozen = window.skew_frozen = true; break;
        case 2: window.valid = false; break;
        case 3: window.sat = 1; break;
        case 4: window.sat = 2; break;
        case 5: window.discard = true; break;
        case 6: window.skew_frozen = true; break;
        default: break;
      }
    }
    const Taken taken = harness.run(window, "closed loop");
    harness.advance_gears(taken, 16);
  }
  const Scene end = harness.corrected(scene, kSkewScale);
  const double gain_left = rms_without_mean(end.gain_error);
  const double skew_left = rms_without_mean(end.skew_error);
  std::printf("closed loop: gain error %.3g to %.3g rms, skew error %.3g to %.3g rms\n", initial_gain, gain_left,
              initial_skew, skew_left);
  // The statistics' own noise, not the final step, sets the floor here, so
  // the loop must have taken out most of the error
  if (gain_left > initial_gain / 20.0 || skew_left > initial_skew / 20.0) {
    fail(format("closed loop left %.3g gain and %.3g skew rms, more than 1/20 of the initial error", gain_left,
                skew_left));
  }
}

// A lane whose total the trim cannot follow holds the difference, the held
// skew goes to the statistics path, and the other lanes still converge
void scenario_held_lane(Harness& harness) {
  harness.reset();
  Scene scene = Scene::broadband();
  for (int k = 0; k < kLanes; ++k) scene.skew_error[k] = harness.generator.uniform(-2e-3, 2e-3);
  scene.skew_error[5] = 6e-3;
  const double reach = 3e-3 / kSkewScale;
  harness.limits.high[5] = static_cast<i64>(reach);
  int held = 0;
  for (int w = 0; w < 160; ++w) {
    const Taken taken = harness.run(harness.window(harness.corrected(scene, kSkewScale)), "held lane");
    if (taken.out.held >> 5 & 1u) ++held;
    harness.advance_gears(taken, 16);
  }
  if (held < 40) fail(format("lane 5 held a correction in only %d windows", held));
  const Scene end = harness.corrected(scene, kSkewScale);
  const double left = rms_without_mean(end.skew_error);
  std::printf("held lane: %d windows held, skew error seen by the statistics %.3g rms\n", held, left);
  if (left > 2e-4) fail(format("held lane: statistics see %.3g rms", left));
}

// Saturation of the gain integrators: a gain error beyond the 28-bit range
// holds the excess, sets the held gain and pulses solver_int_limit
void scenario_gain_saturation(Harness& harness) {
  harness.reset();
  Scene scene = Scene::broadband();
  scene.gain_error = pattern(1, false, 0.05);
  harness.gain_exp = 24;
  int limited = 0;
  for (int w = 0; w < 60; ++w) {
    const Taken taken = harness.run(harness.window(harness.corrected(scene, kSkewScale)), "gain saturation");
    limited += taken.out.limit != 0;
  }
  if (limited == 0) fail("gain saturation: solver_int_limit never pulsed");
  if (harness.totals.held_windows == 0) fail("gain saturation: no lane held a gain");
}

// Applied values moved from outside (a commit) reload the wanted ones
void scenario_commit_reload(Harness& harness) {
  harness.reset();
  const Scene scene = Scene::broadband();
  warm(harness, scene, 12);
  harness.load(3, 1 << 20, -(1 << 24));
  harness.load(11, -(1 << 21), 1 << 25);
  for (int w = 0; w < 4; ++w) harness.run(harness.window(scene), "commit reload");
}

// Statistics-only mode leaves the solver idle, and a change back to hybrid
// with a clear starts the warm-up again
void scenario_modes(Harness& harness) {
  harness.reset();
  const Scene scene = Scene::broadband();
  warm(harness, scene, 10);
  harness.settings.mode = kStatistics;
  harness.configure();
  for (int w = 0; w < 4; ++w) harness.run(harness.window(scene), "statistics-only");
  harness.settings.mode = kHybrid;
  harness.configure();
  harness.clear();
  const Taken taken = harness.run(harness.window(scene), "back to hybrid");
  if (taken.fallback != 0x1FEu) fail(format("back to hybrid: fallback 0x%03x after a clear", taken.fallback));
}

// Skew disabled (and, in trim-only, the trim disabled): no command, no gear
void scenario_skew_disabled(Harness& harness) {
  harness.reset();
  if (kTrimOnly) {
    harness.settings.trim_enable = false;
  } else {
    harness.settings.skew_enable = false;
  }
  harness.configure();
  const Scene scene = Scene::broadband();
  for (int w = 0; w < 12; ++w) {
    const Taken taken = harness.run(harness.window(scene), "skew disabled");
    if (!taken.out.commands.empty()) fail("skew disabled: trim command sent");
  }
  harness.settings = Settings{};
  harness.settings.trim_only = kTrimOnly;
  harness.configure();
}

}  // namespace

int run(Device& device, uint64_t seed, const std::string& only) {
  const std::vector<std::pair<std::string, Scenario>> scenarios = {
      {"warm_up", scenario_warm_up},
      {"pure_patterns", scenario_pure_patterns},
      {"singular_blind", scenario_singular_blind},
      {"band", scenario_band},
      {"closed_loop", scenario_closed_loop},
      {"held_lane", scenario_held_lane},
      {"gain_saturation", scenario_gain_saturation},
      {"commit_reload", scenario_commit_reload},
      {"modes", scenario_modes},
      {"skew_disabled", scenario_skew_disabled},
      {"bounds", scenario_bounds},
      {"random_bounds", scenario_random_bounds},
  };
  Harness harness(device, seed);
  harness.settings.trim_only = kTrimOnly;
  int failures = 0;
  for (const auto& [name, scenario] : scenarios) {
    if (!only.empty() && name != only) continue;
    harness.totals = Totals{};
    harness.settings = Settings{};
    harness.settings.trim_only = kTrimOnly;
    try {
      scenario(harness);
      std::printf("PASS %s seed=%llu windows=%d signs_compared=%d undecided=%d fallback_compared=%d busy=%d\n",
                  name.c_str(), static_cast<unsigned long long>(seed), harness.totals.windows,
                  harness.totals.solved_signs_compared, harness.totals.undecided, harness.totals.fallback_compared,
                  harness.totals.worst_busy);
      const Totals& totals = harness.totals;
      if (name == "closed_loop") {
        // Enough signs must be compared for the test to mean anything, and
        // every sign of every degree of freedom must be taken
        const int possible = totals.solved_signs_compared + totals.undecided;
        if (totals.solved_signs_compared < 2000 || totals.solved_signs_compared < 0.9 * possible) {
          throw Failure(format("only %d of %d solved signs compared", totals.solved_signs_compared, possible));
        }
        for (int m = 1; m <= kPatterns; ++m) {
          for (int part = 0; part < (m == kPatterns ? 1 : 2); ++part) {
            for (int i = 0; i < 4; ++i) {
              if (totals.seen[m][part][i] != 0) continue;
              throw Failure(format("pattern %d %s never took a %s %s step", m, part ? "Im" : "Re",
                                   i < 2 ? "gain" : "skew", i % 2 ? "positive" : "negative"));
            }
          }
        }
      }
    } catch (const Failure& error) {
      std::printf("FAIL %s seed=%llu %s\n", name.c_str(), static_cast<unsigned long long>(seed), error.what());
      ++failures;
    }
  }
  return failures;
}

}  // namespace solver

int main(int argc, char** argv) {
  uint64_t seed = 1;
  std::string only;
  bool reference = false;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (std::strncmp(argv[i], "+only=", 6) == 0) only = argv[i] + 6;
    if (std::strcmp(argv[i], "+reference") == 0) reference = true;
  }
  std::unique_ptr<solver::Device> device;
#ifdef SOLVER_RTL
  if (!reference) device = std::make_unique<solver::RtlDevice>(argc, argv);
#endif
  if (!device) {
    reference = true;
    device = std::make_unique<solver::ReferenceDevice>();
  }
  std::printf("solver unit testbench on the %s, %s\n", reference ? "reference alone" : "RTL",
              solver::kTrimOnly ? "trim-only" : "corrector");
  const int failures = solver::run(*device, seed, only);
  std::printf("%s: %d scenario%s failed\n", failures ? "FAIL" : "PASS", failures, failures == 1 ? "" : "s");
  return failures ? 1 : 0;
}
