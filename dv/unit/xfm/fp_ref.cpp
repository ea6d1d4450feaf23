// ============================================================================
// fp_ref.cpp : binary64 unit operands and expected results
// ============================================================================

#include <cfloat>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <random>

#include "xfm_nr.h"

using xfm::bits_of;
using xfm::double_of;

namespace {

std::mt19937_64 g_rng(0x5eed2026);

uint64_t random_normal(int exp_low, int exp_high) {
  std::uniform_int_distribution<int> exponent(exp_low, exp_high);
  const uint64_t sign = g_rng() & 1;
  const uint64_t frac = g_rng() & ((uint64_t{1} << 52) - 1);
  return (sign << 63) | (static_cast<uint64_t>(exponent(g_rng)) << 52) | frac;
}

// Subnormal operands read as zero
double flush_in(double value) {
  return (std::fpclassify(value) == FP_SUBNORMAL) ? std::copysign(0.0, value) : value;
}

double flush_out(double value) {
  return (std::fabs(value) < DBL_MIN) ? std::copysign(0.0, value) : value;
}

}  // namespace

extern "C" void fp_operands(int n, long long *a, long long *b) {
  uint64_t x, y;
  const int kind = n % 12;
  switch (kind) {
    case 0:  // wide exponent range, overflow and underflow included
      x = random_normal(1, 2046);
      y = random_normal(1, 2046);
      break;
    case 1:  // near cancellation
      x = random_normal(1000, 1050);
      y = (x ^ (uint64_t{1} << 63)) + (g_rng() % 5) - 2;
      break;
    case 2:  // close exponents
      x = random_normal(1020, 1026);
      y = random_normal(1020, 1026);
      break;
    case 3:  // zeros, either sign
      x = (g_rng() & 1) ? random_normal(900, 1100) : ((g_rng() & 1) << 63);
      y = (g_rng() & 1) << 63;
      if (g_rng() & 1) std::swap(x, y);
      break;
    case 4:  // subnormal operands
      x = ((g_rng() & 1) << 63) | (g_rng() & ((uint64_t{1} << 52) - 1));
      y = random_normal(900, 1100);
      if (g_rng() & 1) std::swap(x, y);
      break;
    case 5:  // products near the bottom of the normal range
      x = random_normal(500, 530);
      y = random_normal(0, 30) | (uint64_t{1} << 52);
      break;
    case 6: {  // small integers and exact halves
      const double p = static_cast<double>(static_cast<int>(g_rng() % 4001) - 2000) * 0.5;
      const double q = static_cast<double>(static_cast<int>(g_rng() % 4001) - 2000) * 0.5;
      x = bits_of(p);
      y = bits_of(q);
      break;
    }
    case 7:  // mantissas of all ones, rounding carries
      x = (random_normal(1000, 1040) | ((uint64_t{1} << 52) - 1)) ^ (g_rng() & 3);
      y = (random_normal(1000, 1040) | ((uint64_t{1} << 52) - 1)) ^ (g_rng() & 3);
      break;
    case 8:  // far apart exponents
      x = random_normal(1000, 1010);
      y = random_normal(900, 1000);
      break;
    case 10:  // products that land exactly half way: odd mantissa times 1.5
      x = random_normal(1000, 1040) | 1;
      y = bits_of(std::ldexp(1.5, static_cast<int>(g_rng() % 21) - 10)) | ((g_rng() & 1) << 63);
      break;
    case 11:  // half way or near it after two extra bits: times 1.25 or 1.75
      x = random_normal(1000, 1040);
      y = bits_of(std::ldexp((g_rng() & 1) ? 1.25 : 1.75, static_cast<int>(g_rng() % 21) - 10));
      break;
    default:  // operating range of the generator
      x = random_normal(1003, 1043);
      y = random_normal(1003, 1043);
      break;
  }
  *a = static_cast<long long>(x);
  *b = static_cast<long long>(y);
}

extern "C" long long fp_expect(int op, long long a, long long b) {
  const double x = flush_in(double_of(static_cast<uint64_t>(a)));
  const double y = flush_in(double_of(static_cast<uint64_t>(b)));
  double r;
  if (op == 0) {
    r = x * y;
  } else if (op == 1) {
    r = x + y;
  } else if (op == 2) {
    r = x - y;
  } else {
    r = std::fmax(std::fabs(x), std::fabs(y));
  }
  return static_cast<long long>(bits_of(flush_out(r)));
}

// A result that the library rounds up to the smallest normal from below it
// is flushed by the unit, which rounds before it tests the range.
extern "C" int fp_match(long long got, long long want) {
  if (got == want) return 1;
  const double w = double_of(static_cast<uint64_t>(want));
  const double g = double_of(static_cast<uint64_t>(got));
  return (std::fabs(w) == DBL_MIN && g == 0.0) ? 1 : 0;
}

// Accuracy of the reciprocal and square root iterations in units in the last
// place, over the operating range of the generator.
extern "C" int fp_iteration_check(void) {
  std::uniform_real_distribution<double> exponent(-30.0, 30.0);
  std::uniform_real_distribution<double> mant(1.0, 2.0);
  double rcp_worst = 0.0, rsq_worst = 0.0;
  for (int n = 0; n < 200000; ++n) {
    const double a = std::ldexp(mant(g_rng), static_cast<int>(exponent(g_rng)));
    const long double exact_r = 1.0L / static_cast<long double>(a);
    const long double exact_s = 1.0L / std::sqrt(static_cast<long double>(a));
    const double r = xfm::rcp(a);
    const double s = xfm::rsq(a);
    const double ulp_r = std::ldexp(1.0, std::ilogb(static_cast<double>(exact_r)) - 52);
    const double ulp_s = std::ldexp(1.0, std::ilogb(static_cast<double>(exact_s)) - 52);
    rcp_worst = std::fmax(rcp_worst, static_cast<double>(std::fabs(r - exact_r) / ulp_r));
    rsq_worst = std::fmax(rsq_worst, static_cast<double>(std::fabs(s - exact_s) / ulp_s));
  }
  std::printf("xfm_fp: iteration error, reciprocal %.3f ulp, reciprocal square root %.3f ulp\n",
              rcp_worst, rsq_worst);
  return (rcp_worst <= 2.0 && rsq_worst <= 2.0) ? 0 : 1;
}
