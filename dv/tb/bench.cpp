#include "bench.h"

#include <cinttypes>
#include <cstdio>
#include <sstream>

#include "Vbdl_top.h"
#include "bdl_model_lag.h"
#include "verilated.h"

namespace tb {

namespace {

uint32_t field(const uint32_t* words, int lsb, int width) {
  uint64_t pair = words[lsb / 32];
  if ((lsb % 32) + width > 32) pair |= static_cast<uint64_t>(words[lsb / 32 + 1]) << 32;
  return static_cast<uint32_t>((pair >> (lsb % 32)) & ((1ull << width) - 1));
}

void set_field(uint32_t* words, int lsb, int width, uint32_t value) {
  for (int b = 0; b < width; ++b) {
    const int bit = lsb + b;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1u) {
      words[bit / 32] |= mask;
    } else {
      words[bit / 32] &= ~mask;
    }
  }
}

int32_t sign_extend(uint32_t value, int width) {
  const uint32_t sign = 1u << (width - 1);
  return static_cast<int32_t>((value ^ sign) - sign);
}

}  // namespace

std::string hex(uint64_t value, int digits) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%0*" PRIx64, digits, value);
  return text;
}

long long Options::integer(const std::string& key, long long fallback) const {
  auto it = args.find(key);
  return it == args.end() ? fallback : std::stoll(it->second, nullptr, 0);
}

double Options::real(const std::string& key, double fallback) const {
  auto it = args.find(key);
  return it == args.end() ? fallback : std::stod(it->second);
}

Bench::Bench(const Options& options, int argc, char** argv)
    : adc(options.seed * 7919 + 17), options_(options), random_(options.seed) {
  context_ = std::make_unique<VerilatedContext>();
  context_->randReset(2);
  context_->randSeed(static_cast<int>(options.seed % 0x7FFFFFFF) + 1);
  context_->commandArgs(argc, argv);
  context_->fatalOnError(false);  // a failed assertion ends the test as a failure
  top_ = std::make_unique<Vbdl_top>(context_.get(), "top");
  model_ = std::make_unique<bdl::Model>(options.trim_only);
  dtc.reset(random_);

  // A falling rst_n, so that asynchronous resets act before the first edge
  top_->clk = 0;
  top_->rst_n = 1;
  top_->psel = 0;
  top_->penable = 0;
  top_->eval();
  top_->rst_n = 0;
  top_->eval();
  if (model_->latency() != latency()) {
    fail("model latency " + std::to_string(model_->latency()) + ", specified " +
         std::to_string(latency()));
  }
}

Bench::~Bench() {
  if (top_) top_->final();
}

void Bench::fail(const std::string& message) {
  std::ostringstream text;
  text << message << " (seed " << options_.seed << ", edge " << edge_ << ")";
  throw TestFailure(text.str());
}

void Bench::figure(const std::string& key, const std::string& value) {
  figures_.emplace_back(key, value);
}

void Bench::figure(const std::string& key, double value, int digits) {
  char text[64];
  std::snprintf(text, sizeof text, "%.*f", digits, value);
  figures_.emplace_back(key, text);
}

std::string Bench::where(uint64_t cycle) const {
  return "seed " + std::to_string(options_.seed) + ", input cycle " + std::to_string(cycle);
}

// RESET

void Bench::assert_reset() {
  top_->rst_n = 0;
  top_->eval();
  in_reset_ = true;
  active_ = false;
  sync_edges_ = 0;
  expected_.clear();
  apb_queue_.clear();
  apb_phase_ = Phase::kIdle;
  apb_current_ = nullptr;
  apb_gap_ = 0;
  dtc.reset(random_);
  l_apply = 0;
}

void Bench::release_reset() {
  top_->rst_n = 1;
  in_reset_ = false;
  sync_edges_ = 0;
}

void Bench::hardware_reset(int hold_edges) {
  assert_reset();
  step(static_cast<uint64_t>(hold_edges));
  release_reset();
  while (!active_) step();
}

// CLOCK

