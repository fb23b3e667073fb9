#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "bdl_model.h"
#include "model_solver_taps.h"

namespace bdl {

// STATISTICS
// Beats from an instant to the last beat that its G reaches, one more for
// the beat of the differentiator beyond it
constexpr int kSolverReach = (kSolverHalf + 15) / 16 + 1;
constexpr int kSolverRing = 32;  // beats of y and d held for the filter
constexpr int kSolverMargin = kSolverReach + 2;  // beats skipped at each end of a window
static_assert(kSolverRing >= 2 * kSolverReach + 2, "statistics ring too short for G");
constexpr int kSolverUShift = 12;      // G taps over 2^12 give u with 4 fraction bits
constexpr int kSolverOperandDrop = 2;  // y and d rounded by 2 bits before G
constexpr int kSolverGuard = 4;        // bits kept below u_k in every signed-digit term
constexpr int kSolverLaneDrop = 8;     // u_k and v_k rounded by 8 bits before the products
constexpr int kSolverSumWidth = 21;    // u
constexpr int kSolverLaneUWidth = 10;  // u_k after the lane drop
constexpr int kSolverLaneVWidth = 12;  // v_k after the lane drop
constexpr int kSolverHeldWidth = 16;   // held gain and skew in the statistics path
constexpr int kSolverPerBeat = 2;      // instants at lanes p and p + 8
constexpr int kSolverMomentEvery = 16; // instants per moment instant

// LOOP ARITHMETIC
constexpr int kSolverGradientWidth = 70;  // N B - (Nyquist sums), before the shift by the bit length of N
constexpr int kSolverStatWidth = 24;  // B and C after the normalizing shift
constexpr int kSolverMomentWidth = 24;
constexpr int kSolverDftWidth = 28;   // b and c
constexpr int kSolverErrorWidth = 56; // e_G and e_T
constexpr int kPatterns = 8;
constexpr int kBandShift = 7;         // every band holds at least 2^-7 of S0
constexpr int kBandSumWidth = 59;     // S0, S2, C0 and C2, unsigned
constexpr int kBandCapShift = 3;      // each term of C0 and C2 capped at an eighth of its sum
constexpr int64_t kSigmaMax = (int64_t{1} << 31) - 1;
constexpr int kWantedWidth = 36;      // wanted gain and total skew, beyond the clamps

// Q[m] and R[m], taken from DET_SHIFT for pattern m's conditioning and
// resolution thresholds
constexpr std::array<int, kPatterns + 1> kConditionDrop = {0, 3, 4, 4, 4, 4, 4, 4, 4};
constexpr std::array<int, kPatterns + 1> kResolutionDrop = {0, 0, 2, 2, 3, 4, 5, 7, 9};

// Taps a_1 to a_L over 2^15 of the differentiator that the statistics use
const int64_t* statistics_derivative_taps(int* half);

struct SolverBeat {
  std::array<int32_t, kLanes> raw{};  // trim-only front output
  std::array<int32_t, kLanes> y{};
  std::array<int32_t, kLanes> d{};
  std::array<int32_t, kLanes> skew{};
  uint32_t window = 0;
  bool first = false;
};

// Sums over a window, or their leaky average, per pattern m = 1..8
struct Moments {
  std::array<int64_t, kPatterns + 1> p0{};
  std::array<int64_t, kPatterns + 1> p1_re{};
  std::array<int64_t, kPatterns + 1> p1_im{};
  std::array<int64_t, kPatterns + 1> p2{};
};

// One pattern's averaged sums brought to 24 bits by their own shift s_m
struct PatternMoments {
  int64_t p0 = 0;
  int64_t p1_re = 0;
  int64_t p1_im = 0;
  int64_t p2 = 0;
  int shift = 0;
};

PatternMoments normalized_moments(const Moments& average, int m);

// Sums over the eight patterns of the averaged P0 and P2, plain and with
// every term capped at an eighth of the plain sum
struct BandSums {
  uint64_t p0 = 0;         // S0
  uint64_t p2 = 0;         // S2
  uint64_t capped_p0 = 0;  // C0
  uint64_t capped_p2 = 0;  // C2
};

BandSums band_sums(const Moments& average);

// Test common to all patterns on the averaged P0_m, m = 1 to 8: every
// pattern's band holds at least 2^-7 of their sum S0
bool every_band_filled(const std::array<int64_t, kPatterns + 1>& p0);

// Pattern m's conditioning and resolution tests on the averaged moments.
// Conditioning is common to all patterns, resolution is pattern m's own.
struct PatternTest {
  PatternMoments moments;
  int64_t sigma = 0;      // min(C0 >> s_m, 2^31 - 1)
  int64_t det = 0;        // p0 p2 - p1r^2 - p1i^2
  int64_t product = 0;    // p0 p2
  int64_t condition = 0;  // (p0 p2) >>> max(0, DET_SHIFT - Q[m])
  int64_t bound = 0;      // (p2 sigma) >>> max(0, DET_SHIFT - R[m])
  bool conditioned = false;
  bool resolved = false;
};

PatternTest pattern_test(const Moments& average, uint64_t capped_p0, int m, int det_shift);

// FALLBACK bits 1 to 8 of a solve. Warm means the average is loaded and
// holds WARM_UP windows.
uint16_t fallback_bits(const Moments& average, bool warm, int det_shift, int p2_shift);

struct SolverStats {
  std::array<SolverBeat, kSolverRing> ring{};
  uint32_t window = 0;
  uint64_t first = 0;
  int instants = 0;
  int counted = 0;
  std::array<int64_t, kLanes> b{};
  std::array<int64_t, kLanes> c{};
  int64_t energy = 0;  // sum of u^2, for the study only

