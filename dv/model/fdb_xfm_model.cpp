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

}  // namespace

// ============================================================================
// Generator
// ============================================================================
Bank generate_bank(const Job& job, const BuildParams& build) {
  Bank bank;

  // Inputs
  CameraDouble cam[4];
  for (int c = 0; c < 4; ++c) {
    cam[c].fx = reg_intrinsic(job.cam[c].fx);
    cam[c].fy = reg_intrinsic(job.cam[c].fy);
    cam[c].cx = reg_intrinsic(job.cam[c].cx);
    cam[c].cy = reg_intrinsic(job.cam[c].cy);
    for (int k = 0; k < 9; ++k) cam[c].rot[k / 3][k % 3] = reg_rotation(job.cam[c].rot[k]);
    for (int k = 0; k < 3; ++k) cam[c].trans[k] = reg_translation(job.cam[c].trans[k]);
  }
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
      for (int i = 0; i < 3; ++i)
        for (int j = 0; j < 3; ++j)
          rot[i][j] = ((eye.rot[0][i] * ref.rot[0][j]) + (eye.rot[1][i] * ref.rot[1][j])) +
                      (eye.rot[2][i] * ref.rot[2][j]);
      for (int i = 0; i < 3; ++i) {
        t[i] = ((eye.rot[0][i] * dl[0]) + (eye.rot[1][i] * dl[1])) + (eye.rot[2][i] * dl[2]);
        u[i] = ((ref.rot[0][i] * dl[0]) + (ref.rot[1][i] * dl[1])) + (ref.rot[2][i] * dl[2]);
      }

      // Forward map
      double gm[3][3], kt[3], fh0[3][3], fh1[3][3] = {};
      for (int j = 0; j < 3; ++j) {
        gm[0][j] = (eye.fx * rot[0][j]) + (eye.cx * rot[2][j]);
        gm[1][j] = (eye.fy * rot[1][j]) + (eye.cy * rot[2][j]);
        gm[2][j] = rot[2][j];
      }
      kt[0] = (eye.fx * t[0]) + (eye.cx * t[2]);
      kt[1] = (eye.fy * t[1]) + (eye.cy * t[2]);
      kt[2] = t[2];
      for (int i = 0; i < 3; ++i) {
        fh0[i][0] = gm[i][0] * ifx[r];
        fh0[i][1] = gm[i][1] * ify[r];
        const double b = (gm[i][2] - (gm[i][0] * ax[r])) - (gm[i][1] * ay[r]);
        fh0[i][2] = b + (wf * kt[i]);
        fh1[i][2] = dw * kt[i];
      }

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
      const double q = fh0[1][1];
      const double tv = fh0[2][1];
      const double it = rcp(tv);
      double bound = 0.0;
      const double xs[2] = {0.0, x_last};
      const double dcs[2] = {1.0, dmax};
      for (double x : xs) {
        for (double dc : dcs) {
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
      const int f = 2 * r + e;
      bank.bound[f] = (bound >= 65535.0) ? 65535u : uint32_t(std::ceil(bound));
      bank.pose_flag = bank.pose_flag || bank.bound[f] > uint32_t(build.band);

      // Table entries
      for (int i = 0; i < 3; ++i)
        for (int j = 0; j < 3; ++j) {
          const int frac = (i < 2) ? MAP_XY_FRAC : MAP_W_FRAC;
          const int step_frac = (i < 2) ? MAP_H1_XY_FRAC : MAP_W_FRAC;
          bank.fwd[f].h0[3 * i + j] = rha(fh0[i][j], frac);
          bank.fwd[f].h1[3 * i + j] = (j == 2) ? rha(fh1[i][j], step_frac) : 0;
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

}  // namespace fdb
