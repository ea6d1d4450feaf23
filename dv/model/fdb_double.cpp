// ============================================================================
// fdb_double.cpp : double-precision geometry and reference path
// ============================================================================

#include "fdb_internal.h"

#include <algorithm>
#include <cmath>

namespace fdb {

// ============================================================================
// Register conversions
// ============================================================================
double reg_intrinsic(uint32_t reg) { return std::ldexp(double(reg), -16); }
double reg_rotation(uint32_t reg) { return std::ldexp(double(int32_t(reg)), -30); }
double reg_translation(uint32_t reg) { return std::ldexp(double(int32_t(reg)), -20); }
double reg_plane(uint32_t reg) { return std::ldexp(double(reg), -16); }

// ============================================================================
// Camera geometry
// ============================================================================
Geometry::Geometry(const Job& job, const BuildParams& build) {
  for (int c = 0; c < 4; ++c) {
    fx_[c] = reg_intrinsic(job.cam[c].fx);
    fy_[c] = reg_intrinsic(job.cam[c].fy);
    cx_[c] = reg_intrinsic(job.cam[c].cx);
    cy_[c] = reg_intrinsic(job.cam[c].cy);
    for (int k = 0; k < 9; ++k) rot_[c][k] = reg_rotation(job.cam[c].rot[k]);
    for (int k = 0; k < 3; ++k) trans_[c][k] = reg_translation(job.cam[c].trans[k]);
  }
  const double near_mm = reg_plane(job.near_mm);
  const double far_mm = reg_plane(job.far_mm);
  w_far_ = 1.0 / far_mm;
  dw_ = (1.0 / near_mm - 1.0 / far_mm) / double((1 << build.depth_bits) - 1);
}

double Geometry::inverse_depth(int code) const { return w_far_ + code * dw_; }

PosDouble Geometry::forward(int ref, int eye, double x, double s, int code) const {
  const int src = ref, dst = 2 + eye;
  const double w = inverse_depth(code);
  const double cam[3] = {(x - cx_[src]) / fx_[src] / w, (s - cy_[src]) / fy_[src] / w, 1.0 / w};

  // Source camera to rig, rig to destination camera
  double rig[3], rel[3], dst_pt[3];
  for (int i = 0; i < 3; ++i)
    rig[i] = rot_[src][3 * i] * cam[0] + rot_[src][3 * i + 1] * cam[1] +
             rot_[src][3 * i + 2] * cam[2] + trans_[src][i];
  for (int i = 0; i < 3; ++i) rel[i] = rig[i] - trans_[dst][i];
  for (int i = 0; i < 3; ++i)
    dst_pt[i] = rot_[dst][i] * rel[0] + rot_[dst][3 + i] * rel[1] + rot_[dst][6 + i] * rel[2];

  PosDouble out;
  if (!(dst_pt[2] > 0.0)) return out;
  out.ok = true;
  out.u = fx_[dst] * dst_pt[0] / dst_pt[2] + cx_[dst];
  out.v = fy_[dst] * dst_pt[1] / dst_pt[2] + cy_[dst];
  return out;
}

// The eye ray is scaled so that the point lies at reference depth 1/w.
// `scale` is the eye-frame depth of that point.
static void reverse_point(const double rot_s[9], const double trans_s[3], const double rot_d[9],
                          const double trans_d[3], const double ray[3], double w, double& a,
                          double& b, double& scale, double src_pt[3]) {
  double rig_dir[3], dir[3], offset[3], delta[3];
  for (int i = 0; i < 3; ++i)
    rig_dir[i] = rot_d[3 * i] * ray[0] + rot_d[3 * i + 1] * ray[1] + rot_d[3 * i + 2] * ray[2];
  for (int i = 0; i < 3; ++i) delta[i] = trans_d[i] - trans_s[i];
  for (int i = 0; i < 3; ++i) {
    dir[i] = rot_s[i] * rig_dir[0] + rot_s[3 + i] * rig_dir[1] + rot_s[6 + i] * rig_dir[2];
    offset[i] = rot_s[i] * delta[0] + rot_s[3 + i] * delta[1] + rot_s[6 + i] * delta[2];
  }
  a = dir[2];
  b = offset[2];
  scale = (1.0 - w * b) / (w * a);
  for (int i = 0; i < 3; ++i) src_pt[i] = scale * dir[i] + offset[i];
}

PosDouble Geometry::reverse(int eye, int ref, double x, double t, int code) const {
  const int src = ref, dst = 2 + eye;
  const double w = inverse_depth(code);
  const double ray[3] = {(x - cx_[dst]) / fx_[dst], (t - cy_[dst]) / fy_[dst], 1.0};
  double a, b, scale, pt[3];
  reverse_point(rot_[src], trans_[src], rot_[dst], trans_[dst], ray, w, a, b, scale, pt);

  PosDouble out;
  if (!(a > 0.0)) return out;
  out.ok = true;
  out.u = fx_[src] * pt[0] / pt[2] + cx_[src];
  out.v = fy_[src] * pt[1] / pt[2] + cy_[src];
  return out;
}

double Geometry::eye_inverse_depth(int eye, int ref, double x, double t, int code) const {
  const int src = ref, dst = 2 + eye;
  const double w = inverse_depth(code);
  const double ray[3] = {(x - cx_[dst]) / fx_[dst], (t - cy_[dst]) / fy_[dst], 1.0};
  double a, b, scale, pt[3];
  reverse_point(rot_[src], trans_[src], rot_[dst], trans_[dst], ray, w, a, b, scale, pt);
  if (!(a > 0.0) || !(1.0 - w * b > 0.0)) return -1.0;
  return 1.0 / (scale * dw_);
}

double Geometry::weight0(int eye) const {
  double dist[2];
  for (int r = 0; r < 2; ++r) {
    double sum = 0.0;
    for (int i = 0; i < 3; ++i) {
      const double delta = trans_[r][i] - trans_[2 + eye][i];
      sum += delta * delta;
    }
    dist[r] = std::sqrt(sum);
  }
  if (dist[0] == 0.0 && dist[1] == 0.0) return 0.5;
  if (dist[0] == 0.0) return 1.0;
  if (dist[1] == 0.0) return 0.0;
  return dist[1] / (dist[0] + dist[1]);
}

// ============================================================================
// History geometry
// ============================================================================
HistoryGeometry::HistoryGeometry(const Job& job, const FrameRecord& record,
                                 const BuildParams& build) {
  double motion_rot[9], motion_trans[3];
  for (int k = 0; k < 9; ++k) motion_rot[k] = reg_rotation(job.motion_rot[k]);
  for (int k = 0; k < 3; ++k) motion_trans[k] = reg_translation(job.motion_trans[k]);
  for (int e = 0; e < 2; ++e) {
    const CameraRegs* cams[2] = {&job.cam[2 + e], &record.eye[e]};
    for (int n = 0; n < 2; ++n) {
      fx_[n][e] = reg_intrinsic(cams[n]->fx);
      fy_[n][e] = reg_intrinsic(cams[n]->fy);
      cx_[n][e] = reg_intrinsic(cams[n]->cx);
      cy_[n][e] = reg_intrinsic(cams[n]->cy);
      for (int k = 0; k < 9; ++k) rot_[n][e][k] = reg_rotation(cams[n]->rot[k]);
      for (int k = 0; k < 3; ++k) trans_[n][e][k] = reg_translation(cams[n]->trans[k]);
    }

    // Previous eye in the current rig
    double rot[9], trans[3];
    for (int i = 0; i < 3; ++i) {
      for (int j = 0; j < 3; ++j) {
        rot[3 * i + j] = 0.0;
        for (int k = 0; k < 3; ++k) rot[3 * i + j] += motion_rot[3 * i + k] * rot_[1][e][3 * k + j];
      }
      trans[i] = motion_trans[i];
      for (int k = 0; k < 3; ++k) trans[i] += motion_rot[3 * i + k] * trans_[1][e][k];
    }
    std::copy(rot, rot + 9, rot_[1][e]);
    std::copy(trans, trans + 3, trans_[1][e]);
  }
  const double near_mm = reg_plane(job.near_mm);
  const double far_mm = reg_plane(job.far_mm);
  dw_ = (1.0 / near_mm - 1.0 / far_mm) / double((1 << build.depth_bits) - 1);
}

PosDouble HistoryGeometry::map(int eye, double x, double y, double q, double& q_prev) const {
  PosDouble out;
  if (!(q > 0.0)) return out;
  const double z = 1.0 / (q * dw_);
  const double cam[3] = {(x - cx_[0][eye]) / fx_[0][eye] * z, (y - cy_[0][eye]) / fy_[0][eye] * z, z};
  double rig[3], prev[3];
  for (int i = 0; i < 3; ++i)
    rig[i] = rot_[0][eye][3 * i] * cam[0] + rot_[0][eye][3 * i + 1] * cam[1] +
             rot_[0][eye][3 * i + 2] * cam[2] + trans_[0][eye][i] - trans_[1][eye][i];
  for (int i = 0; i < 3; ++i)
    prev[i] = rot_[1][eye][i] * rig[0] + rot_[1][eye][3 + i] * rig[1] + rot_[1][eye][6 + i] * rig[2];
  if (!(prev[2] > 0.0)) return out;
  out.ok = true;
  out.u = fx_[1][eye] * prev[0] / prev[2] + cx_[1][eye];
  out.v = fy_[1][eye] * prev[1] / prev[2] + cy_[1][eye];
  q_prev = 1.0 / (prev[2] * dw_);
  return out;
}

// ============================================================================
// Mesh positions
// ============================================================================
// Every term is exact in double, because the weights are multiples of 2^-10
// and the knots have 21 bits.
void mesh_position_double(const Job& job, int eye, int X, int Y, double& x, double& y) {
  const int i = X >> CELL_LOG2;
  const int j = Y >> CELL_LOG2;
  const double a = double(X & (CELL - 1)) / CELL;
  const double b = double(Y & (CELL - 1)) / CELL;
  double p[2];
  for (int axis = 0; axis < 2; ++axis) {
    const double k00 = mesh_knot(job, eye, i, j, axis);
    const double k10 = mesh_knot(job, eye, i + 1, j, axis);
    const double k01 = mesh_knot(job, eye, i, j + 1, axis);
    const double k11 = mesh_knot(job, eye, i + 1, j + 1, axis);
    const double sum = (1 - a) * (1 - b) * k00 + a * (1 - b) * k10 + (1 - a) * b * k01 +
                       a * b * k11;
    p[axis] = std::ldexp(sum, -KNOT_FRAC);
  }
  x = p[0];
  y = p[1];
}

// ============================================================================
// Forward warp
// ============================================================================
StripCodes forward_warp_double_strips(const std::vector<Geometry>& geometry,
                                      const std::vector<int>& row_strip, int ref, int eye,
                                      const std::vector<uint16_t>& depth, int width, int height,
                                      int band) {
  StripCodes target;
  target.codes.assign(size_t(width) * height, 0);
  target.strips.assign(size_t(width) * height, 0);
  for (int s = 0; s < height; ++s) {
    const int strip = row_strip[size_t(s)];
    for (int x = 0; x < width; ++x) {
      const int code = depth[size_t(s) * width + x];
      if (code == 0) continue;
      const PosDouble pos = geometry[size_t(strip)].forward(ref, eye, x, s, code);
      if (!pos.ok) continue;
      const double fx = std::floor(pos.u + 0.5);
      const double fy = std::floor(pos.v + 0.5);
      if (!(fx >= 0.0 && fx < width && fy >= 0.0 && fy < height)) continue;
      const int tx = int(fx), ty = int(fy);
      if (std::abs(ty - s) > band) continue;
      const size_t at = size_t(ty) * width + tx;
      if (strip_key(code, strip) > strip_key(target.codes[at], target.strips[at])) {
        target.codes[at] = uint16_t(code);
        target.strips[at] = uint16_t(strip);
      }
    }
  }
  return target;
}

std::vector<uint16_t> forward_warp_double(const Geometry& geometry, int ref, int eye,
                                          const std::vector<uint16_t>& depth, int width,
                                          int height, int band) {
  return forward_warp_double_strips({geometry}, std::vector<int>(size_t(height), 0), ref, eye,
                                    depth, width, height, band)
      .codes;
}

// ============================================================================
// Reverse warp, blend and hole fill in double
// ============================================================================
namespace {

std::vector<PixelDouble> reverse_double(const FrameContext& ctx, const Geometry& frame_geometry,
                                        int eye, int ref, const std::vector<uint16_t>& codes,
                                        const std::vector<uint16_t>* strips) {
  const int width = ctx.width, height = ctx.height, band = ctx.band;
  const RefFrame& src = ctx.ref[ref];
  std::vector<PixelDouble> out(size_t(ctx.out_width) * ctx.out_height);
  for (int t = 0; t < ctx.out_height; ++t) {
    const RowWindow& window = ctx.mesh.rows[eye][t];
    for (int x = 0; x < ctx.out_width; ++x) {
      PixelDouble& p = out[size_t(t) * ctx.out_width + x];
      double px, py;
      mesh_position_double(ctx.job, eye, x, t, px, py);
      const double col = std::floor(px + 0.5), row = std::floor(py + 0.5);
      if (!(col >= 0 && col < width && row >= 0 && row < height) || !window.lit) {
        p.outside = true;
        continue;
      }
      if (row < window.lo_eff || row > window.y_top) continue;

      const size_t at = size_t(row) * width + size_t(col);
      const int d = codes[at];
      if (d == 0) continue;
      const Geometry& geometry =
          strips ? ctx.strip_geometry[size_t(select_strip(ctx, eye, t, (*strips)[at]))]
                 : frame_geometry;
      const PosDouble pos = geometry.reverse(eye, ref, px, py, d);
      if (!pos.ok || std::fabs(pos.u) > 1e6 || std::fabs(pos.v) > 1e6) continue;

      const double fu = std::floor(pos.u), fv = std::floor(pos.v);
      const int x0 = int(fu), y0 = int(fv);
      const double ax = pos.u - fu, ay = pos.v - fv;
      const int c0 = std::clamp(x0, 0, width - 1), c1 = std::clamp(x0 + 1, 0, width - 1);
      const int r0 = std::clamp(y0, 0, height - 1), r1 = std::clamp(y0 + 1, 0, height - 1);
      if (r0 < window.lo_eff - band - 1 || r1 > window.y_top + band + 1) continue;
      if ((x % 2) == 0 && (t % 2) == 0) {
        const int cy0 = int(std::floor(pos.v / 2.0));
        const int cr0 = std::clamp(cy0, 0, height / 2 - 1);
        const int cr1 = std::clamp(cy0 + 1, 0, height / 2 - 1);
        if (cr0 < ((window.lo_eff - band - 1) >> 1) || cr1 > ((window.y_top + band + 1) >> 1) + 1)
          continue;
      }
      const double q = geometry.eye_inverse_depth(eye, ref, px, py, d);
      if (q < 0.0) continue;

      const auto luma = [&](int r, int c) { return double(src.luma[size_t(r) * width + c]); };
      p.valid = true;
      p.y = (1 - ax) * (1 - ay) * luma(r0, c0) + ax * (1 - ay) * luma(r0, c1) +
            (1 - ax) * ay * luma(r1, c0) + ax * ay * luma(r1, c1);
      p.q = q;
    }
  }
  return out;
}

}  // namespace

std::vector<PixelDouble> blend_double(const FrameContext& ctx, const Geometry& geometry, int eye,
                                      const std::vector<uint16_t> codes[4],
                                      const std::vector<uint16_t>* strips) {
  const int width = ctx.out_width, height = ctx.out_height;
  std::vector<PixelDouble> in[2];
  for (int r = 0; r < 2; ++r)
    in[r] = reverse_double(ctx, geometry, eye, r, codes[2 * r + eye],
                           strips ? &strips[2 * r + eye] : nullptr);

  // Blend
  const int expand = int(ctx.job.expand & 3);
  const double thr = (ctx.job.blend_thr & 0xFFFFFF) / 16.0;
  const double w0 = geometry.weight0(eye);
  const double w1 = 1.0 - w0;
  std::vector<PixelDouble> blended(size_t(width) * height);
  for (int t = 0; t < height; ++t) {
    const size_t row = size_t(t) * width;
    for (int x = 0; x < width; ++x) {
      const PixelDouble& a = in[0][row + x];
      const PixelDouble& b = in[1][row + x];
      if (a.outside) {
        blended[row + x].outside = true;
        continue;
      }
      bool v[2];
      for (int r = 0; r < 2; ++r) {
        const bool left = ctx.bank.dir_left[2 * eye + r];
        bool hole = false;
        for (int k = 0; k <= expand; ++k) {
          const int col = left ? x + k : x - k;
          if (col < 0 || col >= width) continue;
          const PixelDouble& near = in[r][row + col];
          hole = hole || !(near.valid || near.outside);
        }
        v[r] = !hole;
      }
      PixelDouble& o = blended[row + x];
      if (w0 == 1.0 && a.valid) {
        o = a;
        continue;
      }
      if (w1 == 1.0 && b.valid) {
        o = b;
        continue;
      }
      bool c0 = v[0], c1 = v[1];
      if (!c0 && !c1) {
        c0 = a.valid;
        c1 = b.valid;
      }
      if (c0 && c1) {
        if (std::fabs(a.q - b.q) > thr) {
          o = (a.q > b.q) ? a : b;
        } else {
          o.valid = true;
          o.y = w0 * a.y + w1 * b.y;
          o.q = w0 * a.q + w1 * b.q;
        }
      } else if (c0) {
        o = a;
      } else if (c1) {
        o = b;
      }
    }
  }
  return blended;
}

std::vector<double> run_double_eye(const FrameContext& ctx, const Geometry& geometry, int eye,
                                   const std::vector<uint16_t> codes[4],
                                   const std::vector<uint16_t>* strips, DoubleFill* fill) {
  const int width = ctx.out_width, height = ctx.out_height;
  const std::vector<PixelDouble> blended = blend_double(ctx, geometry, eye, codes, strips);

  // Hole fill, luma, outside pixels black and never a candidate
  const int narrow = int(ctx.job.narrow & 7);
  const double bg = (ctx.job.bg_thr & 0xFFFFFF) / 16.0;
  std::vector<PixelDouble> prev, cur(width);
  std::vector<double> out(size_t(width) * height);
  if (fill) {
    fill->q.assign(size_t(width) * height, 0.0);
    fill->filled.assign(size_t(width) * height, 0);
  }
  for (int t = 0; t < height; ++t) {
    const PixelDouble* row = &blended[size_t(t) * width];
    for (int x = 0; x < width; ++x) cur[x] = row[x];
    int a = 0;
    while (a < width) {
      if (row[a].valid || row[a].outside) {
        ++a;
        continue;
      }
      int b = a;
      while (b + 1 < width && !row[b + 1].valid && !row[b + 1].outside) ++b;
      const bool left_edge = a == 0 || row[a - 1].outside;
      const bool right_edge = b == width - 1 || row[b + 1].outside;
      if (!left_edge && !right_edge && b - a + 1 <= narrow) {
        for (int x = a; x <= b; ++x) {
          struct Cand {
            double y, q;
            int dist;
          } cand[4];
          int n = 0;
          cand[n++] = {row[a - 1].y, row[a - 1].q, x - a + 1};
          cand[n++] = {row[b + 1].y, row[b + 1].q, b + 1 - x};
          if (t > 0 && !prev[x].outside) cand[n++] = {prev[x].y, prev[x].q, 1};
          for (int k = 1; k <= 2 && t + k < height; ++k) {
            const PixelDouble& p = blended[size_t(t + k) * width + x];
            if (p.valid) {
              cand[n++] = {p.y, p.q, k};
              break;
            }
          }
          double qmin = cand[0].q;
          for (int k = 1; k < n; ++k) qmin = std::min(qmin, cand[k].q);
          double sum = 0.0, num = 0.0;
          for (int k = 0; k < n; ++k) {
            if (cand[k].q > qmin + bg) continue;
            sum += 1.0 / cand[k].dist;
            num += cand[k].y / cand[k].dist;
          }
          cur[x].y = num / sum;
          cur[x].q = qmin;
        }
      } else {
        for (int x = a; x <= b; ++x) {
          if (left_edge && right_edge)
            cur[x] = (t > 0) ? prev[x] : PixelDouble();
          else if (left_edge)
            cur[x] = row[b + 1];
          else if (right_edge)
            cur[x] = row[a - 1];
          else
            cur[x] = (row[a - 1].q < row[b + 1].q) ? row[a - 1] : row[b + 1];
          cur[x].outside = false;
        }
      }
      a = b + 1;
    }
    for (int x = 0; x < width; ++x) out[size_t(t) * width + x] = cur[x].outside ? 0.0 : cur[x].y;
    if (fill)
      for (int x = 0; x < width; ++x) {
        fill->q[size_t(t) * width + x] = cur[x].outside ? 0.0 : cur[x].q;
        fill->filled[size_t(t) * width + x] = !row[x].valid && !row[x].outside;
      }
    prev = cur;
  }
  return out;
}

}  // namespace fdb
