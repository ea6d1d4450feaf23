// ============================================================================
// fwd_model.h : evaluator, reciprocal and camera reference model
// ============================================================================

#pragma once

#include <cmath>
#include <cstdint>
#include <random>

namespace fwd_model {

typedef __int128 i128;

// ============================================================================
// Fixed-point helpers
// ============================================================================
inline i128 wrap(i128 value, int bits) {
  const i128 modulus = (i128)1 << bits;
  value &= modulus - 1;
  if ((value >> (bits - 1)) & 1) value -= modulus;
  return value;
}

inline i128 rhu(i128 value, int shift) {
  return (value + ((i128)1 << (shift - 1))) >> shift;
}

inline int leading_one(uint64_t value) {
  int index = 0;
  for (int b = 0; b < 64; b++)
    if ((value >> b) & 1) index = b;
  return index;
}

// ============================================================================
// Reciprocal
// ============================================================================
inline uint32_t seed(int index) {
  const uint64_t den = 2049 + 2 * (uint64_t)index;
  // floor(2^27 / den + 1/2) by exact rational arithmetic
  return (uint32_t)(((uint64_t)1 << 28) + den) / (2 * den);
}

struct Recip {
  uint32_t r;
  int p;
};

inline Recip recip(uint64_t x) {
  Recip out;
  out.p = leading_one(x);
  const uint64_t normal = (x << (47 - out.p)) & ((1ull << 48) - 1);
  const uint64_t m = normal >> 17;
  const int index = (int)((m >> 20) & 1023);
  const uint64_t r0 = seed(index);
  const uint64_t t = (m * r0) >> 16;
  const uint64_t e = (1ull << 31) - t;
  out.r = (uint32_t)((r0 * e) >> 16);
  return out;
}

// ============================================================================
// Projective evaluator
// ============================================================================
struct Map {
  int64_t h0[9];
  int64_t h1[9];
};

struct Proj {
  bool ok;
  int32_t u;
  int32_t v;
  int32_t tx;
  int32_t ty;
  bool u_guard;
  bool v_guard;
  int64_t w;
  i128 x_hom;
  i128 w_hom;
};

// Steps 3 to 7 from the homogeneous point, each value already wrapped to
// 52 bits (X and Y with 28 fraction bits, W with 44).
inline Proj finish(i128 xh, i128 yh, i128 wh) {
  Proj out{};
  out.w = (int64_t)wrap(wh, 48);
  out.x_hom = xh;
  out.w_hom = wh;
  if (wh <= 0 || wh >= ((i128)1 << 47)) return out;
  const i128 xt = xh >> 12;
  const i128 yt = yh >> 12;
  const Recip rc = recip((uint64_t)wh);
  if (rc.p < 30) return out;
  const int sh = rc.p - 6;
  const i128 product_x = xt * (i128)rc.r;
  const i128 product_y = yt * (i128)rc.r;
  const i128 u = rhu(product_x, sh);
  const i128 v = rhu(product_y, sh);
  const i128 lim = (i128)1 << 23;
  if (u < -lim || u >= lim || v < -lim || v >= lim) return out;
  out.ok = true;
  out.u = (int32_t)u;
  out.v = (int32_t)v;
  // target pixel, rounded once from the product
  out.tx = (int32_t)rhu(product_x, sh + 8);
  out.ty = (int32_t)rhu(product_y, sh + 8);
  // first bit that the rounding of u and v drops
  out.u_guard = (product_x >> (sh - 1)) & 1;
  out.v_guard = (product_y >> (sh - 1)) & 1;
  return out;
}

// Step 2 values wrap to 52 bits; the evaluator is exact inside that range.
inline Proj project(const Map& map, int x, int y, int code) {
  i128 a[3], b[3];
  for (int k = 0; k < 3; k++) {
    a[k] = (i128)map.h0[3 * k] * x + (i128)map.h0[3 * k + 1] * y + map.h0[3 * k + 2];
    b[k] = (i128)map.h1[3 * k] * x + (i128)map.h1[3 * k + 1] * y + map.h1[3 * k + 2];
  }
  const i128 xh = wrap(a[0] + (((i128)code * b[0]) >> 12), 52);
  const i128 yh = wrap(a[1] + (((i128)code * b[1]) >> 12), 52);
  const i128 wh = wrap(a[2] + (i128)code * b[2], 52);
  return finish(xh, yh, wh);
}

// ============================================================================
// Mesh position
// ============================================================================
const int MESH_FRAC = 18;

// Position p = (px, py) in units of 2^-18 pixel. The sums A and B are formed
// exactly at that scale and each floored to the scale of step 2 before the
// code products, then the point is wrapped to 52 bits like the integer one.
inline Proj project_mesh(const Map& map, int64_t px, int64_t py, int code) {
  i128 a[3], b[3];
  for (int k = 0; k < 3; k++) {
    a[k] = (i128)map.h0[3 * k] * px + (i128)map.h0[3 * k + 1] * py +
           (i128)map.h0[3 * k + 2] * ((i128)1 << MESH_FRAC);
    b[k] = (i128)map.h1[3 * k] * px + (i128)map.h1[3 * k + 1] * py +
           (i128)map.h1[3 * k + 2] * ((i128)1 << MESH_FRAC);
  }
  for (int k = 0; k < 3; k++) {
    a[k] >>= MESH_FRAC;
    b[k] >>= MESH_FRAC;
  }
  const i128 xh = wrap(a[0] + (((i128)code * b[0]) >> 12), 52);
  const i128 yh = wrap(a[1] + (((i128)code * b[1]) >> 12), 52);
  const i128 wh = wrap(a[2] + (i128)code * b[2], 52);
  return finish(xh, yh, wh);
}

// ============================================================================
// Camera model
// ============================================================================
struct Mat3 {
  double m[3][3];
};

inline Mat3 mul(const Mat3& a, const Mat3& b) {
  Mat3 c{};
  for (int i = 0; i < 3; i++)
    for (int j = 0; j < 3; j++)
      for (int k = 0; k < 3; k++) c.m[i][j] += a.m[i][k] * b.m[k][j];
  return c;
}

inline Mat3 transpose(const Mat3& a) {
  Mat3 c{};
  for (int i = 0; i < 3; i++)
    for (int j = 0; j < 3; j++) c.m[i][j] = a.m[j][i];
  return c;
}

struct Camera {
  double fx, fy, cx, cy;
  Mat3 rot;
  double t[3];
};

struct DoubleMap {
  Mat3 h0;
  Mat3 h1;
};

inline Mat3 rotation(std::mt19937_64& rng, double max_deg) {
  std::uniform_real_distribution<double> unit(-1.0, 1.0);
  double axis[3];
  double norm = 0;
  do {
    norm = 0;
    for (double& a : axis) {
      a = unit(rng);
      norm += a * a;
    }
  } while (norm < 1e-3 || norm > 1.0);
  norm = std::sqrt(norm);
  for (double& a : axis) a /= norm;
  const double angle = unit(rng) * max_deg * M_PI / 180.0;
  const double c = std::cos(angle), s = std::sin(angle), k = 1 - c;
  const double x = axis[0], y = axis[1], z = axis[2];
  return Mat3{{{c + x * x * k, x * y * k - z * s, x * z * k + y * s},
               {y * x * k + z * s, c + y * y * k, y * z * k - x * s},
               {z * x * k - y * s, z * y * k + x * s, c + z * z * k}}};
}

inline Mat3 intrinsics(const Camera& c) {
  return Mat3{{{c.fx, 0, c.cx}, {0, c.fy, c.cy}, {0, 0, 1}}};
}

inline Mat3 intrinsics_inv(const Camera& c) {
  return Mat3{{{1 / c.fx, 0, -c.cx / c.fx}, {0, 1 / c.fy, -c.cy / c.fy}, {0, 0, 1}}};
}

// Relative pose of the destination seen from the source: P_D = R P_S + t
inline void relative(const Camera& src, const Camera& dst, Mat3& r, double t[3]) {
  const Mat3 rdt = transpose(dst.rot);
  r = mul(rdt, src.rot);
  for (int i = 0; i < 3; i++) {
    t[i] = 0;
    for (int k = 0; k < 3; k++) t[i] += rdt.m[i][k] * (src.t[k] - dst.t[k]);
  }
}

inline DoubleMap forward_map(const Camera& ref, const Camera& eye, double w_far, double dw) {
  Mat3 r;
  double t[3];
  relative(ref, eye, r, t);
  const Mat3 kd = intrinsics(eye);
  DoubleMap out{};
  out.h0 = mul(mul(kd, r), intrinsics_inv(ref));
  for (int i = 0; i < 3; i++) {
    double kt = 0;
    for (int k = 0; k < 3; k++) kt += kd.m[i][k] * t[k];
    out.h0.m[i][2] += w_far * kt;
    out.h1.m[i][2] = dw * kt;
  }
  return out;
}

inline DoubleMap reverse_map(const Camera& ref, const Camera& eye, double w_far, double dw) {
  Mat3 r;
  double t[3];
  relative(ref, eye, r, t);
  const Mat3 rp = transpose(r);
  double tp[3];
  for (int i = 0; i < 3; i++) {
    tp[i] = 0;
    for (int k = 0; k < 3; k++) tp[i] -= rp.m[i][k] * t[k];
  }
  const Mat3 ks = intrinsics(ref);
  const Mat3 m = mul(ks, rp);
  double e[3];
  for (int i = 0; i < 3; i++) {
    e[i] = 0;
    for (int k = 0; k < 3; k++) e[i] += ks.m[i][k] * tp[k];
  }
  Mat3 inc{}, base{};
  for (int i = 0; i < 3; i++)
    for (int j = 0; j < 3; j++) {
      inc.m[i][j] = e[i] * rp.m[2][j] - tp[2] * m.m[i][j];
      base.m[i][j] = m.m[i][j] + w_far * inc.m[i][j];
    }
  const Mat3 kdi = intrinsics_inv(eye);
  DoubleMap out{};
  out.h0 = mul(base, kdi);
  out.h1 = mul(inc, kdi);
  for (int i = 0; i < 3; i++)
    for (int j = 0; j < 3; j++) out.h1.m[i][j] *= dw;
  return out;
}

inline int64_t to_entry(double value, int frac) {
  const double scaled = std::ldexp(value, frac);
  const double rounded = scaled < 0 ? -std::floor(-scaled + 0.5) : std::floor(scaled + 0.5);
  const double limit = std::ldexp(1.0, 47);
  if (rounded >= limit) return (int64_t)(((i128)1 << 47) - 1);
  if (rounded < -limit) return -((int64_t)1 << 47);
  return (int64_t)rounded;
}

inline Map quantize(const DoubleMap& dm) {
  Map map{};
  for (int i = 0; i < 3; i++)
    for (int j = 0; j < 3; j++) {
      map.h0[3 * i + j] = to_entry(dm.h0.m[i][j], i < 2 ? 28 : 44);
      map.h1[3 * i + j] = to_entry(dm.h1.m[i][j], i < 2 ? 40 : 44);
    }
  return map;
}

// Random cameras within the operating range of the specification
struct Scene {
  Camera ref;
  Camera eye;
  double near_mm;
  double far_mm;
};

inline Scene random_scene(std::mt19937_64& rng, int width, int height) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  auto camera = [&](void) {
    Camera c{};
    c.fx = std::min(8192.0, std::max(64.0, width * (0.4 + 1.6 * unit(rng))));
    c.fy = c.fx * (0.95 + 0.1 * unit(rng));
    c.cx = width * (0.4 + 0.2 * unit(rng));
    c.cy = height * (0.4 + 0.2 * unit(rng));
    c.rot = rotation(rng, 10.0);
    for (double& v : c.t) v = (unit(rng) * 2 - 1) * 40.0;
    return c;
  };
  Scene s{};
  s.ref = camera();
  s.eye = camera();
  s.near_mm = 64 + unit(rng) * 1000;
  s.far_mm = s.near_mm + 1 + unit(rng) * (65535 - s.near_mm - 1);
  return s;
}

inline void depth_steps(const Scene& s, int depth_bits, double& w_far, double& dw) {
  w_far = 1.0 / s.far_mm;
  dw = (1.0 / s.near_mm - 1.0 / s.far_mm) / (double)((1 << depth_bits) - 1);
}

}  // namespace fwd_model
