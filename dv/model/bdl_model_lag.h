#pragma once

namespace bdl {

// Model::cycle() for input cycle c returns the output beat of input cycle
// c - output_lag(). The corrector needs lanes 0 to 6 of the next beat for the
// skew filter, so its beat comes one call later. The first call after reset
// returns an empty beat in the corrector.
constexpr int output_lag(bool trim_only) { return trim_only ? 0 : 1; }

}  // namespace bdl
