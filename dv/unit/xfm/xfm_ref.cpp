// ============================================================================
// xfm_ref.cpp : transform generator reference model and checks
// ============================================================================

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <random>
#include <vector>

#include "fdb_model.h"
#include "xfm_nr.h"

using xfm::rcp;
using xfm::rsq;

namespace {

// ============================================================================
// Job and bank images
// ============================================================================
struct Job {
  uint32_t fx[4], fy[4], cx[4], cy[4];
  int32_t rot[4][9];
  int32_t trans[4][3];
  uint32_t near_mm, far_mm;
  uint32_t width, height;

  // Strips: log2 of STRIP_ROWS (0 when off), the table of each reference and
  // the bursts of four entries that are answered with an error
  int strip_log2;
  std::vector<std::vector<int32_t>> poses[2];
  std::vector<int> failed[2];
};

struct Map {
  int64_t h0[9];
  int64_t h1[9];
};

struct Bank {
  Map fwd[4];
  Map rev[4];
  int64_t c0[4], c1[4];
  int64_t g;
  int weight[2];
  int dir_left[4];
  int bound[4];
  int pose_flag;
};

// Double values kept for the position and bound checks
struct Exact {
  double fwd_h0[4][9], fwd_h1[4][9];
};

int g_depth_bits = 12;
int g_band = 32;
std::vector<Job> g_jobs;
Bank g_dut;
int g_failures = 0;
int g_checks = 0;
double g_worst_pos = 0.0;
double g_worst_slack = 0.0;
long g_positions = 0;
int g_saturated = 0;

void fail(const char *what, int job, int index, long long got, long long want) {
  if (g_failures < 40) {
    std::printf("xfm: job %d %s[%d] got %lld expected %lld\n", job, what, index, got, want);
  }
  ++g_failures;
}

// ============================================================================
// Conversions of the operation list
// ============================================================================
int64_t rha(double value, int frac) {
  const double scaled = std::ldexp(value, frac);
  const double limit = std::ldexp(1.0, 47);
  if (scaled >= limit) return (int64_t{1} << 47) - 1;
  if (scaled <= -limit) return -(int64_t{1} << 47);
  // The fraction |x| - trunc(|x|) is exact, unlike |x| + 0.5.
  const double whole = std::trunc(std::fabs(scaled));
  const int64_t result = static_cast<int64_t>(whole) + ((std::fabs(scaled) - whole >= 0.5) ? 1 : 0);
  if (result >= (int64_t{1} << 47) && scaled > 0) return (int64_t{1} << 47) - 1;
  return (scaled < 0) ? -result : result;
}

double fixed_u(uint32_t raw, int frac) { return std::ldexp(static_cast<double>(raw), -frac); }
double fixed_s(int32_t raw, int frac) { return std::ldexp(static_cast<double>(raw), -frac); }

struct Camera {
  double fx, fy, cx, cy, R[3][3], t[3];
  double ifx, ify, ax, ay;
};

Camera camera(const Job &job, int c) {
  Camera cam;
  cam.fx = fixed_u(job.fx[c], 16);
  cam.fy = fixed_u(job.fy[c], 16);
  cam.cx = fixed_u(job.cx[c], 16);
  cam.cy = fixed_u(job.cy[c], 16);
  for (int i = 0; i < 3; ++i) {
    for (int j = 0; j < 3; ++j) cam.R[i][j] = fixed_s(job.rot[c][3 * i + j], 30);
    cam.t[i] = fixed_s(job.trans[c][i], 20);
  }
  return cam;
}

double dot3(double a0, double b0, double a1, double b1, double a2, double b2) {
  return ((a0 * b0) + (a1 * b1)) + (a2 * b2);
}

// ============================================================================
// Reference: operation list
// ============================================================================
void reference(const Job &job, Bank &bank, Exact &exact) {
  const double dmax = static_cast<double>((1 << g_depth_bits) - 1);
  const double level = 1.0 / dmax;
  Camera cams[4];
  for (int c = 0; c < 4; ++c) {
    cams[c] = camera(job, c);
    cams[c].ifx = rcp(cams[c].fx);
    cams[c].ify = rcp(cams[c].fy);
    cams[c].ax = cams[c].cx * cams[c].ifx;
    cams[c].ay = cams[c].cy * cams[c].ify;
  }
  const double near_v = fixed_u(job.near_mm, 16);
  const double far_v = fixed_u(job.far_mm, 16);
  const double xw = static_cast<double>(job.width) - 1.0;
  const double sh = static_cast<double>(job.height) - 1.0;
  const double wn = rcp(near_v);
  const double wf = rcp(far_v);
  const double dw = (wn - wf) * level;
  const double g = wf * rcp(dw);
  bank = Bank{};
  bank.g = std::min<int64_t>((int64_t{1} << 28) - 1, std::max<int64_t>(0, rha(g, 8)));

  double dl_all[2][2][3];
  for (int r = 0; r < 2; ++r) {
    for (int e = 0; e < 2; ++e) {
      const Camera &ref = cams[r];
      const Camera &eye = cams[2 + e];
      double dl[3], R[3][3], t[3], u[3];
      for (int i = 0; i < 3; ++i) dl[i] = ref.t[i] - eye.t[i];
      for (int i = 0; i < 3; ++i) dl_all[r][e][i] = dl[i];
      for (int i = 0; i < 3; ++i) {
        for (int j = 0; j < 3; ++j) {
          R[i][j] = dot3(eye.R[0][i], ref.R[0][j], eye.R[1][i], ref.R[1][j], eye.R[2][i], ref.R[2][j]);
        }
        t[i] = dot3(eye.R[0][i], dl[0], eye.R[1][i], dl[1], eye.R[2][i], dl[2]);
        u[i] = dot3(ref.R[0][i], dl[0], ref.R[1][i], dl[1], ref.R[2][i], dl[2]);
      }

      // forward map
      const int fk = 2 * r + e;
      double G[3][3], kt[3];
      for (int j = 0; j < 3; ++j) {
        G[0][j] = (eye.fx * R[0][j]) + (eye.cx * R[2][j]);
        G[1][j] = (eye.fy * R[1][j]) + (eye.cy * R[2][j]);
        G[2][j] = R[2][j];
      }
      kt[0] = (eye.fx * t[0]) + (eye.cx * t[2]);
      kt[1] = (eye.fy * t[1]) + (eye.cy * t[2]);
      kt[2] = t[2];
      for (int i = 0; i < 3; ++i) {
        const int frac = (i == 2) ? 44 : 28;
        const double h00 = G[i][0] * ref.ifx;
        const double h01 = G[i][1] * ref.ify;
        const double b = (G[i][2] - (G[i][0] * ref.ax)) - (G[i][1] * ref.ay);
        const double h02 = b + (wf * kt[i]);
        const double h12 = dw * kt[i];
        exact.fwd_h0[fk][3 * i] = h00;
        exact.fwd_h0[fk][3 * i + 1] = h01;
        exact.fwd_h0[fk][3 * i + 2] = h02;
        exact.fwd_h1[fk][3 * i] = 0.0;
        exact.fwd_h1[fk][3 * i + 1] = 0.0;
        exact.fwd_h1[fk][3 * i + 2] = h12;
        bank.fwd[fk].h0[3 * i] = rha(h00, frac);
        bank.fwd[fk].h0[3 * i + 1] = rha(h01, frac);
        bank.fwd[fk].h0[3 * i + 2] = rha(h02, frac);
        bank.fwd[fk].h1[3 * i + 2] = rha(h12, (i == 2) ? 44 : 40);
      }

      // reverse map
      const int vk = 2 * e + r;
      double M[2][3], n[3], ku[2], A[3][3], B[2][3];
      for (int j = 0; j < 3; ++j) {
        M[0][j] = (ref.fx * R[j][0]) + (ref.cx * R[j][2]);
        M[1][j] = (ref.fy * R[j][1]) + (ref.cy * R[j][2]);
        n[j] = R[j][2];
      }
      ku[0] = (ref.fx * u[0]) + (ref.cx * u[2]);
      ku[1] = (ref.fy * u[1]) + (ref.cy * u[2]);
      for (int i = 0; i < 2; ++i) {
        for (int j = 0; j < 3; ++j) {
          const double nn = (u[2] * M[i][j]) - (ku[i] * n[j]);
          A[i][j] = M[i][j] + (wf * nn);
          B[i][j] = dw * nn;
        }
      }
      for (int j = 0; j < 3; ++j) A[2][j] = n[j];
      for (int i = 0; i < 3; ++i) {
        const int frac = (i == 2) ? 44 : 28;
        bank.rev[vk].h0[3 * i] = rha(A[i][0] * eye.ifx, frac);
        bank.rev[vk].h0[3 * i + 1] = rha(A[i][1] * eye.ify, frac);
        bank.rev[vk].h0[3 * i + 2] = rha((A[i][2] - (A[i][0] * eye.ax)) - (A[i][1] * eye.ay), frac);
      }
      for (int i = 0; i < 2; ++i) {
        bank.rev[vk].h1[3 * i] = rha(B[i][0] * eye.ifx, 40);
        bank.rev[vk].h1[3 * i + 1] = rha(B[i][1] * eye.ify, 40);
        bank.rev[vk].h1[3 * i + 2] = rha((B[i][2] - (B[i][0] * eye.ax)) - (B[i][1] * eye.ay), 40);
      }
      bank.c0[vk] = rha(1.0 + (u[2] * wf), 44);
      bank.c1[vk] = rha(u[2] * dw, 44);
      bank.dir_left[vk] = (t[0] < 0.0) ? 1 : 0;

      // displacement bound
      const double *h0 = exact.fwd_h0[fk];
      const double *h1 = exact.fwd_h1[fk];
      const double q = h0[4];
      const double tt = h0[7];
      const double it = rcp(tt);
      double m = 0.0;
      const double xs[2] = {0.0, xw};
      const double codes[2] = {1.0, dmax};
      for (double x : xs) {
        for (double dc : codes) {
          const double y2 = h0[5] + (dc * h1[5]);
          const double w2 = h0[8] + (dc * h1[8]);
          const double p = (h0[3] * x) + y2;
          const double rr = (h0[6] * x) + w2;
          m = std::max(m, (rr > 0) ? std::fabs(p * rcp(rr)) : 1048576.0);
          const double yb = p + (q * sh);
          const double wb = rr + (tt * sh);
          m = std::max(m, (wb > 0) ? std::fabs((yb * rcp(wb)) - sh) : 1048576.0);
          const double dd = (q * rr) - (tt * p);
          if (dd > 0 && tt != 0) {
            const double s = dd * rsq(dd);
            const double ss = (s - rr) * it;
            if (ss > 0 && (sh - ss) > 0) {
              m = std::max(m, std::fabs(((q + rr) - (s + s)) * it));
            }
          }
        }
      }
      const double ceiling = std::ceil(m);
      bank.bound[fk] = (ceiling >= 65535.0) ? 65535 : static_cast<int>(ceiling);
    }
  }
  bank.pose_flag = 0;
  for (int k = 0; k < 4; ++k) {
    if (bank.bound[k] > g_band) bank.pose_flag = 1;
  }

  // weights
  for (int e = 0; e < 2; ++e) {
    double s[2];
    for (int r = 0; r < 2; ++r) {
      const double *dl = dl_all[r][e];
      s[r] = ((dl[0] * dl[0]) + (dl[1] * dl[1])) + (dl[2] * dl[2]);
    }
    if (s[0] == 0 && s[1] == 0) {
      bank.weight[e] = 512;
    } else if (s[0] == 0) {
      bank.weight[e] = 1024;
    } else if (s[1] == 0) {
      bank.weight[e] = 0;
    } else {
      const double d0 = s[0] * rsq(s[0]);
      const double d1 = s[1] * rsq(s[1]);
      const double qw = d1 * rcp(d0 + d1);
      bank.weight[e] = static_cast<int>(std::min<int64_t>(1024, rha(qw, 10)));
    }
  }
}

// ============================================================================
// Independent double projection
// ============================================================================
struct Pose {
  double K[4][4];
  Camera cam[4];
  double wf, dw;
};

Pose true_pose(const Job &job) {
  Pose pose;
  for (int c = 0; c < 4; ++c) pose.cam[c] = camera(job, c);
  const double near_v = fixed_u(job.near_mm, 16);
  const double far_v = fixed_u(job.far_mm, 16);
  pose.wf = 1.0 / far_v;
  pose.dw = (1.0 / near_v - 1.0 / far_v) / ((1 << g_depth_bits) - 1);
  return pose;
}

// Reference pixel (x, y) at code d seen from camera dst. Returns false when
// the point is behind the destination camera.
bool project_forward(const Pose &pose, int src, int dst, double x, double y, int d, double &u,
                     double &v) {
  const Camera &s = pose.cam[src];
  const Camera &t = pose.cam[dst];
  const double z = 1.0 / (pose.wf + d * pose.dw);
  const double ps[3] = {z * (x - s.cx) / s.fx, z * (y - s.cy) / s.fy, z};
  double rig[3], rel[3], pd[3];
  for (int i = 0; i < 3; ++i) rig[i] = s.R[i][0] * ps[0] + s.R[i][1] * ps[1] + s.R[i][2] * ps[2] + s.t[i];
  for (int i = 0; i < 3; ++i) rel[i] = rig[i] - t.t[i];
  for (int i = 0; i < 3; ++i) pd[i] = t.R[0][i] * rel[0] + t.R[1][i] * rel[1] + t.R[2][i] * rel[2];
  if (pd[2] <= 1e-9) return false;
  u = t.fx * pd[0] / pd[2] + t.cx;
  v = t.fy * pd[1] / pd[2] + t.cy;
  return true;
}

// Eye pixel (x, y) whose reference code is d, taken back to the reference.
bool project_reverse(const Pose &pose, int eye, int ref, double x, double y, int d, double &u,
                     double &v) {
  const Camera &e = pose.cam[eye];
  const Camera &r = pose.cam[ref];
  const double ray[3] = {(x - e.cx) / e.fx, (y - e.cy) / e.fy, 1.0};
  double dir[3], off[3], a[3], b[3];
  for (int i = 0; i < 3; ++i) dir[i] = e.R[i][0] * ray[0] + e.R[i][1] * ray[1] + e.R[i][2] * ray[2];
  for (int i = 0; i < 3; ++i) off[i] = e.t[i] - r.t[i];
  for (int i = 0; i < 3; ++i) {
    a[i] = r.R[0][i] * dir[0] + r.R[1][i] * dir[1] + r.R[2][i] * dir[2];
    b[i] = r.R[0][i] * off[0] + r.R[1][i] * off[1] + r.R[2][i] * off[2];
  }
  const double zref = 1.0 / (pose.wf + d * pose.dw);
  if (std::fabs(a[2]) < 1e-12) return false;
  const double lambda = (zref - b[2]) / a[2];
  if (lambda <= 1e-9) return false;
  const double p[3] = {lambda * a[0] + b[0], lambda * a[1] + b[1], lambda * a[2] + b[2]};
  u = r.fx * p[0] / p[2] + r.cx;
  v = r.fy * p[1] / p[2] + r.cy;
  return true;
}

// Exact integer evaluation of table entries, then one double division
bool table_position(const Map &map, int64_t x, int64_t y, int64_t d, double &u, double &v) {
  __int128 acc[3];
  for (int i = 0; i < 3; ++i) {
    const __int128 a = static_cast<__int128>(map.h0[3 * i]) * x +
                       static_cast<__int128>(map.h0[3 * i + 1]) * y + map.h0[3 * i + 2];
    const __int128 b = static_cast<__int128>(map.h1[3 * i]) * x +
                       static_cast<__int128>(map.h1[3 * i + 1]) * y + map.h1[3 * i + 2];
    acc[i] = (i == 2) ? a + b * d : a + ((b * d) >> 12);
  }
  if (acc[2] <= 0) return false;
  const double w = static_cast<double>(acc[2]);
  u = std::ldexp(static_cast<double>(acc[0]) / w, 16);
  v = std::ldexp(static_cast<double>(acc[1]) / w, 16);
  return true;
}

void check_positions(int index, const Job &job, const Bank &bank, std::mt19937 &rng) {
  const Pose pose = true_pose(job);
  const int codes = (1 << g_depth_bits) - 1;
  std::uniform_int_distribution<int> px(0, static_cast<int>(job.width) - 1);
  std::uniform_int_distribution<int> py(0, static_cast<int>(job.height) - 1);
  std::uniform_int_distribution<int> pd(1, codes);
  const double margin = 2.0 * g_band;
  for (int n = 0; n < 4000; ++n) {
    const int x = px(rng), y = py(rng);
    const int d = (n % 4 == 0) ? codes : ((n % 4 == 1) ? 1 : pd(rng));
    for (int k = 0; k < 8; ++k) {
      const bool forward = k < 4;
      const int m = k & 3;
      double ut, vt, ue, ve;
      bool ok;
      const Map &map = forward ? bank.fwd[m] : bank.rev[m];
      if (forward) {
        ok = project_forward(pose, m >> 1, 2 + (m & 1), x, y, d, ue, ve);
      } else {
        ok = project_reverse(pose, 2 + (m >> 1), m & 1, x, y, d, ue, ve);
      }
      if (!ok) continue;
      if (ue < -margin || ue > job.width + margin || ve < -margin || ve > job.height + margin) continue;
      if (!table_position(map, x, y, d, ut, vt)) {
        fail(forward ? "position-w fwd" : "position-w rev", index, m, 0, 1);
        continue;
      }
      const double err = std::max(std::fabs(ut - ue), std::fabs(vt - ve));
      g_worst_pos = std::max(g_worst_pos, err);
      ++g_positions;
      if (err > 1.0 / 32.0) {
        fail(forward ? "position fwd (1/1024 px)" : "position rev (1/1024 px)", index, m,
             static_cast<long long>(err * 1024), 32);
      }
    }
  }
}

void check_bound(int index, const Job &job, const Bank &bank) {
  const Pose pose = true_pose(job);
  const int codes[3] = {1, ((1 << g_depth_bits) - 1) / 2, (1 << g_depth_bits) - 1};
  for (int m = 0; m < 4; ++m) {
    double worst = 0.0;
    bool behind = false;
    for (int d : codes) {
      for (int y = 0; y < static_cast<int>(job.height); ++y) {
        for (int x = 0; x < static_cast<int>(job.width); ++x) {
          double u, v;
          if (project_forward(pose, m >> 1, 2 + (m & 1), x, y, d, u, v)) {
            worst = std::max(worst, std::fabs(v - y));
          } else {
            behind = true;
          }
        }
      }
    }
    ++g_checks;
    if (behind || bank.bound[m] == 65535) {
      // Source points behind the eye saturate the bound.
      ++g_saturated;
      if (!(behind && bank.bound[m] == 65535)) {
        fail("saturated bound vs points behind the eye", index, m, bank.bound[m], behind);
      }
      continue;
    }
    const double slack = bank.bound[m] - worst;
    g_worst_slack = std::max(g_worst_slack, slack);
    if (slack < -1e-6 || slack > 1.0 + 1e-6) {
      fail("bound vs scan (rows x1000)", index, m, bank.bound[m], static_cast<long long>(worst * 1000));
    }
  }
  int flag = 0;
  for (int m = 0; m < 4; ++m) flag |= (bank.bound[m] > g_band);
  ++g_checks;
  if (flag != bank.pose_flag) fail("pose_flag", index, 0, bank.pose_flag, flag);
}

void check_field(const char *name, int index, int i, long long got, long long want) {
  ++g_checks;
  if (got != want) fail(name, index, i, got, want);
}

// Maps, depth constants and bounds of one strip
void compare_strip(int index, const Bank &want) {
  const Bank &got = g_dut;
  for (int m = 0; m < 4; ++m) {
    for (int k = 0; k < 9; ++k) {
      check_field("fwd.h0", index, 9 * m + k, got.fwd[m].h0[k], want.fwd[m].h0[k]);
      check_field("fwd.h1", index, 9 * m + k, got.fwd[m].h1[k], want.fwd[m].h1[k]);
      check_field("rev.h0", index, 9 * m + k, got.rev[m].h0[k], want.rev[m].h0[k]);
      check_field("rev.h1", index, 9 * m + k, got.rev[m].h1[k], want.rev[m].h1[k]);
    }
    check_field("c0", index, m, got.c0[m], want.c0[m]);
    check_field("c1", index, m, got.c1[m], want.c1[m]);
    check_field("bound", index, m, got.bound[m], want.bound[m]);
  }
  check_field("pose_flag", index, 0, got.pose_flag, want.pose_flag);
}

// Frame-level results
void compare_frame(int index, const Bank &want) {
  const Bank &got = g_dut;
  for (int m = 0; m < 4; ++m) check_field("dir_left", index, m, got.dir_left[m], want.dir_left[m]);
  check_field("g", index, 0, got.g, want.g);
  check_field("weight", index, 0, got.weight[0], want.weight[0]);
  check_field("weight", index, 1, got.weight[1], want.weight[1]);
}

void compare(int index, const Bank &want) {
  compare_strip(index, want);
  compare_frame(index, want);
}

// ============================================================================
// Job list
// ============================================================================
constexpr double kPi = 3.14159265358979323846;

struct Rot {
  double m[3][3];
};

Rot rotation(double ax, double ay, double az) {
  const double cx = std::cos(ax), sx = std::sin(ax);
  const double cy = std::cos(ay), sy = std::sin(ay);
  const double cz = std::cos(az), sz = std::sin(az);
  const double rx[3][3] = {{1, 0, 0}, {0, cx, -sx}, {0, sx, cx}};
  const double ry[3][3] = {{cy, 0, sy}, {0, 1, 0}, {-sy, 0, cy}};
  const double rz[3][3] = {{cz, -sz, 0}, {sz, cz, 0}, {0, 0, 1}};
  double t[3][3];
  Rot r;
  for (int i = 0; i < 3; ++i)
    for (int j = 0; j < 3; ++j) {
      t[i][j] = 0;
      for (int k = 0; k < 3; ++k) t[i][j] += ry[i][k] * rx[k][j];
    }
  for (int i = 0; i < 3; ++i)
    for (int j = 0; j < 3; ++j) {
      r.m[i][j] = 0;
      for (int k = 0; k < 3; ++k) r.m[i][j] += rz[i][k] * t[k][j];
    }
  return r;
}

void set_camera(Job &job, int c, double f, double cx, double cy, const Rot &r, double tx, double ty,
                double tz) {
  job.fx[c] = static_cast<uint32_t>(std::llround(f * 65536.0));
  job.fy[c] = static_cast<uint32_t>(std::llround(f * 65536.0));
  job.cx[c] = static_cast<uint32_t>(std::llround(cx * 65536.0));
  job.cy[c] = static_cast<uint32_t>(std::llround(cy * 65536.0));
  for (int i = 0; i < 3; ++i)
    for (int j = 0; j < 3; ++j)
      job.rot[c][3 * i + j] = static_cast<int32_t>(std::llround(r.m[i][j] * 1073741824.0));
  job.trans[c][0] = static_cast<int32_t>(std::llround(tx * 1048576.0));
  job.trans[c][1] = static_cast<int32_t>(std::llround(ty * 1048576.0));
  job.trans[c][2] = static_cast<int32_t>(std::llround(tz * 1048576.0));
}

Job base_job(uint32_t w, uint32_t h, double near_mm, double far_mm) {
  Job job{};
  job.width = w;
  job.height = h;
  job.near_mm = static_cast<uint32_t>(std::llround(near_mm * 65536.0));
  job.far_mm = static_cast<uint32_t>(std::llround(far_mm * 65536.0));
  return job;
}

Job random_job(std::mt19937 &rng, uint32_t w, uint32_t h, double near_mm, double far_mm) {
  std::uniform_real_distribution<double> angle(-10.0 * kPi / 180.0, 10.0 * kPi / 180.0);
  std::uniform_real_distribution<double> shift(-40.0, 40.0);
  std::uniform_real_distribution<double> focal(0.6, 1.4);
  std::uniform_real_distribution<double> centre(0.4, 0.6);
  Job job = base_job(w, h, near_mm, far_mm);
  for (int c = 0; c < 4; ++c) {
    const Rot r = rotation(angle(rng), angle(rng), angle(rng));
    set_camera(job, c, w * focal(rng), w * centre(rng), h * centre(rng), r, shift(rng), shift(rng),
               shift(rng));
  }
  return job;
}

// ============================================================================
// Jobs with per-strip poses
// ============================================================================
int strip_count(const Job &job) {
  if (job.strip_log2 == 0) return 1;
  return std::max(1, static_cast<int>(job.height >> job.strip_log2));
}

// Pose of a reference turned by yaw and pitch about its own centre and moved,
// as a rolling-shutter camera sees it partway through the readout
std::vector<int32_t> turned_pose(const Job &job, int r, double yaw, double pitch, double dx,
                                 double dy) {
  const Rot turn = rotation(pitch, yaw, 0.0);
  std::vector<int32_t> words(12);
  for (int i = 0; i < 3; ++i)
    for (int j = 0; j < 3; ++j) {
      double sum = 0.0;
      for (int k = 0; k < 3; ++k) sum += fixed_s(job.rot[r][3 * i + k], 30) * turn.m[k][j];
      words[3 * i + j] = static_cast<int32_t>(std::llround(sum * 1073741824.0));
    }
  words[9] = job.trans[r][0] + static_cast<int32_t>(std::llround(dx * 1048576.0));
  words[10] = job.trans[r][1] + static_cast<int32_t>(std::llround(dy * 1048576.0));
  words[11] = job.trans[r][2];
  return words;
}

// STRIP_ROWS is raised to STRIP_MIN of the build where it lies below
void set_strips(Job &job, int strip_log2, double yaw_step, double pitch_step, double shift_step) {
  fdb::BuildParams build;
  build.band = g_band;
  build.depth_bits = g_depth_bits;
  job.strip_log2 = std::max(strip_log2, static_cast<int>(std::log2(fdb::strip_min(build))));
  for (int r = 0; r < 2; ++r) {
    job.poses[r].clear();
    for (int k = 0; k < strip_count(job); ++k)
      job.poses[r].push_back(turned_pose(job, r, yaw_step * k, pitch_step * k, shift_step * k,
                                         -0.5 * shift_step * k));
  }
}

void add_strip_jobs(std::mt19937 &rng) {
  const double degree = kPi / 180.0;

  // table equal to the job's poses, two strips
  {
    Job job = g_jobs.at(3);
    set_strips(job, 7, 0.0, 0.0, 0.0);
    g_jobs.push_back(job);
  }
  // rolling yaw and pitch, several strips per frame
  for (int n = 0; n < 3; ++n) {
    Job job = random_job(rng, 256, 256, 100.0, 8000.0);
    set_strips(job, 6, 0.4 * degree, -0.2 * degree, 0.3);
    g_jobs.push_back(job);
  }
  // a failed burst in the second table, strips 4 to 7 of reference 1
  {
    Job job = random_job(rng, 256, 1024, 150.0, 9000.0);
    set_strips(job, 7, -0.3 * degree, 0.25 * degree, -0.4);
    job.failed[1].push_back(1);
    g_jobs.push_back(job);
  }
  // first burst of reference 0 failed, and a last strip longer than STRIP_ROWS
  {
    Job job = random_job(rng, 256, 224, 90.0, 6000.0);
    set_strips(job, 6, 0.5 * degree, 0.0, 0.2);
    job.failed[0].push_back(0);
    g_jobs.push_back(job);
  }
  // fast pitch that pushes the later strips beyond the band
  {
    Job job = g_jobs.at(4);
    set_strips(job, 6, 0.0, 0.6 * degree, 0.0);
    g_jobs.push_back(job);
  }
  // one strip covering the whole frame
  {
    Job job = random_job(rng, 256, 192, 120.0, 5000.0);
    set_strips(job, 8, 0.2 * degree, 0.1 * degree, 0.1);
    g_jobs.push_back(job);
  }
}

void build_jobs() {
  std::mt19937 rng(20261220);
  const Rot id = rotation(0, 0, 0);
  g_jobs.clear();

  // identity: eye 0 is reference 0 and eye 1 is reference 1
  {
    Job job = base_job(256, 256, 64.0, 65535.0);
    set_camera(job, 0, 256.0, 128.0, 128.0, id, 0.0, 0.0, 0.0);
    set_camera(job, 1, 256.0, 128.0, 128.0, id, 40.0, 0.0, 0.0);
    set_camera(job, 2, 256.0, 128.0, 128.0, id, 0.0, 0.0, 0.0);
    set_camera(job, 3, 256.0, 128.0, 128.0, id, 40.0, 0.0, 0.0);
    g_jobs.push_back(job);
  }
  // pure rotation about a shared centre
  {
    Job job = base_job(256, 256, 100.0, 10000.0);
    set_camera(job, 0, 230.0, 120.5, 131.25, rotation(0.05, -0.1, 0.02), 5.0, -3.0, 1.0);
    set_camera(job, 1, 260.0, 128.0, 128.0, rotation(-0.1, 0.08, 0.0), 5.0, -3.0, 1.0);
    set_camera(job, 2, 250.0, 127.0, 125.0, rotation(0.1, 0.1, -0.05), 5.0, -3.0, 1.0);
    set_camera(job, 3, 240.0, 130.0, 129.0, rotation(0.0, -0.17, 0.1), 5.0, -3.0, 1.0);
    g_jobs.push_back(job);
  }
  // both references on the eye centre
  {
    Job job = base_job(256, 256, 200.0, 5000.0);
    set_camera(job, 0, 256.0, 128.0, 128.0, rotation(0.01, 0.0, 0.0), 12.0, 0.0, 0.0);
    set_camera(job, 1, 256.0, 128.0, 128.0, rotation(0.0, 0.02, 0.0), 12.0, 0.0, 0.0);
    set_camera(job, 2, 256.0, 128.0, 128.0, id, 12.0, 0.0, 0.0);
    set_camera(job, 3, 256.0, 128.0, 128.0, id, -30.0, 0.0, 0.0);
    g_jobs.push_back(job);
  }
  // pitch with vertical offset, largest displacement inside the side columns
  {
    Job job = base_job(256, 256, 64.0, 20000.0);
    const Rot pitch = rotation(0.8 * kPi / 180.0, 0.0, 0.0);
    set_camera(job, 0, 300.0, 128.0, 128.0, id, 0.0, 0.0, 0.0);
    set_camera(job, 1, 300.0, 128.0, 128.0, id, 30.0, 0.0, 0.0);
    set_camera(job, 2, 300.0, 128.0, 128.0, pitch, 0.0, 10.0, 0.0);
    set_camera(job, 3, 300.0, 128.0, 128.0, pitch, 30.0, -10.0, 5.0);
    g_jobs.push_back(job);
  }
  // vertical shift of exactly BAND rows and one more
  for (int extra = 0; extra < 2; ++extra) {
    Job job = base_job(256, 256, 64.0, 65535.0);
    const double ty = (g_band + extra) * 64.0 / 1024.0;
    set_camera(job, 0, 1024.0, 128.0, 128.0, id, 0.0, 0.0, 0.0);
    set_camera(job, 1, 1024.0, 128.0, 128.0, id, 0.0, 0.0, 0.0);
    set_camera(job, 2, 1024.0, 128.0, 128.0, id, 0.0, ty, 0.0);
    set_camera(job, 3, 1024.0, 128.0, 128.0, id, 0.0, -ty, 0.0);
    g_jobs.push_back(job);
  }
  // near and far extremes
  g_jobs.push_back(random_job(rng, 256, 256, 64.0, 65535.0));
  g_jobs.push_back(random_job(rng, 256, 256, 64.0, 65.0));
  g_jobs.push_back(random_job(rng, 256, 256, 65534.0, 65535.0));
  // full frame size
  g_jobs.push_back(random_job(rng, 2048, 2048, 100.0, 20000.0));
  // random poses within +-10 degrees and +-40 mm
  std::uniform_real_distribution<double> near_pick(64.0, 1000.0);
  for (int n = 0; n < 14; ++n) {
    const double near_mm = near_pick(rng);
    g_jobs.push_back(random_job(rng, 256, 192, near_mm, near_mm * 40.0));
  }
  add_strip_jobs(rng);
}

std::mt19937 g_pos_rng(7);

}  // namespace

