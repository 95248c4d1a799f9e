#ifndef NPA_CHECK_H
#define NPA_CHECK_H

#include <cstdio>
#include <sstream>
#include <string>
#include <type_traits>

namespace check {

inline int& failures() {
  static int value = 0;
  return value;
}

inline int& count() {
  static int value = 0;
  return value;
}

template <typename T>
std::string show(const T& value) {
  std::ostringstream text;
  if constexpr (std::is_same_v<T, bool>) {
    text << (value ? "true" : "false");
  } else if constexpr (std::is_integral_v<T> && std::is_signed_v<T>) {
    text << static_cast<long long>(value);
  } else if constexpr (std::is_integral_v<T>) {
    text << static_cast<unsigned long long>(value) << " (0x" << std::hex
         << static_cast<unsigned long long>(value) << ")";
  } else {
    text << value;
  }
  return text.str();
}

template <typename A, typename B>
void equal(const A& seen, const B& expected, const char* what, const char* file, int line) {
  count()++;
  if (seen == expected) return;
  failures()++;
  std::printf("%s:%d: %s: expected %s, seen %s\n", file, line, what, show(expected).c_str(),
              show(seen).c_str());
}

inline void near(double seen, double expected, double tolerance, const char* what, const char* file,
                 int line) {
  count()++;
  if (seen - expected <= tolerance && expected - seen <= tolerance) return;
  failures()++;
  std::printf("%s:%d: %s: expected %.9g within %.3g, seen %.9g\n", file, line, what, expected,
              tolerance, seen);
}

inline int finish(const char* name) {
  if (count() == 0) {
    std::printf("%s: FAIL, no check ran\n", name);
    return 1;
  }
  std::printf("%s: %s, %d checks, %d failed\n", name, failures() ? "FAIL" : "PASS", count(),
              failures());
  return failures() ? 1 : 0;
}

}  // namespace check

#define CHECK_EQ(seen, expected) check::equal((seen), (expected), #seen, __FILE__, __LINE__)
#define CHECK(condition) check::equal(static_cast<bool>(condition), true, #condition, __FILE__, __LINE__)
#define CHECK_NEAR(seen, expected, tolerance) \
  check::near((seen), (expected), (tolerance), #seen, __FILE__, __LINE__)

#endif