  // Sums of (-1)^j u, u_k and v_k, which take the Nyquist component out of u
  int64_t alternating_u = 0;
  std::array<int64_t, kLanes> alternating_b{};
  std::array<int64_t, kLanes> alternating_c{};
  bool saturated = false;         // B or C
  bool moment_saturated = false;

  // A sum that leaves its range stops on the bound it crossed. B and C take
  // the products of a beat's two instants as one term.
  std::array<int64_t, kLanes> b_beat{};
  std::array<int64_t, kLanes> c_beat{};
  std::array<bool, kLanes> b_stopped{};
  std::array<bool, kLanes> c_stopped{};
  std::array<std::array<bool, 4>, kPatterns + 1> moment_stopped{};
  Moments moments{};
  int moment_count = 0;

  // Held corrections taken on the window's first beat
  std::array<int64_t, kLanes> held_gain{};
  std::array<int64_t, kLanes> held_skew{};

  // One window of y and d for the gradient check, from kSolverReach beats
  // ahead of its first beat
  bool keep = false;
  std::vector<SolverBeat> filling;
};

struct SolverLoop {
  Moments average{};
  bool loaded = false;
  int averaged = 0;  // windows in the moment average since a clear
  SolverReport report;

  // Corrections the loop wants, and what the data path applied when they were
  // last written. A commit or restart that moves the applied value reloads
  // the wanted one.
  std::array<int64_t, kLanes> wanted_gain{};
  std::array<int64_t, kLanes> wanted_skew{};
  std::array<int64_t, kLanes> written_gain{};
  std::array<int64_t, kLanes> written_skew{};
  bool wanted_valid = false;

  // Held corrections for the statistics of the next window, in gain units of
  // 2^-20 and skew units of 2^-22 sample period
  std::array<int64_t, kLanes> held_gain{};
  std::array<int64_t, kLanes> held_skew{};

  std::vector<SolverBeat> checked;  // window of the last solve, for the check
  int checked_instants = 0;
  std::array<int64_t, kLanes> checked_b{};
  std::array<int64_t, kLanes> checked_c{};
};

}  // namespace bdl
