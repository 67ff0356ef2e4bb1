// Test failure reporting

#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <string>

namespace bza {

class Reporter {
 public:
  std::string test;
  uint64_t seed = 0;
  uint64_t cycle = 0;
  int errors = 0;
  int max_errors = 20;
  bool halted = false;

  void fail(const char* fmt, ...) __attribute__((format(printf, 2, 3))) {
    errors++;
    if (errors > max_errors || halted) return;
    char text[4096];
    va_list args;
    va_start(args, fmt);
    vsnprintf(text, sizeof(text), fmt, args);
    va_end(args);
    printf("FAIL %s seed=%llu cycle=%llu: %s\n", test.c_str(), (unsigned long long)seed,
           (unsigned long long)cycle, text);
    if (errors == max_errors) printf("FAIL %s: further errors suppressed\n", test.c_str());
    fflush(stdout);
  }

  void note(const char* fmt, ...) __attribute__((format(printf, 2, 3))) {
    char text[4096];
    va_list args;
    va_start(args, fmt);
    vsnprintf(text, sizeof(text), fmt, args);
    va_end(args);
    printf("[%s %8llu] %s\n", test.c_str(), (unsigned long long)cycle, text);
    fflush(stdout);
  }

  bool failed() const { return errors > 0; }
  bool stopped() const { return errors >= max_errors; }
};

}  // namespace bza
