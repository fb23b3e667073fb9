#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "adc.h"
#include "bdl_model.h"
#include "random.h"

class Vbdl_top;
class VerilatedContext;

namespace tb {

constexpr int kLatencyCorrector = 16;
constexpr int kLatencyTrimOnly = 6;

struct TestFailure : std::runtime_error {
  using std::runtime_error::runtime_error;
};

struct Options {
  std::string test;
  uint64_t seed = 1;
  bool trim_only = false;
  std::string out_dir = "build/tb/out";
  std::map<std::string, std::string> args;  // +key=value not used by the bench

  bool has(const std::string& key) const { return args.count(key) != 0; }
  long long integer(const std::string& key, long long fallback) const;
  double real(const std::string& key, double fallback) const;
};

// One observed output beat, as sampled by the consumer
struct Observed {
  uint64_t cycle;  // input cycle the beat belongs to
  std::array<int16_t, kLanes> sample;
  uint32_t tuser;
};

struct ApbRecord {
  bdl::ApbAccess access;
  bdl::ApbResult result;   // from the design
  uint64_t cycle = 0;      // input cycle of the completion edge
  bool done = false;
};

class Bench {
 public:
  Bench(const Options& options, int argc, char** argv);
  ~Bench();

  const Options& options() const { return options_; }
  bool trim_only() const { return options_.trim_only; }
  int latency() const { return trim_only() ? kLatencyTrimOnly : kLatencyCorrector; }
  Random& random() { return random_; }

  // STIMULUS
  AdcBank adc;
  DtcModel dtc;
  int l_apply = 0;  // the apply latency the test has programmed
  // Replaces the sub-ADC bank when set
  std::function<void(uint64_t cycle, bdl::InBeat& in)> source;
  // Level of sysref for the given input cycle
  std::function<bool(uint64_t cycle)> sysref;
  // Called for every valid output beat after it was compared
  std::function<void(const Observed& beat)> observer;
  bool random_idle_bus = true;  // scramble APB buses while PSEL is low

  // RESET AND TIME
  void hardware_reset(int hold_edges = 5);
  void assert_reset();  // asynchronous, between edges
  void release_reset();
  void step(uint64_t edges = 1);
  uint64_t cycle() const { return cycle_; }  // input cycle of the next edge
  uint64_t edges() const { return edge_; }
  bool active() const { return active_; }
  void set_watchdog(uint64_t edges) { watchdog_ = edge_ + edges; }

  // APB
  ApbRecord* apb_queue(const bdl::ApbAccess& access);
  bool apb_idle() const { return apb_queue_.empty() && apb_phase_ == Phase::kIdle; }
  void apb_wait();
  ApbRecord apb(const bdl::ApbAccess& access);
  uint32_t read(uint16_t addr);
  void write(uint16_t addr, uint32_t data, uint8_t strb = 0xF);
  bool write_ok(uint16_t addr, uint32_t data, uint8_t strb = 0xF);  // false on PSLVERR
  uint64_t read64(uint16_t addr_lo);
  void write64(uint16_t addr_lo, uint64_t data);
  int apb_gap_max = 0;  // random idle edges between queued accesses
  bool random_pprot = false;
  bool apb_start_in_reset = true;  // a queued access may start on the last synchronizer edge
  uint64_t apb_count() const { return apb_count_; }

  // CHECKS
  bool compare_model = true;
  [[noreturn]] void fail(const std::string& message);
  void check(bool condition, const std::string& message) {
    if (!condition) fail(message);
  }
  void figure(const std::string& key, const std::string& value);
  void figure(const std::string& key, double value, int digits = 2);
  const std::vector<std::pair<std::string, std::string>>& figures() const { return figures_; }
  uint64_t beats_compared() const { return beats_compared_; }

  // Output beats of [first, first + count) into a buffer
  void capture(uint64_t first, uint64_t count);
  // Starts a capture on the next beat that carries an update or commit, so
  // that the record sees one set of coefficients when shorter than a window
  void capture_after_update(uint64_t count);
  bool capture_done() const { return captured_.size() == capture_count_; }
  const std::vector<Observed>& captured() const { return captured_; }

  // Port values as last sampled
  bool irq() const { return last_irq_; }
  uint16_t dtc_update() const { return last_dtc_update_; }

  bdl::Model& model() { return *model_; }

 private:
  enum class Phase { kIdle, kSetup, kAccess };

  void drive_apb();
  void finish_apb_edge();
  void check_reset_outputs();
  void compare_output(uint64_t cycle, const bdl::OutBeat& expected);
  void compare_dtc(uint64_t cycle, const bdl::DtcDrive& expected);
  void compare_irq(uint64_t cycle);
  std::string where(uint64_t cycle) const;

  Options options_;
  Random random_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbdl_top> top_;
  std::unique_ptr<bdl::Model> model_;

  uint64_t edge_ = 0;
  uint64_t watchdog_ = 0;
  bool in_reset_ = true;
  int sync_edges_ = 0;
  bool active_ = false;
  uint64_t cycle_ = 0;
  std::deque<bdl::OutBeat> expected_;  // beats of cycles cycle_ - size .. cycle_ - 1
  uint64_t beats_compared_ = 0;

  std::deque<std::unique_ptr<ApbRecord>> apb_queue_;
  std::vector<std::unique_ptr<ApbRecord>> apb_done_;
  Phase apb_phase_ = Phase::kIdle;
  ApbRecord* apb_current_ = nullptr;
  int apb_waits_ = 0;
  bool apb_setup_in_reset_ = false;
  int apb_gap_ = 0;
  uint64_t apb_count_ = 0;

  uint64_t capture_first_ = 0;
  uint64_t capture_count_ = 0;
  uint64_t capture_pending_ = 0;
  std::vector<Observed> captured_;

  bool last_irq_ = false;
  uint16_t last_dtc_update_ = 0;
  std::vector<std::pair<std::string, std::string>> figures_;
};

std::string hex(uint64_t value, int digits = 8);

}  // namespace tb
