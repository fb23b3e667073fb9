#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>

#include "Vbdl_timebase.h"
#include "verilated.h"

namespace {

constexpr uint64_t kCycleMask = (uint64_t{1} << 60) - 1;
constexpr uint64_t kMinLead = 1024;
constexpr uint64_t kPrep = 8;
constexpr int kLanes = 16;

bool negative60(uint64_t value) { return (value >> 59) & 1u; }

struct Config {
  int mode = 0;
  bool arm = false;
  uint32_t period = 64;
  uint64_t reload = 0;
  int shift = 16;
  int l_apply = 0;
};

struct Op {
  bool arm = false;
  bool now = false;
  bool cancel = false;
  int bits() const { return int(arm) + int(now) + int(cancel); }
};

struct Expected {
  uint64_t count = 0;
  uint64_t capture = 0;
  bool realign = false;
  bool marker = false;
  bool arm_clear = false;
  bool stop = false;  // the schedule stops on this cycle
  bool fire = false;
  bool cancelled = false;
  bool resume_lead = false;
  bool landed = false;
  bool armed_level = false;
  bool fired_level = false;
  bool stopped_level = false;
  uint16_t commit_mask = 0;
  uint16_t strobe_next = 0;
};

// CYCLE MODEL
class Reference {
 public:
  // Arming or cancelling by an access acting on this cycle, already accepted
  void act(const Op& op, uint64_t index, const Config& cfg) {
    if (op.arm || op.now) {
      uint64_t n = (index >> 4) & kCycleMask;
      int f = int(index & 15);
      if (op.now) {
        n = (now() + kMinLead + cfg.l_apply + kPrep) & kCycleMask;
        f = 0;
      }
      armed_ = true;
      stopped_ = false;
      n_ = n;
      f_ = f;
      fire_at_ = (n - cfg.l_apply - kPrep) & kCycleMask;
    } else if (op.cancel && armed_) {
      armed_ = false;
      cancel_pending_ = true;
    }
  }

  Expected cycle(bool sysref, bool window_start, Config& cfg) {
    Expected out;
    if (cancel_pending_) {
      out.cancelled = true;
      out.resume_lead = stopped_;
      stopped_ = false;
      cancel_pending_ = false;
    }

    // SYSREF and counter
    const bool edge = sysref && !sysref_before_;
    uint64_t phase = 0;
    if (started_ && !(int64_t(phase_) >= int64_t(cfg.period) - 1)) phase = phase_ + 1;
    out.realign = edge && ((cfg.mode == 1 && cfg.arm) || (cfg.mode == 2 && phase != 0));
    const uint64_t continued = started_ ? count_ + 16 : 0;
    const uint64_t number = now();
    count_ = out.realign ? (cfg.reload & ~uint64_t{15}) : continued;
    phase_ = out.realign ? 0 : phase;
    if (edge) capture_ = continued;
    const uint64_t mask = cfg.shift >= 64 ? ~uint64_t{0} : (uint64_t{1} << cfg.shift) - 1;
    out.marker = (count_ & mask) == 0;
    out.arm_clear = out.realign && cfg.mode == 1;
    out.count = count_;
    out.capture = capture_;
    sysref_before_ = sysref;
    started_ = true;
    history_ = ((history_ << 1) | uint32_t(out.realign)) & 7u;

    // Stop, fire and cancellation use the number the cycle has without
    // realigning itself
    if (armed_) {
      if (!stopped_ && !negative60((number - (fire_at_ - kMinLead)) & kCycleMask)) {
        stopped_ = true;
        out.stop = true;
      }
      if (!negative60((number - fire_at_) & kCycleMask) && !out.realign) {
        out.fire = true;
        armed_ = false;
        fired_ = true;
        since_fire_ = 0;
      } else if (out.realign) {
        out.cancelled = true;
        out.resume_lead = stopped_;
        armed_ = false;
        stopped_ = false;
      }
    } else if (fired_) {
      ++since_fire_;
      const uint16_t low = uint16_t((1u << f_) - 1);
      const uint16_t high = uint16_t(~low);
      const uint64_t land = uint64_t(cfg.l_apply) + kPrep;
      // The request leads the DTC port flops, which lead the load edge
      if (since_fire_ == kPrep - 2) out.strobe_next = high;
      if (since_fire_ == kPrep - 1) out.strobe_next = low;
      if (since_fire_ == land) out.commit_mask = high;
      if (since_fire_ == land + 1) out.commit_mask = low;
      if (since_fire_ == land + (f_ != 0 ? 1 : 0)) {
        out.landed = true;
        fired_ = false;
        stopped_ = false;
      }
    }
    if (out.arm_clear) cfg.arm = false;

    // Levels as read back after the cycle. The schedule stays stopped from
    // reset or a commit stop until a window starts.
    if (out.stop) schedule_stopped_ = true;
    else if (window_start) schedule_stopped_ = false;
    out.armed_level = armed_;
    out.fired_level = fired_;
    out.stopped_level = schedule_stopped_;
    return out;
  }

