#pragma once

#include <array>
#include <cstdint>

#include "bench.h"
#include "regs.h"

namespace tb {

struct ActiveCoefficients {
  std::array<int32_t, kLanes> offset{};  // 1/16 LSB
  std::array<int32_t, kLanes> gain{};    // 2^-20
  std::array<int32_t, kLanes> total{};   // T, 2^-22 of a sample period
  std::array<int32_t, kLanes> code{};    // DTC code q
  std::array<int32_t, kLanes> digital{};  // c
};

ActiveCoefficients read_active(Bench& bench);

// Writes L_APPLY and tells the DTC model
void set_l_apply(Bench& bench, int cycles);

// An arming and the input cycles its lanes land on
struct CommitTicket {
  bool accepted = false;
  uint64_t n_index = 0;        // N
  uint64_t arm_cycle = 0;      // input cycle the access acted on
  uint64_t first_landing = 0;  // input cycle of floor(N/16)
  uint64_t last_landing = 0;
};

CommitTicket commit_now(Bench& bench);
CommitTicket commit_at(Bench& bench, uint64_t n_index);

// cyc(u) - u for the present counter, valid until the next realignment
int64_t counter_delta(Bench& bench);

// Steps until every lane of the commit has landed and left the block
void finish_commit(Bench& bench, const CommitTicket& ticket);

// One shadow write, committed now, waited for
void commit_config(Bench& bench, uint16_t addr, uint32_t value);

// Steps until WINDOW_COUNT has grown by count
void wait_windows(Bench& bench, uint32_t count);

uint32_t read_status(Bench& bench);
void clear_status(Bench& bench);
uint32_t read_counter(Bench& bench, int index);

int32_t sign_extend(uint32_t value, int width);

// Gap LFSR of the window schedule
uint16_t lfsr_step(uint16_t state);

}  // namespace tb
