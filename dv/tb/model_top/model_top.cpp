#include "Vbdl_top.h"

#include "bdl_model_lag.h"

#ifndef TB_TRIM_ONLY
#define TB_TRIM_ONLY 0
#endif

Vbdl_top::Vbdl_top(VerilatedContext*, const char*) : trim_only_(TB_TRIM_ONLY != 0) {
  model_ = std::make_unique<bdl::Model>(trim_only_);
}

Vbdl_top::~Vbdl_top() = default;

void Vbdl_top::eval() {
  if (!rst_n) {
    sync_ = 0;
    m_axis_tvalid = 0;
    pready = 0;
    pslverr = 0;
    dtc_update = 0;
    irq = 0;
    in_access_ = false;
    beats_.clear();
  }
  if (clk && !last_clk_ && rst_n) rising_edge();
  last_clk_ = clk;
}

int Vbdl_top::wait_states(const bdl::ApbAccess& access) const {
  const uint16_t word = access.addr & ~3u;
  if (access.write) return word == 0x058 ? 3 : 0;
  if (word >= 0x8000) return 2;
  if ((word >= 0x200 && word < 0x300) || (word >= 0x400 && word < 0x800)) return 1;
  return 0;
}

void Vbdl_top::rising_edge() {
  if (sync_ < 2) {
    ++sync_;
    return;
  }
  if (sync_ == 2) {
    ++sync_;
    model_->reset();
    cycle_ = 0;
  }

  // An access that completes on this edge
  const bool completing = in_access_ && pready;
  if (completing) {
    in_access_ = false;
    pready = 0;
  } else if (psel && !in_access_) {
    in_access_ = true;
    access_.write = pwrite;
    access_.addr = paddr;
    access_.wdata = pwdata;
    access_.strb = pwrite ? pstrb : 0;
    waits_left_ = wait_states(access_);
  } else if (in_access_ && waits_left_ > 0) {
    --waits_left_;
  }

  bdl::InBeat in;
  for (int k = 0; k < bdl::kLanes; ++k) {
    const int bit = 12 * k;
    uint64_t pair = adc_code.words[bit / 32];
    if ((bit % 32) + 12 > 32) pair |= static_cast<uint64_t>(adc_code.words[bit / 32 + 1]) << 32;
    const uint32_t code = static_cast<uint32_t>(pair >> (bit % 32)) & 0xFFFu;
    in.code[k] = static_cast<int16_t>(static_cast<int32_t>(code << 20) >> 20);
  }
  in.ovr = adc_ovr;
  in.sysref = sysref;
  bdl::DtcDrive drive;
  const bdl::OutBeat out = model_->cycle(in, &drive);
  const int lag = bdl::output_lag(trim_only_);
  const int latency = model_->latency();
  if (cycle_ >= static_cast<uint64_t>(lag)) beats_.push_back(out);

  // Registered for the next edge, which samples input cycle cycle_ + 1
  if (cycle_ + 1 >= static_cast<uint64_t>(latency) && !beats_.empty()) {
    const bdl::OutBeat& beat = beats_.front();
    m_axis_tdata.words.fill(0);
    for (int k = 0; k < bdl::kLanes; ++k) {
      const uint32_t sample = static_cast<uint16_t>(beat.sample[k]);
      m_axis_tdata.words[k / 2] |= sample << (16 * (k % 2));
    }
    m_axis_tuser = beat.tuser;
    m_axis_tvalid = 1;
    beats_.pop_front();
  }
  dtc_update = drive.update;
  dtc_code.words.fill(0);
  for (int k = 0; k < bdl::kLanes; ++k) {
    const uint32_t code = static_cast<uint8_t>(drive.code[k]) & 0x7Fu;
    for (int b = 0; b < 7; ++b) {
      if ((code >> b) & 1u) dtc_code.words[(7 * k + b) / 32] |= 1u << ((7 * k + b) % 32);
    }
  }

  // The access completes on the next edge when its waits are done
  if (in_access_ && waits_left_ == 0 && !pready) {
    const bdl::ApbResult result = model_->apb(access_);
    prdata = access_.write ? 0 : result.rdata;
    pslverr = result.slverr;
    pready = 1;
  }
  const int level = model_->irq();
  irq = level > 0;
  ++cycle_;
}