  // Lead check of an access whose response is registered after this cycle,
  // which acts two cycles later
  bool lead_short(uint64_t index, const Config& cfg) const {
    const uint64_t fire_at = (((index >> 4) & kCycleMask) - cfg.l_apply - kPrep) & kCycleMask;
    const uint64_t lead = (fire_at - now() - 1) & kCycleMask;
    return negative60(lead) || lead < kMinLead;
  }

  uint64_t now() const { return started_ ? ((count_ >> 4) + 1) & kCycleMask : 0; }
  bool busy() const { return armed_ || fired_; }
  bool realigned(int cycles) const { return (history_ & ((1u << cycles) - 1)) != 0; }

  // Cycles from the next cycle to F, or to the last landing cycle
  int64_t fire_distance() const {
    return armed_ ? int64_t((fire_at_ - now()) & kCycleMask) : -1;
  }
  int64_t landing_distance(const Config& cfg) const {
    if (!fired_) return -1;
    return int64_t(uint64_t(cfg.l_apply) + kPrep + (f_ != 0 ? 1 : 0) - since_fire_ - 1);
  }

 private:
  bool started_ = false;
  bool sysref_before_ = false;
  uint64_t count_ = 0;
  uint64_t phase_ = 0;
  uint64_t capture_ = 0;
  uint32_t history_ = 0;
  bool armed_ = false;
  bool fired_ = false;
  bool stopped_ = false;
  bool cancel_pending_ = false;
  bool schedule_stopped_ = true;
  uint64_t n_ = 0;
  int f_ = 0;
  uint64_t fire_at_ = 0;
  uint64_t since_fire_ = 0;
};

// BENCH
struct Access {
  bool active = false;
  Op op;
  uint64_t index = 0;
  uint64_t start = 0;  // cycle of the start pulse
};

struct Counts {
  uint64_t realigns = 0;
  uint64_t armed = 0;
  uint64_t refused = 0;
  uint64_t fired = 0;
  uint64_t cancelled = 0;
  uint64_t landed = 0;
  uint64_t errors = 0;
};

class Bench {
 public:
  Bench(uint32_t seed, uint64_t cycles) : random_(seed), cycles_(cycles) {
    context_ = std::make_unique<VerilatedContext>();
    context_->randReset(2);
    top_ = std::make_unique<Vbdl_timebase>(context_.get());
  }

  int run() {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->sysref = 0;
    top_->loop_tb_win_start_next = 0;
    top_->loop_tb_win_last_next = 0;
    top_->loop_tb_win_abort_next = 0;
    top_->loop_tb_upd_land_next = 0;
    top_->regs_tb_commit_start = 0;
    top_->regs_tb_commit_op = 0;
    top_->regs_tb_commit_n = 0;
    top_->regs_tb_commit_go = 0;
    drive_config();
    top_->eval();
    for (int i = 0; i < 3; ++i) tick();
    top_->rst_n = 1;
    top_->sysref = 0;
    top_->eval();

    bool stop_next_before = false;
    for (uint64_t c = 0; c < cycles_ && counts_.errors < 20; ++c) {
      // Edge E_c: stage 1 takes cycle c
      tick();

      // Long commits fire only in calm stretches without cancels or SYSREF
      calm_ = (c / 50000) % 3 == 2;

      // Values of writes acting on cycle c
      change_config(c);
      if (access_.active && c == access_.start + 4) {
        if (accepted_) reference_.act(access_.op, access_.index, config_);
        access_.active = false;
      }
      drive_config();
      top_->regs_tb_commit_start = 0;
      top_->regs_tb_commit_go = 0;
      start_access(c);
      top_->sysref = next_sysref(c + 1);
      top_->loop_tb_win_start_next = draw(64) == 0;
      top_->loop_tb_win_last_next = random_() & 1;
      top_->loop_tb_win_abort_next = random_() & 1;
      top_->loop_tb_upd_land_next = random_() & 1;
      top_->eval();

      const Expected expected = reference_.cycle(sysref_now_, window_start_, config_);
      sysref_now_ = top_->sysref;
      window_start_ = top_->loop_tb_win_start_next;
      compare(c, expected, stop_next_before);

      // The register block registers its response, then completes and may go
      if (access_.active && c == access_.start + 2) respond_access(c);
      if (access_.active && c == access_.start + 3) finish_access(c);
      top_->eval();
      stop_next_before = top_->tb_loop_stop_next;
      tally(expected);
    }
    std::printf("timebase: %" PRIu64 " cycles, %" PRIu64 " realignments, %" PRIu64
                " armed, %" PRIu64 " refused, %" PRIu64 " fired, %" PRIu64
                " cancelled, %" PRIu64 " landed, %" PRIu64 " errors\n",
                cycles_, counts_.realigns, counts_.armed, counts_.refused, counts_.fired,
                counts_.cancelled, counts_.landed, counts_.errors);
    top_->final();
    const bool exercised = counts_.fired > 0 && counts_.cancelled > 0 && counts_.refused > 0 &&
                           counts_.realigns > 0 && counts_.landed > 0;
    if (!exercised) std::printf("timebase: FAIL, scenario did not reach every case\n");
    return (counts_.errors == 0 && exercised) ? 0 : 1;
  }

