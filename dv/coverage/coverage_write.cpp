#include <string>

#include "svdpi.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

// Called from the final block of bdl_top_cov. Each run writes its own file
// into its +out folder, so that parallel runs never share one.
extern "C" void bdl_coverage_write() {
#if VM_COVERAGE
  const auto* scope = static_cast<const VerilatedScope*>(svGetScope());
  VerilatedContext* context = scope->contextp();
  std::string path = context->coverageFilename();
  const std::string match = context->commandArgsPlusMatch("out=");
  if (!match.empty()) path = match.substr(std::string("+out=").size()) + "/coverage.dat";
  context->coveragep()->write(path);
#endif
}
