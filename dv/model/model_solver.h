#pragma once

#include <array>
#include <complex>
#include <cstdint>
#include <vector>

#include "bdl_model.h"
#include "model_solver_taps.h"

namespace bdl {

// Beats from an instant to the last one that its G reaches, one more for the
// trim-only statistics path, which completes a beat late
constexpr int kSolverReach = (kSolverHalf + 15) / 16 + 1;
constexpr int kSolverRing = 32;  // beats of y and d held for the filter
constexpr int kSolverMargin = kSolverReach + 2;  // beats skipped at each end of a window
static_assert(kSolverRing >= 2 * kSolverReach + 2, "statistics ring too short for G");
constexpr int kSolverUShift = 12;     // lane parts of u and v keep 4 fraction bits
constexpr int kSolverGradientWidth = 70;  // N B - (Nyquist sums), before the shift by the bit length of N
constexpr int kSolverStatWidth = 24;  // B and C after the normalizing shift
constexpr int kSolverMomentWidth = 24;
constexpr int kSolverDftWidth = 28;   // b and c
constexpr int kSolverErrorWidth = 56; // e_G and e_T
constexpr int kPatterns = 8;
constexpr int kWantedWidth = 36;      // wanted gain and total skew, beyond the clamps

// Arithmetic of the statistics, set only by the study driver. The defaults
// are the design that the residual filter note measured.
struct SolverArithmetic {
  bool signed_digit_taps = false;  // G from kSolverTapSignedDigit
  int operand_drop = 0;  // low bits of y and d rounded off before G
  int lane_drop = 0;     // low bits of u_k and v_k rounded off before the products and moments
  int term_guard = -1;   // bits kept below u_k in each signed-digit term of G, -1 keeps all
  int derivative_half = 0;  // half length of the statistics' own differentiator, 0 takes the skew filter's d
  bool moment_phases = false;  // moment instants turn through all sixteen phases
};

void set_solver_arithmetic(const SolverArithmetic& arithmetic);
const SolverArithmetic& solver_arithmetic();

// Taps a_1 to a_L of the statistics' differentiator over 2^15, with L set to
// the half length used
const int64_t* statistics_derivative_taps(int* half);

// Beats by which the statistics' own derivative delays the instants
int statistics_derivative_lag();

// Last window's full Newton estimate of every pattern in double precision,
// for the study's trace. Gain in relative units and skew in sample periods,
// both as pattern coefficients (sum over lanes of x_k exp(-2 pi i m k / 16)
// divided by 16), from the averaged moments and from the window's own.
struct SolverTrace {
  std::array<std::complex<double>, kPatterns + 1> gain{};
  std::array<std::complex<double>, kPatterns + 1> skew{};
  std::array<std::complex<double>, kPatterns + 1> window_gain{};
  std::array<std::complex<double>, kPatterns + 1> window_skew{};
  std::array<double, kPatterns + 1> window_det{};  // det(M) / (P0 P2) of the window's moments
  bool gain_frozen = false;
  bool skew_frozen = false;
};

const SolverTrace& solver_trace();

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

struct SolverStats {
  std::array<SolverBeat, kSolverRing> ring{};
  uint32_t window = 0;
  uint64_t first = 0;
  int log2 = 12;
  int instants = 0;
  int counted = 0;
  std::array<int64_t, kLanes> b{};
  std::array<int64_t, kLanes> c{};
  int64_t energy = 0;  // sum of u^2, for the study only

  // Sums of (-1)^j u, u_k and v_k, which take the Nyquist component out of u
  int64_t alternating_u = 0;
  std::array<int64_t, kLanes> alternating_b{};
  std::array<int64_t, kLanes> alternating_c{};
  bool saturated = false;
  Moments moments{};
  int moment_count = 0;

  // One window of y and d kept for the gradient check, from kSolverReach
  // beats ahead of its first beat
  std::vector<SolverBeat> kept;
  std::vector<SolverBeat> filling;
};

struct SolverLoop {
  SolverSettings settings;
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

  // Held corrections applied to the statistics of the next window, in gain
  // and skew coefficient units
  std::array<int64_t, kLanes> statistics_gain{};
  std::array<int64_t, kLanes> statistics_skew{};

  std::vector<SolverBeat> checked;  // window of the last solve, for the check
  int checked_instants = 0;
  std::array<int64_t, kLanes> checked_b{};
  std::array<int64_t, kLanes> checked_c{};
};

}  // namespace bdl