 private:
  void tick() {
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
  }

  void drive_config() {
    top_->regs_tb_sysref_mode = config_.mode;
    top_->regs_tb_sysref_arm = config_.arm;
    top_->regs_tb_sysref_period = config_.period;
    top_->regs_tb_reload = config_.reload;
    top_->regs_tb_marker_shift = config_.shift;
    top_->regs_l_apply = config_.l_apply;
  }

  uint64_t draw(uint64_t bound) { return bound == 0 ? 0 : random_() % bound; }

  void change_config(uint64_t c) {
    if (draw(3000) == 0) config_.mode = int(draw(4));
    if (draw(1500) == 0) config_.arm = true;
    if (draw(5000) == 0) config_.period = uint32_t(draw(4) == 0 ? draw(3) : 16 + draw(200));
    if (draw(2000) == 0) {
      switch (draw(4)) {
        case 0: config_.reload = random_() & 0xFFFFF; break;
        case 1: config_.reload = (uint64_t{1} << 34) - 16 * (1 + draw(64)) + draw(16); break;
        case 2: config_.reload = ~uint64_t{0} - 16 * draw(64); break;
        default: config_.reload = (uint64_t(random_()) << 32) | random_(); break;
      }
    }
    if (draw(4000) == 0) config_.shift = draw(8) == 0 ? int(4 + draw(60)) : int(4 + draw(8));
    // L_APPLY writes are refused while a commit is armed or fired
    if (draw(3000) == 0 && !reference_.busy() && !access_.active) {
      config_.l_apply = draw(3) == 0 ? 127 : int(draw(128));
    }
    (void)c;
  }

  // Pulses in bursts, sometimes on the programmed period
  bool next_sysref(uint64_t c) {
    if (calm_) return false;
    if (sysref_hold_ > 0) {
      --sysref_hold_;
      return true;
    }
    if (config_.mode == 2 && config_.period > 1 && draw(4) != 0) {
      if (c % config_.period == 0) {
        sysref_hold_ = int(draw(3));
        return true;
      }
      return false;
    }
    if (draw(700) == 0) {
      sysref_hold_ = int(draw(5));
      return true;
    }
    return false;
  }

  void start_access(uint64_t c) {
    if (access_.active) return;
    // Aim some accesses so that they complete next to F or to a landing
    const int64_t to_fire = reference_.fire_distance();
    const int64_t to_land = reference_.landing_distance(config_);
    const bool at_fire = (to_fire == 3 || to_fire == 4) && draw(4) == 0 && !calm_;
    const bool at_land = to_land >= 2 && to_land <= 4 && draw(2) == 0;
    if (!at_fire && !at_land && draw(300) != 0) return;
    Access access;
    access.active = true;
    access.start = c;
    uint64_t kind = at_fire ? 8 : at_land ? draw(7) : draw(10);
    if (calm_) kind = to_fire > 15000 ? 8 : draw(5);
    if (kind < 5) {
      access.op.arm = true;
    } else if (kind < 7) {
      access.op.now = true;
    } else if (kind < 9) {
      access.op.cancel = true;
    } else {
      access.op.arm = draw(2);
      access.op.now = draw(2);
      access.op.cancel = draw(2);
    }
    // A lead around the minimum, sometimes far off or in the past
    const uint64_t now = reference_.now() + 4;
    int64_t lead = int64_t(kMinLead) + int64_t(draw(2000)) - 40;
    if (draw(8) == 0) lead = int64_t(draw(1u << 20)) - (1 << 19);
    if (draw(16) == 0) lead = int64_t(kMinLead) + int64_t(draw(3)) - 1;
    if (draw(16) == 0 || calm_) lead = int64_t(kMinLead) + int64_t(draw(12000));
    const uint64_t n = (now + uint64_t(lead) + config_.l_apply + kPrep) & kCycleMask;
    access.index = (n << 4) | draw(16);
    if (draw(20) == 0) access.index |= uint64_t(draw(16)) << 60;
    access_ = access;
    top_->regs_tb_commit_start = 1;
    top_->regs_tb_commit_op = (access.op.cancel << 2) | (access.op.now << 1) | access.op.arm;
    top_->regs_tb_commit_n = access.index;
  }