void Bench::step(uint64_t count) {
  for (uint64_t n = 0; n < count; ++n) {
    if (watchdog_ != 0 && edge_ >= watchdog_) fail("watchdog expired, the test hung");

    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);

    // DTC strobes are registered, so they are visible before the inputs change
    bdl::InBeat in{};
    uint16_t strobes = top_->dtc_update;
    if (active_) {
      for (int k = 0; k < kLanes; ++k) {
        if ((strobes >> k) & 1u) {
          const int code = sign_extend(field(top_->dtc_code.data(), 7 * k, 7), 7);
          dtc.strobe(k, code, cycle_, l_apply);
        }
      }
      dtc.advance(cycle_);
      if (source) {
        source(cycle_, in);
      } else {
        adc.sample(cycle_, dtc, in);
      }
      in.sysref = sysref ? sysref(cycle_) : false;
    } else {
      for (auto& code : in.code) code = static_cast<int16_t>(random_.range(kCodeMin, kCodeMax));
      in.ovr = static_cast<uint16_t>(random_.bits32());
    }

    uint32_t* code_words = top_->adc_code.data();
    for (int k = 0; k < kLanes; ++k) {
      set_field(code_words, 12 * k, 12, static_cast<uint32_t>(in.code[k]) & 0xFFFu);
    }
    top_->adc_ovr = in.ovr;
    top_->sysref = in.sysref;
    drive_apb();
    top_->eval();

    // Sample as the consumer does at this edge
    const bool tvalid = top_->m_axis_tvalid;
    last_irq_ = top_->irq;
    last_dtc_update_ = top_->dtc_update;
    if (top_->dtc_update != strobes) fail("dtc_update depends combinationally on inputs");

    if (!active_) {
      // Before the first edge the random initial state has not seen a clock,
      // and Verilator applies an asynchronous reset only on its falling edge
      if (edge_ > 0) check_reset_outputs();
      if (apb_phase_ == Phase::kSetup) apb_phase_ = Phase::kAccess;
    } else {
      finish_apb_edge();
      if (compare_model) compare_irq(cycle_);
      bdl::DtcDrive drive{};
      const bdl::OutBeat out = model_->cycle(in, &drive);
      if (compare_model) compare_dtc(cycle_, drive);
      // The model returns the beat of input cycle cycle_ - lag
      if (cycle_ >= static_cast<uint64_t>(bdl::output_lag(trim_only()))) expected_.push_back(out);
      if (cycle_ >= static_cast<uint64_t>(latency())) {
        if (!tvalid) fail("TVALID low for input cycle " + std::to_string(cycle_ - latency()));
        const bdl::OutBeat expected = expected_.front();
        expected_.pop_front();
        compare_output(cycle_ - latency(), expected);
      } else if (tvalid) {
        fail("TVALID high at edge of input cycle " + std::to_string(cycle_) +
             ", before the first beat is due");
      }
    }

    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    ++edge_;
    if (context_->gotError()) {
      fail("assertion failed in a bound checker at input cycle " + std::to_string(cycle_) +
           ", reported above");
    }

    if (active_) {
      ++cycle_;
    } else if (!in_reset_ && ++sync_edges_ == 2) {
      active_ = true;
      cycle_ = 0;
      model_->reset();
      expected_.clear();
    }
  }
}

void Bench::check_reset_outputs() {
  if (top_->m_axis_tvalid) fail("TVALID high while in reset");
  if (top_->pready) fail("PREADY high while in reset");
  if (top_->dtc_update) fail("DTC strobe while in reset");
  if (top_->irq) fail("irq high while in reset");
}

// COMPARE

void Bench::compare_output(uint64_t cycle, const bdl::OutBeat& expected) {
  Observed got;
  got.cycle = cycle;
  const uint32_t* words = top_->m_axis_tdata.data();
  for (int k = 0; k < kLanes; ++k) {
    got.sample[k] = static_cast<int16_t>(field(words, 16 * k, 16));
  }
  got.tuser = top_->m_axis_tuser & ((1u << 21) - 1);

  if (compare_model) {
    for (int k = 0; k < kLanes; ++k) {
      if (got.sample[k] != expected.sample[k]) {
        fail("TDATA mismatch at " + where(cycle) + ", lane " + std::to_string(k) + ": expected " +
             std::to_string(expected.sample[k]) + ", got " + std::to_string(got.sample[k]));
      }
    }
    if (got.tuser != expected.tuser) {
      fail("TUSER mismatch at " + where(cycle) + ": expected " + hex(expected.tuser, 6) +
           ", got " + hex(got.tuser, 6));
    }
  }
  ++beats_compared_;

  if (capture_pending_ != 0 && (got.tuser >> 18) & 1u) {
    capture(cycle, capture_pending_);
    capture_pending_ = 0;
  }
  if (capture_count_ != 0 && cycle >= capture_first_ && captured_.size() < capture_count_) {
    captured_.push_back(got);
  }
  if (observer) observer(got);
}

