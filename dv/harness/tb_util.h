// Failure bookkeeping and formatting of the top-level harness
#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <string>

namespace tb {

inline std::string format(const char* pattern, ...) {
  char buffer[1024];
  va_list arguments;
  va_start(arguments, pattern);
  vsnprintf(buffer, sizeof buffer, pattern, arguments);
  va_end(arguments);
  return buffer;
}

class Failures {
 public:
  void fail(uint64_t cycle, const std::string& message) {
    if (count_ < kPrinted) {
      std::printf("FAIL [cycle %llu] %s\n", static_cast<unsigned long long>(cycle), message.c_str());
    } else if (count_ == kPrinted) {
      std::printf("FAIL further failures not printed\n");
    }
    ++count_;
  }
  void note(const std::string& message) { std::printf("     %s\n", message.c_str()); }
  uint64_t count() const { return count_; }

 private:
  static constexpr uint64_t kPrinted = 40;
  uint64_t count_ = 0;
};

}  // namespace tb
