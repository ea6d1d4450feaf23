// ============================================================================
// fdb_xfm_model.cpp : transform generator operation list in binary64
// ============================================================================

// Every product and sum is rounded on its own, in the grouping written, so
// this file must be compiled with -ffp-contract=off.

#include "fdb_internal.h"

#include <cmath>
#include <cstring>

namespace fdb {

namespace {

// ============================================================================
// Datapath primitives
// ============================================================================
uint64_t bits_of(double a) {
  uint64_t bits;
  std::memcpy(&bits, &a, sizeof bits);
  return bits;
}

double rcp(double a) {
  const uint64_t bits = bits_of(a);
  const int ef = int((bits >> 52) & 0x7FF);
  if (ef == 0) return 0.0;  // zero operand, only on discarded paths
  const int exponent = ef - 1023;
  const int index = int((bits >> 45) & 0x7F);
  const int seed = int(((1 << 18) / (257 + 2 * index) + 1) / 2);
  double y = std::ldexp(double(seed), -9 - exponent);
  if (bits >> 63) y = -y;
  for (int k = 0; k < 3; ++k) {
    const double p = a * y;
    const double e = 1.0 - p;
    const double c = y * e;
    y = y + c;
  }
  return y;
}

int rsq_seed(int parity, int index) {
  const int64_t q = int64_t(129 + 2 * index) << parity;
  int n = 1;
  while ((2 * int64_t(n + 1) - 1) * (2 * int64_t(n + 1) - 1) * q <= (int64_t(1) << 27)) ++n;
  return n;
}

double rsq(double a) {
  const uint64_t bits = bits_of(a);
  const int ef = int((bits >> 52) & 0x7FF);
  if (ef == 0 || (bits >> 63)) return 0.0;  // only on discarded paths
  const int exponent = ef - 1023;
  const int parity = ((exponent % 2) + 2) % 2;
  const int half = (exponent - parity) / 2;
  const int index = int((bits >> 46) & 0x3F);
  double y = std::ldexp(double(rsq_seed(parity, index)), -9 - half);
  const double ah = 0.5 * a;
  for (int k = 0; k < 3; ++k) {
    const double p = y * y;
    const double q = ah * p;
    const double e = 1.5 - q;
    y = y * e;
  }
  return y;
}

int64_t rha(double value, int frac) {
  const double scaled = std::ldexp(value, frac);
  const double limit = std::ldexp(1.0, MAP_BITS - 1);
  if (std::isnan(scaled)) return 0;
  if (scaled >= limit) return int64_t(limit) - 1;
  if (scaled <= -limit) return -int64_t(limit);
  const int64_t out = int64_t(std::round(scaled));
  return out > int64_t(limit) - 1 ? int64_t(limit) - 1 : out;
}

struct CameraDouble {
  double fx, fy, cx, cy;
  double rot[3][3];
  double trans[3];
};

// Rotation and translation taking src-camera coordinates to dst-camera coordinates
void relative_pose(const CameraDouble& src, const CameraDouble& dst, double rot[3][3], double t[3]) {
  double dl[3];
  for (int i = 0; i < 3; ++i) dl[i] = src.trans[i] - dst.trans[i];
  for (int i = 0; i < 3; ++i)
    for (int j = 0; j < 3; ++j)
      rot[i][j] = ((dst.rot[0][i] * src.rot[0][j]) + (dst.rot[1][i] * src.rot[1][j])) +
                  (dst.rot[2][i] * src.rot[2][j]);
  for (int i = 0; i < 3; ++i)
    t[i] = ((dst.rot[0][i] * dl[0]) + (dst.rot[1][i] * dl[1])) + (dst.rot[2][i] * dl[2]);
}

// Forward-map program, with the source intrinsics already inverted
void forward_map(const CameraDouble& dst, const double rot[3][3], const double t[3], double ifx,
                 double ify, double ax, double ay, double wf, double dw, double fh0[3][3],
                 double fh1[3][3]) {
  double gm[3][3], kt[3];
  for (int j = 0; j < 3; ++j) {
    gm[0][j] = (dst.fx * rot[0][j]) + (dst.cx * rot[2][j]);
    gm[1][j] = (dst.fy * rot[1][j]) + (dst.cy * rot[2][j]);
    gm[2][j] = rot[2][j];
  }
  kt[0] = (dst.fx * t[0]) + (dst.cx * t[2]);
  kt[1] = (dst.fy * t[1]) + (dst.cy * t[2]);
  kt[2] = t[2];
  for (int i = 0; i < 3; ++i) {
    fh0[i][0] = gm[i][0] * ifx;
    fh0[i][1] = gm[i][1] * ify;
    const double b = (gm[i][2] - (gm[i][0] * ax)) - (gm[i][1] * ay);
    fh0[i][2] = b + (wf * kt[i]);
    fh1[i][0] = 0.0;
    fh1[i][1] = 0.0;
    fh1[i][2] = dw * kt[i];
  }
}

// Largest |v' - v| of a forward-type map over the left and right columns at
// the two given depths
double displacement_bound(const double fh0[3][3], const double fh1[3][3], double x_last,
                          double s_last, const double depths[2]) {
  const double q = fh0[1][1];
  const double tv = fh0[2][1];
  const double it = rcp(tv);
  double bound = 0.0;
  const double xs[2] = {0.0, x_last};
  for (double x : xs) {
    for (int k = 0; k < 2; ++k) {
      const double dc = depths[k];
      const double y2 = fh0[1][2] + (dc * fh1[1][2]);
      const double w2 = fh0[2][2] + (dc * fh1[2][2]);
      const double p = (fh0[1][0] * x) + y2;
      const double rr = (fh0[2][0] * x) + w2;
      // A corner behind the eye saturates the bound
      const double behind = std::ldexp(1.0, 20);
      if (rr > 0.0)
        bound = std::fmax(bound, std::fabs(p * rcp(rr)));
      else
        bound = std::fmax(bound, behind);
      const double yh = p + (q * s_last);
      const double wh = rr + (tv * s_last);
      if (wh > 0.0)
        bound = std::fmax(bound, std::fabs((yh * rcp(wh)) - s_last));
      else
        bound = std::fmax(bound, behind);
      const double disc = (q * rr) - (tv * p);
      if (disc > 0.0 && tv != 0.0) {
        const double sq = disc * rsq(disc);
        const double ss = (sq - rr) * it;
        if (ss > 0.0 && (s_last - ss) > 0.0)
          bound = std::fmax(bound, std::fabs(((q + rr) - (sq + sq)) * it));
      }
    }
  }
  return bound;
}

// Table entries of a forward-type map, whose increment has only its third column
Map forward_entries(const double fh0[3][3], const double fh1[3][3]) {
  Map map;
  for (int i = 0; i < 3; ++i)
    for (int j = 0; j < 3; ++j) {
      map.h0[3 * i + j] = rha(fh0[i][j], (i < 2) ? MAP_XY_FRAC : MAP_W_FRAC);
      map.h1[3 * i + j] = (j == 2) ? rha(fh1[i][j], (i < 2) ? MAP_H1_XY_FRAC : MAP_W_FRAC) : 0;
    }
  return map;
}

uint32_t bound_rows(double bound) {
  return (bound >= 65535.0) ? 65535u : uint32_t(std::ceil(bound));
}

CameraDouble camera_of(const CameraRegs& regs) {
  CameraDouble cam;
  cam.fx = reg_intrinsic(regs.fx);
  cam.fy = reg_intrinsic(regs.fy);
  cam.cx = reg_intrinsic(regs.cx);
  cam.cy = reg_intrinsic(regs.cy);
  for (int k = 0; k < 9; ++k) cam.rot[k / 3][k % 3] = reg_rotation(regs.rot[k]);
  for (int k = 0; k < 3; ++k) cam.trans[k] = reg_translation(regs.trans[k]);
  return cam;
}

}  // namespace

// ============================================================================
// Generator
// ============================================================================
Bank generate_bank(const Job& job, const BuildParams& build) {
  Bank bank;

  // Inputs
  CameraDouble cam[4];
  for (int c = 0; c < 4; ++c) cam[c] = camera_of(job.cam[c]);
  const double near_mm = reg_plane(job.near_mm);
  const double far_mm = reg_plane(job.far_mm);
  const double wd = double(job.width & 0xFFFF);
  const double hd = double(job.height & 0xFFFF);
  const double x_last = wd - 1.0;
  const double s_last = hd - 1.0;
  const double dmax = double((1 << build.depth_bits) - 1);
  const double lv = 1.0 / dmax;

  // Intrinsics and depth
  double ifx[4], ify[4], ax[4], ay[4];
  for (int c = 0; c < 4; ++c) {
    ifx[c] = rcp(cam[c].fx);
    ify[c] = rcp(cam[c].fy);
    ax[c] = cam[c].cx * ifx[c];
    ay[c] = cam[c].cy * ify[c];
  }
  const double wn = rcp(near_mm);
  const double wf = rcp(far_mm);
  const double dw = (wn - wf) * lv;
  const double g = wf * rcp(dw);

  for (int r = 0; r < 2; ++r) {
    for (int e = 0; e < 2; ++e) {
      const int eye_cam = 2 + e;
      const CameraDouble& ref = cam[r];
      const CameraDouble& eye = cam[eye_cam];

      // Relative poses
      double dl[3], rot[3][3], t[3], u[3];
      for (int i = 0; i < 3; ++i) dl[i] = ref.trans[i] - eye.trans[i];
      relative_pose(ref, eye, rot, t);
      for (int i = 0; i < 3; ++i)
        u[i] = ((ref.rot[0][i] * dl[0]) + (ref.rot[1][i] * dl[1])) + (ref.rot[2][i] * dl[2]);

      // Forward map
      double fh0[3][3], fh1[3][3];
      forward_map(eye, rot, t, ifx[r], ify[r], ax[r], ay[r], wf, dw, fh0, fh1);

      // Reverse map
      double m[2][3], n[3], ku[2], am[3][3], bm[2][3], rh0[3][3], rh1[3][3] = {};
      for (int j = 0; j < 3; ++j) {
        m[0][j] = (ref.fx * rot[j][0]) + (ref.cx * rot[j][2]);
        m[1][j] = (ref.fy * rot[j][1]) + (ref.cy * rot[j][2]);
        n[j] = rot[j][2];
      }
      ku[0] = (ref.fx * u[0]) + (ref.cx * u[2]);
      ku[1] = (ref.fy * u[1]) + (ref.cy * u[2]);
      for (int i = 0; i < 2; ++i)
        for (int j = 0; j < 3; ++j) {
          const double nij = (u[2] * m[i][j]) - (ku[i] * n[j]);
          am[i][j] = m[i][j] + (wf * nij);
          bm[i][j] = dw * nij;
        }
      for (int j = 0; j < 3; ++j) am[2][j] = n[j];
      for (int i = 0; i < 3; ++i) {
        rh0[i][0] = am[i][0] * ifx[eye_cam];
        rh0[i][1] = am[i][1] * ify[eye_cam];
        rh0[i][2] = (am[i][2] - (am[i][0] * ax[eye_cam])) - (am[i][1] * ay[eye_cam]);
      }
      for (int i = 0; i < 2; ++i) {
        rh1[i][0] = bm[i][0] * ifx[eye_cam];
        rh1[i][1] = bm[i][1] * ify[eye_cam];
        rh1[i][2] = (bm[i][2] - (bm[i][0] * ax[eye_cam])) - (bm[i][1] * ay[eye_cam]);
      }
      const int v = 2 * e + r;
      bank.c0[v] = rha(1.0 + (u[2] * wf), MAP_W_FRAC);
      bank.c1[v] = rha(u[2] * dw, MAP_W_FRAC);

      // Expansion direction
      bank.dir_left[v] = t[0] < 0.0;

      // Displacement bound
      const double dcs[2] = {1.0, dmax};
      const double bound = displacement_bound(fh0, fh1, x_last, s_last, dcs);
      const int f = 2 * r + e;
      bank.bound[f] = bound_rows(bound);
      bank.pose_flag = bank.pose_flag || bank.bound[f] > uint32_t(build.band);

      // Table entries
      bank.fwd[f] = forward_entries(fh0, fh1);
      for (int i = 0; i < 3; ++i)
        for (int j = 0; j < 3; ++j) {
          const int frac = (i < 2) ? MAP_XY_FRAC : MAP_W_FRAC;
          const int step_frac = (i < 2) ? MAP_H1_XY_FRAC : MAP_W_FRAC;
          bank.rev[v].h0[3 * i + j] = rha(rh0[i][j], frac);
          bank.rev[v].h1[3 * i + j] = (i < 2) ? rha(rh1[i][j], step_frac) : 0;
        }
    }
  }

  // Weights
  for (int e = 0; e < 2; ++e) {
    double s[2];
    for (int r = 0; r < 2; ++r) {
      double dl[3];
      for (int i = 0; i < 3; ++i) dl[i] = cam[r].trans[i] - cam[2 + e].trans[i];
      s[r] = ((dl[0] * dl[0]) + (dl[1] * dl[1])) + (dl[2] * dl[2]);
    }
    if (s[0] == 0.0 && s[1] == 0.0) {
      bank.weight[e] = WEIGHT_ONE / 2;
    } else if (s[0] == 0.0) {
      bank.weight[e] = WEIGHT_ONE;
    } else if (s[1] == 0.0) {
      bank.weight[e] = 0;
    } else {
      const double d0 = s[0] * rsq(s[0]);
      const double d1 = s[1] * rsq(s[1]);
      const double qw = d1 * rcp(d0 + d1);
      const int64_t w = rha(qw, 10);
      bank.weight[e] = uint32_t(w > WEIGHT_ONE ? WEIGHT_ONE : (w < 0 ? 0 : w));
    }
  }

  const int64_t g_fixed = rha(g, G_FRAC);
  const int64_t g_max = (int64_t(1) << G_BITS) - 1;
  bank.g = uint32_t(g_fixed > g_max ? g_max : (g_fixed < 0 ? 0 : g_fixed));
  return bank;
}

// ============================================================================
// Strips
// ============================================================================
std::vector<Bank> generate_strips(const Job& job, const BuildParams& build) {
  const Bank frame = generate_bank(job, build);
  if (!(job.strip_en & 1)) return {frame};

  std::vector<Bank> strips;
  for (int s = 0; s < strip_count(job); ++s) {
    Bank bank = generate_bank(strip_job(job, s), build);
    for (int e = 0; e < 2; ++e) bank.weight[e] = frame.weight[e];
    for (int v = 0; v < 4; ++v) bank.dir_left[v] = frame.dir_left[v];
    bank.g = frame.g;
    strips.push_back(bank);
  }
  return strips;
}

// ============================================================================
// History maps
// ============================================================================
HistoryMaps generate_history(const Job& job, const FrameRecord& record, const BuildParams& build) {
  HistoryMaps out;

  // Inputs
  CameraDouble cam[4];
  for (int c = 0; c < 4; ++c) cam[c] = camera_of(job.cam[c]);
  double motion_rot[3][3], motion_trans[3];
  for (int k = 0; k < 9; ++k) motion_rot[k / 3][k % 3] = reg_rotation(job.motion_rot[k]);
  for (int k = 0; k < 3; ++k) motion_trans[k] = reg_translation(job.motion_trans[k]);
  const double x_last = double(job.width & 0xFFFF) - 1.0;
  const double s_last = double(job.height & 0xFFFF) - 1.0;
  const double dmax = double((1 << build.depth_bits) - 1);
  const double wn = rcp(reg_plane(job.near_mm));
  const double wf = rcp(reg_plane(job.far_mm));
  const double dw = (wn - wf) * (1.0 / dmax);
  const double g = wf * rcp(dw);

  for (int e = 0; e < 2; ++e) {
    const CameraDouble& eye = cam[2 + e];
    const double ifx = rcp(eye.fx);
    const double ify = rcp(eye.fy);
    const double ax = eye.cx * ifx;
    const double ay = eye.cy * ify;

    // Largest q that the reverse warpers of this eye can produce, at the
    // frame corners and the end codes of both references
    double q_hi = 0.0;
    const double q_cap = 16384.0;
    for (int r = 0; r < 2; ++r) {
      double rot[3][3], t[3], dl[3];
      relative_pose(cam[r], eye, rot, t);
      for (int i = 0; i < 3; ++i) dl[i] = cam[r].trans[i] - eye.trans[i];
      const double u2 = ((cam[r].rot[0][2] * dl[0]) + (cam[r].rot[1][2] * dl[1])) +
                        (cam[r].rot[2][2] * dl[2]);
      const double w0 = rot[0][2] * ifx;
      const double w1 = rot[1][2] * ify;
      const double w2 = (rot[2][2] - (rot[0][2] * ax)) - (rot[1][2] * ay);
      const double c0 = 1.0 + (u2 * wf);
      const double c1 = u2 * dw;
      for (double y : {0.0, s_last})
        for (double x : {0.0, x_last})
          for (double dc : {1.0, dmax}) {
            const double wv = ((w0 * x) + (w1 * y)) + w2;
            const double den = c0 + (dc * c1);
            if (!(den > 0.0))
              q_hi = q_cap;
            else if (wv > 0.0)
              q_hi = std::fmax(q_hi, ((g + dc) * wv) * rcp(den));
          }
    }
    q_hi = std::fmin(q_hi, q_cap);
    out.q_hi[e] = q_hi;

    // Previous eye placed in the current rig by the rig motion
    CameraDouble prev = camera_of(record.eye[e]);
    double rot_prev[3][3], trans_prev[3];
    for (int i = 0; i < 3; ++i) {
      for (int j = 0; j < 3; ++j)
        rot_prev[i][j] = ((motion_rot[i][0] * prev.rot[0][j]) + (motion_rot[i][1] * prev.rot[1][j])) +
                         (motion_rot[i][2] * prev.rot[2][j]);
      trans_prev[i] = (((motion_rot[i][0] * prev.trans[0]) + (motion_rot[i][1] * prev.trans[1])) +
                       (motion_rot[i][2] * prev.trans[2])) +
                      motion_trans[i];
    }
    std::memcpy(prev.rot, rot_prev, sizeof rot_prev);
    std::memcpy(prev.trans, trans_prev, sizeof trans_prev);

    // Forward-map program with the far-plane term zero
    double rot[3][3], t[3], fh0[3][3], fh1[3][3];
    relative_pose(eye, prev, rot, t);
    forward_map(prev, rot, t, ifx, ify, ax, ay, 0.0, dw, fh0, fh1);
    const double depths[2] = {0.0, q_hi};
    out.bound[e] = bound_rows(displacement_bound(fh0, fh1, x_last, s_last, depths));
    out.flag = out.flag || out.bound[e] > uint32_t(build.band);

    out.map[e] = forward_entries(fh0, fh1);
    for (int k = 0; k < 9; ++k) {
      out.h0[e][k] = fh0[k / 3][k % 3];
      out.h1[e][k] = fh1[k / 3][k % 3];
    }
  }
  return out;
}

}  // namespace fdb