void Bench::compare_dtc(uint64_t cycle, const bdl::DtcDrive& expected) {
  const uint16_t strobes = top_->dtc_update;
  if (strobes != expected.update) {
    fail("dtc_update mismatch at " + where(cycle) + ": expected " + hex(expected.update, 4) +
         ", got " + hex(strobes, 4));
  }
  // The port holds the last strobed code, and every lane is strobed at E_1
  for (int k = 0; k < kLanes; ++k) {
    if (cycle == 0 && !((strobes >> k) & 1u)) continue;
    const int code = sign_extend(field(top_->dtc_code.data(), 7 * k, 7), 7);
    if (code != expected.code[k]) {
      fail("dtc_code mismatch at " + where(cycle) + ", lane " + std::to_string(k) +
           ": expected " + std::to_string(expected.code[k]) + ", got " + std::to_string(code));
    }
  }
}

void Bench::compare_irq(uint64_t cycle) {
  const int expected = model_->irq();
  if (expected >= 0 && last_irq_ != (expected != 0)) {
    fail("irq mismatch at " + where(cycle) + ": expected " + std::to_string(expected) + ", got " +
         std::to_string(last_irq_));
  }
}

void Bench::capture_after_update(uint64_t count) {
  capture_pending_ = count;
  capture_count_ = ~0ull;
  capture_first_ = ~0ull;
  captured_.clear();
}

void Bench::capture(uint64_t first, uint64_t count) {
  capture_first_ = first;
  capture_count_ = count;
  captured_.clear();
  captured_.reserve(count);
}

// APB

void Bench::drive_apb() {
  // A transfer may be in its setup phase on the last synchronizer edge, when
  // the block is still in reset. Before that the buses carry noise the block
  // must ignore.
  const bool may_start =
      active_ || (apb_start_in_reset && !in_reset_ && sync_edges_ == 1);
  if (in_reset_) {
    top_->psel = random_.bits32() & 1u;
    top_->penable = random_.bits32() & 1u;
    top_->pwrite = random_.bits32() & 1u;
    top_->paddr = static_cast<uint16_t>(random_.bits32() & 0x7FCu);
    top_->pwdata = random_.bits32();
    top_->pstrb = random_.bits32() & 0xFu;
    return;
  }
  if (apb_phase_ == Phase::kIdle && may_start && !apb_queue_.empty()) {
    if (apb_gap_ > 0) {
      --apb_gap_;
    } else {
      apb_current_ = apb_queue_.front().get();
      apb_done_.push_back(std::move(apb_queue_.front()));
      apb_queue_.pop_front();
      apb_phase_ = Phase::kSetup;
      apb_waits_ = 0;
      apb_setup_in_reset_ = !active_;
    }
  }

  if (apb_phase_ == Phase::kIdle) {
    top_->psel = 0;
    top_->penable = 0;
    if (random_idle_bus) {
      top_->paddr = static_cast<uint16_t>(random_.bits32());
      top_->pwdata = random_.bits32();
      top_->pwrite = random_.bits32() & 1u;
      top_->pstrb = random_.bits32() & 0xFu;
    }
    return;
  }

  const bdl::ApbAccess& access = apb_current_->access;
  top_->psel = 1;
  top_->penable = apb_phase_ == Phase::kAccess;
  top_->paddr = access.addr;
  top_->pwrite = access.write;
  top_->pwdata = access.write ? access.wdata : random_.bits32();
  top_->pstrb = access.write ? access.strb : 0;
  top_->pprot = random_pprot ? (random_.bits32() & 7u) : 0;
}

