// ============================================================================
// xfm_nr.h : reference reciprocal and square root iterations
// ============================================================================

#ifndef XFM_NR_H
#define XFM_NR_H

#include <cstdint>
#include <cstring>

namespace xfm {

inline uint64_t bits_of(double value) {
  uint64_t bits;
  std::memcpy(&bits, &value, sizeof bits);
  return bits;
}

inline double double_of(uint64_t bits) {
  double value;
  std::memcpy(&value, &bits, sizeof value);
  return value;
}

// Seeds, by their integer definitions
inline int rcp_table(int i) { return ((1 << 18) / (257 + 2 * i) + 1) >> 1; }

inline int rsq_table(int parity, int k) {
  const int64_t q = static_cast<int64_t>(129 + 2 * k) << parity;
  int n = 1;
  while ((2 * static_cast<int64_t>(n + 1) - 1) * (2 * static_cast<int64_t>(n + 1) - 1) * q <=
         (int64_t{1} << 27)) {
    ++n;
  }
  return n;
}

inline double rcp_seed(double a) {
  const uint64_t bits = bits_of(a);
  const int exponent = static_cast<int>((bits >> 52) & 0x7ff) - 1023;
  const int index = static_cast<int>((bits >> 45) & 0x7f);
  double seed = static_cast<double>(rcp_table(index));
  // 2^(-9 - E), done in two steps to stay in range
  seed = seed * double_of(static_cast<uint64_t>(1023 - 9) << 52);
  seed = seed * double_of(static_cast<uint64_t>(1023 - exponent) << 52);
  return (bits >> 63) ? -seed : seed;
}

inline double rsq_seed(double a) {
  const uint64_t bits = bits_of(a);
  const int exponent = static_cast<int>((bits >> 52) & 0x7ff) - 1023;
  const int parity = exponent & 1;
  const int half = (exponent - parity) / 2;
  const int k = static_cast<int>((bits >> 46) & 0x3f);
  double seed = static_cast<double>(rsq_table(parity, k));
  seed = seed * double_of(static_cast<uint64_t>(1023 - 9) << 52);
  seed = seed * double_of(static_cast<uint64_t>(1023 - half) << 52);
  return seed;
}

inline double rcp(double a) {
  double y = rcp_seed(a);
  for (int k = 0; k < 3; ++k) {
    const double p = a * y;
    const double e = 1.0 - p;
    const double c = y * e;
    y = y + c;
  }
  return y;
}

inline double rsq(double a) {
  double y = rsq_seed(a);
  const double ah = 0.5 * a;
  for (int k = 0; k < 3; ++k) {
    const double p = y * y;
    const double q = ah * p;
    const double e = 1.5 - q;
    y = y * e;
  }
  return y;
}

}  // namespace xfm

#endif
