#pragma once

#include <array>
#include <cstdint>

// Stand-in for the Verilator runtime, for the testbench built on the model alone

template <int N>
struct ModelTopWide {
  std::array<uint32_t, N> words{};
  uint32_t* data() { return words.data(); }
  const uint32_t* data() const { return words.data(); }
};

class VerilatedContext {
 public:
  void randReset(int) {}
  void randSeed(int) {}
  void commandArgs(int, char**) {}
  void fatalOnError(bool) {}
  void timeInc(uint64_t) {}
  bool gotError() const { return false; }
};