  // Refusal as the register file decides it, from the state after cycle t-2
  // and the realignments of cycles t-4 to t-2
  void respond_access(uint64_t c) {
    const Op& op = access_.op;
    const bool realigned = reference_.realigned(3);
    const bool lead_short = reference_.lead_short(access_.index, config_);
    if (!realigned && bool(top_->tb_regs_lead_short) != lead_short) {
      error(c, "lead check", top_->tb_regs_lead_short, lead_short);
    }
    refused_ = op.bits() > 1 || ((op.arm || op.now) && (reference_.busy() || realigned)) ||
               (op.arm && lead_short);
    now_index_ = ((reference_.now() + 1 + kMinLead + config_.l_apply + kPrep) & kCycleMask) << 4;
  }

  // A realignment on the last access cycle keeps an arming from going ahead
  void finish_access(uint64_t c) {
    const Op& op = access_.op;
    if (op.now && !refused_ && top_->tb_regs_commit_n_now != now_index_) {
      error(c, "commit-now index", top_->tb_regs_commit_n_now, now_index_);
    }
    accepted_ = !refused_ && !((op.arm || op.now) && reference_.realigned(1));
    if (refused_) ++counts_.refused;
    if (accepted_ && !op.cancel) ++counts_.armed;
    top_->regs_tb_commit_go = accepted_;
  }

  void compare(uint64_t c, const Expected& e, bool stop_next_before) {
    check(c, "count", top_->tb_regs_count, e.count);
    check(c, "capture", top_->tb_regs_capture, e.capture);
    check(c, "realign", top_->tb_regs_evt_realign, e.realign);
    check(c, "sideband realign", (top_->tb_front_side_s1 >> 20) & 1, e.realign);
    check(c, "marker", (top_->tb_front_side_s1 >> 21) & 1, e.marker);
    check(c, "commit mask", top_->tb_front_side_s1 & 0xFFFF, e.commit_mask);
    check(c, "arm clear", top_->tb_regs_sysref_arm_clear, e.arm_clear);
    check(c, "stop", stop_next_before, e.stop);
    check(c, "fire", top_->tb_fire, e.fire);
    check(c, "cancelled", top_->tb_regs_evt_cancelled, e.cancelled);
    check(c, "resume lead", top_->tb_loop_resume_lead, e.resume_lead);
    check(c, "landed", top_->tb_regs_evt_landed, e.landed);
    check(c, "resume", top_->tb_loop_resume_next, e.landed);
    check(c, "armed", top_->tb_regs_commit_armed, e.armed_level);
    check(c, "fired", top_->tb_regs_commit_fired, e.fired_level);
    check(c, "stopped", top_->tb_regs_sched_stopped, e.stopped_level);
    check(c, "strobe", top_->tb_trim_strobe_next, e.strobe_next);
  }

  void check(uint64_t c, const char* what, uint64_t got, uint64_t want) {
    if (got != want) error(c, what, got, want);
  }

  void error(uint64_t c, const char* what, uint64_t got, uint64_t want) {
    ++counts_.errors;
    std::printf("cycle %" PRIu64 ": %s is 0x%" PRIx64 ", expected 0x%" PRIx64 "\n", c, what, got,
                want);
  }

  void tally(const Expected& e) {
    counts_.realigns += e.realign;
    counts_.fired += e.fire;
    counts_.cancelled += e.cancelled;
    counts_.landed += e.landed;
  }

  std::mt19937 random_;
  uint64_t cycles_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbdl_timebase> top_;
  Reference reference_;
  Config config_;
  Access access_;
  bool accepted_ = false;
  bool refused_ = false;
  uint64_t now_index_ = 0;
  bool sysref_now_ = false;
  bool window_start_ = false;
  int sysref_hold_ = 0;
  bool calm_ = false;
  Counts counts_;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  uint64_t cycles = 400000;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = uint32_t(std::stoul(arg.substr(6)));
    if (arg.rfind("+cycles=", 0) == 0) cycles = std::stoull(arg.substr(8));
  }
  Bench bench(seed, cycles);
  return bench.run();
}
