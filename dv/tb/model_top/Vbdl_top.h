#pragma once

#include <cstdint>
#include <deque>
#include <memory>

#include "bdl_model.h"
#include "verilated.h"

// The engine's ports driven by the transaction model, so that the top-level
// tests can run before the RTL exists. Run with +compare=0: the DTC port is
// one cycle late and wait states follow the address alone.
class Vbdl_top {
 public:
  Vbdl_top(VerilatedContext* context, const char* name);
  ~Vbdl_top();

  uint8_t clk = 0;
  uint8_t rst_n = 0;
  uint8_t psel = 0;
  uint8_t penable = 0;
  uint8_t pwrite = 0;
  uint16_t paddr = 0;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0;
  uint8_t pprot = 0;
  ModelTopWide<6> adc_code;
  uint16_t adc_ovr = 0;
  uint8_t sysref = 0;

  uint8_t m_axis_tvalid = 0;
  ModelTopWide<8> m_axis_tdata;
  uint32_t m_axis_tuser = 0;
  ModelTopWide<4> dtc_code;
  uint16_t dtc_update = 0;
  uint32_t prdata = 0;
  uint8_t pready = 0;
  uint8_t pslverr = 0;
  uint8_t irq = 0;

  void eval();
  void final() {}

 private:
  void rising_edge();
  int wait_states(const bdl::ApbAccess& access) const;

  std::unique_ptr<bdl::Model> model_;
  bool trim_only_ = false;
  uint8_t last_clk_ = 0;
  int sync_ = 0;
  uint64_t cycle_ = 0;
  std::deque<bdl::OutBeat> beats_;
  bool in_access_ = false;
  int waits_left_ = 0;
  bdl::ApbAccess access_;
};
