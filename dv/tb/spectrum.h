#pragma once

#include <string>
#include <vector>

#include "bench.h"
#include "ops.h"

namespace tb {

struct SpurReport {
  int status = -1;  // exit code of the spur script
  double worst_dbfs = 0.0;
  double worst_mhz = 0.0;
  int bound_miss = 0;
  int target_miss = 0;
  std::string text;
};

// Coherent tone nearest to freq_hz for a 65,536-point record, odd bin
double coherent(double freq_hz, int points = 65536);

// Writes the captured beats with the residual patterns that follow from the
// injected errors and the coefficients read back, and runs the spur check.
// Two-sided also fails a spur well below its prediction.
SpurReport check_spurs(Bench& bench, const std::string& tag, const std::vector<Observed>& beats,
                       const ActiveCoefficients& active, bool coherent_record = true,
                       bool two_sided = false);

// The same for a run on a sub-ADC bank and DTC model other than the bench's
SpurReport check_spurs(Bench& bench, const AdcBank& adc, const DtcModel& dtc, const std::string& tag,
                       const std::vector<Observed>& beats, const ActiveCoefficients& active,
                       bool coherent_record = true, bool two_sided = false);

}  // namespace tb