// ============================================================================
// DPI
// ============================================================================
extern "C" int xfm_setup(int depth_bits, int band) {
  g_depth_bits = depth_bits;
  g_band = band;
  build_jobs();
  return static_cast<int>(g_jobs.size());
}

extern "C" int xfm_job_field(int index, int field) {
  const Job &job = g_jobs.at(static_cast<size_t>(index));
  if (field >= 64) {
    switch (field) {
      case 64: return static_cast<int>(job.near_mm);
      case 65: return static_cast<int>(job.far_mm);
      case 66: return static_cast<int>(job.width);
      default: return static_cast<int>(job.height);
    }
  }
  const int c = field >> 4;
  const int f = field & 15;
  if (f == 0) return static_cast<int>(job.fx[c]);
  if (f == 1) return static_cast<int>(job.fy[c]);
  if (f == 2) return static_cast<int>(job.cx[c]);
  if (f == 3) return static_cast<int>(job.cy[c]);
  if (f < 13) return job.rot[c][f - 4];
  return job.trans[c][f - 13];
}

extern "C" void xfm_put_entry(int kind, int map, int entry, long long value) {
  switch (kind) {
    case 0: g_dut.fwd[map].h0[entry] = value; break;
    case 1: g_dut.fwd[map].h1[entry] = value; break;
    case 2: g_dut.rev[map].h0[entry] = value; break;
    case 3: g_dut.rev[map].h1[entry] = value; break;
    case 4: g_dut.c0[map] = value; break;
    default: g_dut.c1[map] = value; break;
  }
}

