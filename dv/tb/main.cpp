#include <cstdio>
#include <cstring>
#include <memory>
#include <string>

#include "bench.h"
#include "tests.h"
#include "verilated.h"

#ifndef TB_TRIM_ONLY
#define TB_TRIM_ONLY 0
#endif

namespace tb {

std::map<std::string, TestBody>& registry() {
  static std::map<std::string, TestBody> tests;
  return tests;
}

}  // namespace tb

int main(int argc, char** argv) {
  tb::Options options;
  options.trim_only = TB_TRIM_ONLY != 0;
  bool list = false;
  for (int i = 1; i < argc; ++i) {
    const char* arg = argv[i];
    if (std::strcmp(arg, "+list") == 0) list = true;
    if (arg[0] != '+' || std::strncmp(arg, "+verilator+", 11) == 0) continue;
    const std::string text(arg + 1);
    const size_t equals = text.find('=');
    if (equals == std::string::npos) continue;
    const std::string key = text.substr(0, equals);
    const std::string value = text.substr(equals + 1);
    if (key == "test") {
      options.test = value;
    } else if (key == "seed") {
      options.seed = std::stoull(value, nullptr, 0);
    } else if (key == "out") {
      options.out_dir = value;
    } else {
      options.args[key] = value;
    }
  }

  if (list) {
    for (const auto& entry : tb::registry()) std::printf("%s\n", entry.first.c_str());
    return 0;
  }

  const char* variant = options.trim_only ? "trim_only" : "corrector";
  auto found = tb::registry().find(options.test);
  if (found == tb::registry().end()) {
    std::printf("FAIL %s %s seed=%llu unknown test\n", options.test.c_str(), variant,
                static_cast<unsigned long long>(options.seed));
    return 2;
  }

  std::string failure;
  std::vector<std::pair<std::string, std::string>> figures;
  uint64_t beats = 0;
  std::unique_ptr<tb::Bench> bench;
  try {
    bench = std::make_unique<tb::Bench>(options, argc, argv);
    bench->set_watchdog(options.integer("watchdog", 40000000));
    bench->compare_model = options.integer("compare", 1) != 0;  // debugging aid only
    found->second(*bench);
  } catch (const tb::TestFailure& error) {
    failure = error.what();
  } catch (const std::exception& error) {
    failure = std::string("exception: ") + error.what();
  }
  if (bench) {
    figures = bench->figures();
    beats = bench->beats_compared();
  }

  std::string text;
  for (const auto& entry : figures) text += " " + entry.first + "=" + entry.second;
  if (failure.empty()) {
    std::printf("PASS %s %s seed=%llu beats=%llu%s\n", options.test.c_str(), variant,
                static_cast<unsigned long long>(options.seed),
                static_cast<unsigned long long>(beats), text.c_str());
    return 0;
  }
  std::printf("FAIL %s %s seed=%llu %s\n", options.test.c_str(), variant,
              static_cast<unsigned long long>(options.seed), failure.c_str());
  return 1;
}
