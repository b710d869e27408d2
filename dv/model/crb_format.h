#ifndef CRB_FORMAT_H
#define CRB_FORMAT_H

#include <cstdarg>
#include <cstdio>
#include <string>

namespace crb {

// printf into a string, for test messages
inline std::string format(const char *fmt, ...) __attribute__((format(printf, 1, 2)));

inline std::string format(const char *fmt, ...) {
  char buffer[512];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(buffer, sizeof buffer, fmt, args);
  va_end(args);
  return buffer;
}

}  // namespace crb

#endif