extern "C" void xfm_put_misc(long long g, int weight0, int weight1, int dir_left, int bound0,
                             int bound1, int bound2, int bound3, int pose_flag) {
  g_dut.g = g;
  g_dut.weight[0] = weight0;
  g_dut.weight[1] = weight1;
  for (int k = 0; k < 4; ++k) g_dut.dir_left[k] = (dir_left >> k) & 1;
  g_dut.bound[0] = bound0;
  g_dut.bound[1] = bound1;
  g_dut.bound[2] = bound2;
  g_dut.bound[3] = bound3;
  g_dut.pose_flag = pose_flag;
}

// Compares the bank just read out with the reference of job index and runs
// the position and bound checks on it. Returns the failures of this job.
extern "C" int xfm_check(int index) {
  const int before = g_failures;
  const Job &job = g_jobs.at(static_cast<size_t>(index));
  Bank want;
  Exact exact;
  reference(job, want, exact);
  compare(index, want);
  check_positions(index, job, g_dut, g_pos_rng);
  check_bound(index, job, g_dut);
  if (index == 0) {
    // identity: maps 0 and 3 forward and reverse are the identity
    const int64_t one_xy = int64_t{1} << 28, one_w = int64_t{1} << 44;
    const int64_t ident[9] = {one_xy, 0, 0, 0, one_xy, 0, 0, 0, one_w};
    const int maps[2] = {0, 3};
    for (int m : maps) {
      for (int k = 0; k < 9; ++k) {
        ++g_checks;
        if (g_dut.fwd[m].h0[k] != ident[k] || g_dut.fwd[m].h1[k] != 0) fail("identity fwd", index, 9 * m + k, g_dut.fwd[m].h0[k], ident[k]);
        if (g_dut.rev[m].h0[k] != ident[k] || g_dut.rev[m].h1[k] != 0) fail("identity rev", index, 9 * m + k, g_dut.rev[m].h0[k], ident[k]);
      }
    }
  }
  if (index == 1) {
    // pure rotation: every increment is zero
    for (int m = 0; m < 4; ++m) {
      for (int k = 0; k < 9; ++k) {
        ++g_checks;
        if (g_dut.fwd[m].h1[k] != 0 || g_dut.rev[m].h1[k] != 0) fail("rotation increment", index, 9 * m + k, 1, 0);
      }
      ++g_checks;
      if (g_dut.c1[m] != 0) fail("rotation c1", index, m, g_dut.c1[m], 0);
    }
  }
  return g_failures - before;
}