void Bench::finish_apb_edge() {
  if (apb_phase_ == Phase::kSetup) {
    apb_phase_ = Phase::kAccess;
    return;
  }
  if (apb_phase_ != Phase::kAccess) return;

  if (!top_->pready) {
    if (++apb_waits_ > 256) fail("APB access to " + hex(apb_current_->access.addr, 4) + " hung");
    return;
  }

  ApbRecord& record = *apb_current_;
  record.result.rdata = record.access.write ? 0 : top_->prdata;
  record.result.slverr = top_->pslverr;
  record.result.wait_states = apb_waits_;
  record.cycle = cycle_;
  record.done = true;
  ++apb_count_;

  bdl::ApbResult expected = model_->apb(record.access);
  // The block sees an access phase on E_0 without its setup phase, which
  // costs one more wait state
  if (apb_setup_in_reset_ && expected.wait_states >= 0) ++expected.wait_states;
  if (compare_model) {
    const std::string what = std::string(record.access.write ? "write " : "read ") +
                             hex(record.access.addr, 4) + " at " + where(cycle_);
    if (expected.wait_states != record.result.wait_states) {
      fail("APB wait states on " + what + ": expected " + std::to_string(expected.wait_states) +
           ", got " + std::to_string(record.result.wait_states));
    }
    if (expected.slverr != record.result.slverr) {
      fail("PSLVERR on " + what + ": expected " + std::to_string(expected.slverr) + ", got " +
           std::to_string(record.result.slverr));
    }
    if (!record.access.write &&
        ((expected.rdata ^ record.result.rdata) & expected.rdata_mask) != 0) {
      fail("PRDATA on " + what + ": expected " + hex(expected.rdata) + " (mask " +
           hex(expected.rdata_mask) + "), got " + hex(record.result.rdata));
    }
  }

  // The DTC model follows every accepted L_APPLY write
  if (record.access.write && record.access.addr == 0x018 && !record.result.slverr &&
      (record.access.strb & 1u)) {
    l_apply = static_cast<int>(record.access.wdata & 0x7Fu);
  }

  apb_phase_ = Phase::kIdle;
  apb_current_ = nullptr;
  apb_gap_ = apb_gap_max > 0 ? static_cast<int>(random_.range(0, apb_gap_max)) : 0;
}

ApbRecord* Bench::apb_queue(const bdl::ApbAccess& access) {
  auto record = std::make_unique<ApbRecord>();
  record->access = access;
  ApbRecord* pointer = record.get();
  apb_queue_.push_back(std::move(record));
  if (apb_done_.size() > 4096) apb_done_.erase(apb_done_.begin(), apb_done_.begin() + 2048);
  return pointer;
}

void Bench::apb_wait() {
  const uint64_t limit = edge_ + 1000000;
  while (!apb_idle()) {
    if (in_reset_) fail("APB access pending while in reset");
    if (edge_ > limit) fail("APB queue did not drain");
    step();
  }
}

ApbRecord Bench::apb(const bdl::ApbAccess& access) {
  ApbRecord* record = apb_queue(access);
  while (!record->done) {
    if (in_reset_) fail("APB access pending while in reset");
    step();
  }
  return *record;
}

uint32_t Bench::read(uint16_t addr) {
  bdl::ApbAccess access;
  access.addr = addr;
  access.strb = 0;
  return apb(access).result.rdata;
}

bool Bench::write_ok(uint16_t addr, uint32_t data, uint8_t strb) {
  bdl::ApbAccess access;
  access.write = true;
  access.addr = addr;
  access.wdata = data;
  access.strb = strb;
  return !apb(access).result.slverr;
}

void Bench::write(uint16_t addr, uint32_t data, uint8_t strb) {
  if (!write_ok(addr, data, strb)) fail("unexpected PSLVERR on write " + hex(addr, 4));
}

uint64_t Bench::read64(uint16_t addr_lo) {
  const uint64_t low = read(addr_lo);
  const uint64_t high = read(static_cast<uint16_t>(addr_lo + 4));
  return (high << 32) | low;
}

void Bench::write64(uint16_t addr_lo, uint64_t data) {
  write(addr_lo, static_cast<uint32_t>(data));
  write(static_cast<uint16_t>(addr_lo + 4), static_cast<uint32_t>(data >> 32));
}

}  // namespace tb
