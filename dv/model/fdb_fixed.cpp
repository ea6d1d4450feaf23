// ============================================================================
// fdb_fixed.cpp : bit-exact fixed-point datapath of the model
// ============================================================================

#include "fdb_internal.h"

#include <algorithm>
#include <cstdlib>
#include <stdexcept>
#include <string>

namespace fdb {

// ============================================================================
// Helpers
// ============================================================================
static i128 rhu(i128 value, int shift) { return (value + (i128(1) << (shift - 1))) >> shift; }

static int leading_one(uint64_t x) { return 63 - __builtin_clzll(x); }

// ============================================================================
// Reciprocal
// ============================================================================
uint32_t recip_seed(int index) {
  // floor(2^27 / (2049 + 2i) + 1/2) in integers
  const uint64_t den = 2049 + 2 * uint64_t(index);
  return uint32_t(((uint64_t(1) << 28) + den) / (2 * den));
}

Recip recip_fixed(uint64_t x) {
  Recip out;
  out.p = leading_one(x);
  const uint64_t norm = (x << (47 - out.p)) & ((uint64_t(1) << 48) - 1);
  const uint64_t m = norm >> 17;
  const int index = int((m >> 20) & 0x3FF);
  const uint64_t r0 = recip_seed(index);
  const uint64_t t = (m * r0) >> 16;
  const uint64_t e = (uint64_t(1) << 31) - t;
  out.r = uint32_t((r0 * e) >> 16);
  return out;
}

// ============================================================================
// Projective evaluator
// ============================================================================
// Steps from the homogeneous sums on, A with 28 (row 2 with 44) and B with 40
// fraction bits
// Steps from the homogeneous point on, X and Y with 28 and W with 44 fraction
// bits. The reciprocal of W is returned for the history depth.
static ProjFixed project_point(i128 big_x, i128 big_y, i128 big_w, Recip* recip = nullptr) {
  ProjFixed out;

  // W beyond the 48-bit reciprocal input is treated as not projectable
  if (big_w <= 0 || big_w >= (i128(1) << 48)) {
    out.w = int64_t(big_w);
    return out;
  }
  out.w = int64_t(big_w);

  const i128 xt = big_x >> 12;
  const i128 yt = big_y >> 12;
  const Recip rc = recip_fixed(uint64_t(big_w));
  if (recip) *recip = rc;
  if (rc.p < 30) return out;

  const int sh = rc.p - 6;
  const i128 product_x = xt * rc.r;
  const i128 product_y = yt * rc.r;
  const i128 u = rhu(product_x, sh);
  const i128 v = rhu(product_y, sh);
  const i128 lo = -(i128(1) << (POS_BITS - 1));
  const i128 hi = (i128(1) << (POS_BITS - 1)) - 1;
  if (u < lo || u > hi || v < lo || v > hi) return out;

  // The target pixel is rounded from the product and not from u, because a
  // second rounding moves a position just below a half pixel one pixel over.
  out.ok = true;
  out.u = int32_t(u);
  out.v = int32_t(v);
  out.tx = int32_t(rhu(product_x, sh + POS_FRAC));
  out.ty = int32_t(rhu(product_y, sh + POS_FRAC));
  return out;
}

static ProjFixed project_sums(const i128 a[3], const i128 b[3], int code) {
  const i128 big_x = a[0] + ((i128(code) * b[0]) >> (MAP_H1_XY_FRAC - MAP_XY_FRAC));
  const i128 big_y = a[1] + ((i128(code) * b[1]) >> (MAP_H1_XY_FRAC - MAP_XY_FRAC));
  const i128 big_w = a[2] + i128(code) * b[2];
  return project_point(big_x, big_y, big_w);
}

ProjFixed project_fixed(const Map& map, int x, int y, int code) {
  i128 a[3], b[3];
  for (int row = 0; row < 3; ++row) {
    a[row] = i128(map.h0[3 * row]) * x + i128(map.h0[3 * row + 1]) * y + map.h0[3 * row + 2];
    b[row] = i128(map.h1[3 * row]) * x + i128(map.h1[3 * row + 1]) * y + map.h1[3 * row + 2];
  }
  return project_sums(a, b, code);
}

// The sums are exact at the mesh position and then floored by MESH_FRAC bits
// to the formats of an integer pixel, so an integer p gives project_fixed's
// result exactly.
ProjFixed project_fixed_mesh(const Map& map, int64_t x, int64_t y, int code) {
  const i128 one = i128(1) << MESH_FRAC;
  i128 a[3], b[3];
  for (int row = 0; row < 3; ++row) {
    const i128 a_exact = i128(map.h0[3 * row]) * x + i128(map.h0[3 * row + 1]) * y +
                         i128(map.h0[3 * row + 2]) * one;
    const i128 b_exact = i128(map.h1[3 * row]) * x + i128(map.h1[3 * row + 1]) * y +
                         i128(map.h1[3 * row + 2]) * one;
    a[row] = a_exact >> MESH_FRAC;
    b[row] = b_exact >> MESH_FRAC;
  }
  return project_sums(a, b, code);
}

// The depth input q has 4 fraction bits more than a code, so its products
// with the increment column are shifted 4 bits further.
HistProj project_history(const Map& map, int x, int y, int64_t q) {
  HistProj out;
  if (q < 0 || q >= (int64_t(1) << HQ_BITS)) return out;
  i128 a[3], b[3];
  for (int row = 0; row < 3; ++row) {
    a[row] = i128(map.h0[3 * row]) * x + i128(map.h0[3 * row + 1]) * y + map.h0[3 * row + 2];
    b[row] = i128(map.h1[3 * row]) * x + i128(map.h1[3 * row + 1]) * y + map.h1[3 * row + 2];
  }
  const int frac = QDEPTH_FRAC;
  const i128 big_x = a[0] + ((i128(q) * b[0]) >> (MAP_H1_XY_FRAC - MAP_XY_FRAC + frac));
  const i128 big_y = a[1] + ((i128(q) * b[1]) >> (MAP_H1_XY_FRAC - MAP_XY_FRAC + frac));
  const i128 big_w = a[2] + ((i128(q) * b[2]) >> frac);
  if (big_w >= (i128(1) << 47)) return out;

  Recip rc;
  out.pos = project_point(big_x, big_y, big_w, &rc);
  if (!out.pos.ok) return out;

  // q' = q / W, with 1/W = r * 2^(14 - p)
  const i128 q_max = (i128(1) << QDEPTH_BITS) - 1;
  const i128 q_prev = rhu(i128(q) * rc.r, rc.p - 14);
  out.q_prev = int64_t(q_prev > q_max ? q_max : q_prev);
  return out;
}

// ============================================================================
// Mesh positions
// ============================================================================
int32_t mesh_knot(const Job& job, int eye, int i, int j, int axis) {
  if (!(job.mesh_en & 1)) return (axis == 0 ? i : j) << (CELL_LOG2 + KNOT_FRAC);
  const int32_t raw = job.knots[eye][2 * (size_t(j) * mesh_knot_columns(job) + i) + axis];
  const int32_t lo = -(1 << (KNOT_BITS - 1));
  const int32_t hi = (1 << (KNOT_BITS - 1)) - 1;
  return std::clamp(raw, lo, hi);
}

int64_t mesh_column(const Job& job, int eye, int i, int Y, int axis) {
  const int j = Y >> CELL_LOG2;
  const int fy = Y & (CELL - 1);
  const int64_t top = mesh_knot(job, eye, i, j, axis);
  const int64_t bottom = mesh_knot(job, eye, i, j + 1, axis);
  return (top << CELL_LOG2) + fy * (bottom - top);
}

void mesh_position_fixed(const Job& job, int eye, int X, int Y, int64_t& x, int64_t& y) {
  const int i = X >> CELL_LOG2;
  const int fx = X & (CELL - 1);
  int64_t p[2];
  for (int axis = 0; axis < 2; ++axis) {
    const int64_t left = mesh_column(job, eye, i, Y, axis);
    const int64_t right = mesh_column(job, eye, i + 1, Y, axis);
    p[axis] = (left << CELL_LOG2) + fx * (right - left);
  }
  x = p[0];
  y = p[1];
}

// ============================================================================
// Forward warp and z-test
// ============================================================================
StripCodes forward_warp_strips(const std::vector<const Map*>& maps,
                               const std::vector<int>& row_strip,
                               const std::vector<uint16_t>& depth, int width, int height,
                               int band, uint64_t& band_drops,
                               const std::vector<uint32_t>& order, uint64_t* ztests) {
  StripCodes target;
  target.codes.assign(size_t(width) * height, 0);
  target.strips.assign(size_t(width) * height, 0);
  const size_t count = size_t(width) * height;

  for (size_t k = 0; k < count; ++k) {
    const size_t index = order.empty() ? k : order[k];
    const int x = int(index % width);
    const int s = int(index / width);
    const int code = depth[index];
    if (code == 0) continue;

    const int strip = row_strip[size_t(s)];
    const ProjFixed pos = project_fixed(*maps[size_t(strip)], x, s, code);
    if (!pos.ok) continue;

    const int tx = pos.tx;
    const int ty = pos.ty;
    if (tx < 0 || tx >= width || ty < 0 || ty >= height) continue;
    if (std::abs(ty - s) > band) {
      ++band_drops;
      continue;
    }
    if (ztests) ++*ztests;

    // Larger key wins, so equal codes keep the even strip
    const size_t at = size_t(ty) * width + tx;
    if (strip_key(code, strip) > strip_key(target.codes[at], target.strips[at])) {
      target.codes[at] = uint16_t(code);
      target.strips[at] = uint16_t(strip);
    }
  }
  return target;
}

std::vector<uint16_t> forward_warp(const Map& map, const std::vector<uint16_t>& depth, int width,
                                   int height, int band, uint64_t& band_drops,
                                   const std::vector<uint32_t>& order, uint64_t* ztests) {
  const std::vector<int> one_strip(size_t(height), 0);
  return forward_warp_strips({&map}, one_strip, depth, width, height, band, band_drops, order,
                             ztests)
      .codes;
}

// ============================================================================
// Median post-filter
// ============================================================================
StripCodes median3x3_strips(const StripCodes& band, int width, int height) {
  StripCodes out;
  out.codes.resize(band.codes.size());
  out.strips.resize(band.codes.size());
  for (int t = 0; t < height; ++t) {
    for (int x = 0; x < width; ++x) {
      uint64_t window[9];
      int n = 0;
      for (int j = -1; j <= 1; ++j) {
        const int row = std::clamp(t + j, 0, height - 1);
        for (int i = -1; i <= 1; ++i) {
          const int col = std::clamp(x + i, 0, width - 1);
          const size_t at = size_t(row) * width + col;
          const int strip = band.codes[at] == 0 ? 0 : band.strips[at];
          window[n++] = uint64_t(strip_key(band.codes[at], strip)) << 16 | uint64_t(strip);
        }
      }

      // The strip rides below the key, so the median is one of the nine keys
      // with the strip it came from
      std::nth_element(window, window + 4, window + 9);
      const size_t at = size_t(t) * width + x;
      out.codes[at] = uint16_t(window[4] >> 17);
      out.strips[at] = uint16_t(window[4] & 0xFFFF);
    }
  }
  return out;
}

std::vector<uint16_t> median3x3(const std::vector<uint16_t>& codes, int width, int height) {
  StripCodes band;
  band.codes = codes;
  band.strips.assign(codes.size(), 0);
  return median3x3_strips(band, width, height).codes;
}

// ============================================================================
// Reverse warp
// ============================================================================
static int floor_div2(int n) { return n >> 1; }

int bilinear(int s00, int s01, int s10, int s11, int fx, int fy) {
  const int64_t sum = int64_t(64 - fx) * (64 - fy) * s00 + int64_t(fx) * (64 - fy) * s01 +
                      int64_t(64 - fx) * fy * s10 + int64_t(fx) * fy * s11 + 2048;
  return int(sum >> 12);
}

Footprint footprint(int32_t u, int32_t v, int shift, int width, int height) {
  const int round = 1 << (shift - 1);
  const int p = (u + round) >> shift;
  const int q = (v + round) >> shift;
  Footprint f;
  f.fx = p & 63;
  f.fy = q & 63;
  f.c0 = std::clamp(p >> 6, 0, width - 1);
  f.c1 = std::clamp((p >> 6) + 1, 0, width - 1);
  f.r0 = std::clamp(q >> 6, 0, height - 1);
  f.r1 = std::clamp((q >> 6) + 1, 0, height - 1);
  return f;
}

int select_strip(const FrameContext& ctx, int eye, int t, int strip) {
  const RowWindow& window = ctx.mesh.rows[eye][t];
  const int last = ctx.height - 1;
  const int first_strip = ctx.row_strip[size_t(std::clamp(window.lo_eff - ctx.band - 1, 0, last))];
  const int last_strip = ctx.row_strip[size_t(std::clamp(window.y_top + ctx.band + 1, 0, last))];
  const int chosen = (first_strip & 1) == (strip & 1) ? first_strip : last_strip;
  if (last_strip - first_strip > 1 || chosen != strip)
    throw std::logic_error("model assertion: eye " + std::to_string(eye) + " row " +
                           std::to_string(t) + " holds strips " + std::to_string(first_strip) +
                           " to " + std::to_string(last_strip) + ", and the tag selects strip " +
                           std::to_string(chosen) + " for a code of strip " +
                           std::to_string(strip));
  return chosen;
}

std::vector<EyePixel> reverse_warp(const FrameContext& ctx, int eye, int ref,
                                   const std::vector<uint16_t>& codes, uint64_t& win_drops,
                                   uint64_t& mesh_drops,
                                   const std::function<void(const ReverseRecord&)>& report,
                                   const std::vector<uint16_t>* strips) {
  const int width = ctx.width;
  const int height = ctx.height;
  const int band = ctx.band;
  const int cwidth = width / 2;
  const int cheight = height / 2;
  const int index = 2 * eye + ref;
  const RefFrame& src = ctx.ref[ref];
  std::vector<EyePixel> out(size_t(ctx.out_width) * ctx.out_height);

  for (int t = 0; t < ctx.out_height; ++t) {
    const RowWindow& window = ctx.mesh.rows[eye][t];
    for (int x = 0; x < ctx.out_width; ++x) {
      EyePixel& slot = out[size_t(t) * ctx.out_width + x];
      ReverseRecord record{eye, ref, x, t, 0, false, 0, 0};
      mesh_position_fixed(ctx.job, eye, x, t, record.px, record.py);

      // Outside the eye view
      const int col = round_pixel(record.px, MESH_FRAC);
      const int row = round_pixel(record.py, MESH_FRAC);
      if (col < 0 || col >= width || row < 0 || row >= height || !window.lit) {
        record.outside = true;
        slot.outside = true;
        if (report) report(record);
        continue;
      }

      // Row not held by the ring
      if (row < window.lo_eff || row > window.y_top) {
        record.mesh_drop = true;
        ++mesh_drops;
        if (report) report(record);
        continue;
      }

      // Map of the strip that the code's tag selects
      const int d = codes[size_t(row) * width + col];
      const int carried = (strips && d != 0) ? (*strips)[size_t(row) * width + col] : 0;
      const int strip = d == 0 ? 0 : select_strip(ctx, eye, t, carried);
      const Bank& maps = ctx.strips[size_t(strip)];
      const ProjFixed pos = project_fixed_mesh(maps.rev[index], record.px, record.py, d);
      record.strip = strip;
      record.code = d;
      record.ok = pos.ok;
      record.u = pos.u;
      record.v = pos.v;
      if (report) report(record);
      if (d == 0 || !pos.ok) continue;

      // Luma footprint and window
      const Footprint lf = footprint(pos.u, pos.v, 2, width, height);
      if (lf.r0 < window.lo_eff - band - 1 || lf.r1 > window.y_top + band + 1) {
        ++win_drops;
        continue;
      }

      EyePixel pix;
      const auto luma = [&](int r, int c) { return int(src.luma[size_t(r) * width + c]); };
      pix.y = bilinear(luma(lf.r0, lf.c0), luma(lf.r0, lf.c1), luma(lf.r1, lf.c0),
                       luma(lf.r1, lf.c1), lf.fx, lf.fy);

      // Chroma footprint and window on chroma sites
      if ((x % 2) == 0 && (t % 2) == 0) {
        const Footprint cf = footprint(pos.u, pos.v, 3, cwidth, cheight);
        if (cf.r0 < floor_div2(window.lo_eff - band - 1) ||
            cf.r1 > floor_div2(window.y_top + band + 1) + 1) {
          ++win_drops;
          continue;
        }
        const auto chroma = [&](int r, int c, int k) {
          return int(src.chroma[size_t(r) * width + 2 * c + k]);
        };
        pix.cb = bilinear(chroma(cf.r0, cf.c0, 0), chroma(cf.r0, cf.c1, 0),
                          chroma(cf.r1, cf.c0, 0), chroma(cf.r1, cf.c1, 0), cf.fx, cf.fy);
        pix.cr = bilinear(chroma(cf.r0, cf.c0, 1), chroma(cf.r0, cf.c1, 1),
                          chroma(cf.r1, cf.c0, 1), chroma(cf.r1, cf.c1, 1), cf.fx, cf.fy);
      }

      // Eye inverse depth
      const i128 den = i128(maps.c0[index]) + i128(d) * maps.c1[index];
      if (den <= 0 || den >= (i128(1) << 48)) continue;
      const Recip rd = recip_fixed(uint64_t(den));
      const i128 w_hi = i128(pos.w) >> 24;
      if (w_hi <= 0) continue;
      const i128 nw = (i128(ctx.bank.g) + (i128(d) << 8)) * w_hi;
      i128 qd = rhu(nw * rd.r, 10 + rd.p);
      const i128 q_max = (i128(1) << QDEPTH_BITS) - 1;
      if (qd > q_max) qd = q_max;
      if (qd < 0) qd = 0;

      pix.valid = true;
      pix.q = int64_t(qd);
      slot = pix;
    }
  }
  return out;
}

// ============================================================================
// Blender
// ============================================================================
std::vector<EyePixel> blend(const FrameContext& ctx, int eye, const std::vector<EyePixel>& p0,
                            const std::vector<EyePixel>& p1) {
  const int width = ctx.out_width;
  const int height = ctx.out_height;
  const int expand = int(ctx.job.expand & 3);
  const int64_t thr = ctx.job.blend_thr & 0xFFFFFF;
  const int w0 = int(ctx.bank.weight[eye]);
  const int w1 = WEIGHT_ONE - w0;
  const std::vector<EyePixel>* in[2] = {&p0, &p1};
  std::vector<EyePixel> out(size_t(width) * height);

  for (int t = 0; t < height; ++t) {
    const size_t row = size_t(t) * width;
    for (int x = 0; x < width; ++x) {
      const EyePixel& a = p0[row + x];
      const EyePixel& b = p1[row + x];
      if (a.outside) {
        out[row + x].outside = true;
        continue;
      }

      // Expanded holes, outside pixels count as valid like the frame edge
      bool v[2];
      for (int r = 0; r < 2; ++r) {
        const bool left = ctx.bank.dir_left[2 * eye + r];
        bool hole = false;
        for (int k = 0; k <= expand; ++k) {
          const int col = left ? x + k : x - k;
          if (col < 0 || col >= width) continue;
          const EyePixel& near = (*in[r])[row + col];
          hole = hole || !(near.valid || near.outside);
        }
        v[r] = !hole;
      }

      EyePixel& o = out[row + x];
      if (w0 == WEIGHT_ONE && a.valid) {
        o = a;
        continue;
      }
      if (w1 == WEIGHT_ONE && b.valid) {
        o = b;
        continue;
      }

      bool c0 = v[0], c1 = v[1];
      if (!c0 && !c1) {
        c0 = a.valid;
        c1 = b.valid;
      }
      if (c0 && c1) {
        if (std::llabs(a.q - b.q) > thr) {
          o = (a.q > b.q) ? a : b;
        } else {
          const auto mix = [&](int64_t f0, int64_t f1) { return (w0 * f0 + w1 * f1 + 512) >> 10; };
          o.valid = true;
          o.y = int(mix(a.y, b.y));
          o.cb = int(mix(a.cb, b.cb));
          o.cr = int(mix(a.cr, b.cr));
          o.q = mix(a.q, b.q);
        }
      } else if (c0) {
        o = a;
      } else if (c1) {
        o = b;
      }
    }
  }
  return out;
}

// ============================================================================
// Hole filler
// ============================================================================
static const int RW[5] = {0, 256, 128, 85, 64};

static int rs_table(int sum) {
  // floor(2^20 / S + 1/2)
  return int(((int64_t(1) << 21) + sum) / (2 * int64_t(sum)));
}

namespace {

struct Sample {
  int value[2];
  int64_t q;
  int dist;
};

struct Filled {
  int value[2] = {0, 0};
  int64_t q = 0;
};

// One line of runs at either resolution. `current` holds the blender samples
// of the row, `up` the filled row above (null on the first row), `down` the
// candidate rows below in order of distance. An outside pixel is never a
// candidate and ends a run as the frame edge does.
void fill_line(const std::vector<bool>& valid, const std::vector<bool>& outside,
               const std::vector<Filled>& current, const std::vector<Filled>* up,
               const std::vector<bool>* up_outside,
               const std::vector<const std::vector<Filled>*>& down,
               const std::vector<const std::vector<bool>*>& down_valid, int narrow, int64_t bg,
               int planes, const Filled& black, std::vector<Filled>& out) {
  const int width = int(valid.size());
  out = current;
  int a = 0;
  while (a < width) {
    if (valid[a] || outside[a]) {
      ++a;
      continue;
    }
    int b = a;
    while (b + 1 < width && !valid[b + 1] && !outside[b + 1]) ++b;
    const int length = b - a + 1;
    const bool left_edge = a == 0 || outside[a - 1];
    const bool right_edge = b == width - 1 || outside[b + 1];

    if (!left_edge && !right_edge && length <= narrow) {
      for (int x = a; x <= b; ++x) {
        Sample cand[4];
        int n = 0;
        cand[n++] = {{current[a - 1].value[0], current[a - 1].value[1]}, current[a - 1].q, x - a + 1};
        cand[n++] = {{current[b + 1].value[0], current[b + 1].value[1]}, current[b + 1].q, b + 1 - x};
        if (up && !(*up_outside)[x]) {
          const Filled& f = (*up)[x];
          cand[n++] = {{f.value[0], f.value[1]}, f.q, 1};
        }
        for (size_t k = 0; k < down.size(); ++k) {
          if ((*down_valid[k])[x]) {
            const Filled& f = (*down[k])[x];
            cand[n++] = {{f.value[0], f.value[1]}, f.q, int(k) + 1};
            break;
          }
        }
        int64_t qmin = cand[0].q;
        for (int k = 1; k < n; ++k) qmin = std::min(qmin, cand[k].q);
        int64_t sum = 0, num[2] = {0, 0};
        for (int k = 0; k < n; ++k) {
          if (cand[k].q > qmin + bg) continue;
          const int weight = RW[cand[k].dist];
          sum += weight;
          for (int pl = 0; pl < planes; ++pl) num[pl] += int64_t(weight) * cand[k].value[pl];
        }
        const int64_t rs = rs_table(int(sum));
        for (int pl = 0; pl < planes; ++pl)
          out[x].value[pl] = int((num[pl] * rs + (int64_t(1) << 19)) >> 20);
        out[x].q = qmin;
      }
    } else {
      for (int x = a; x <= b; ++x) {
        if (left_edge && right_edge)
          out[x] = up ? (*up)[x] : black;
        else if (left_edge)
          out[x] = current[b + 1];
        else if (right_edge)
          out[x] = current[a - 1];
        else
          out[x] = (current[a - 1].q < current[b + 1].q) ? current[a - 1] : current[b + 1];
      }
    }
    a = b + 1;
  }
}

}  // namespace

EyeFrame hole_fill(const FrameContext& ctx, const std::vector<EyePixel>& in,
                   std::vector<int64_t>* depth) {
  const int width = ctx.out_width;
  const int height = ctx.out_height;
  const int cwidth = width / 2;
  const int cheight = height / 2;
  const int narrow = int(ctx.job.narrow & 7);
  const int cnarrow = (narrow + 1) / 2;
  const int64_t bg = ctx.job.bg_thr & 0xFFFFFF;
  EyeFrame out;
  out.luma.assign(size_t(width) * height, 0);
  out.chroma.assign(size_t(width) * cheight, 0);

  // Luma rows, outside pixels black
  std::vector<std::vector<bool>> valid(height, std::vector<bool>(width));
  std::vector<std::vector<bool>> outside(height, std::vector<bool>(width));
  std::vector<std::vector<Filled>> rows(height, std::vector<Filled>(width));
  for (int t = 0; t < height; ++t)
    for (int x = 0; x < width; ++x) {
      const EyePixel& p = in[size_t(t) * width + x];
      valid[t][x] = p.valid;
      outside[t][x] = p.outside;
      rows[t][x].value[0] = p.outside ? 0 : p.y;
      rows[t][x].q = p.outside ? 0 : p.q;
    }
  Filled black_luma;
  std::vector<Filled> prev, cur;
  std::vector<std::vector<int64_t>> luma_q(height, std::vector<int64_t>(width));
  for (int t = 0; t < height; ++t) {
    std::vector<const std::vector<Filled>*> down;
    std::vector<const std::vector<bool>*> down_valid;
    for (int k = 1; k <= 2 && t + k < height; ++k) {
      down.push_back(&rows[t + k]);
      down_valid.push_back(&valid[t + k]);
    }
    fill_line(valid[t], outside[t], rows[t], t > 0 ? &prev : nullptr,
              t > 0 ? &outside[t - 1] : nullptr, down, down_valid, narrow, bg, 1, black_luma, cur);
    for (int x = 0; x < width; ++x) {
      out.luma[size_t(t) * width + x] = uint16_t(cur[x].value[0]);
      luma_q[t][x] = cur[x].q;
    }
    prev.swap(cur);
  }

  if (depth) {
    depth->resize(size_t(width) * height);
    for (int t = 0; t < height; ++t)
      std::copy(luma_q[t].begin(), luma_q[t].end(), depth->begin() + ptrdiff_t(t) * width);
  }

  // Chroma rows at chroma resolution
  Filled black_chroma;
  black_chroma.value[0] = 512;
  black_chroma.value[1] = 512;
  std::vector<std::vector<bool>> cvalid(cheight, std::vector<bool>(cwidth));
  std::vector<std::vector<bool>> coutside(cheight, std::vector<bool>(cwidth));
  std::vector<std::vector<Filled>> crows(cheight, std::vector<Filled>(cwidth));
  for (int i = 0; i < cheight; ++i)
    for (int j = 0; j < cwidth; ++j) {
      const EyePixel& p = in[size_t(2 * i) * width + 2 * j];
      cvalid[i][j] = p.valid;
      coutside[i][j] = p.outside;
      if (p.outside) {
        crows[i][j] = black_chroma;
        continue;
      }
      crows[i][j].value[0] = p.cb;
      crows[i][j].value[1] = p.cr;
      crows[i][j].q = p.q;
    }
  prev.clear();
  for (int i = 0; i < cheight; ++i) {
    std::vector<const std::vector<Filled>*> down;
    std::vector<const std::vector<bool>*> down_valid;
    if (i + 1 < cheight) {
      down.push_back(&crows[i + 1]);
      down_valid.push_back(&cvalid[i + 1]);
    }

    // The up candidate's depth is the filled luma depth at (2j, 2i - 2), not the chroma row's own.
    if (i > 0)
      for (int j = 0; j < cwidth; ++j) prev[j].q = luma_q[size_t(2 * i - 2)][size_t(2 * j)];
    fill_line(cvalid[i], coutside[i], crows[i], i > 0 ? &prev : nullptr,
              i > 0 ? &coutside[i - 1] : nullptr, down, down_valid, cnarrow, bg, 2, black_chroma,
              cur);
    for (int j = 0; j < cwidth; ++j) {
      out.chroma[size_t(i) * width + 2 * j] = uint16_t(cur[j].value[0]);
      out.chroma[size_t(i) * width + 2 * j + 1] = uint16_t(cur[j].value[1]);
    }
    prev.swap(cur);
  }
  return out;
}

}  // namespace fdb