// ============================================================================
// DPI, strips
// ============================================================================
namespace {

// Model job with the strip fields and pose tables of job index
fdb::Job model_job(const Job &job) {
  fdb::Job out;
  for (int c = 0; c < 4; ++c) {
    out.cam[c].fx = job.fx[c];
    out.cam[c].fy = job.fy[c];
    out.cam[c].cx = job.cx[c];
    out.cam[c].cy = job.cy[c];
    for (int k = 0; k < 9; ++k) out.cam[c].rot[k] = static_cast<uint32_t>(job.rot[c][k]);
    for (int k = 0; k < 3; ++k) out.cam[c].trans[k] = static_cast<uint32_t>(job.trans[c][k]);
  }
  out.near_mm = job.near_mm;
  out.far_mm = job.far_mm;
  out.width = job.width;
  out.height = job.height;
  if (job.strip_log2 != 0) {
    out.strip_en = 1;
    out.strip_rows = 1u << job.strip_log2;
    for (int r = 0; r < 2; ++r) {
      std::vector<fdb::PoseRegs> poses;
      for (const auto &words : job.poses[r]) {
        fdb::PoseRegs pose;
        for (int k = 0; k < 9; ++k) pose.rot[k] = static_cast<uint32_t>(words[k]);
        for (int k = 0; k < 3; ++k) pose.trans[k] = static_cast<uint32_t>(words[9 + k]);
        poses.push_back(pose);
      }
      out.pose_table[r] = fdb::pose_table_of(poses);
      out.pose_errors[r] = job.failed[r];
    }
  }
  return out;
}

bool entry_failed(const Job &job, int r, int strip) {
  const int burst = strip / 4;
  return std::find(job.failed[r].begin(), job.failed[r].end(), burst) != job.failed[r].end();
}

// The job as the strip sees it: the reference poses of the strip's entries
Job strip_view(const Job &job, int strip) {
  Job out = job;
  if (job.strip_log2 == 0) return out;
  for (int r = 0; r < 2; ++r) {
    if (entry_failed(job, r, strip)) continue;
    const std::vector<int32_t> &words = job.poses[r].at(static_cast<size_t>(strip));
    for (int k = 0; k < 9; ++k) out.rot[r][k] = words[k];
    for (int k = 0; k < 3; ++k) out.trans[r][k] = words[9 + k];
  }
  return out;
}

}  // namespace

