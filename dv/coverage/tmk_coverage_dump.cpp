// Writes the coverage counters of one test process before its model is freed
#include <unistd.h>

#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <iterator>
#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

namespace {

// The harness names each test with --name, and the runner starts one process per test
std::string test_name() {
  std::ifstream file("/proc/self/cmdline", std::ios::binary);
  std::string text((std::istreambuf_iterator<char>(file)), std::istreambuf_iterator<char>());
  std::string previous;
  size_t start = 0;
  while (start < text.size()) {
    size_t end = text.find('\0', start);
    if (end == std::string::npos) {
      end = text.size();
    }
    std::string arg = text.substr(start, end - start);
    if (previous == "--name") {
      return arg;
    }
    previous = arg;
    start = end + 1;
  }
  return "unnamed";
}

}  // namespace

extern "C" void tmk_coverage_write() {
  static int written = 0;
  const char* folder = std::getenv("TMK_COVERAGE_DIR");
  if (!folder || !*folder) {
    std::printf("FAIL coverage: TMK_COVERAGE_DIR is not set, no coverage data written\n");
    return;
  }
  const VerilatedScope* scope = static_cast<const VerilatedScope*>(svGetScope());
  if (!scope) {
    std::printf("FAIL coverage: no DPI scope, no coverage data written\n");
    return;
  }
  std::string path = std::string(folder) + "/" + test_name() + "." + std::to_string(getpid()) + "." +
                     std::to_string(written++) + ".dat";
  scope->contextp()->coveragep()->write(path);
  std::printf("coverage data: %s\n", path.c_str());
}
