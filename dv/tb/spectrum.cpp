#include "spectrum.h"

#include <cmath>
#include <complex>
#include <cstdio>
#include <fstream>
#include <sstream>
#include <sys/stat.h>
#include <sys/wait.h>

namespace tb {

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr int kDiffTap[7] = {32210, -15289, 9333, -6174, 4228, -3383, 1648};

// Response of the specified differentiator, per sample period
std::complex<double> differentiator(double freq_hz) {
  double sum = 0.0;
  for (int i = 1; i <= 7; ++i) {
    sum += 2.0 * kDiffTap[i - 1] * std::sin(2 * kPi * freq_hz / kSampleRate * i);
  }
  return {0.0, sum / 32768.0};
}

std::string make_folder(const std::string& path) {
  std::string partial;
  std::stringstream stream(path);
  std::string part;
  while (std::getline(stream, part, '/')) {
    partial += part + "/";
    mkdir(partial.c_str(), 0755);
  }
  return path;
}

}  // namespace

double coherent(double freq_hz, int points) {
  long bin = std::lround(freq_hz / kSampleRate * points);
  if (bin % 2 == 0) bin += 1;
  return static_cast<double>(bin) * kSampleRate / points;
}

SpurReport check_spurs(Bench& bench, const std::string& tag, const std::vector<Observed>& beats,
                       const ActiveCoefficients& active, bool coherent_record,
                       bool two_sided) {
  return check_spurs(bench, bench.adc, bench.dtc, tag, beats, active, coherent_record, two_sided);
}

SpurReport check_spurs(Bench& bench, const AdcBank& adc, const DtcModel& dtc, const std::string& tag,
                       const std::vector<Observed>& beats, const ActiveCoefficients& active,
                       bool coherent_record, bool two_sided) {
  const std::string folder = make_folder(bench.options().out_dir);
  const std::string samples = folder + "/" + tag + ".bin";
  const std::string meta = folder + "/" + tag + ".json";

  {
    std::ofstream out(samples, std::ios::binary);
    for (const Observed& beat : beats) {
      out.write(reinterpret_cast<const char*>(beat.sample.data()), sizeof beat.sample);
    }
  }

  std::ofstream json(meta);
  json.precision(12);
  json << "{\"samples\": \"" << samples << "\", \"sample_rate\": " << kSampleRate
       << ", \"target_dbfs\": -78, \"coherent\": " << (coherent_record ? "true" : "false")
       << ", \"two_sided\": " << (two_sided ? "true" : "false");

  // Offset pattern after correction, in LSB
  json << ", \"offset_lsb\": [";
  for (int k = 0; k < kLanes; ++k) {
    const double gain = 1.0 + active.gain[k] * 0x1.0p-20;
    const double offset = adc.lane[k].offset_lsb + adc.dc_lsb * (1.0 + adc.lane[k].gain) -
                          active.offset[k] / 16.0;
    json << (k ? ", " : "") << offset * gain;
  }
  json << "], \"tones\": [";

  // Lane response to each tone: gain, band limit, skew left after the DTC and
  // the digital correction
  for (size_t i = 0; i < adc.tones.size(); ++i) {
    const Tone& tone = adc.tones[i];
    std::vector<std::complex<double>> pattern(kLanes);
    for (int k = 0; k < kLanes; ++k) {
      const LaneErrors& lane = adc.lane[k];
      std::complex<double> response =
          (1.0 + lane.gain) * (1.0 + active.gain[k] * 0x1.0p-20);
      if (lane.cutoff_hz > 0.0) response /= std::complex<double>(1.0, tone.freq_hz / lane.cutoff_hz);
      const double late = adc.timing_error(k, dtc.code(k));
      response *= std::polar(1.0, 2 * kPi * tone.freq_hz * late);
      if (!bench.trim_only()) {
        response *= 1.0 - active.digital[k] * 0x1.0p-22 * differentiator(tone.freq_hz);
      }
      pattern[k] = response;
    }
    json << (i ? ", " : "") << "{\"freq_hz\": " << tone.freq_hz << ", \"dbfs\": " << tone.dbfs
         << ", \"pattern_re\": [";
    for (int k = 0; k < kLanes; ++k) json << (k ? ", " : "") << pattern[k].real();
    json << "], \"pattern_im\": [";
    for (int k = 0; k < kLanes; ++k) json << (k ? ", " : "") << pattern[k].imag();
    json << "]}";
  }
  json << "]}\n";
  json.close();

  SpurReport report;
  const std::string script = bench.options().args.count("scripts")
                                 ? bench.options().args.at("scripts")
                                 : std::string("dv/scripts");
  const std::string command = "python3 " + script + "/spurs.py " + meta + " 2>&1";
  FILE* pipe = popen(command.c_str(), "r");
  if (!pipe) bench.fail("cannot run the spur script");
  char line[512];
  while (std::fgets(line, sizeof line, pipe)) report.text += line;
  report.status = WEXITSTATUS(pclose(pipe));

  const size_t at = report.text.rfind("SPURS ");
  if (at == std::string::npos) bench.fail("spur script failed: " + report.text);
  std::sscanf(report.text.c_str() + at,
              "SPURS worst_dbfs=%lf worst_mhz=%lf floor_dbfs=%*f bound_miss=%d target_miss=%d",
              &report.worst_dbfs, &report.worst_mhz, &report.bound_miss, &report.target_miss);
  std::ofstream(folder + "/" + tag + ".txt") << report.text;
  return report;
}

}  // namespace tb