extern "C" int xfm_job_strip_log2(int index) {
  return g_jobs.at(static_cast<size_t>(index)).strip_log2;
}

extern "C" int xfm_pose_word(int index, int ref, int strip, int word) {
  const Job &job = g_jobs.at(static_cast<size_t>(index));
  if (word >= 12) return 0;
  return job.poses[ref].at(static_cast<size_t>(strip))[static_cast<size_t>(word)];
}

extern "C" int xfm_pose_failed(int index, int ref, int burst) {
  const Job &job = g_jobs.at(static_cast<size_t>(index));
  return entry_failed(job, ref, 4 * burst) ? 1 : 0;
}

// Compares the frame-level results just put with the reference of the job
extern "C" int xfm_check_frame(int index) {
  const int before = g_failures;
  Bank want;
  Exact exact;
  reference(g_jobs.at(static_cast<size_t>(index)), want, exact);
  compare_frame(index, want);
  return g_failures - before;
}

// Compares the strip just put with the model's transform generator and with
// the reference of this testbench, and runs the position and bound checks
extern "C" int xfm_check_strip(int index, int strip) {
  const int before = g_failures;
  const Job &job = g_jobs.at(static_cast<size_t>(index));
  fdb::BuildParams build;
  build.band = g_band;
  build.depth_bits = g_depth_bits;
  const std::vector<fdb::Bank> model = fdb::generate_strips(model_job(job), build);
  if (strip >= static_cast<int>(model.size())) {
    fail("strip beyond the model's strips", index, strip, strip, static_cast<long long>(model.size()));
    return g_failures - before;
  }
  const fdb::Bank &m = model[static_cast<size_t>(strip)];
  Bank want{};
  for (int k = 0; k < 4; ++k) {
    for (int e = 0; e < 9; ++e) {
      want.fwd[k].h0[e] = m.fwd[k].h0[e];
      want.fwd[k].h1[e] = m.fwd[k].h1[e];
      want.rev[k].h0[e] = m.rev[k].h0[e];
      want.rev[k].h1[e] = m.rev[k].h1[e];
    }
    want.c0[k] = m.c0[k];
    want.c1[k] = m.c1[k];
    want.bound[k] = static_cast<int>(m.bound[k]);
  }
  want.pose_flag = m.pose_flag ? 1 : 0;
  compare_strip(index, want);

  const Job view = strip_view(job, strip);
  Bank own;
  Exact exact;
  reference(view, own, exact);
  compare_strip(index, own);
  check_positions(index, view, g_dut, g_pos_rng);
  check_bound(index, view, g_dut);
  return g_failures - before;
}

extern "C" void xfm_report(void) {
  std::printf("xfm: %ld positions checked, worst error %.6f px\n", g_positions, g_worst_pos);
  std::printf("xfm: bound minus scanned maximum at most %.4f rows, %d bounds saturated\n",
              g_worst_slack, g_saturated);
  std::printf("xfm: %d field comparisons\n", g_checks);
}

extern "C" int xfm_failures(void) { return g_failures; }
