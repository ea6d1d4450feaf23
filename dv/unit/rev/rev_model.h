// ============================================================================
// rev_model.h : bit-exact model of the reverse texture warp
// ============================================================================

#pragma once

#include <algorithm>
#include <cstdint>
#include <vector>

namespace rev_model {

typedef __int128 wide;

constexpr int MAP_XY_FRAC    = 28;
constexpr int MAP_H1_XY_FRAC = 40;
constexpr int MAP_W_FRAC     = 44;
constexpr int QDEPTH_MAX     = (1 << 24) - 1;
constexpr int MESH_FRAC      = 18;

struct Map {
  int64_t h0[9];
  int64_t h1[9];
};

struct Eval {
  bool    ok;
  int64_t u;
  int64_t v;
  int64_t w;
};

struct Pixel {
  bool     valid;
  unsigned y;
  unsigned cb;
  unsigned cr;
  unsigned q;
  bool     outside = false;
  bool operator==(const Pixel &o) const {
    return valid == o.valid && y == o.y && cb == o.cb && cr == o.cr && q == o.q &&
           outside == o.outside;
  }
};

// Planes of one reference frame: luma W x H, Cb and Cr W/2 x H/2
struct Texture {
  int width;
  int height;
  std::vector<uint16_t> luma;
  std::vector<uint16_t> cb;
  std::vector<uint16_t> cr;
  unsigned l(int row, int col) const { return luma[size_t(row) * width + col]; }
  unsigned b(int row, int col) const { return cb[size_t(row) * (width / 2) + col]; }
  unsigned r(int row, int col) const { return cr[size_t(row) * (width / 2) + col]; }
};

// Reverse map constants of one eye and reference
struct Params {
  Map      map;
  int64_t  c0;
  int64_t  c1;
  uint64_t g;
};

// ==========================================================================
// Reciprocal
// ==========================================================================
inline int64_t seed(int index) {
  int64_t den = 2049 + 2 * int64_t(index);
  return ((int64_t(1) << 28) + den) / (2 * den);
}

inline int leading_one(uint64_t value) { return 63 - __builtin_clzll(value); }

inline void recip(uint64_t x, uint64_t &r, int &p) {
  p = leading_one(x);
  uint64_t m  = ((x << (47 - p)) >> 17) & 0x7FFFFFFFull;
  uint64_t r0 = uint64_t(seed(int((m >> 20) & 1023)));
  uint64_t t  = (m * r0) >> 16;
  uint64_t e  = (uint64_t(1) << 31) - t;
  r = (r0 * e) >> 16;
}

inline wide rhu(wide value, int shift) { return (value + (wide(1) << (shift - 1))) >> shift; }

// ==========================================================================
// Projective evaluation
// ==========================================================================
// Homogeneous point (X, Y, W) to a position
inline Eval project(wide X, wide Y, wide W) {
  Eval e{false, 0, 0, int64_t(W)};
  if (W <= 0) return e;
  int p = leading_one(uint64_t(W));
  if (p < 30) return e;
  uint64_t r;
  int pr;
  recip(uint64_t(W), r, pr);
  wide u = rhu((X >> 12) * wide(r), p - 6);
  wide v = rhu((Y >> 12) * wide(r), p - 6);
  const wide lim = wide(1) << 23;
  if (u < -lim || u > lim - 1 || v < -lim || v > lim - 1) return e;
  e.ok = true;
  e.u  = int64_t(u);
  e.v  = int64_t(v);
  return e;
}

inline Eval evaluate(const Map &m, int x, int y, unsigned d) {
  wide a[3], b[3];
  for (int row = 0; row < 3; ++row) {
    a[row] = wide(m.h0[3 * row]) * x + wide(m.h0[3 * row + 1]) * y + m.h0[3 * row + 2];
    b[row] = wide(m.h1[3 * row]) * x + wide(m.h1[3 * row + 1]) * y + m.h1[3 * row + 2];
  }
  const int extra = MAP_H1_XY_FRAC - MAP_XY_FRAC;
  return project(a[0] + ((wide(d) * b[0]) >> extra), a[1] + ((wide(d) * b[1]) >> extra),
                 a[2] + wide(d) * b[2]);
}

// At a mesh position (x, y) with MESH_FRAC fraction bits the sums are formed
// exactly and each floored to the scale of the integer path before the code
// terms. For whole-pixel positions this equals evaluate().
inline Eval evaluate_mesh(const Map &m, int64_t x, int64_t y, unsigned d) {
  wide a[3], b[3];
  for (int row = 0; row < 3; ++row) {
    a[row] = wide(m.h0[3 * row]) * x + wide(m.h0[3 * row + 1]) * y +
             (wide(m.h0[3 * row + 2]) << MESH_FRAC);
    b[row] = wide(m.h1[3 * row]) * x + wide(m.h1[3 * row + 1]) * y +
             (wide(m.h1[3 * row + 2]) << MESH_FRAC);
  }
  const int extra = MAP_H1_XY_FRAC - MAP_XY_FRAC;
  for (int row = 0; row < 3; ++row) {
    a[row] >>= MESH_FRAC;
    b[row] >>= MESH_FRAC;
  }
  return project(a[0] + ((wide(d) * b[0]) >> extra), a[1] + ((wide(d) * b[1]) >> extra),
                 a[2] + wide(d) * b[2]);
}

// ==========================================================================
// Reverse warp of one eye pixel
// ==========================================================================
struct Stats {
  long holes_code = 0;
  long holes_eval = 0;
  long holes_den  = 0;
  long drops_luma = 0;
  long drops_chroma = 0;
  long clamp_left = 0;
  long clamp_right = 0;
  long clamp_top = 0;
  long clamp_bottom = 0;
  long chroma_sites = 0;
  long saturated = 0;
  long outside = 0;
  long mesh_drops = 0;
  long fractional = 0;
};

inline int clampi(int64_t v, int lo, int hi) { return int(std::min<int64_t>(std::max<int64_t>(v, lo), hi)); }

inline int64_t floor_div2(int64_t n) { return n >> 1; }

inline unsigned bilinear(unsigned fx, unsigned fy, unsigned s00, unsigned s01, unsigned s10,
                         unsigned s11) {
  return ((64 - fx) * (64 - fy) * s00 + fx * (64 - fy) * s01 + (64 - fx) * fy * s10 +
          fx * fy * s11 + 2048) >> 12;
}

// Samples one pixel whose held rows are lo to top, as mapped by ev
inline Pixel sample(const Params &prm, const Texture &tex, int band, const Eval &ev, int lo,
                    int top, bool csite, unsigned d, bool &drop, Stats &st) {
  Pixel hole{false, 0, 0, 0, 0};
  drop = false;
  const int W = tex.width;
  const int H = tex.height;
  if (!ev.ok) {
    ++st.holes_eval;
    return hole;
  }

  int64_t p  = (ev.u + 2) >> 2;
  int64_t q  = (ev.v + 2) >> 2;
  int64_t x0 = p >> 6, y0 = q >> 6;
  unsigned fx = unsigned(p & 63), fy = unsigned(q & 63);
  int c0 = clampi(x0, 0, W - 1), c1 = clampi(x0 + 1, 0, W - 1);
  int r0 = clampi(y0, 0, H - 1), r1 = clampi(y0 + 1, 0, H - 1);
  if (x0 < 0) ++st.clamp_left;
  if (x0 + 1 > W - 1) ++st.clamp_right;
  if (y0 < 0) ++st.clamp_top;
  if (y0 + 1 > H - 1) ++st.clamp_bottom;
  if (r0 < lo - band - 1 || r1 > top + band + 1) {
    ++st.drops_luma;
    drop = true;
    return hole;
  }
  Pixel out{true, 0, 0, 0, 0};
  out.y = bilinear(fx, fy, tex.l(r0, c0), tex.l(r0, c1), tex.l(r1, c0), tex.l(r1, c1));

  if (csite) {
    ++st.chroma_sites;
    int64_t pc  = (ev.u + 4) >> 3;
    int64_t qc  = (ev.v + 4) >> 3;
    int64_t cx0 = pc >> 6, cy0 = qc >> 6;
    unsigned cfx = unsigned(pc & 63), cfy = unsigned(qc & 63);
    int cc0 = clampi(cx0, 0, W / 2 - 1), cc1 = clampi(cx0 + 1, 0, W / 2 - 1);
    int cr0 = clampi(cy0, 0, H / 2 - 1), cr1 = clampi(cy0 + 1, 0, H / 2 - 1);
    if (cr0 < floor_div2(lo - band - 1) || cr1 > floor_div2(top + band + 1) + 1) {
      ++st.drops_chroma;
      drop = true;
      return hole;
    }
    out.cb = bilinear(cfx, cfy, tex.b(cr0, cc0), tex.b(cr0, cc1), tex.b(cr1, cc0), tex.b(cr1, cc1));
    out.cr = bilinear(cfx, cfy, tex.r(cr0, cc0), tex.r(cr0, cc1), tex.r(cr1, cc0), tex.r(cr1, cc1));
  }

  // Eye inverse depth
  wide den = wide(prm.c0) + wide(d) * prm.c1;
  if (den <= 0 || den >= (wide(1) << 48)) {
    ++st.holes_den;
    return hole;
  }
  uint64_t rd;
  int pd;
  recip(uint64_t(den), rd, pd);
  int64_t wq = ev.w >> 24;
  if (wq <= 0) return hole;
  wide nw  = wide(prm.g + (uint64_t(d) << 8)) * wq;
  wide qv  = rhu(nw * wide(rd), 10 + pd);
  if (qv >= QDEPTH_MAX) {
    ++st.saturated;
    qv = QDEPTH_MAX;
  }
  out.q = unsigned(qv);
  return out;
}

inline Pixel warp(const Params &prm, const Texture &tex, int band, int x, int t, unsigned d,
                  bool &drop, Stats &st) {
  drop = false;
  if (d == 0) {
    ++st.holes_code;
    return Pixel{false, 0, 0, 0, 0};
  }
  Eval ev = evaluate(prm.map, x, t, d);
  return sample(prm, tex, band, ev, t, t, (x % 2 == 0) && (t % 2 == 0), d, drop, st);
}

// ==========================================================================
// Reverse warp of one output pixel of a mesh
// ==========================================================================
// (px, py) is p with MESH_FRAC fraction bits, lo and top the row's held
// pinhole rows, and code the eye-view code plane of width x height. Sets
// mesh_drop for a pixel whose rounded row is not held.
inline int64_t round_mesh(int64_t v) { return (v + (int64_t(1) << (MESH_FRAC - 1))) >> MESH_FRAC; }

inline Pixel warp_mesh(const Params &prm, const Texture &tex, const std::vector<uint16_t> &code,
                       int band, int X, int Y, int64_t px, int64_t py, bool lit, int lo, int top,
                       bool &drop, bool &mesh_drop, Stats &st) {
  drop = false;
  mesh_drop = false;
  const int W = tex.width;
  const int H = tex.height;
  int64_t rx = round_mesh(px), ry = round_mesh(py);
  if (!lit || rx < 0 || rx > W - 1 || ry < 0 || ry > H - 1) {
    ++st.outside;
    Pixel out{false, 0, 0, 0, 0};
    out.outside = true;
    return out;
  }
  if (ry < lo || ry > top) {
    ++st.mesh_drops;
    mesh_drop = true;
    return Pixel{false, 0, 0, 0, 0};
  }
  unsigned d = code[size_t(ry) * W + size_t(rx)];
  if (d == 0) {
    ++st.holes_code;
    return Pixel{false, 0, 0, 0, 0};
  }
  if ((px & ((int64_t(1) << MESH_FRAC) - 1)) || (py & ((int64_t(1) << MESH_FRAC) - 1))) {
    ++st.fractional;
  }
  Eval ev = evaluate_mesh(prm.map, px, py, d);
  return sample(prm, tex, band, ev, lo, top, (X % 2 == 0) && (Y % 2 == 0), d, drop, st);
}

}  // namespace rev_model
