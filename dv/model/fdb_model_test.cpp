// ============================================================================
// fdb_model_test.cpp : self-tests of the reference model
// ============================================================================

#include "fdb_internal.h"

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <functional>
#include <random>
#include <string>
#include <vector>

namespace {

int passed = 0;
int failed = 0;

void check(bool ok, const char* name, const char* format, ...) {
  char text[512];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  std::printf("%s %s: %s\n", ok ? "PASS" : "FAIL", name, text);
  (ok ? passed : failed)++;
}

// ============================================================================
// Case folders
// ============================================================================
struct Case {
  bool loaded = false;
  fdb::Job job;
  fdb::RefFrame ref[2];
  std::vector<uint16_t> truth[2];
  int width = 0;
  int height = 0;
};

Case load_case(const std::string& folder, int index = 0) {
  Case c;
  const std::string tag = std::to_string(index);
  std::string error;
  if (!fdb::read_job(folder + "/job" + tag + ".txt", c.job, error)) {
    std::printf("cannot load %s: %s\n", folder.c_str(), error.c_str());
    return c;
  }
  if (!fdb::read_poses(folder, index, c.job, error)) {
    std::printf("cannot load %s: %s\n", folder.c_str(), error.c_str());
    return c;
  }
  c.width = int(c.job.width);
  c.height = int(c.job.height);
  const size_t luma = size_t(c.width) * c.height;
  const size_t chroma = size_t(c.width) * (c.height / 2);
  bool ok = true;
  for (int r = 0; r < 2; ++r) {
    const std::string stem = folder + "/r" + tag + "_" + std::to_string(r);
    ok = ok && fdb::read_plane(stem + "_y.raw", luma, c.ref[r].luma);
    ok = ok && fdb::read_plane(stem + "_c.raw", chroma, c.ref[r].chroma);
    ok = ok && fdb::read_plane(stem + "_d.raw", luma, c.ref[r].depth);
    ok = ok && fdb::read_plane(folder + "/t" + tag + "_" + std::to_string(r) + "_y.raw", luma,
                               c.truth[r]);
  }
  c.loaded = ok;
  if (!ok) std::printf("cannot load planes of %s\n", folder.c_str());
  return c;
}

// ============================================================================
// Random jobs in the operating range
// ============================================================================
uint32_t to_reg(double value, int frac) { return uint32_t(int64_t(std::llround(std::ldexp(value, frac)))); }

void set_pose(fdb::CameraRegs& cam, double yaw, double pitch, double roll, const double t[3]) {
  const double a = yaw * M_PI / 180, b = pitch * M_PI / 180, c = roll * M_PI / 180;
  const double ry[9] = {cos(a), 0, sin(a), 0, 1, 0, -sin(a), 0, cos(a)};
  const double rx[9] = {1, 0, 0, 0, cos(b), -sin(b), 0, sin(b), cos(b)};
  const double rz[9] = {cos(c), -sin(c), 0, sin(c), cos(c), 0, 0, 0, 1};
  double tmp[9], rot[9];
  for (int i = 0; i < 3; ++i)
    for (int j = 0; j < 3; ++j) {
      tmp[3 * i + j] = 0;
      for (int k = 0; k < 3; ++k) tmp[3 * i + j] += ry[3 * i + k] * rx[3 * k + j];
    }
  for (int i = 0; i < 3; ++i)
    for (int j = 0; j < 3; ++j) {
      rot[3 * i + j] = 0;
      for (int k = 0; k < 3; ++k) rot[3 * i + j] += tmp[3 * i + k] * rz[3 * k + j];
    }
  for (int k = 0; k < 9; ++k) cam.rot[k] = to_reg(rot[k], 30);
  for (int k = 0; k < 3; ++k) cam.trans[k] = to_reg(t[k], 20);
}

fdb::Job random_job(std::mt19937_64& rng, int width, int height) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  const auto span = [&](double lo, double hi) { return lo + (hi - lo) * unit(rng); };
  fdb::Job job;
  job.width = uint32_t(width);
  job.height = uint32_t(height);
  const double focal = span(0.6, 1.5) * std::max(width, height);
  for (int c = 0; c < 4; ++c) {
    fdb::CameraRegs& cam = job.cam[c];
    cam.fx = to_reg(focal * span(0.98, 1.02), 16);
    cam.fy = to_reg(focal * span(0.98, 1.02), 16);
    cam.cx = to_reg(width * span(0.4, 0.6), 16);
    cam.cy = to_reg(height * span(0.4, 0.6), 16);
    const double t[3] = {span(-40, 40), span(-40, 40), span(-40, 40)};
    set_pose(cam, span(-10, 10), span(-10, 10), span(-10, 10), t);
  }
  const double near_mm = span(64, 2000);
  job.near_mm = to_reg(near_mm, 16);
  job.far_mm = to_reg(std::min(65535.0, near_mm * span(1.5, 60.0)), 16);
  job.expand = 1;
  job.narrow = 4;
  return job;
}

// Largest vertical displacement of the four forward maps over every source
// pixel at the farthest and nearest code
double largest_shift(const fdb::Geometry& geometry, int width, int height,
                     const fdb::BuildParams& build) {
  const int code_max = (1 << build.depth_bits) - 1;
  double brute = 0.0;
  for (int f = 0; f < 4; ++f)
    for (int s = 0; s < height; ++s)
      for (int x = 0; x < width; ++x)
        for (int code : {1, code_max}) {
          const fdb::PosDouble pos = geometry.forward(f / 2, f % 2, x, s, code);
          if (pos.ok) brute = std::max(brute, std::fabs(pos.v - s));
        }
  return brute;
}

// ============================================================================
// Checks
// ============================================================================
void test_recip() {
  const bool seeds = fdb::recip_seed(0) == 65504 && fdb::recip_seed(1023) == 32776;
  check(seeds, "recip_seed", "SEED[0] %u SEED[1023] %u", fdb::recip_seed(0),
        fdb::recip_seed(1023));

  std::mt19937_64 rng(7);
  double worst = 0.0;
  for (int k = 0; k < 200000; ++k) {
    const uint64_t x = (rng() >> 16) | 1;
    const fdb::Recip rc = fdb::recip_fixed(x);
    const double approx = std::ldexp(double(rc.r), 44 - rc.p - 30);
    const double exact = std::ldexp(1.0, 44) / double(x);
    worst = std::max(worst, std::fabs(approx / exact - 1.0));
  }
  // One Newton-Raphson step squares the 2^-11 error of the seed table
  check(worst < std::ldexp(1.0, -21), "recip_accuracy", "worst relative error 2^%.2f",
        std::log2(worst));
}

void test_identity(const std::string& scenes, const fdb::BuildParams& build) {
  const Case c = load_case(scenes + "/identity");
  if (!c.loaded) {
    check(false, "identity", "scene missing");
    return;
  }
  const fdb::Result res = fdb::run_frame(c.job, c.ref, build);
  const fdb::Map& map = res.bank.fwd[0];
  const bool table = map.h0[0] == (int64_t(1) << 28) && map.h0[4] == (int64_t(1) << 28) &&
                     map.h0[8] == (int64_t(1) << 44) && map.h0[1] == 0 && map.h0[2] == 0 &&
                     map.h0[3] == 0 && map.h0[5] == 0 && map.h0[6] == 0 && map.h0[7] == 0 &&
                     std::all_of(map.h1, map.h1 + 9, [](int64_t v) { return v == 0; });
  check(table, "identity_table", "forward map of reference 0 to eye 0 is the exact identity");
  size_t luma_diff = 0, chroma_diff = 0;
  for (size_t i = 0; i < c.ref[0].luma.size(); ++i) luma_diff += res.eye[0].luma[i] != c.ref[0].luma[i];
  for (size_t i = 0; i < c.ref[0].chroma.size(); ++i)
    chroma_diff += res.eye[0].chroma[i] != c.ref[0].chroma[i];
  size_t invalid = 0;
  for (uint16_t d : c.ref[0].depth) invalid += d == 0;
  check(luma_diff == 0 && chroma_diff == 0 && invalid == 0, "identity_bit_exact",
        "eye 0 differs from reference 0 in %zu luma and %zu chroma samples (%zu invalid codes)",
        luma_diff, chroma_diff, invalid);
}

void test_rotation(const std::string& scenes, const fdb::BuildParams& build) {
  const Case c = load_case(scenes + "/rotation");
  if (!c.loaded) {
    check(false, "rotation", "scene missing");
    return;
  }
  const fdb::Bank bank = fdb::generate_bank(c.job, build);
  const fdb::Geometry geometry(c.job, build);
  const int code_max = (1 << build.depth_bits) - 1;
  const fdb::Map* maps[2] = {&bank.fwd[0], &bank.rev[0]};
  bool zero_step = true;
  for (const fdb::Map* map : maps)
    for (int k = 0; k < 9; ++k) zero_step = zero_step && map->h1[k] == 0;
  check(zero_step, "rotation_zero_increment", "H1 of reference 0 to eye 0 and back is zero");

  int fixed_diff = 0, checked = 0;
  double double_diff = 0.0;
  for (int y = 0; y < c.height; y += 7)
    for (int x = 0; x < c.width; x += 5) {
      for (int m = 0; m < 2; ++m) {
        const fdb::ProjFixed base = fdb::project_fixed(*maps[m], x, y, 1);
        const fdb::PosDouble dbase = m == 0 ? geometry.forward(0, 0, x, y, 1)
                                            : geometry.reverse(0, 0, x, y, 1);
        for (int code = 2; code <= code_max; code += 37) {
          const fdb::ProjFixed pos = fdb::project_fixed(*maps[m], x, y, code);
          const fdb::PosDouble dpos = m == 0 ? geometry.forward(0, 0, x, y, code)
                                             : geometry.reverse(0, 0, x, y, code);
          fixed_diff += pos.ok != base.ok || pos.u != base.u || pos.v != base.v;
          double_diff = std::max({double_diff, std::fabs(dpos.u - dbase.u),
                                  std::fabs(dpos.v - dbase.v)});
          ++checked;
        }
      }
    }
  check(fixed_diff == 0, "rotation_code_independent_fixed", "%d of %d positions depend on the code",
        fixed_diff, checked);
  check(double_diff < 1e-6, "rotation_code_independent_double", "largest spread %.3g px",
        double_diff);
}

// Fixed positions of random pixels and codes of a bank against its double
// geometry, forward and reverse maps in turn
struct PositionTally {
  long compared = 0;
  long over = 0;
  long ok_mismatch = 0;
  double worst = 0.0;
  std::string where;
};

void sample_positions(std::mt19937_64& rng, const fdb::Bank& bank, const fdb::Geometry& geometry,
                      int width, int height, int depth_bits, int samples, PositionTally& tally) {
  const int code_max = (1 << depth_bits) - 1;
  for (int k = 0; k < samples; ++k) {
    const int x = int(rng() % width);
    const int y = int(rng() % height);
    const int code = 1 + int(rng() % code_max);
    const int a = int(rng() % 2), b = int(rng() % 2);
    const bool forward = (k % 2) == 0;
    const fdb::ProjFixed pos =
        fdb::project_fixed(forward ? bank.fwd[2 * a + b] : bank.rev[2 * a + b], x, y, code);
    const fdb::PosDouble ref =
        forward ? geometry.forward(a, b, x, y, code) : geometry.reverse(a, b, x, y, code);
    // Positions far outside the frame are dropped or clamped, so only
    // those within one frame size of it are held to the target.
    if (!ref.ok || ref.u < -width || ref.u > 2.0 * width || ref.v < -height ||
        ref.v > 2.0 * height)
      continue;
    if (!pos.ok) {
      ++tally.ok_mismatch;
      continue;
    }
    const double err = std::max(std::fabs(pos.u / 256.0 - ref.u), std::fabs(pos.v / 256.0 - ref.v));
    ++tally.compared;
    if (err > 1.0 / 32) ++tally.over;
    if (err > tally.worst) {
      tally.worst = err;
      char where[160];
      std::snprintf(where, sizeof where, "%s map %d, %dx%d, pixel (%d, %d), code %d",
                    forward ? "forward" : "reverse", 2 * a + b, width, height, x, y, code);
      tally.where = where;
    }
  }
}

void test_positions(const fdb::BuildParams& base_build) {
  std::mt19937_64 rng(2026);
  PositionTally tally;
  for (int trial = 0; trial < 300; ++trial) {
    fdb::BuildParams build = base_build;
    // Every third job is the default build at full size
    const bool full = (trial % 3) == 0;
    build.depth_bits = full ? 12 : 8 + int(rng() % 5);
    const int width = full ? 2048 : 64 * (1 + int(rng() % 32));
    const int height = full ? 2048 : 2 * (1 + int(rng() % 1024));
    const fdb::Job job = random_job(rng, width, height);
    sample_positions(rng, fdb::generate_bank(job, build), fdb::Geometry(job, build), width, height,
                     build.depth_bits, 4000, tally);
  }
  check(tally.over == 0 && tally.ok_mismatch == 0 && tally.compared > 100000, "positions_1_32",
        "%ld positions, %ld beyond 1/32 px, %ld not projected, worst %.5f px at %s", tally.compared,
        tally.over, tally.ok_mismatch, tally.worst, tally.where.c_str());
}

void test_half_pixel(const fdb::BuildParams& build) {
  // This W entry (mantissa 0x49249224, about 8/7) has a reciprocal of exactly
  // 7 * 2^27, so Xt = 12 puts the product exactly on 10.5 pixels, and one unit
  // of Xt either side stays inside the rounding of u.
  const int64_t w_entry = int64_t(0x49249224) << 14;
  const int64_t xt_half = int64_t(3) << 18;
  const int32_t u_half = 21 << (fdb::POS_FRAC - 1);
  const int width = 16, height = 16, source_row = 10;

  struct Tie {
    const char* name;
    int64_t xt;
    int pixel;
  };
  const Tie ties[3] = {
      {"below", xt_half - 1, 10}, {"exact", xt_half, 11}, {"above", xt_half + 1, 11}};

  std::vector<uint16_t> depth(size_t(width) * height, 0);
  depth[size_t(source_row) * width] = 1;
  int wrong = 0;
  std::string seen;
  for (const Tie& tie : ties) {
    fdb::Map map;
    map.h0[2] = tie.xt << 12;
    map.h0[5] = tie.xt << 12;
    map.h0[8] = w_entry;
    const fdb::ProjFixed pos = fdb::project_fixed(map, 0, source_row, 1);
    uint64_t drops = 0;
    const auto target = fdb::forward_warp(map, depth, width, height, build.band, drops);
    const size_t hits = size_t(std::count(target.begin(), target.end(), uint16_t(1)));
    const bool landed = hits == 1 && target[size_t(tie.pixel) * width + tie.pixel] == 1;
    wrong += !(pos.ok && pos.u == u_half && pos.v == u_half && pos.tx == tie.pixel &&
               pos.ty == tie.pixel && landed);

    char text[96];
    std::snprintf(text, sizeof text, "%s%s u %d to (%d, %d)", seen.empty() ? "" : ", ", tie.name,
                  pos.u, pos.tx, pos.ty);
    seen += text;
  }
  check(wrong == 0, "half_pixel_tie", "%s, expected 10, 11 and 11 from u %d", seen.c_str(), u_half);
}

// Every job of the scenes that the target and border checks read, given to
// visit with its scene name and job number. Returns the scenes that failed to
// load.
template <typename Visit>
int for_each_scene_job(const std::string& scenes, Visit visit) {
  int missing = 0;
  for (const char* scene : {"general", "multiframe", "rotation", "band_edge", "invalid_row"}) {
    const std::string folder = scenes + "/" + scene;
    for (int j = 0;; ++j) {
      if (j > 0 && !std::ifstream(folder + "/job" + std::to_string(j) + ".txt")) break;
      const Case c = load_case(folder, j);
      if (!c.loaded) {
        ++missing;
        break;
      }
      visit(scene, j, c);
    }
  }
  return missing;
}

// A target pixel may differ from the double path's only where the exact
// position lies within the position error bound of a half-pixel boundary.
void test_target_pixels(const std::string& scenes, const fdb::BuildParams& build) {
  const double bound = 0.0136;
  long sources = 0, differ = 0, differ_from_u = 0, far = 0;
  double farthest = 0.0;
  const int missing = for_each_scene_job(scenes, [&](const char*, int, const Case& c) {
    const fdb::Bank bank = fdb::generate_bank(c.job, build);
    const fdb::Geometry geometry(c.job, build);
    for (int f = 0; f < 4; ++f)
      for (int s = 0; s < c.height; ++s)
        for (int x = 0; x < c.width; ++x) {
          const int code = c.ref[f / 2].depth[size_t(s) * c.width + x];
          if (code == 0) continue;
          const fdb::ProjFixed pos = fdb::project_fixed(bank.fwd[f], x, s, code);
          const fdb::PosDouble ref = geometry.forward(f / 2, f % 2, x, s, code);
          if (!pos.ok || !ref.ok) continue;
          const double nearest_x = std::floor(ref.u + 0.5), nearest_y = std::floor(ref.v + 0.5);
          if (nearest_x < 0 || nearest_x >= c.width || nearest_y < 0 || nearest_y >= c.height)
            continue;
          ++sources;
          differ_from_u += (pos.u + 128) >> 8 != nearest_x || (pos.v + 128) >> 8 != nearest_y;
          if (pos.tx == nearest_x && pos.ty == nearest_y) continue;
          ++differ;
          double distance = 0.0;
          if (pos.tx != nearest_x) distance = std::fabs(ref.u - std::floor(ref.u) - 0.5);
          if (pos.ty != nearest_y)
            distance = std::max(distance, std::fabs(ref.v - std::floor(ref.v) - 0.5));
          farthest = std::max(farthest, distance);
          far += distance > bound;
        }
  });
  check(missing == 0 && sources > 0 && far == 0, "target_pixels",
        "%ld of %ld sources take another target pixel than the double path (%ld if rounded from "
        "u), farthest %.5f px from a half pixel, %d scenes missing",
        differ, sources, differ_from_u, farthest, missing);
}

void test_bound(const fdb::BuildParams& base_build) {
  std::mt19937_64 rng(99);
  int bad = 0, flags = 0, jobs = 0;
  double worst_gap = 0.0;
  for (int trial = 0; trial < 24; ++trial) {
    fdb::BuildParams build = base_build;
    build.depth_bits = (trial % 2) ? 8 : 12;
    const int width = 64 * (1 + int(rng() % 4));
    const int height = 2 * (16 + int(rng() % 112));
    const fdb::Job job = random_job(rng, width, height);
    const fdb::Bank bank = fdb::generate_bank(job, build);
    const fdb::Geometry geometry(job, build);
    const int code_max = (1 << build.depth_bits) - 1;
    bool any_over = false;
    for (int f = 0; f < 4; ++f) {
      double brute = 0.0;
      for (int s = 0; s < height; ++s)
        for (int x = 0; x < width; ++x)
          for (int code : {1, code_max}) {
            const fdb::PosDouble pos = geometry.forward(f / 2, f % 2, x, s, code);
            if (pos.ok) brute = std::max(brute, std::fabs(pos.v - s));
          }
      const double gap = double(bank.bound[f]) - brute;
      worst_gap = std::max(worst_gap, gap);
      if (gap < -1e-6 || gap > 1.0 + 1e-6) ++bad;
      any_over = any_over || std::ceil(brute - 1e-9) > build.band;
    }
    flags += any_over != bank.pose_flag;
    ++jobs;
  }
  check(bad == 0 && flags == 0, "bound", "%d jobs, %d bounds off the brute-force maximum, %d pose "
        "flags wrong, largest excess %.3f rows", jobs, bad, flags, worst_gap);
}

void test_ztest(const std::string& scenes, const fdb::BuildParams& build) {
  const Case c = load_case(scenes + "/general");
  if (!c.loaded) {
    check(false, "ztest_order", "scene missing");
    return;
  }
  const fdb::Bank bank = fdb::generate_bank(c.job, build);
  const size_t count = size_t(c.width) * c.height;
  std::vector<uint32_t> order(count);
  for (size_t i = 0; i < count; ++i) order[i] = uint32_t(i);
  std::mt19937_64 rng(5);
  int mismatches = 0, runs = 0;
  long collisions = 0;
  for (int f = 0; f < 4; ++f) {
    uint64_t raster_drops = 0;
    const auto raster = fdb::forward_warp(bank.fwd[f], c.ref[f / 2].depth, c.width, c.height,
                                          build.band, raster_drops);

    // Brute force: the largest code among all sources that land on a target
    std::vector<std::vector<uint16_t>> lists(count);
    for (size_t i = 0; i < count; ++i) {
      const int code = c.ref[f / 2].depth[i];
      const int x = int(i % c.width), s = int(i / c.width);
      const fdb::ProjFixed pos = fdb::project_fixed(bank.fwd[f], x, s, code);
      if (code == 0 || !pos.ok) continue;
      const int tx = pos.tx, ty = pos.ty;
      if (tx < 0 || tx >= c.width || ty < 0 || ty >= c.height || std::abs(ty - s) > build.band)
        continue;
      lists[size_t(ty) * c.width + tx].push_back(uint16_t(code));
    }
    std::vector<uint16_t> brute(count, 0);
    for (size_t i = 0; i < count; ++i) {
      for (uint16_t v : lists[i]) brute[i] = std::max(brute[i], v);
      collisions += lists[i].size() > 1 &&
                    *std::min_element(lists[i].begin(), lists[i].end()) != brute[i];
    }
    mismatches += raster != brute;
    ++runs;

    for (int k = 0; k < 3; ++k) {
      if (k == 0)
        std::reverse(order.begin(), order.end());
      else
        std::shuffle(order.begin(), order.end(), rng);
      uint64_t drops = 0;
      const auto shuffled = fdb::forward_warp(bank.fwd[f], c.ref[f / 2].depth, c.width, c.height,
                                              build.band, drops, order);
      mismatches += shuffled != raster || drops != raster_drops;
      ++runs;
    }
  }
  check(mismatches == 0 && collisions > 0, "ztest_order",
        "%d of %d warps differ from raster order or brute force, %ld targets hit by several codes",
        mismatches, runs, collisions);
}

void test_band_edge(const std::string& scenes, const fdb::BuildParams& build) {
  const Case c = load_case(scenes + "/band_edge");
  if (!c.loaded) {
    check(false, "band_edge", "scene missing");
    return;
  }
  const fdb::Bank bank = fdb::generate_bank(c.job, build);
  uint64_t drops_raster = 0;
  for (int f = 0; f < 4; ++f)
    fdb::forward_warp(bank.fwd[f], c.ref[f / 2].depth, c.width, c.height, build.band, drops_raster);

  // Exactly BAND rows is kept and BAND + 1 dropped; the double path counts the same drops
  const fdb::Geometry geometry(c.job, build);
  uint64_t double_drops = 0;
  int at_band = 0, over_band = 0;
  for (int f = 0; f < 4; ++f)
    for (int s = 0; s < c.height; ++s)
      for (int x = 0; x < c.width; ++x) {
        const int code = c.ref[f / 2].depth[size_t(s) * c.width + x];
        if (code == 0) continue;
        const fdb::PosDouble pos = geometry.forward(f / 2, f % 2, x, s, code);
        if (!pos.ok) continue;
        const int tx = int(std::floor(pos.u + 0.5)), ty = int(std::floor(pos.v + 0.5));
        if (tx < 0 || tx >= c.width || ty < 0 || ty >= c.height) continue;
        const int shift = std::abs(ty - s);
        at_band += shift == build.band;
        over_band += shift == build.band + 1;
        double_drops += shift > build.band;
      }
  check(at_band > 0 && over_band > 0 && double_drops == drops_raster && bank.pose_flag,
        "band_edge", "%d sources at exactly %d rows, %d at %d rows, drops fixed %llu double %llu, "
        "pose %d", at_band, build.band, over_band, build.band + 1,
        (unsigned long long)drops_raster, (unsigned long long)double_drops, bank.pose_flag);
}

void test_psnr(const std::string& scenes, const fdb::BuildParams& build) {
  const Case c = load_case(scenes + "/general");
  if (!c.loaded) {
    check(false, "psnr_general", "scene missing");
    return;
  }
  const fdb::Result res = fdb::run_frame(c.job, c.ref, build);
  for (int e = 0; e < 2; ++e) {
    const double fixed = fdb::psnr(res.eye[e].luma, c.truth[e]);
    const double ideal = fdb::psnr(res.luma_double[e], c.truth[e]);
    char name[32];
    std::snprintf(name, sizeof name, "psnr_general_eye%d", e);
    check(fixed >= ideal - 0.1, name, "fixed %.4f dB, double %.4f dB, difference %+.4f dB", fixed,
          ideal, fixed - ideal);
  }

  // Pose flag against the brute-force displacement of the double path
  const double brute = largest_shift(fdb::Geometry(c.job, build), c.width, c.height, build);
  const bool over = std::ceil(brute - 1e-9) > build.band;
  check(res.pose == over && (over || res.band_drops == 0), "general_pose",
        "pose %d, largest displacement %.2f rows, band drops %llu", res.pose, brute,
        (unsigned long long)res.band_drops);
}

void test_invalid_row(const std::string& scenes, const fdb::BuildParams& build) {
  const Case c = load_case(scenes + "/invalid_row");
  if (!c.loaded) {
    check(false, "invalid_row", "scene missing");
    return;
  }
  // A single invalid source row must leave no filtered row without depth
  // beyond those of the same frame with the row restored from its neighbour.
  bool row_empty = true;
  for (int x = 0; x < c.width; ++x)
    row_empty = row_empty && c.ref[0].depth[size_t(50) * c.width + x] == 0;
  fdb::RefFrame restored[2] = {c.ref[0], c.ref[1]};
  for (int x = 0; x < c.width; ++x)
    restored[0].depth[size_t(50) * c.width + x] = restored[0].depth[size_t(49) * c.width + x];
  const auto empty_rows = [&](const fdb::Result& res) {
    int rows = 0;
    for (int t = 0; t < c.height; ++t) {
      bool empty = true;
      for (int x = 0; x < c.width; ++x) empty = empty && res.codes[0][size_t(t) * c.width + x] == 0;
      rows += empty;
    }
    return rows;
  };
  const int with_gap = empty_rows(fdb::run_frame(c.job, c.ref, build));
  const int without_gap = empty_rows(fdb::run_frame(c.job, restored, build));
  check(row_empty && with_gap == without_gap, "invalid_row",
        "source row 50 empty %d, rows without depth %d, with the row restored %d", row_empty,
        with_gap, without_gap);
}

// The double path's border is only required where the run has the same extent
// in both paths and its border depths differ by more than twice their bound.
void test_wide_border(const std::string& scenes, const fdb::BuildParams& build) {
  long runs = 0, wrong_rule = 0, decided = 0, wrong_choice = 0;
  double closest = INFINITY;
  char where[160] = "";
  const int missing = for_each_scene_job(scenes, [&](const char* scene, int j, const Case& c) {
    const fdb::Result res = fdb::run_frame(c.job, c.ref, build);
    const fdb::FrameContext ctx = fdb::frame_context(c.job, res.bank, c.ref, build);
    const fdb::Geometry geometry(c.job, build);
    const int width = c.width;
    const int narrow = int(c.job.narrow & 7);
    const double blend_thr = (c.job.blend_thr & 0xFFFFFF) / 16.0;

    for (int e = 0; e < 2; ++e) {
      std::vector<fdb::EyePixel> warped[2];
      for (int r = 0; r < 2; ++r) {
        uint64_t drops = 0, mesh_drops = 0;
        warped[r] = fdb::reverse_warp(ctx, e, r, res.codes[2 * r + e], drops, mesh_drops, {});
      }
      const auto fixed = fdb::blend(ctx, e, warped[0], warped[1]);
      const auto ideal = fdb::blend_double(ctx, geometry, e, res.codes_double);

      for (int t = 0; t < c.height; ++t) {
        const size_t row = size_t(t) * width;
        for (int a = 0; a < width;) {
          if (fixed[row + a].valid) {
            ++a;
            continue;
          }
          int b = a;
          while (b + 1 < width && !fixed[row + b + 1].valid) ++b;
          const int start = a;
          a = b + 1;
          const bool edge = start == 0 || b == width - 1;
          if ((!edge && b - start + 1 <= narrow) || (start == 0 && b == width - 1)) continue;

          // Border rule on the fixed blender output
          const int left = start - 1, right = b + 1;
          int taken = right;
          if (start > 0 && (b == width - 1 || fixed[row + left].q < fixed[row + right].q))
            taken = left;
          ++runs;
          wrong_rule += res.eye[e].luma[row + start] != fixed[row + taken].y;

          // Same interior run in the double path
          if (edge || !ideal[row + left].valid || !ideal[row + right].valid) continue;
          bool same = true;
          for (int x = start; x <= b; ++x) same = same && !ideal[row + x].valid;
          if (!same) continue;

          const double gap = std::fabs(ideal[row + left].q - ideal[row + right].q);
          const double q_big = std::max(ideal[row + left].q, ideal[row + right].q);
          const double bound = 1.0 / 16 + blend_thr / 2048 + std::ldexp(q_big, -20);
          if (gap <= 2 * bound) continue;
          ++decided;
          closest = std::min(closest, gap / bound);
          const int ideal_taken = ideal[row + left].q < ideal[row + right].q ? left : right;
          if (ideal_taken != taken) {
            if (wrong_choice == 0)
              std::snprintf(where, sizeof where, ", first at %s job %d eye %d row %d, x %d to %d",
                            scene, j, e, t, start, b);
            ++wrong_choice;
          }
        }
      }
    }
  });
  check(missing == 0 && runs > 0 && wrong_rule == 0, "wide_border_rule",
        "%ld wide runs, %ld filled from another pixel than the border rule gives, %d scenes "
        "missing", runs, wrong_rule, missing);
  check(missing == 0 && decided > 0 && wrong_choice == 0, "wide_border_choice",
        "%ld interior runs with border depths apart by more than twice the bound, %ld of them "
        "take another border than the double path, closest gap %.2f bounds%s",
        decided, wrong_choice, closest, where);
}


// ============================================================================
// Mesh output grid
// ============================================================================
// Knot positions in pixels of one eye as a function of the knot's output pixel
using KnotMap = std::function<void(int eye, int X, int Y, double& x, double& y)>;

fdb::Job mesh_job(const fdb::Job& base, int out_width, int out_height, const KnotMap& knot) {
  fdb::Job job = base;
  job.mesh_en = 1;
  job.out_width = uint32_t(out_width);
  job.out_height = uint32_t(out_height);
  const int columns = fdb::mesh_knot_columns(job);
  const int rows = fdb::mesh_knot_rows(job);
  for (int e = 0; e < 2; ++e) {
    job.plane_addr[10 + e] = uint64_t(0x40000000) + uint64_t(e) * 0x100000;
    job.plane_stride[10 + e] = uint32_t((8 * columns + 255) / 256 * 256);
    job.knots[e].assign(2 * size_t(columns) * rows, 0);
    for (int j = 0; j < rows; ++j)
      for (int i = 0; i < columns; ++i) {
        double x, y;
        knot(e, fdb::CELL * i, fdb::CELL * j, x, y);
        const size_t k = 2 * (size_t(j) * columns + i);
        job.knots[e][k] = int32_t(std::llround(std::ldexp(x, fdb::KNOT_FRAC)));
        job.knots[e][k + 1] = int32_t(std::llround(std::ldexp(y, fdb::KNOT_FRAC)));
      }
  }
  return job;
}

void identity_knot(int, int X, int Y, double& x, double& y) {
  x = X;
  y = Y;
}

bool same_planes(const fdb::Result& a, const fdb::Result& b) {
  for (int e = 0; e < 2; ++e)
    if (a.eye[e].luma != b.eye[e].luma || a.eye[e].chroma != b.eye[e].chroma) return false;
  return true;
}

// Mesh counters rebuilt from the knots in double, row by row as the rules state
struct MeshExpect {
  uint64_t drops[2] = {};
  int flag_rows = 0;
  bool pace[2] = {};
  long outside = 0;
};

MeshExpect expect_mesh(const fdb::Job& job, const fdb::BuildParams& build) {
  MeshExpect expect;
  const int width = int(job.width), height = int(job.height);
  const int out_width = fdb::output_width(job), out_height = fdb::output_height(job);
  const int columns = fdb::mesh_knot_columns(job);
  const int zrows = build.mesh_rows + 4;
  for (int e = 0; e < 2; ++e) {
    const auto knot_y = [&](int i, int j) {
      const double raw = job.knots[e][2 * (size_t(j) * columns + i) + 1];
      return std::min(std::max(raw, -1048576.0), 1048575.0) / 256.0;
    };
    int release = 0;
    bool first = true;
    double lead_max = 0.0;
    for (int y = 0; y < out_height; ++y) {
      const int j = y / 32;
      const double fy = (y % 32) / 32.0;
      double lo = INFINITY, hi = -INFINITY;
      for (int i = 0; i < columns; ++i) {
        const double row = std::floor(knot_y(i, j) * (1 - fy) + knot_y(i, j + 1) * fy + 0.5);
        lo = std::min(lo, row);
        hi = std::max(hi, row);
      }
      const bool lit = hi >= 0 && lo <= height - 1;
      const int y_lo = int(std::min(std::max(lo, 0.0), height - 1.0));
      const int y_hi = int(std::min(std::max(hi, 0.0), height - 1.0));
      int lo_eff = 0, y_top = -1;
      if (lit) {
        expect.flag_rows += y_hi - y_lo >= zrows || y_lo < release;
        lo_eff = std::max(y_lo, release);
        y_top = std::min(y_hi, lo_eff + zrows - 1);
        release = lo_eff;
        const double lead = double(y_lo) * width - double(y) * out_width;
        if (!first && lead < lead_max - double(std::min(build.band - 1, std::max(build.band, 16) - 8)) * width)
          expect.pace[e] = true;
        lead_max = first ? lead : std::max(lead_max, lead);
        first = false;
      }
      for (int x = 0; x < out_width; ++x) {
        double px, py;
        fdb::mesh_position_double(job, e, x, y, px, py);
        const double col = std::floor(px + 0.5), row = std::floor(py + 0.5);
        if (col < 0 || col >= width || row < 0 || row >= height) {
          ++expect.outside;
          continue;
        }
        if (row < lo_eff || row > y_top) expect.drops[e] += 2;
      }
    }
  }
  return expect;
}

bool counters_match(const fdb::Result& res, const MeshExpect& expect, std::string& text) {
  char line[200];
  std::snprintf(line, sizeof line, "drops %llu %llu expected %llu %llu, flag rows %u expected %d, "
                "pace %d %d expected %d %d",
                (unsigned long long)(res.mesh_drops_map[0] + res.mesh_drops_map[1]),
                (unsigned long long)(res.mesh_drops_map[2] + res.mesh_drops_map[3]),
                (unsigned long long)expect.drops[0], (unsigned long long)expect.drops[1],
                res.mesh_flag_rows[0] + res.mesh_flag_rows[1], expect.flag_rows, res.mesh_pace[0],
                res.mesh_pace[1], expect.pace[0], expect.pace[1]);
  text = line;
  return res.mesh_drops_map[0] + res.mesh_drops_map[1] == expect.drops[0] &&
         res.mesh_drops_map[2] + res.mesh_drops_map[3] == expect.drops[1] &&
         res.mesh_drops == expect.drops[0] + expect.drops[1] &&
         int(res.mesh_flag_rows[0] + res.mesh_flag_rows[1]) == expect.flag_rows &&
         res.mesh_flag == (expect.flag_rows > 0) && res.mesh_pace[0] == expect.pace[0] &&
         res.mesh_pace[1] == expect.pace[1];
}

void test_mesh_identity(const std::string& scenes, const fdb::BuildParams& build) {
  const Case c = load_case(scenes + "/general");
  if (!c.loaded) {
    check(false, "mesh_identity", "scene missing");
    return;
  }
  const fdb::Result off = fdb::run_frame(c.job, c.ref, build);
  const fdb::Job job = mesh_job(c.job, c.width, c.height, identity_knot);
  const fdb::Result on = fdb::run_frame(job, c.ref, build);
  bool same_double = true;
  for (int e = 0; e < 2; ++e) same_double = same_double && off.luma_double[e] == on.luma_double[e];
  check(same_planes(off, on) && same_double && on.win_drops == off.win_drops &&
            on.mesh_drops == 0 && !on.mesh_flag && !on.mesh_pace[0] && !on.mesh_pace[1] &&
            !off.mesh_pace[0] && !off.mesh_pace[1],
        "mesh_identity", "planes equal %d, double luma equal %d, window drops %llu and %llu, "
        "mesh drops %llu, flag %d, pace %d %d", same_planes(off, on), same_double,
        (unsigned long long)off.win_drops, (unsigned long long)on.win_drops,
        (unsigned long long)on.mesh_drops, on.mesh_flag, on.mesh_pace[0], on.mesh_pace[1]);
}

// An offset by whole pixels moves every reverse-warped pixel, and every pixel
// that the blender leaves valid, by the same offset. Blended pixels within the
// expansion width of a side edge are left out, because the frame edge and the
// outside area count as valid there while the unshifted frame has pixels.
void test_mesh_shift(const std::string& scenes, const fdb::BuildParams& build) {
  const Case c = load_case(scenes + "/general");
  if (!c.loaded) {
    check(false, "mesh_shift", "scene missing");
    return;
  }
  const int shift_x = 32, shift_y = 6;
  fdb::Options options;
  options.run_double = false;
  const fdb::Result off = fdb::run_frame(c.job, c.ref, build, options);
  const fdb::Job job = mesh_job(c.job, c.width, c.height, [&](int, int X, int Y, double& x, double& y) {
    x = X + shift_x;
    y = Y + shift_y;
  });
  const fdb::Result on = fdb::run_frame(job, c.ref, build, options);
  const fdb::FrameContext ctx_off = fdb::frame_context(c.job, off.bank, c.ref, build);
  const fdb::FrameContext ctx_on = fdb::frame_context(job, on.bank, c.ref, build);

  long warped_diff = 0, outside_wrong = 0, valid_diff = 0, black_wrong = 0, compared = 0;
  for (int e = 0; e < 2; ++e) {
    std::vector<fdb::EyePixel> before[2], after[2];
    for (int r = 0; r < 2; ++r) {
      uint64_t win = 0, mesh = 0;
      before[r] = fdb::reverse_warp(ctx_off, e, r, off.codes[2 * r + e], win, mesh, {});
      after[r] = fdb::reverse_warp(ctx_on, e, r, on.codes[2 * r + e], win, mesh, {});
    }
    const auto blended = fdb::blend(ctx_on, e, after[0], after[1]);
    for (int y = 0; y < c.height; ++y)
      for (int x = 0; x < c.width; ++x) {
        const size_t k = size_t(y) * c.width + x;
        const bool outside = x + shift_x >= c.width || y + shift_y >= c.height;
        if (outside) {
          outside_wrong += !after[0][k].outside || !after[1][k].outside;
          black_wrong += on.eye[e].luma[k] != 0;
          if (x % 2 == 0 && y % 2 == 0)
            black_wrong += on.eye[e].chroma[size_t(y / 2) * c.width + x] != 512 ||
                           on.eye[e].chroma[size_t(y / 2) * c.width + x + 1] != 512;
          continue;
        }
        const size_t moved = size_t(y + shift_y) * c.width + x + shift_x;
        for (int r = 0; r < 2; ++r) {
          const fdb::EyePixel& a = after[r][k];
          const fdb::EyePixel& b = before[r][moved];
          warped_diff += a.outside || a.valid != b.valid || a.y != b.y || a.cb != b.cb ||
                         a.cr != b.cr || a.q != b.q;
        }
        const int reach = int(c.job.expand & 3);
        if (blended[k].valid && x >= reach && x + shift_x < c.width - reach) {
          ++compared;
          valid_diff += on.eye[e].luma[k] != off.eye[e].luma[moved];
        }
      }
  }
  check(warped_diff == 0 && outside_wrong == 0 && black_wrong == 0 && valid_diff == 0 &&
            compared > 0 && on.mesh_drops == 0 && !on.mesh_flag,
        "mesh_shift", "offset (%d, %d): %ld warped pixels differ, %ld outside pixels not marked, "
        "%ld not black, %ld of %ld valid pixels differ, mesh drops %llu", shift_x, shift_y,
        warped_diff, outside_wrong, black_wrong, valid_diff, compared,
        (unsigned long long)on.mesh_drops);
}

// Bilinear interpolation of knots spaced 32 pixels apart is exact with 18
// fraction bits, so the double path must agree at every pixel.
void test_mesh_exact() {
  std::mt19937_64 rng(31);
  long pixels = 0, off_grid = 0, differ = 0, knots = 0, knot_wrong = 0, identity_wrong = 0;
  for (int trial = 0; trial < 12; ++trial) {
    fdb::Job job;
    job.width = 64 * (2 + int(rng() % 6));
    job.height = 2 * (20 + int(rng() % 100));
    job.mesh_en = 1;
    job.out_width = 64 * (1 + int(rng() % (job.width / 64)));
    job.out_height = 2 * (1 + int(rng() % (job.height / 2)));
    const size_t count = 2 * size_t(fdb::mesh_knot_columns(job)) * fdb::mesh_knot_rows(job);
    for (int e = 0; e < 2; ++e) {
      job.knots[e].resize(count);
      for (int32_t& k : job.knots[e]) k = int32_t(int64_t(rng() % (1u << 22)) - (1 << 21));
    }
    const int columns = fdb::mesh_knot_columns(job);
    for (int e = 0; e < 2; ++e)
      for (int y = 0; y < int(job.out_height); ++y)
        for (int x = 0; x < int(job.out_width); ++x) {
          int64_t fx, fy;
          double dx, dy;
          fdb::mesh_position_fixed(job, e, x, y, fx, fy);
          fdb::mesh_position_double(job, e, x, y, dx, dy);
          const double sx = std::ldexp(dx, fdb::MESH_FRAC), sy = std::ldexp(dy, fdb::MESH_FRAC);
          ++pixels;
          off_grid += sx != std::floor(sx) || sy != std::floor(sy);
          differ += double(fx) != sx || double(fy) != sy;
          if (x % 32 == 0 && y % 32 == 0) {
            const size_t k = 2 * (size_t(y / 32) * columns + x / 32);
            const auto sat = [](int32_t v) { return std::min(std::max(v, -(1 << 20)), (1 << 20) - 1); };
            ++knots;
            knot_wrong += fx != int64_t(sat(job.knots[e][k])) * 1024 ||
                          fy != int64_t(sat(job.knots[e][k + 1])) * 1024;
          }
        }

    // The mesh off gives p = (X, Y) whatever the knots hold
    fdb::Job off = job;
    off.mesh_en = 0;
    off.width = job.out_width;
    off.height = job.out_height;
    for (int y = 0; y < int(off.height); y += 3)
      for (int x = 0; x < int(off.width); x += 5) {
        int64_t fx, fy;
        fdb::mesh_position_fixed(off, 1, x, y, fx, fy);
        identity_wrong += fx != int64_t(x) << fdb::MESH_FRAC || fy != int64_t(y) << fdb::MESH_FRAC;
      }
  }
  check(pixels > 0 && off_grid == 0 && differ == 0 && knots > 0 && knot_wrong == 0 &&
            identity_wrong == 0,
        "mesh_exact", "%ld pixels, %ld double positions off the 2^-18 grid, %ld fixed positions "
        "differ from double, %ld of %ld knots wrong, %ld identity positions wrong", pixels,
        off_grid, differ, knot_wrong, knots, identity_wrong);
}

void test_mesh_saturation() {
  fdb::Job job;
  job.width = 128;
  job.height = 64;
  job.mesh_en = 1;
  job.out_width = 64;
  job.out_height = 64;
  const int32_t top = (1 << 20) - 1, bottom = -(1 << 20);
  struct Knot {
    int index;
    int32_t raw[2];
    int64_t held[2];
  };
  const Knot knots[] = {
      {0, {INT32_MAX, INT32_MIN}, {top, bottom}},
      {1, {1 << 20, -(1 << 20) - 1}, {top, bottom}},
      {3, {top, bottom}, {top, bottom}},
      {4, {-(1 << 24), 1 << 24}, {bottom, top}},
      {2, {123456, -654321}, {123456, -654321}},
  };
  for (int e = 0; e < 2; ++e) {
    job.knots[e].assign(2 * 9, 0);
    for (const Knot& k : knots) {
      job.knots[e][2 * k.index] = k.raw[0];
      job.knots[e][2 * k.index + 1] = k.raw[1];
    }
  }
  int wrong = 0, checked = 0;
  for (const Knot& k : knots) {
    const int X = 32 * (k.index % 3), Y = 32 * (k.index / 3);
    if (X >= int(job.out_width)) continue;
    int64_t fx, fy;
    double dx, dy;
    fdb::mesh_position_fixed(job, 1, X, Y, fx, fy);
    fdb::mesh_position_double(job, 1, X, Y, dx, dy);
    ++checked;
    wrong += fx != k.held[0] * 1024 || fy != k.held[1] * 1024 || dx != k.held[0] / 256.0 ||
             dy != k.held[1] / 256.0;
  }

  // Knot 2 lies at X = 64, past the last pixel, and enters pixel 63 only
  int64_t fx, fy;
  fdb::mesh_position_fixed(job, 0, 63, 0, fx, fy);
  const int64_t expect_x = 32 * (32 * int64_t(top)) + 31 * (32 * int64_t(123456) - 32 * int64_t(top));
  const int64_t expect_y =
      32 * (32 * int64_t(bottom)) + 31 * (32 * int64_t(-654321) - 32 * int64_t(bottom));
  ++checked;
  wrong += fx != expect_x || fy != expect_y;
  check(wrong == 0 && checked == 5, "mesh_saturation",
        "%d of %d knot positions not saturated to 21 bits", wrong, checked);
}

// Outside pixels must act as the frame edge in the blender's expansion and in
// the hole filler, so a frame framed by outside pixels fills as it does alone.
void test_mesh_outside_fill() {
  const int width = 64, height = 24, left = 4, right = 2, top = 2, bottom = 4;
  const int padded_width = width + left + right, padded_height = height + top + bottom;
  std::mt19937_64 rng(17);
  long differ = 0, black_wrong = 0, holes = 0;
  for (int trial = 0; trial < 40; ++trial) {
    fdb::Job job;
    job.expand = uint32_t(rng() % 4);
    job.narrow = 1 + uint32_t(rng() % 4);
    job.blend_thr = 16 * uint32_t(rng() % 40);
    job.bg_thr = 16 * uint32_t(rng() % 40);
    fdb::Bank bank;
    bank.weight[0] = uint32_t(rng() % 1025);
    bank.weight[1] = uint32_t(rng() % 1025);
    for (bool& d : bank.dir_left) d = rng() % 2;

    std::vector<fdb::EyePixel> plain[2], framed[2];
    for (int r = 0; r < 2; ++r) {
      plain[r].resize(size_t(width) * height);
      framed[r].resize(size_t(padded_width) * padded_height);
      for (auto& p : framed[r]) p.outside = true;
      for (int y = 0; y < height; ++y)
        for (int x = 0; x < width; ++x) {
          fdb::EyePixel p;
          p.valid = rng() % 100 < 70;
          if (p.valid) {
            p.y = int(rng() % 1024);
            if (x % 2 == 0 && y % 2 == 0) {
              p.cb = int(rng() % 1024);
              p.cr = int(rng() % 1024);
            }
            p.q = int64_t(16 * (100 + rng() % 400));
          }
          holes += !p.valid;
          plain[r][size_t(y) * width + x] = p;
          framed[r][size_t(y + top) * padded_width + x + left] = p;
        }
    }
    fdb::Job plain_job = job, framed_job = job;
    plain_job.width = width;
    plain_job.height = height;
    framed_job.width = padded_width;
    framed_job.height = padded_height;
    fdb::BuildParams build;
    for (int e = 0; e < 2; ++e) {
      const fdb::FrameContext plain_ctx = fdb::frame_context(plain_job, bank, nullptr, build);
      const fdb::FrameContext framed_ctx = fdb::frame_context(framed_job, bank, nullptr, build);
      const fdb::EyeFrame a = fdb::hole_fill(plain_ctx, fdb::blend(plain_ctx, e, plain[0], plain[1]));
      const fdb::EyeFrame b =
          fdb::hole_fill(framed_ctx, fdb::blend(framed_ctx, e, framed[0], framed[1]));
      for (int y = 0; y < padded_height; ++y)
        for (int x = 0; x < padded_width; ++x) {
          const bool inside = y >= top && y < top + height && x >= left && x < left + width;
          const uint16_t luma = b.luma[size_t(y) * padded_width + x];
          const bool site = x % 2 == 0 && y % 2 == 0;
          const uint16_t cb = site ? b.chroma[size_t(y / 2) * padded_width + x] : 0;
          const uint16_t cr = site ? b.chroma[size_t(y / 2) * padded_width + x + 1] : 0;
          if (!inside) {
            black_wrong += luma != 0 || (site && (cb != 512 || cr != 512));
            continue;
          }
          const int px = x - left, py = y - top;
          differ += luma != a.luma[size_t(py) * width + px];
          if (site)
            differ += cb != a.chroma[size_t(py / 2) * width + px] ||
                      cr != a.chroma[size_t(py / 2) * width + px + 1];
        }
    }
  }
  check(holes > 0 && differ == 0 && black_wrong == 0, "mesh_outside_fill",
        "%ld samples differ from the frame without its outside border, %ld outside samples not "
        "black, %ld holes", differ, black_wrong, holes);
}

// Counters of meshes that exceed the ring, go back, sit at the ring's limit
// or fall behind the forward path, against the rules rebuilt in the test
void test_mesh_counters(const std::string& scenes, const fdb::BuildParams& build) {
  const Case c = load_case(scenes + "/general");
  if (!c.loaded) {
    check(false, "mesh_counters", "scene missing");
    return;
  }
  const int zrows = build.mesh_rows + 4;
  const double centre_x = c.width / 2.0, centre_y = c.height / 2.0;
  struct Kind {
    const char* name;
    int out_width, out_height;
    KnotMap knot;
    int want_drops;  // 1 some, 0 none, -1 either, and the same for the others
    int want_flag;
    int want_pace0, want_pace1;
  };
  const double slope = (zrows + 12.0) / c.width;
  const Kind kinds[] = {
      {"mesh_drops_rolled", c.width, c.height,
       [&](int, int X, int Y, double& x, double& y) {
         x = X;
         y = Y + slope * (X - centre_x);
       },
       1, 1, -1, -1},
      {"mesh_drops_back", c.width, c.height,
       [&](int e, int X, int Y, double& x, double& y) {
         x = X;
         y = (e == 0 && Y >= 128) ? Y - 48 : Y;
       },
       1, 1, -1, 0},
      {"mesh_zrows", c.width, c.height,
       [&](int, int X, int Y, double& x, double& y) {
         x = X;
         y = X == c.width ? Y + zrows - 1 : Y;
       },
       0, 0, 0, 0},
      {"mesh_zrows1", c.width, c.height,
       [&](int, int X, int Y, double& x, double& y) {
         x = X;
         y = X == c.width ? Y + zrows : Y;
       },
       -1, 1, 0, 0},
      {"mesh_pace_magnify", c.width, c.height,
       [&](int e, int X, int Y, double& x, double& y) {
         const double zoom = e == 0 ? 0.5 : 1.0;
         x = centre_x + zoom * (X - centre_x);
         y = centre_y + zoom * (Y - centre_y);
       },
       0, 0, 1, 0},
      {"mesh_pace_minify", c.width / 2, c.height / 2,
       [&](int, int X, int Y, double& x, double& y) {
         x = 2.0 * X;
         y = 2.0 * Y;
       },
       0, 0, 0, 0},
      {"mesh_pace_identity", c.width, c.height, identity_knot, 0, 0, 0, 0},
  };
  fdb::Options options;
  options.run_double = false;
  for (const Kind& kind : kinds) {
    const fdb::Job job = mesh_job(c.job, kind.out_width, kind.out_height, kind.knot);
    const fdb::Result res = fdb::run_frame(job, c.ref, build, options);
    const MeshExpect expect = expect_mesh(job, build);
    std::string text;
    const bool match = counters_match(res, expect, text);
    const bool drops_ok = kind.want_drops < 0 || (res.mesh_drops > 0) == (kind.want_drops > 0);
    const bool flag_ok = res.mesh_flag == (kind.want_flag > 0);
    const bool pace_ok = (kind.want_pace0 < 0 || res.mesh_pace[0] == (kind.want_pace0 > 0)) &&
                         (kind.want_pace1 < 0 || res.mesh_pace[1] == (kind.want_pace1 > 0));
    const bool rows_ok = res.eye_rows[0] == uint32_t(kind.out_height) &&
                         res.eye[0].luma.size() == size_t(kind.out_width) * kind.out_height;
    check(match && drops_ok && flag_ok && pace_ok && rows_ok, kind.name, "%s, %ld outside pixels",
          text.c_str(), expect.outside);
  }
}

void test_mesh_projection(const fdb::BuildParams& base_build) {
  std::mt19937_64 rng(404);
  long compared = 0, over = 0, integer_diff = 0, integer_checked = 0, ok_mismatch = 0;
  double worst = 0.0;
  for (int trial = 0; trial < 120; ++trial) {
    fdb::BuildParams build = base_build;
    build.depth_bits = 8 + int(rng() % 5);
    const int width = 64 * (1 + int(rng() % 32));
    const int height = 2 * (1 + int(rng() % 1024));
    const fdb::Job job = random_job(rng, width, height);
    const fdb::Bank bank = fdb::generate_bank(job, build);
    const fdb::Geometry geometry(job, build);
    const int code_max = (1 << build.depth_bits) - 1;
    for (int k = 0; k < 2000; ++k) {
      const int map = int(rng() % 4);
      const int code = 1 + int(rng() % code_max);

      // Integer p equals the release evaluator, also off the frame
      const int x = int(rng() % (width + 200)) - 100, y = int(rng() % (height + 200)) - 100;
      const fdb::ProjFixed a = fdb::project_fixed(bank.rev[map], x, y, code);
      const fdb::ProjFixed b = fdb::project_fixed_mesh(
          bank.rev[map], int64_t(x) << fdb::MESH_FRAC, int64_t(y) << fdb::MESH_FRAC, code);
      ++integer_checked;
      integer_diff += a.ok != b.ok || a.u != b.u || a.v != b.v || a.tx != b.tx ||
                      a.ty != b.ty || a.w != b.w;

      // Fractional p within 1/32 px of the double path
      const int64_t fx = int64_t(rng() % (uint64_t(width) << fdb::MESH_FRAC));
      const int64_t fy = int64_t(rng() % (uint64_t(height) << fdb::MESH_FRAC));
      const fdb::ProjFixed pos = fdb::project_fixed_mesh(bank.rev[map], fx, fy, code);
      const fdb::PosDouble ref = geometry.reverse(map / 2, map % 2, std::ldexp(double(fx), -18),
                                                  std::ldexp(double(fy), -18), code);
      if (!ref.ok || ref.u < -width || ref.u > 2.0 * width || ref.v < -height ||
          ref.v > 2.0 * height)
        continue;
      if (!pos.ok) {
        ++ok_mismatch;
        continue;
      }
      const double err =
          std::max(std::fabs(pos.u / 256.0 - ref.u), std::fabs(pos.v / 256.0 - ref.v));
      ++compared;
      over += err > 1.0 / 32;
      worst = std::max(worst, err);
    }
  }
  check(integer_diff == 0 && integer_checked > 0, "mesh_integer_p",
        "%ld of %ld reverse evaluations at integer p differ from the release evaluator",
        integer_diff, integer_checked);
  check(over == 0 && ok_mismatch == 0 && compared > 100000, "mesh_positions_1_32",
        "%ld positions at fractional p, %ld beyond 1/32 px, %ld not projected, worst %.5f px",
        compared, over, ok_mismatch, worst);
}

// The sums at a fractional p are floored to the formats of an integer pixel as
// whole row sums, never term by term and never rounded. W shows it directly.
void test_mesh_reduction() {
  const int64_t half = int64_t(1) << (fdb::MESH_FRAC - 1);
  struct Probe {
    int64_t h0_x, h0_y, h1_x, x, y;
    int code;
  };
  const Probe probes[] = {
      {3, -3, 0, half + 5, half, 1},      // sum 15, terms 1.5 and -1.5
      {1, 0, 0, half, 0, 1},              // exactly half a unit
      {-1, 0, 0, half, 0, 1},             // minus half a unit
      {5, 7, 0, 3 * half + 1, half - 1, 1},
      {0, 0, 1, half, 0, 6},              // increment row, times the code
      {0, 0, -3, half + 1, 0, 9},
  };
  int wrong = 0;
  for (const Probe& probe : probes) {
    fdb::Map map;
    map.h0[0] = int64_t(1) << 28;
    map.h0[4] = int64_t(1) << 28;
    map.h0[8] = int64_t(1) << 44;
    map.h0[6] = probe.h0_x;
    map.h0[7] = probe.h0_y;
    map.h1[6] = probe.h1_x;
    const fdb::ProjFixed pos = fdb::project_fixed_mesh(map, probe.x, probe.y, probe.code);
    const auto floor_div = [](int64_t a, int shift) { return a >> shift; };
    const int64_t a2 = (int64_t(1) << 44) +
                       floor_div(probe.h0_x * probe.x + probe.h0_y * probe.y, fdb::MESH_FRAC);
    const int64_t b2 = floor_div(probe.h1_x * probe.x, fdb::MESH_FRAC);
    wrong += pos.w != a2 + probe.code * b2;
  }
  check(wrong == 0, "mesh_reduction_floor",
        "%d of 6 probes give another W than the floored row sums", wrong);
}

// Variants of a good job that the push checks must refuse
struct BadJob {
  const char* what;
  std::function<void(fdb::Job&)> change;
};

// Counts the variants accepted anyway and lists their names
int accepted_bad_jobs(const fdb::Job& good, const std::vector<BadJob>& bad,
                      const fdb::BuildParams& build, std::string& names) {
  std::string reason;
  int accepted = 0;
  for (const BadJob& b : bad) {
    fdb::Job job = good;
    b.change(job);
    if (fdb::job_accepted(job, build, reason)) {
      ++accepted;
      names += std::string(" ") + b.what;
    }
  }
  return accepted;
}

void test_mesh_push(const std::string& scenes, const fdb::BuildParams& build) {
  const Case c = load_case(scenes + "/general");
  if (!c.loaded) {
    check(false, "mesh_push_checks", "scene missing");
    return;
  }
  const fdb::Job good = mesh_job(c.job, c.width / 2, c.height / 2, identity_knot);
  const std::vector<BadJob> bad = {
      {"width 96", [](fdb::Job& j) { j.out_width = 96; }},
      {"width 0", [](fdb::Job& j) { j.out_width = 0; }},
      {"width above frame", [&](fdb::Job& j) { j.out_width = uint32_t(c.width + 64); }},
      {"odd height", [](fdb::Job& j) { j.out_height = 33; }},
      {"height above frame", [&](fdb::Job& j) { j.out_height = uint32_t(c.height + 2); }},
      {"mesh base", [](fdb::Job& j) { j.plane_addr[11] += 64; }},
      {"mesh stride alignment", [](fdb::Job& j) { j.plane_stride[10] += 8; }},
      {"mesh stride short", [](fdb::Job& j) { j.plane_stride[10] = 0; }},
  };
  std::string reason, refused_wrongly;
  const int accepted_bad = accepted_bad_jobs(good, bad, build, refused_wrongly);
  // Garbage output size and mesh planes pass while the mesh is off
  fdb::Job off = good;
  off.mesh_en = 0;
  off.out_width = 17;
  off.out_height = 0xFFFF;
  off.plane_addr[10] = 3;
  off.plane_stride[11] = 5;
  const bool good_ok = fdb::job_accepted(good, build, reason);
  const bool off_ok = fdb::job_accepted(off, build, reason);
  check(good_ok && off_ok && accepted_bad == 0, "mesh_push_checks",
        "good job accepted %d, mesh off with garbage accepted %d, %d bad jobs accepted%s", good_ok,
        off_ok, accepted_bad, refused_wrongly.c_str());
}

// Job and knot files written and read back, and older job files without the
// mesh keys read as the mesh off
void test_mesh_files(const std::string& scenes) {
  const Case c = load_case(scenes + "/general");
  if (!c.loaded) {
    check(false, "mesh_case_files", "scene missing");
    return;
  }
  const std::string folder = scenes + "_mesh_files";
  std::string command = "mkdir -p '" + folder + "'";
  const bool made = std::system(command.c_str()) == 0;
  const fdb::Job job = mesh_job(c.job, 192, 130, [](int e, int X, int Y, double& x, double& y) {
    x = 1.5 * X - 20.25 + e;
    y = 0.75 * Y + 3.125;
  });
  bool written = made && fdb::write_job(folder + "/job0.txt", job);
  for (int e = 0; e < 2; ++e)
    written = written && fdb::write_knots(folder + "/k0_" + std::to_string(e) + ".raw", job.knots[e]);
  fdb::Job back;
  std::string error;
  const bool read = fdb::read_job(folder + "/job0.txt", back, error) &&
                    fdb::read_mesh(folder, 0, back, error);
  const bool same = read && back.mesh_en == 1 && back.out_width == 192 && back.out_height == 130 &&
                    back.plane_addr[10] == job.plane_addr[10] &&
                    back.plane_stride[11] == job.plane_stride[11] &&
                    back.knots[0] == job.knots[0] && back.knots[1] == job.knots[1];

  // The release job file of the scene has none of the mesh keys
  fdb::Job old;
  const bool old_read = fdb::read_job(scenes + "/general/job0.txt", old, error);
  const bool old_off = old_read && old.mesh_en == 0 && old.out_width == old.width &&
                       old.out_height == old.height && fdb::output_width(old) == c.width;
  check(written && same && old_off, "mesh_case_files",
        "written %d, read back equal %d, release job file reads as the mesh off %d %s", written,
        same, old_off, error.c_str());
}

// ============================================================================
// Per-strip poses
// ============================================================================
// A scene's first job, or a failed check of the given name when it is missing
Case scene_case(const std::string& scenes, const char* scene, const char* name) {
  const Case c = load_case(scenes + "/" + scene);
  if (!c.loaded) check(false, name, "scene %s missing", scene);
  return c;
}

using PoseOf = std::function<fdb::PoseRegs(int ref, int strip)>;

fdb::PoseRegs job_pose(const fdb::Job& job, int ref) {
  fdb::PoseRegs pose;
  std::copy(job.cam[ref].rot, job.cam[ref].rot + 9, pose.rot);
  std::copy(job.cam[ref].trans, job.cam[ref].trans + 3, pose.trans);
  return pose;
}

// The job's pose of a reference turned in the rig by yaw and then pitch, in degrees
fdb::PoseRegs turned_pose(const fdb::Job& job, int ref, double yaw, double pitch) {
  fdb::CameraRegs turn;
  const double origin[3] = {0, 0, 0};
  set_pose(turn, yaw, pitch, 0.0, origin);
  fdb::PoseRegs pose = job_pose(job, ref);
  for (int i = 0; i < 3; ++i)
    for (int j = 0; j < 3; ++j) {
      double sum = 0;
      for (int k = 0; k < 3; ++k)
        sum += std::ldexp(double(int32_t(turn.rot[3 * i + k])), -30) *
               std::ldexp(double(int32_t(job.cam[ref].rot[3 * k + j])), -30);
      pose.rot[3 * i + j] = to_reg(sum, 30);
    }
  return pose;
}

fdb::Job with_strips(const fdb::Job& base, int strip_rows, const PoseOf& pose) {
  fdb::Job job = base;
  job.strip_en = 1;
  job.strip_rows = uint32_t(strip_rows);
  for (int r = 0; r < 2; ++r) {
    job.pose_addr[r] = uint64_t(0x8000000) + uint64_t(r) * 0x8000;
    std::vector<fdb::PoseRegs> poses;
    for (int s = 0; s < fdb::strip_count(job); ++s) poses.push_back(pose(r, s));
    job.pose_table[r] = fdb::pose_table_of(poses);
    job.pose_errors[r].clear();
  }
  return job;
}

fdb::BuildParams layout_build(const fdb::BuildParams& build) {
  fdb::BuildParams small = build;
  small.band = 8;
  small.mesh_rows = 8;
  return small;
}

bool same_results(const fdb::Result& a, const fdb::Result& b) {
  bool same = same_planes(a, b) && a.band_drops == b.band_drops && a.win_drops == b.win_drops &&
              a.ztests == b.ztests && a.pose == b.pose && a.mesh_drops == b.mesh_drops;
  for (int e = 0; e < 2; ++e) same = same && a.luma_double[e] == b.luma_double[e];
  return same;
}

bool same_map(const fdb::Map& a, const fdb::Map& b) {
  return std::equal(a.h0, a.h0 + 9, b.h0) && std::equal(a.h1, a.h1 + 9, b.h1);
}

// A table of the job's own poses gives the planes of strips disabled
void test_strip_identity(const std::string& scenes, const fdb::BuildParams& build) {
  const Case c = scene_case(scenes, "general", "strip_identity");
  if (!c.loaded) return;
  const PoseOf own = [&](int r, int) { return job_pose(c.job, r); };
  struct Run {
    const char* name;
    fdb::BuildParams build;
    int strip_rows;
  };
  const Run runs[] = {{"strip_identity_min", build, fdb::strip_min(build)},
                      {"strip_identity_min_layout", layout_build(build), 32},
                      {"strip_identity_one", build, c.height}};
  for (const Run& run : runs) {
    const fdb::Result off = fdb::run_frame(c.job, c.ref, run.build);
    const fdb::Job job = with_strips(c.job, run.strip_rows, own);
    const fdb::Result on = fdb::run_frame(job, c.ref, run.build);
    bool maps = true;
    for (const fdb::Bank& strip : on.strips)
      for (int m = 0; m < 4; ++m)
        maps = maps && same_map(strip.fwd[m], off.bank.fwd[m]) &&
               same_map(strip.rev[m], off.bank.rev[m]) && strip.bound[m] == off.bank.bound[m];
    check(same_results(off, on) && maps, run.name,
          "%d strips of %d rows: planes, counters and double luma equal %d, strip maps equal the "
          "frame's %d, band drops %llu", fdb::strip_count(job), run.strip_rows,
          same_results(off, on), maps, (unsigned long long)on.band_drops);
  }
}

// Rows of a frame whose height is not a multiple of STRIP_ROWS: the last strip
// takes the rest, and every source row is mapped with its own strip's pose.
void test_strip_rows(const std::string& scenes, const fdb::BuildParams& build) {
  const Case c = scene_case(scenes, "general", "strip_rows_long_last");
  if (!c.loaded) return;
  const int height = 200, strip_rows = 64;
  fdb::Job base = c.job;
  base.height = uint32_t(height);
  fdb::RefFrame ref[2];
  for (int r = 0; r < 2; ++r) {
    const size_t luma = size_t(c.width) * height;
    ref[r].luma.assign(c.ref[r].luma.begin(), c.ref[r].luma.begin() + luma);
    ref[r].depth.assign(c.ref[r].depth.begin(), c.ref[r].depth.begin() + luma);
    ref[r].chroma.assign(c.ref[r].chroma.begin(), c.ref[r].chroma.begin() + luma / 2);
  }
  const PoseOf pose = [&](int r, int s) { return turned_pose(base, r, 0.4 * (s + 1), 0.2 * s - 0.2); };
  const fdb::Job job = with_strips(base, strip_rows, pose);
  const fdb::BuildParams small = layout_build(build);

  // Strip of each row by the rule, and each strip's maps from the job with its pose
  const auto expected_strip = [&](int row) { return std::min(row / strip_rows, height / strip_rows - 1); };
  std::vector<fdb::Bank> expected;
  for (int s = 0; s < height / strip_rows; ++s) {
    fdb::Job one = base;
    for (int r = 0; r < 2; ++r) {
      const fdb::PoseRegs p = pose(r, s);
      std::copy(p.rot, p.rot + 9, one.cam[r].rot);
      std::copy(p.trans, p.trans + 3, one.cam[r].trans);
    }
    expected.push_back(fdb::generate_bank(one, small));
  }

  fdb::Options options;
  options.run_double = false;
  long records = 0, wrong_strip = 0, wrong_position = 0, last_rows = 0;
  options.on_forward = [&](const fdb::ForwardRecord& rec) {
    const int s = expected_strip(rec.s);
    const fdb::ProjFixed pos = fdb::project_fixed(expected[size_t(s)].fwd[2 * rec.ref + rec.eye],
                                                  rec.x, rec.s, rec.code);
    ++records;
    last_rows += s == 2;
    wrong_strip += rec.strip != s;
    wrong_position += pos.ok != rec.ok || (pos.ok && (pos.u != rec.u || pos.v != rec.v));
  };
  const fdb::Result res = fdb::run_frame(job, ref, small, options);
  check(fdb::strip_count(job) == 3 && records == 4L * c.width * height &&
            last_rows == 4L * c.width * 72 && wrong_strip == 0 && wrong_position == 0,
        "strip_rows_long_last", "%d rows of %d-row strips: %d strips, %ld of %ld forward records "
        "in the last strip, %ld in the wrong strip, %ld off its strip's map", height, strip_rows,
        fdb::strip_count(job), last_rows, records, wrong_strip, wrong_position);
  (void)res;
}

// Equal codes of two strips in one target pixel keep the even strip, in any order
void test_strip_equal_codes() {
  const int width = 64, height = 96, strip_rows = 32, band = 8;
  fdb::Map maps[3];
  const int shift[3] = {3, 0, -3};
  for (int s = 0; s < 3; ++s) {
    maps[s].h0[0] = int64_t(1) << 28;
    maps[s].h0[4] = int64_t(1) << 28;
    maps[s].h0[5] = int64_t(shift[s]) << 28;
    maps[s].h0[8] = int64_t(1) << 44;
  }
  const std::vector<const fdb::Map*> map_of = {&maps[0], &maps[1], &maps[2]};
  std::vector<int> row_strip(height);
  for (int y = 0; y < height; ++y) row_strip[y] = y / strip_rows;

  // Strips 0 and 1 meet on rows 32 to 34, strips 1 and 2 on rows 61 to 63
  const auto owner = [&](const fdb::StripCodes& band_codes, int odd_code) {
    long wrong = 0;
    for (int x = 0; x < width; ++x) {
      for (int y = 32; y <= 34; ++y)
        wrong += band_codes.strips[size_t(y) * width + x] != (odd_code > 100 ? 1 : 0);
      for (int y = 61; y <= 63; ++y)
        wrong += band_codes.strips[size_t(y) * width + x] != (odd_code > 100 ? 1 : 2);
    }
    return wrong;
  };
  std::mt19937_64 rng(5);
  long wrong = 0;
  int runs = 0;
  for (int odd_code : {100, 101}) {
    std::vector<uint16_t> depth(size_t(width) * height);
    for (int y = 0; y < height; ++y)
      for (int x = 0; x < width; ++x) depth[size_t(y) * width + x] = uint16_t(row_strip[y] % 2 ? odd_code : 100);
    std::vector<uint32_t> order(depth.size());
    for (size_t i = 0; i < order.size(); ++i) order[i] = uint32_t(i);
    for (int pass = 0; pass < 3; ++pass) {
      if (pass == 1) std::reverse(order.begin(), order.end());
      if (pass == 2) std::shuffle(order.begin(), order.end(), rng);
      uint64_t drops = 0;
      const fdb::StripCodes warped =
          fdb::forward_warp_strips(map_of, row_strip, depth, width, height, band, drops, order);
      wrong += owner(warped, odd_code);
      ++runs;
    }
  }
  check(wrong == 0 && runs == 6, "strip_equal_codes",
        "%ld pixels of %d runs keep the wrong strip where strips 0 and 1 and strips 1 and 2 meet "
        "(the even strip for equal codes, the odd strip for a larger code)", wrong, runs);
}

// A failed pose burst makes its four strips use the job's pose of its reference
void test_strip_pose_error(const std::string& scenes, const fdb::BuildParams& build) {
  const Case c = scene_case(scenes, "general", "strip_pose_error");
  if (!c.loaded) return;
  const fdb::BuildParams small = layout_build(build);
  const PoseOf moved = [&](int r, int s) { return turned_pose(c.job, r, 0.3 * (s + 1), -0.1 * s); };
  const fdb::Job clean = with_strips(c.job, 32, moved);
  fdb::Job failed = clean;
  failed.pose_errors[0] = {1};
  const fdb::Job replaced = with_strips(c.job, 32, [&](int r, int s) {
    return r == 0 && s >= 4 ? job_pose(c.job, 0) : moved(r, s);
  });
  const fdb::Bank frame = fdb::generate_bank(c.job, small);
  const std::vector<fdb::Bank> strips = fdb::generate_strips(failed, small);

  // Maps of reference 0 are forward 0 and 1 and reverse 0 and 2
  int job_maps = 0, moved_maps = 0;
  for (int s = 0; s < int(strips.size()); ++s) {
    const bool own = same_map(strips[s].fwd[0], frame.fwd[0]) && same_map(strips[s].fwd[1], frame.fwd[1]) &&
                     same_map(strips[s].rev[0], frame.rev[0]) && same_map(strips[s].rev[2], frame.rev[2]) &&
                     strips[s].c0[0] == frame.c0[0] && strips[s].c1[2] == frame.c1[2];
    const bool other = same_map(strips[s].fwd[2], frame.fwd[2]) || same_map(strips[s].rev[1], frame.rev[1]);
    job_maps += own && s >= 4;
    moved_maps += !own && s < 4 && !other;
  }
  fdb::Options options;
  options.run_double = false;
  const fdb::Result with_error = fdb::run_frame(failed, c.ref, small, options);
  const fdb::Result by_table = fdb::run_frame(replaced, c.ref, small, options);
  const fdb::Result without = fdb::run_frame(clean, c.ref, small, options);
  const bool same = same_planes(with_error, by_table) && with_error.band_drops == by_table.band_drops;
  check(strips.size() == 8 && job_maps == 4 && moved_maps == 4 && same && !same_planes(with_error, without),
        "strip_pose_error", "burst 1 of reference 0 failed: %d of strips 4 to 7 use the job's maps, "
        "%d of strips 0 to 3 keep their own, planes equal to a table holding the job's pose %d, "
        "differ from no error %d", job_maps, moved_maps, same, !same_planes(with_error, without));
}

// Fixed positions within 1/32 px of the double path with random strip poses
void test_strip_positions(const fdb::BuildParams& base_build) {
  std::mt19937_64 rng(411);
  std::uniform_real_distribution<double> unit(-1.0, 1.0);
  PositionTally tally;
  for (int trial = 0; trial < 60; ++trial) {
    fdb::BuildParams build = layout_build(base_build);
    build.depth_bits = 8 + int(rng() % 5);
    const int width = 64 * (1 + int(rng() % 8));
    const int height = 2 * (16 + int(rng() % 240));
    const fdb::Job base = random_job(rng, width, height);
    const fdb::Job job = with_strips(base, 32 << (rng() % 2), [&](int, int) {
      fdb::CameraRegs cam;
      const double t[3] = {40 * unit(rng), 40 * unit(rng), 40 * unit(rng)};
      set_pose(cam, 10 * unit(rng), 10 * unit(rng), 10 * unit(rng), t);
      fdb::PoseRegs pose;
      std::copy(cam.rot, cam.rot + 9, pose.rot);
      std::copy(cam.trans, cam.trans + 3, pose.trans);
      return pose;
    });
    const std::vector<fdb::Bank> strips = fdb::generate_strips(job, build);
    for (int s = 0; s < int(strips.size()); ++s)
      sample_positions(rng, strips[s], fdb::Geometry(fdb::strip_job(job, s), build), width, height,
                       build.depth_bits, 400, tally);
  }
  check(tally.over == 0 && tally.ok_mismatch == 0 && tally.compared > 50000, "strip_positions_1_32",
        "%ld strip positions, %ld beyond 1/32 px, %ld not projected, worst %.5f px at %s",
        tally.compared, tally.over, tally.ok_mismatch, tally.worst, tally.where.c_str());
}

// Rolling-shutter scenes: positions of every pixel against the strip's double
// geometry, fixed Y-PSNR against the double path, and for the yaw turn the
// double path with strips against the same frame warped with the job's pose
void test_strip_scenes(const std::string& scenes, const fdb::BuildParams& build) {
  for (const char* kind : {"yaw", "pitch", "shift", "combined"}) {
    const std::string name = std::string("strips_") + kind;
    const Case c = scene_case(scenes, name.c_str(), name.c_str());
    if (!c.loaded) continue;
    std::vector<fdb::Geometry> geometry;
    for (int s = 0; s < fdb::strip_count(c.job); ++s) geometry.emplace_back(fdb::strip_job(c.job, s), build);
    fdb::Options options;
    long compared = 0, over = 0;
    double worst = 0.0;
    const auto judge = [&](bool ok, double u, double v, const fdb::PosDouble& ref) {
      if (!ok || !ref.ok || std::fabs(ref.u) > 4.0 * c.width || std::fabs(ref.v) > 4.0 * c.height) return;
      const double err = std::max(std::fabs(u / 256.0 - ref.u), std::fabs(v / 256.0 - ref.v));
      ++compared;
      over += err > 1.0 / 32;
      worst = std::max(worst, err);
    };
    options.on_forward = [&](const fdb::ForwardRecord& rec) {
      if (rec.code == 0) return;
      judge(rec.ok, rec.u, rec.v, geometry[size_t(rec.strip)].forward(rec.ref, rec.eye, rec.x, rec.s, rec.code));
    };
    options.on_reverse = [&](const fdb::ReverseRecord& rec) {
      if (rec.code == 0) return;
      judge(rec.ok, rec.u, rec.v, geometry[size_t(rec.strip)].reverse(rec.eye, rec.ref, rec.x, rec.t, rec.code));
    };
    const fdb::Result res = fdb::run_frame(c.job, c.ref, build, options);
    double fixed[2], ideal[2];
    for (int e = 0; e < 2; ++e) {
      fixed[e] = fdb::psnr(res.eye[e].luma, c.truth[e]);
      ideal[e] = fdb::psnr(res.luma_double[e], c.truth[e]);
    }
    check(over == 0 && compared > 100000 && fixed[0] >= ideal[0] - 0.1 && fixed[1] >= ideal[1] - 0.1,
          name.c_str(), "%d strips, %ld positions, %ld beyond 1/32 px, worst %.5f px; Y-PSNR fixed "
          "%.4f and %.4f dB, double %.4f and %.4f dB", fdb::strip_count(c.job), compared, over, worst,
          fixed[0], fixed[1], ideal[0], ideal[1]);
    if (std::string(kind) != "yaw") continue;

    // The same references warped with the job's reference poses alone
    fdb::Job single = c.job;
    single.strip_en = 0;
    fdb::Options plain;
    const fdb::Result job_pose_only = fdb::run_frame(single, c.ref, build, plain);
    double single_psnr[2];
    for (int e = 0; e < 2; ++e) single_psnr[e] = fdb::psnr(job_pose_only.luma_double[e], c.truth[e]);
    const double gain = std::min(ideal[0] - single_psnr[0], ideal[1] - single_psnr[1]);
    check(gain >= 1.0, "strip_yaw_correction",
          "double-path Y-PSNR with strip poses %.4f and %.4f dB, with the job's pose alone %.4f "
          "and %.4f dB, smaller gain %.2f dB (at least 1 dB required)", ideal[0], ideal[1],
          single_psnr[0], single_psnr[1], gain);
  }
}

// Meshes whose output rows reach far from their pinhole rows, with strips at
// STRIP_MIN: a rolled mesh wider than the ring, a mesh that goes back, an
// offset of 40 rows and a knot row read as zero. No code may come from a strip
// outside its output row's window, which the model asserts in both paths, and
// a table of the job's own poses keeps the planes of strips off.
void test_strip_meshes(const std::string& scenes, const fdb::BuildParams& build) {
  const Case c = scene_case(scenes, "general", "strip_meshes");
  if (!c.loaded) return;
  const double centre_x = c.width / 2.0;
  const int zeroed_row = 4;
  struct Kind {
    const char* name;
    KnotMap knot;
  };
  const Kind kinds[] = {
      {"rolled", [&](int, int X, int Y, double& x, double& y) {
         x = X;
         y = Y + 60.0 / c.width * (X - centre_x);
       }},
      {"back", [&](int e, int X, int Y, double& x, double& y) {
         x = X;
         y = (e == 0 && Y >= 128) ? Y - 48 : Y;
       }},
      {"offset", [&](int, int X, int Y, double& x, double& y) {
         x = X;
         y = Y + 40;
       }},
      {"zeroed knot row", [&](int, int X, int Y, double& x, double& y) {
         const bool zero = Y == zeroed_row * fdb::CELL;
         x = zero ? 0 : X;
         y = zero ? 0 : Y;
       }},
  };
  int runs = 0, thrown = 0, differ = 0;
  std::string failures;
  for (const fdb::BuildParams& run_build : {build, layout_build(build)}) {
    const int strip_rows = fdb::strip_min(run_build);
    for (const Kind& kind : kinds) {
      const fdb::Job mesh = mesh_job(c.job, c.width, c.height, kind.knot);
      const fdb::Job moved = with_strips(mesh, strip_rows, [&](int r, int s) {
        return turned_pose(mesh, r, 0.5 * (s % 3), 0.2 * (s % 2));
      });
      const fdb::Job own = with_strips(mesh, strip_rows, [&](int r, int) { return job_pose(mesh, r); });
      fdb::Options options;
      options.run_double = false;
      try {
        fdb::run_frame(moved, c.ref, run_build);
        differ += !same_planes(fdb::run_frame(mesh, c.ref, run_build, options),
                               fdb::run_frame(own, c.ref, run_build, options));
      } catch (const std::logic_error& error) {
        ++thrown;
        failures += std::string(" ") + kind.name + ": " + error.what();
      }
      ++runs;
    }
  }
  check(runs == 8 && thrown == 0 && differ == 0, "strip_meshes",
        "%d meshes at STRIP_MIN of two builds, %d selections outside the window, %d tables of the "
        "job's poses differ from strips off%s", runs, thrown, differ, failures.c_str());
}

// Pose flag of a strip whose bound exceeds the band, and of no other strip
void test_strip_pose_flag(const std::string& scenes, const fdb::BuildParams& build) {
  const Case c = scene_case(scenes, "general", "strip_pose_flag");
  if (!c.loaded) return;
  const int tilted = 1;
  const fdb::Job job = with_strips(c.job, fdb::strip_min(build), [&](int r, int s) {
    return r == 1 && s == tilted ? turned_pose(c.job, 1, 0.0, 5.0) : job_pose(c.job, r);
  });
  fdb::Job calm = job;
  calm.pose_errors[1] = {0};
  fdb::Options options;
  options.run_double = false;
  const fdb::Result res = fdb::run_frame(job, c.ref, build, options);
  const fdb::Result calm_res = fdb::run_frame(calm, c.ref, build, options);

  // Brute-force displacement of each strip's double geometry
  int wrong = 0, raised = 0;
  for (int s = 0; s < fdb::strip_count(job); ++s) {
    const double brute =
        largest_shift(fdb::Geometry(fdb::strip_job(job, s), build), c.width, c.height, build);
    const bool over = std::ceil(brute - 1e-9) > build.band;
    wrong += over != res.strip_pose_flag[size_t(s)];
    raised += res.strip_pose_flag[size_t(s)];
  }
  check(wrong == 0 && raised == 1 && res.strip_pose_flag[tilted] && res.pose && !calm_res.pose &&
            res.band_drops > calm_res.band_drops,
        "strip_pose_flag", "strip %d of %d of reference 1 pitched 5 deg: %d strips flagged, %d flags "
        "off the brute-force bound, frame flag %d, band drops %llu; with its burst failed flag %d "
        "and drops %llu", tilted, fdb::strip_count(job), raised, wrong, res.pose,
        (unsigned long long)res.band_drops, calm_res.pose, (unsigned long long)calm_res.band_drops);
}

// The tag selects a strip of the output row's window, and the model asserts
// that it is the strip the code came from
void test_strip_select() {
  fdb::Job frame;
  frame.width = 64;
  frame.height = 128;
  const fdb::Job job = with_strips(frame, 32, [](int, int) { return fdb::PoseRegs(); });
  fdb::Bank bank;
  fdb::BuildParams build;
  build.band = 8;
  build.mesh_rows = 8;
  const std::vector<fdb::Bank> strips(4, bank);
  const fdb::FrameContext ctx = fdb::frame_context(job, bank, nullptr, build, &strips);

  // Eye row 20 holds source rows 11 to 29 (strip 0), eye row 40 rows 31 to 49 (strips 0 and 1)
  const bool plain = fdb::select_strip(ctx, 0, 20, 0) == 0 && fdb::select_strip(ctx, 0, 40, 0) == 0 &&
                     fdb::select_strip(ctx, 0, 40, 1) == 1 && fdb::select_strip(ctx, 1, 100, 3) == 3;
  int thrown = 0;
  const std::array<int, 2> probes[3] = {{20, 1}, {40, 2}, {40, 3}};
  for (const std::array<int, 2>& probe : probes) {
    try {
      fdb::select_strip(ctx, 0, probe[0], probe[1]);
    } catch (const std::logic_error&) {
      ++thrown;
    }
  }
  check(plain && thrown == 3, "strip_select_assertion",
        "strips chosen by tag right %d, %d of 3 codes from a strip outside the row's window caught",
        plain, thrown);
}

void test_strip_push(const std::string& scenes, const fdb::BuildParams& build) {
  const Case c = scene_case(scenes, "general", "strip_push_checks");
  if (!c.loaded) return;
  const int strip_min = fdb::strip_min(build);
  const fdb::Job good = with_strips(c.job, strip_min, [&](int r, int) { return job_pose(c.job, r); });
  const std::vector<BadJob> bad = {
      {"rows not a power of two", [&](fdb::Job& j) { j.strip_rows = uint32_t(strip_min + strip_min / 2); }},
      {"rows below STRIP_MIN", [&](fdb::Job& j) { j.strip_rows = uint32_t(strip_min / 2); }},
      {"rows above 2048", [](fdb::Job& j) { j.strip_rows = 4096; }},
      {"rows zero", [](fdb::Job& j) { j.strip_rows = 0; }},
      {"table 0 base", [](fdb::Job& j) { j.pose_addr[0] += 64; }},
      {"table 1 base", [](fdb::Job& j) { j.pose_addr[1] += 128; }},
  };
  std::string reason, accepted;
  const int accepted_bad = accepted_bad_jobs(good, bad, build, accepted);
  fdb::Job off = good;
  off.strip_en = 0;
  off.strip_rows = 3;
  off.pose_addr[0] = 1;
  const bool good_ok = fdb::job_accepted(good, build, reason);
  const bool off_ok = fdb::job_accepted(off, build, reason);

  // STRIP_PIX_MIN on a 64-pixel frame at BAND 8, where STRIP_MIN is 32 rows
  fdb::Job narrow = good;
  narrow.width = 64;
  narrow.strip_rows = 32;
  const bool short_strip = fdb::job_accepted(narrow, layout_build(build), reason);
  narrow.strip_rows = 64;
  const bool pixel_limit = fdb::job_accepted(narrow, layout_build(build), reason);
  check(good_ok && off_ok && accepted_bad == 0 && !short_strip && pixel_limit, "strip_push_checks",
        "STRIP_MIN %d accepted %d, strips off with garbage accepted %d, %d bad jobs accepted%s, "
        "64 x 32 strip accepted %d, 64 x 64 strip accepted %d", strip_min, good_ok, off_ok,
        accepted_bad, accepted.c_str(), short_strip, pixel_limit);
}

// Job, pose table and failed burst files read back equal, and older job files
// read as strips off
void test_strip_files(const std::string& scenes, const fdb::BuildParams& build) {
  const Case c = scene_case(scenes, "general", "strip_case_files");
  if (!c.loaded) return;
  const std::string folder = scenes + "_strip_files";
  const std::string command = "mkdir -p '" + folder + "'";
  const bool made = std::system(command.c_str()) == 0;
  fdb::Job job = with_strips(c.job, fdb::strip_min(build),
                             [&](int r, int s) { return turned_pose(c.job, r, 0.5 * s, 0.25); });
  job.pose_errors[1] = {0, 3};
  const bool written = made && fdb::write_job(folder + "/job0.txt", job) && fdb::write_poses(folder, 0, job);
  fdb::Job back;
  std::string error;
  const bool read = fdb::read_job(folder + "/job0.txt", back, error) && fdb::read_poses(folder, 0, back, error);
  const bool same = read && back.strip_en == 1 && back.strip_rows == job.strip_rows &&
                    back.pose_addr[0] == job.pose_addr[0] && back.pose_addr[1] == job.pose_addr[1] &&
                    back.pose_table[0] == job.pose_table[0] && back.pose_table[1] == job.pose_table[1] &&
                    back.pose_errors[0].empty() && back.pose_errors[1] == job.pose_errors[1];
  fdb::Job old;
  const bool old_off = fdb::read_job(scenes + "/general/job0.txt", old, error) && old.strip_en == 0 &&
                       fdb::strip_count(old) == 1 && fdb::read_poses(scenes + "/general", 0, old, error);
  check(written && same && old_off, "strip_case_files",
        "written %d, read back equal %d, release job file reads as strips off %d %s", written, same,
        old_off, error.c_str());
}

// ============================================================================
// Temporal filling
// ============================================================================
// A rig of four equal cameras with the identity pose, so every reference pixel
// lands on the same eye pixel, and references whose depth is constant but for
// full-height hole columns. The holes, their depths and the values that
// history must bring back then follow by hand.
constexpr int FLAT_CODE = 200;

int flat_luma(int x, int y, int frame) { return 200 + 3 * (x % 128) + 5 * y + 40 * frame; }
int flat_cb(int j, int i, int frame) { return 300 + 2 * j + 7 * i + 30 * frame; }
int flat_cr(int j, int i, int frame) { return 700 - j - 3 * i - 20 * frame; }

fdb::Job flat_job(int width, int height) {
  fdb::Job job;
  job.width = uint32_t(width);
  job.height = uint32_t(height);
  for (int c = 0; c < 4; ++c) {
    fdb::CameraRegs& cam = job.cam[c];
    cam.fx = cam.fy = to_reg(100.0, 16);
    cam.cx = to_reg((width - 1) / 2.0, 16);
    cam.cy = to_reg((height - 1) / 2.0, 16);
    for (int k = 0; k < 9; ++k) cam.rot[k] = (k % 4 == 0) ? (1u << 30) : 0u;
  }
  job.near_mm = to_reg(700.0, 16);
  job.far_mm = to_reg(6000.0, 16);
  job.blend_thr = 32 * 16;
  job.bg_thr = 64 * 16;
  job.expand = 0;
  job.narrow = 4;
  const uint32_t stride = 1024;
  for (int p = 0; p < fdb::NUM_PLANES; ++p) {
    job.plane_addr[p] = uint64_t(p + 1) << 20;
    job.plane_stride[p] = stride;
  }
  job.temporal_en = 1;
  for (int e = 0; e < 2; ++e) {
    job.hist_addr[e] = uint64_t(16 + e) << 20;
    job.hist_stride[e] = stride;
  }
  for (int k = 0; k < 9; ++k) job.motion_rot[k] = (k % 4 == 0) ? (1u << 30) : 0u;
  job.hist_thr = 8;
  job.age_limit = 3;
  return job;
}

void flat_refs(int width, int height, int frame, const std::vector<int>& hole_columns,
               fdb::RefFrame ref[2]) {
  for (int r = 0; r < 2; ++r) {
    ref[r].luma.resize(size_t(width) * height);
    ref[r].depth.assign(size_t(width) * height, FLAT_CODE);
    ref[r].chroma.resize(size_t(width) * (height / 2));
    for (int y = 0; y < height; ++y)
      for (int x = 0; x < width; ++x) {
        ref[r].luma[size_t(y) * width + x] = uint16_t(flat_luma(x, y, frame));
        for (int col : hole_columns)
          if (x == col) ref[r].depth[size_t(y) * width + x] = 0;
      }
    for (int i = 0; i < height / 2; ++i)
      for (int j = 0; j < width / 2; ++j) {
        ref[r].chroma[size_t(i) * width + 2 * j] = uint16_t(flat_cb(j, i, frame));
        ref[r].chroma[size_t(i) * width + 2 * j + 1] = uint16_t(flat_cr(j, i, frame));
      }
  }
}

struct FlatRun {
  std::vector<fdb::Result> results;
  fdb::History history;
};

fdb::Options luma_only() {
  fdb::Options options;
  options.run_double = false;
  return options;
}

// Frames of the flat rig in one sequence, hole columns and job per frame
FlatRun run_flat(const std::vector<fdb::Job>& jobs, const std::vector<std::vector<int>>& holes,
                 const fdb::BuildParams& build, bool run_double = false) {
  FlatRun run;
  fdb::Options options = luma_only();
  options.run_double = run_double;
  for (size_t k = 0; k < jobs.size(); ++k) {
    fdb::RefFrame ref[2];
    flat_refs(int(jobs[k].width), int(jobs[k].height), int(k), holes[k], ref);
    run.results.push_back(fdb::run_frame(jobs[k], ref, build, options, run.history));
  }
  return run;
}

// The same frame with its history skipped: every hole keeps its spatial fill
fdb::Result flat_spatial(const fdb::Job& job, int frame, const std::vector<int>& holes,
                         const fdb::BuildParams& build) {
  fdb::RefFrame ref[2];
  flat_refs(int(job.width), int(job.height), frame, holes, ref);
  fdb::History none;
  return fdb::run_frame(job, ref, build, luma_only(), none);
}

bool is_column(int x, const std::vector<int>& columns) {
  return std::find(columns.begin(), columns.end(), x) != columns.end();
}

// Word of a seen pixel of the flat rig, the same everywhere
uint16_t flat_word(const fdb::Result& result) { return result.hist_words[0][0]; }

void test_temporal_word() {
  struct Case {
    int age;
    int64_t q;
    uint16_t word;
  } cases[] = {{0, 0, 0},          {0, 7, 0},          {0, 8, 1},         {0, 23, 1},
               {0, 24, 2},         {3, 100, 0x6006},   {7, 131063, 0xFFFF}, {1, 131064, 0x3FFF},
               {0, 16777215, 0x1FFF}, {2, -5, 0x4000}};
  int wrong = 0;
  for (const Case& c : cases) wrong += fdb::history_word(c.age, c.q) != c.word;
  check(wrong == 0, "temporal_word", "%d of %zu words wrong against hand values", wrong,
        sizeof cases / sizeof cases[0]);
}

// Identity motion over a static scene: every hole that passes its checks
// takes the previous frame's value exactly
void test_temporal_identity(const fdb::BuildParams& build) {
  const int width = 128, height = 16;
  const fdb::Job job = flat_job(width, height);
  const std::vector<int> first = {10, 11, 12}, second = {20, 21, 22};
  const FlatRun run = run_flat({job, job}, {first, second}, build);
  const fdb::Result& r0 = run.results[0];
  const fdb::Result& r1 = run.results[1];

  // Exact identity map
  const fdb::Map& map = r1.history_maps.map[0];
  const int64_t one_xy = int64_t(1) << fdb::MAP_XY_FRAC, one_w = int64_t(1) << fdb::MAP_W_FRAC;
  const int64_t identity[9] = {one_xy, 0, 0, 0, one_xy, 0, 0, 0, one_w};
  const bool exact_map = std::equal(map.h0, map.h0 + 9, identity) &&
                         std::all_of(map.h1, map.h1 + 9, [](int64_t v) { return v == 0; }) &&
                         same_map(map, r1.history_maps.map[1]);

  // Hand values: the second frame's holes hold the first frame's samples
  const uint16_t seen = flat_word(r0);
  const uint16_t aged = uint16_t((1 << fdb::HIST_AGE_SHIFT) | fdb::word_depth(seen));
  long wrong = 0, taken = 0;
  for (int e = 0; e < 2; ++e)
    for (int t = 0; t < height; ++t)
      for (int x = 0; x < width; ++x) {
        const size_t at = size_t(t) * width + x;
        const bool hole = is_column(x, second);
        const int frame = hole ? 0 : 1;
        wrong += r1.eye[e].luma[at] != flat_luma(x, t, frame);
        wrong += r1.hist_words[e][at] != (hole ? aged : seen);
        wrong += r0.hist_words[e][at] != (is_column(x, first) ? 0 : seen);
        taken += hole;
        if (x % 2 || t % 2) continue;
        const size_t cat = size_t(t / 2) * width + x;
        wrong += r1.eye[e].chroma[cat] != flat_cb(x / 2, t / 2, frame);
        wrong += r1.eye[e].chroma[cat + 1] != flat_cr(x / 2, t / 2, frame);
      }
  const bool counts = r0.hist_skipped && !r0.hist_used && r1.hist_used && !r1.hist_skipped &&
                      r1.hist_taken[0] + r1.hist_taken[1] == uint64_t(taken) && r1.hist_drops == 0 &&
                      !r1.history_maps.flag;
  check(exact_map && counts && wrong == 0 && seen != 0, "temporal_identity",
        "identity map exact %d, %ld hole pixels taken, %ld samples or words off the hand values, "
        "seen word 0x%04x, first frame skipped %d", exact_map, taken, wrong, seen, r0.hist_skipped);
}

// The static case of the ray caster: the second frame loses four rows of depth,
// and every filled pixel taken from history equals the first frame's output
void test_temporal_static_scene(const std::string& scenes, const fdb::BuildParams& build) {
  const std::string folder = scenes + "/temporal_static";
  fdb::History history;
  fdb::Result result[2];
  int width = 0;
  for (int j = 0; j < 2; ++j) {
    const Case c = load_case(folder, j);
    if (!c.loaded) {
      check(false, "temporal_static_scene", "scene missing");
      return;
    }
    result[j] = fdb::run_frame(c.job, c.ref, build, luma_only(), history);
    width = c.width;
  }
  long taken = 0, wrong = 0, filled = 0;
  for (int e = 0; e < 2; ++e) {
    const std::vector<uint16_t>& words = result[1].hist_words[e];
    for (size_t i = 0; i < words.size(); ++i) {
      if (!result[1].filled[e][i]) continue;
      ++filled;
      if (fdb::word_age(words[i]) == 0) continue;
      ++taken;
      wrong += result[1].eye[e].luma[i] != result[0].eye[e].luma[i];
      const int x = int(i % width), t = int(i / width);
      if (x % 2 || t % 2) continue;
      const size_t cat = size_t(t / 2) * width + x;
      const bool chroma_taken = result[1].eye[e].chroma[cat] == result[0].eye[e].chroma[cat] &&
                                result[1].eye[e].chroma[cat + 1] == result[0].eye[e].chroma[cat + 1];
      wrong += !chroma_taken;
    }
  }
  check(taken > 0 && wrong == 0 && taken == long(result[1].hist_taken[0] + result[1].hist_taken[1]),
        "temporal_static_scene", "%ld of %ld filled pixels taken from history, %ld differ from the "
        "previous frame", taken, filled, wrong);
}

// Words one frame old pass below the age limit and fail at it
void test_temporal_age(const fdb::BuildParams& build) {
  const int width = 128, height = 16;
  const std::vector<int> first = {10, 11, 12}, second = {20, 21, 22};
  long wrong = 0;
  uint64_t taken[3] = {};
  for (int limit = 1; limit <= 3; ++limit) {
    fdb::Job job = flat_job(width, height);
    job.age_limit = uint32_t(limit);
    const FlatRun run = run_flat({job, job, job}, {first, second, second}, build);
    const fdb::Result& r2 = run.results[2];
    const fdb::Result spatial = flat_spatial(job, 2, second, build);
    const uint16_t seen = flat_word(r2);
    const bool pass = limit >= 2;
    taken[limit - 1] = r2.hist_taken[0] + r2.hist_taken[1];
    for (int e = 0; e < 2; ++e)
      for (int t = 0; t < height; ++t)
        for (int x : second) {
          const size_t at = size_t(t) * width + x;
          const int want = pass ? flat_luma(x, t, 0) : spatial.eye[e].luma[at];
          const uint16_t word = pass ? uint16_t((2 << fdb::HIST_AGE_SHIFT) | fdb::word_depth(seen)) : 0;
          wrong += r2.eye[e].luma[at] != want || r2.hist_words[e][at] != word;
        }
  }
  const uint64_t all = 2 * 3 * height;
  check(wrong == 0 && taken[0] == 0 && taken[1] == all && taken[2] == all, "temporal_age_limit",
        "age-1 words taken at limits 1, 2 and 3: %llu, %llu and %llu pixels of %llu, %ld samples "
        "or words off the hand values", (unsigned long long)taken[0], (unsigned long long)taken[1],
        (unsigned long long)taken[2], (unsigned long long)all, wrong);
}

// The depth check passes at |(qi << 4) - q'| = T and fails one below
void test_temporal_threshold(const fdb::BuildParams& build) {
  const int width = 128, height = 16;
  const std::vector<int> first = {10, 11, 12}, second = {20, 21, 22};
  fdb::Job job = flat_job(width, height);
  const FlatRun probe = run_flat({job}, {first}, build);
  const int64_t q = probe.results[0].depth[0][0];
  const int64_t qi = fdb::word_depth(flat_word(probe.results[0]));
  const int64_t gap = std::llabs((qi << 4) - q);
  uint64_t at_gap = 0, below = 0;
  job.hist_thr = uint32_t(gap);
  at_gap = run_flat({job, job}, {first, second}, build).results[1].hist_taken[0];
  if (gap > 0) {
    job.hist_thr = uint32_t(gap - 1);
    below = run_flat({job, job}, {first, second}, build).results[1].hist_taken[0];
  }
  check(at_gap == uint64_t(3 * height) && below == 0, "temporal_threshold",
        "q %lld, qi %lld, gap %lld: %llu of %d taken at the gap, %llu one below", (long long)q,
        (long long)qi, (long long)gap, (unsigned long long)at_gap, 3 * height,
        (unsigned long long)below);
}

// A chroma site whose luma passes takes history chroma only when its own four
// site words pass
void test_temporal_chroma_sites(const fdb::BuildParams& build) {
  const int width = 128, height = 16;
  const std::vector<int> first = {22, 23, 24}, second = {18, 19, 20};
  const fdb::Job job = flat_job(width, height);
  const FlatRun run = run_flat({job, job}, {first, second}, build);
  const fdb::Result& r1 = run.results[1];
  const fdb::Result spatial = flat_spatial(job, 1, second, build);
  long wrong = 0, history_sites = 0, kept_sites = 0;
  for (int e = 0; e < 2; ++e)
    for (int t = 0; t < height; ++t)
      for (int x : second) {
        wrong += r1.eye[e].luma[size_t(t) * width + x] != flat_luma(x, t, 0);
        if (x % 2 || t % 2) continue;
        const size_t cat = size_t(t / 2) * width + x;

        // Column 20 reads the site words of columns 20 and 22, and 22 was filled spatially
        const bool from_history = x == 18;
        const int cb = from_history ? flat_cb(x / 2, t / 2, 0) : spatial.eye[e].chroma[cat];
        const int cr = from_history ? flat_cr(x / 2, t / 2, 0) : spatial.eye[e].chroma[cat + 1];
        wrong += r1.eye[e].chroma[cat] != cb || r1.eye[e].chroma[cat + 1] != cr;
        (from_history ? history_sites : kept_sites)++;
      }
  const bool differs = spatial.eye[0].chroma[20] != flat_cb(10, 0, 0);
  check(wrong == 0 && r1.hist_drops == 0 && differs, "temporal_chroma_sites",
        "%ld sites from history, %ld keep the hole filler's chroma, %ld samples off, %llu drops",
        history_sites, kept_sites, wrong, (unsigned long long)r1.hist_drops);
}

// Expected outcome of one fault of the previous frame or of a history read,
// counted by hand on the flat rig with holes at columns 20 to 22 and 150 to 152
struct FaultCase {
  const char* name;
  fdb::HistBurst burst;
  fdb::RowWrite row;
  bool is_read;
  std::vector<int> luma_rows;    // rows whose pixels at the faulted columns keep the spatial fill
  std::vector<int> chroma_rows;  // chroma site rows that keep the hole filler's chroma
  int first_column;              // 20 or 150 for a read, -1 for a write, which fails whole rows
  uint64_t drops;
};

void test_temporal_faults(const fdb::BuildParams& build) {
  const int width = 256, height = 16;
  const std::vector<int> none, holes = {20, 21, 22, 150, 151, 152};
  const FaultCase cases[] = {
      {"luma read", {0, fdb::HIST_LUMA, 5, 1}, {}, true, {4, 5}, {}, 150, 6},
      {"history read", {0, fdb::HIST_WORDS, 6, 0}, {}, true, {5, 6}, {4}, 20, 8},
      {"CbCr read", {0, fdb::HIST_CHROMA, 2, 0}, {}, true, {}, {2, 4}, 20, 4},
      {"luma write", {}, {0, fdb::HIST_LUMA, 5}, false, {4, 5}, {2}, -1, 16},
      {"CbCr write", {}, {0, fdb::HIST_CHROMA, 3}, false, {5, 6}, {4}, -1, 16},
      {"history write", {}, {0, fdb::HIST_WORDS, 9}, false, {8, 9}, {6}, -1, 16},
  };
  for (const FaultCase& fc : cases) {
    fdb::Job first = flat_job(width, height), second = first;
    if (fc.is_read)
      second.hist_errors.push_back(fc.burst);
    else
      first.write_errors.push_back(fc.row);
    const FlatRun run = run_flat({first, second}, {none, holes}, build);
    const fdb::Result& r1 = run.results[1];
    const fdb::Result spatial = flat_spatial(second, 1, holes, build);
    long wrong = 0;
    for (int e = 0; e < 2; ++e)
      for (int t = 0; t < height; ++t)
        for (int x : holes) {
          const bool faulted_columns =
              e == 0 && (fc.first_column < 0 || (x >= fc.first_column && x < fc.first_column + 3));
          const bool luma_kept = faulted_columns && is_column(t, fc.luma_rows);
          const size_t at = size_t(t) * width + x;
          const int luma = luma_kept ? spatial.eye[e].luma[at] : flat_luma(x, t, 0);
          wrong += r1.eye[e].luma[at] != luma;
          wrong += (r1.hist_words[e][at] == 0) != luma_kept;
          if (x % 2 || t % 2) continue;
          const size_t cat = size_t(t / 2) * width + x;
          const bool chroma_kept = luma_kept || (faulted_columns && is_column(t, fc.chroma_rows));
          const int cb = chroma_kept ? spatial.eye[e].chroma[cat] : flat_cb(x / 2, t / 2, 0);
          const int cr = chroma_kept ? spatial.eye[e].chroma[cat + 1] : flat_cr(x / 2, t / 2, 0);
          wrong += r1.eye[e].chroma[cat] != cb || r1.eye[e].chroma[cat + 1] != cr;
        }
    const uint64_t read_errors = fc.is_read ? 1 : 0;
    char name[64];
    std::snprintf(name, sizeof name, "temporal_fault_%s", fc.name);
    for (char* p = name; *p; ++p)
      if (*p == ' ') *p = '_';
    check(wrong == 0 && r1.hist_drops == fc.drops && r1.hist_read_errors == read_errors, name,
          "%llu drops (%llu by hand), %llu read errors, %ld samples or words off",
          (unsigned long long)r1.hist_drops, (unsigned long long)fc.drops,
          (unsigned long long)r1.hist_read_errors, wrong);
  }
}

// Takes decide on enable, reset, size, near and far only
void test_temporal_take(const fdb::BuildParams& build) {
  const int width = 128, height = 16;
  const std::vector<int> first = {10, 11, 12}, second = {20, 21, 22};
  const fdb::Job job = flat_job(width, height);
  fdb::Job off = job, wider = job, nearer = job, farther = job;
  off.temporal_en = 0;
  wider.width = 192;
  nearer.near_mm += 1;
  farther.far_mm -= 1;
  struct Step {
    const char* name;
    fdb::Job previous;
    bool usable;
  } steps[] = {{"temporal", job, true},     {"temporal off", off, false},
               {"other width", wider, false}, {"other near", nearer, false},
               {"other far", farther, false}};
  int wrong = 0;
  std::string seen;
  for (const Step& step : steps) {
    const FlatRun run = run_flat({step.previous, job}, {first, second}, build);
    const fdb::Result& r1 = run.results[1];
    const fdb::Result spatial = flat_spatial(job, 1, second, build);
    const bool ok = r1.hist_used == step.usable && r1.hist_skipped == !step.usable &&
                    (step.usable || (same_planes(r1, spatial) && r1.hist_words[0] == spatial.hist_words[0]));
    wrong += !ok;
    seen += std::string(step.name) + (r1.hist_used ? " used" : " skipped") + ", ";
  }

  // First job after reset, and a job after a skipped one
  const FlatRun run = run_flat({job, job, job}, {first, second, first}, build);
  const bool reset_skip = run.results[0].hist_skipped && run.results[1].hist_used &&
                          run.results[2].hist_used;

  // Output planes alternating between two sets, each record that of the job before
  std::vector<fdb::Job> jobs;
  for (int k = 0; k < 4; ++k) {
    fdb::Job next = job;
    for (int p = 6; p < 10; ++p) next.plane_addr[p] += uint64_t(k % 2) << 24;
    for (int e = 0; e < 2; ++e) next.hist_addr[e] += uint64_t(k % 2) << 24;
    jobs.push_back(next);
  }
  const FlatRun alternating = run_flat(jobs, {first, second, first, second}, build);
  int records_wrong = 0;
  for (int k = 1; k < 4; ++k)
    for (int e = 0; e < 2; ++e) {
      const fdb::FrameRecord& rec = alternating.results[size_t(k)].record;
      records_wrong += rec.plane_addr[e][fdb::HIST_LUMA] != jobs[size_t(k - 1)].plane_addr[6 + 2 * e] ||
                       rec.plane_addr[e][fdb::HIST_CHROMA] != jobs[size_t(k - 1)].plane_addr[7 + 2 * e] ||
                       rec.plane_addr[e][fdb::HIST_WORDS] != jobs[size_t(k - 1)].hist_addr[e];
    }

  // Record of the previous job's eye cameras and planes
  fdb::Job moved = job;
  moved.plane_addr[6] = 0x7000000;
  moved.hist_addr[1] = 0x7800000;
  moved.cam[3].fx = to_reg(101.0, 16);
  const fdb::Result r = run_flat({moved, job}, {first, second}, build).results[1];
  const bool record = r.record.plane_addr[0][fdb::HIST_LUMA] == moved.plane_addr[6] &&
                      r.record.plane_addr[1][fdb::HIST_WORDS] == moved.hist_addr[1] &&
                      r.record.plane_addr[1][fdb::HIST_CHROMA] == moved.plane_addr[9] &&
                      r.record.plane_stride[0][fdb::HIST_WORDS] == moved.hist_stride[0] &&
                      r.record.eye[1].fx == moved.cam[3].fx && r.record.eye[0].fx == job.cam[2].fx;
  check(wrong == 0 && reset_skip && record && records_wrong == 0, "temporal_take",
        "%sfirst after reset skipped and later ones used %d, record of the previous job %d, %d "
        "records of alternating planes wrong", seen.c_str(), reset_skip, record, records_wrong);
}

// With temporal filling disabled the sequence changes nothing
void test_temporal_off(const std::string& scenes, const fdb::BuildParams& build) {
  const std::string folder = scenes + "/multiframe";
  fdb::History history;
  int jobs = 0, wrong = 0;
  for (int j = 0; std::ifstream(folder + "/job" + std::to_string(j) + ".txt"); ++j) {
    const Case c = load_case(folder, j);
    if (!c.loaded) break;
    const fdb::Result alone = fdb::run_frame(c.job, c.ref, build);
    const fdb::Result in_sequence = fdb::run_frame(c.job, c.ref, build, fdb::Options(), history);
    wrong += !same_results(alone, in_sequence) || in_sequence.hist_skipped ||
             in_sequence.hist_used || !in_sequence.hist_words[0].empty();
    ++jobs;
  }

  // A job with temporal filling off after a temporal one
  const std::vector<int> first = {10, 11, 12}, second = {20, 21, 22};
  fdb::Job job = flat_job(128, 16), off = job;
  off.temporal_en = 0;
  const FlatRun run = run_flat({job, off}, {first, second}, build);
  const fdb::Result spatial = flat_spatial(off, 1, second, build);
  const bool after = same_planes(run.results[1], spatial) && run.results[1].hist_words[0].empty();
  check(jobs > 0 && wrong == 0 && after, "temporal_off",
        "%d release jobs in a sequence equal to each alone (%d differ), temporal-off job after a "
        "temporal one equal to release %d", jobs, wrong, after);
}

// Brute-force vertical displacement of a history map over the frame and q
// from 0 to the largest eye inverse depth of any pixel and reference code
double history_shift(const fdb::Job& job, const fdb::FrameRecord& record,
                     const fdb::BuildParams& build, int eye) {
  const fdb::Geometry geometry(job, build);
  const fdb::HistoryGeometry history(job, record, build);
  const int width = int(job.width), height = int(job.height);
  const int code_max = (1 << build.depth_bits) - 1;
  double q_hi = 0.0;
  for (int r = 0; r < 2; ++r)
    for (int y = 0; y < height; ++y)
      for (int x = 0; x < width; ++x)
        for (int code : {1, code_max}) q_hi = std::max(q_hi, geometry.eye_inverse_depth(eye, r, x, y, code));
  double worst = 0.0;
  for (int k = 0; k <= 16; ++k) {
    const double q = std::max(1e-3, q_hi * k / 16.0);
    for (int y = 0; y < height; ++y)
      for (int x = 0; x < width; ++x) {
        double q_prev = 0.0;
        const fdb::PosDouble pos = history.map(eye, x, y, q, q_prev);
        if (pos.ok) worst = std::max(worst, std::fabs(pos.v - y));
      }
  }
  return worst;
}

// A random motion within 2 degrees and 8 mm, with the previous eyes of the job
void random_motion(std::mt19937_64& rng, fdb::Job& job, double degrees, double mm) {
  std::uniform_real_distribution<double> unit(-1.0, 1.0);
  fdb::CameraRegs motion;
  const double t[3] = {mm * unit(rng), mm * unit(rng), mm * unit(rng)};
  set_pose(motion, degrees * unit(rng), degrees * unit(rng), degrees * unit(rng), t);
  std::copy(motion.rot, motion.rot + 9, job.motion_rot);
  std::copy(motion.trans, motion.trans + 3, job.motion_trans);
}

fdb::FrameRecord record_of(const fdb::Job& previous) {
  fdb::FrameRecord record;
  record.usable = true;
  record.eye[0] = previous.cam[2];
  record.eye[1] = previous.cam[3];
  return record;
}

// History bound against the brute force, with references ahead of and behind
// the eyes, and the band flag
void test_temporal_bound(const fdb::BuildParams& base_build) {
  std::mt19937_64 rng(7);
  int bad = 0, flags = 0, maps = 0, raised = 0;
  double worst_gap = 0.0;
  for (int trial = 0; trial < 16; ++trial) {
    fdb::BuildParams build = base_build;
    build.depth_bits = (trial % 2) ? 8 : 12;
    build.band = (trial % 4 < 2) ? 8 : 32;
    const int width = 64 * (1 + int(rng() % 3)), height = 2 * (16 + int(rng() % 48));
    fdb::Job job = random_job(rng, width, height);
    job.near_mm = to_reg(400.0 + 100.0 * (trial % 7), 16);
    job.far_mm = to_reg(6000.0, 16);

    // References 40 mm ahead of or behind their eyes, as the review case has them
    for (int r = 0; r < 2; ++r) {
      const double ahead = (trial % 3 == 0) ? -40.0 : 40.0;
      job.cam[r] = job.cam[2 + r];
      job.cam[r].trans[2] = to_reg(fdb::reg_translation(job.cam[2 + r].trans[2]) + ahead, 20);
      job.cam[r].trans[0] = to_reg(fdb::reg_translation(job.cam[2 + r].trans[0]) * 0.5, 20);
    }
    fdb::Job previous = random_job(rng, width, height);
    previous.cam[2] = job.cam[2];
    previous.cam[3] = job.cam[3];
    random_motion(rng, job, 1.0 + trial % 3, 2.0 + 3.0 * (trial % 4));
    const fdb::FrameRecord record = record_of(previous);
    const fdb::HistoryMaps maps_out = fdb::generate_history(job, record, build);
    bool over = false;
    for (int e = 0; e < 2; ++e) {
      const double brute = history_shift(job, record, build, e);
      const double gap = double(maps_out.bound[e]) - brute;
      worst_gap = std::max(worst_gap, gap);
      if (gap < -1e-6 || gap > 1.0 + 1e-6) ++bad;
      over = over || std::ceil(brute - 1e-9) > build.band;
      ++maps;
    }
    flags += over != maps_out.flag;
    raised += maps_out.flag;
  }
  check(bad == 0 && flags == 0 && raised > 0, "temporal_bound",
        "%d history maps, %d bounds off the brute-force maximum over q, %d band flags wrong (%d "
        "raised), largest excess %.3f rows", maps, bad, flags, raised, worst_gap);
}

// A vertical motion beyond the band drops the filled pixels whose footprint
// leaves the window, and one inside it drops none
void test_temporal_window(const fdb::BuildParams& base_build) {
  fdb::BuildParams build = base_build;
  build.band = 2;
  const int width = 128, height = 16;
  const std::vector<int> first = {10, 11, 12}, second = {20, 21, 22};
  uint64_t drops[2] = {}, expected[2] = {};
  bool flag[2] = {};
  double shifts[2] = {};
  for (int k = 0; k < 2; ++k) {
    fdb::Job job = flat_job(width, height);

    // One row at the near plane, or 5.3 at the flat depth
    const double depth_mm = 1.0 / fdb::Geometry(job, build).inverse_depth(FLAT_CODE);
    const double shift_mm = k == 0 ? 700.0 / 100.0 : 5.3 * depth_mm / 100.0;
    shifts[k] = shift_mm;
    fdb::Job moved = job;
    moved.motion_trans[1] = to_reg(shift_mm, 20);
    const FlatRun run = run_flat({job, moved}, {first, second}, build);
    const fdb::Result& r1 = run.results[1];
    drops[k] = r1.hist_drops;
    flag[k] = r1.history_maps.flag;

    // Rows by the double history map at each pixel's q
    const fdb::HistoryGeometry geometry(moved, r1.record, build);
    for (int e = 0; e < 2; ++e)
      for (int t = 0; t < height; ++t)
        for (int x : second) {
          double q_prev = 0.0;
          const double q = double(r1.depth[e][size_t(t) * width + x]) / 16.0;
          const fdb::PosDouble pos = geometry.map(e, x, t, q, q_prev);
          const double row = std::floor(pos.v + 0.5);
          if (!pos.ok || row < 0 || row > height - 1) continue;
          const int r0 = std::clamp(int(std::floor(pos.v)), 0, height - 1);
          const int r1_row = std::clamp(int(std::floor(pos.v)) + 1, 0, height - 1);
          expected[k] += r0 < t - build.band - 1 || r1_row > t + build.band + 1;
        }
  }
  check(!flag[0] && drops[0] == 0 && flag[1] && drops[1] == expected[1] && expected[1] > 0,
        "temporal_window", "%.1f mm: flag %d, %llu drops; %.1f mm: flag %d, %llu drops, %llu by "
        "the double map", shifts[0], flag[0], (unsigned long long)drops[0], shifts[1], flag[1],
        (unsigned long long)drops[1], (unsigned long long)expected[1]);
}

// Depths of 2^18 and more, and W <= 0, are not mapped, and a pixel whose
// rounded position leaves the previous frame keeps its fill without a drop
void test_temporal_unmapped(const fdb::BuildParams& build) {
  const int width = 128, height = 16;
  fdb::Map identity;
  identity.h0[0] = identity.h0[4] = int64_t(1) << fdb::MAP_XY_FRAC;
  identity.h0[8] = int64_t(1) << fdb::MAP_W_FRAC;
  const fdb::HistProj top = fdb::project_history(identity, 7, 5, (int64_t(1) << 18) - 1);
  const fdb::HistProj over = fdb::project_history(identity, 7, 5, int64_t(1) << 18);
  fdb::Map behind = identity;
  behind.h0[8] = -1;
  const fdb::HistProj back = fdb::project_history(behind, 7, 5, 100);
  const bool evaluator = top.pos.ok && top.pos.u == 7 * 256 && top.pos.v == 5 * 256 &&
                         top.q_prev == (int64_t(1) << 18) - 1 && !over.pos.ok && !back.pos.ok;

  // Holes at the left edge move out of the frame, those in the middle stay
  const std::vector<int> first = {100, 101, 102}, second = {1, 2, 3, 60, 61, 62};
  fdb::Job job = flat_job(width, height), moved = job;
  const fdb::Geometry flat(job, build);
  const double depth_mm = 1.0 / flat.inverse_depth(FLAT_CODE);
  double shift_mm = 5.3 * depth_mm / 100.0;
  moved.motion_trans[0] = to_reg(shift_mm, 20);
  const fdb::HistoryGeometry geometry(moved, record_of(job), build);
  const double code_units = (1.0 / depth_mm) / (flat.inverse_depth(2) - flat.inverse_depth(1));
  double q_prev = 0.0;
  if (geometry.map(0, 60, 5, code_units, q_prev).u > 60.0) {
    shift_mm = -shift_mm;
    moved.motion_trans[0] = to_reg(shift_mm, 20);
  }
  const FlatRun run = run_flat({job, moved}, {first, second}, build);
  const fdb::Result& r1 = run.results[1];
  const fdb::Result spatial = flat_spatial(moved, 1, second, build);
  long edge_kept = 0, middle_taken = 0;
  for (int e = 0; e < 2; ++e)
    for (int t = 0; t < height; ++t)
      for (int x : second) {
        const size_t at = size_t(t) * width + x;
        if (x < 10)
          edge_kept += r1.eye[e].luma[at] == spatial.eye[e].luma[at] && r1.hist_words[e][at] == 0;
        else
          middle_taken += fdb::word_age(r1.hist_words[e][at]) == 1;
      }
  check(evaluator && edge_kept == 2 * 3 * height && middle_taken == 2 * 3 * height &&
            r1.hist_drops == 0,
        "temporal_unmapped", "evaluator limits %d, %.1f mm sideways: %ld of %d edge pixels keep "
        "their fill, %ld of %d middle pixels taken, %llu drops",
        evaluator, shift_mm, edge_kept, 6 * height, middle_taken, 6 * height,
        (unsigned long long)r1.hist_drops);
}

// Fixed history positions within 1/32 px of the binary64 map at the same q,
// and the binary64 map equal to the exact geometry of the registers
void test_temporal_positions(const fdb::BuildParams& base_build) {
  std::mt19937_64 rng(11);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  long points = 0, far = 0, geometry_off = 0, depth_off = 0;
  double worst = 0.0, worst_geometry = 0.0;
  for (int trial = 0; trial < 40; ++trial) {
    fdb::BuildParams build = base_build;
    build.depth_bits = (trial % 2) ? 8 : 12;
    const int width = 64 * (1 + int(rng() % 32)), height = 2 * (16 + int(rng() % 1000));
    fdb::Job job = random_job(rng, width, height), previous = random_job(rng, width, height);
    random_motion(rng, job, 10.0, 40.0);
    const fdb::FrameRecord record = record_of(previous);
    const fdb::HistoryMaps maps = fdb::generate_history(job, record, build);
    const fdb::HistoryGeometry geometry(job, record, build);
    for (int n = 0; n < 2000; ++n) {
      const int e = n % 2;
      const int x = int(unit(rng) * width), y = int(unit(rng) * height);
      const int64_t q = int64_t(unit(rng) * std::min(maps.q_hi[e], 16383.0) * 16.0);
      const fdb::HistProj hp = fdb::project_history(maps.map[e], x, y, q);
      double sums[3];
      for (int i = 0; i < 3; ++i)
        sums[i] = maps.h0[e][3 * i] * x + maps.h0[e][3 * i + 1] * y + maps.h0[e][3 * i + 2] +
                  q / 16.0 * maps.h1[e][3 * i + 2];
      if (!(sums[2] >= 1.0 / 64)) continue;
      const double u = sums[0] / sums[2], v = sums[1] / sums[2];
      if (std::fabs(u) >= 32768.0 || std::fabs(v) >= 32768.0) continue;
      ++points;
      if (!hp.pos.ok) {
        ++far;
        continue;
      }
      const double error = std::max(std::fabs(hp.pos.u / 256.0 - u), std::fabs(hp.pos.v / 256.0 - v));
      worst = std::max(worst, error);
      far += error > 1.0 / 32;
      const double q_exact = q / 16.0 / sums[2];
      depth_off += std::fabs(hp.q_prev / 16.0 - q_exact) > q_exact * std::ldexp(1.0, -19) + 1.0 / 32;
      double q_prev = 0.0;
      const fdb::PosDouble exact = geometry.map(e, x, y, q / 16.0, q_prev);
      if (q == 0 || !exact.ok) continue;
      const double apart = std::max(std::fabs(exact.u - u), std::fabs(exact.v - v));
      worst_geometry = std::max(worst_geometry, apart);
      geometry_off += apart > 1e-6 * (1.0 + std::fabs(u) + std::fabs(v));
    }
  }
  check(points > 0 && far == 0 && geometry_off == 0 && depth_off == 0, "temporal_positions_1_32",
        "%ld positions, largest error %.5f px, %ld beyond 1/32, %ld depths off, binary64 map "
        "within %.2e px of the register geometry (%ld off)",
        points, worst, far, depth_off, worst_geometry, geometry_off);
}

// Y-PSNR over the filled pixels of the walking sequence, with and without
// history, and the fixed path against the double path on every frame
void test_temporal_walk(const std::string& scenes, const fdb::BuildParams& build) {
  const std::string folder = scenes + "/temporal_walk";
  fdb::History history;
  double sum_temporal = 0.0, sum_spatial = 0.0, worst_fixed = 1e9;
  long pixels = 0, taken = 0;
  int jobs = 0;
  for (int j = 0; std::ifstream(folder + "/job" + std::to_string(j) + ".txt"); ++j) {
    const Case c = load_case(folder, j);
    if (!c.loaded) break;
    const fdb::Result result = fdb::run_frame(c.job, c.ref, build, fdb::Options(), history);
    ++jobs;
    for (int e = 0; e < 2; ++e) {
      worst_fixed = std::min(worst_fixed, fdb::psnr(result.eye[e].luma, c.truth[e]) -
                                              fdb::psnr(result.luma_double[e], c.truth[e]));
      if (j == 0) continue;
      taken += long(result.hist_taken_double[e]);
      for (size_t i = 0; i < c.truth[e].size(); ++i) {
        if (!result.filled_double[e][i]) continue;
        const double a = result.luma_double[e][i] - c.truth[e][i];
        const double b = result.luma_spatial_double[e][i] - c.truth[e][i];
        sum_temporal += a * a;
        sum_spatial += b * b;
        ++pixels;
      }
    }
  }
  const auto to_db = [&](double sum) {
    return 10.0 * std::log10(double(fdb::PIX_MAX) * fdb::PIX_MAX * pixels / sum);
  };
  const double temporal = pixels ? to_db(sum_temporal) : 0.0;
  const double spatial = pixels ? to_db(sum_spatial) : 0.0;
  check(jobs >= 4 && temporal > spatial + 1.0 && worst_fixed > -0.1, "temporal_walk_psnr",
        "%d frames, %ld filled pixels after the first, %ld taken from history, double-path Y-PSNR "
        "over them %.2f dB with history and %.2f dB spatial alone, fixed path at least %.3f dB "
        "from the double path", jobs, pixels, taken, temporal, spatial, worst_fixed);
}

void test_temporal_push(const fdb::BuildParams& build) {
  const fdb::Job good = flat_job(128, 16);
  std::string reason;
  const bool accepted = fdb::job_accepted(good, build, reason);
  int bad_accepted = 0;
  for (int k = 0; k < 5; ++k) {
    fdb::Job bad = good;
    if (k == 0) bad.mesh_en = 1, bad.out_width = 128, bad.out_height = 16;
    if (k == 1) bad.hist_addr[1] += 128;
    if (k == 2) bad.hist_stride[0] += 128;
    if (k == 3) bad.hist_stride[1] = 128;
    if (k == 4) bad.age_limit = 0;
    bad_accepted += fdb::job_accepted(bad, build, reason);
  }
  fdb::Job off = good;
  off.temporal_en = 0;
  off.age_limit = 0;
  off.hist_addr[0] = 3;
  off.hist_stride[1] = 1;
  const bool off_accepted = fdb::job_accepted(off, build, reason);
  check(accepted && bad_accepted == 0 && off_accepted, "temporal_push_checks",
        "good job accepted %d, %d of 5 bad jobs accepted, temporal off with garbage accepted %d",
        accepted, bad_accepted, off_accepted);
}

void test_temporal_files(const std::string& scenes) {
  fdb::Job job = flat_job(128, 16);
  std::mt19937_64 rng(3);
  random_motion(rng, job, 5.0, 20.0);
  job.hist_errors.push_back({1, fdb::HIST_CHROMA, 7, 0});
  job.write_errors.push_back({0, fdb::HIST_WORDS, 9});
  const std::string folder = scenes + "_temporal_files";
  const std::string command = "mkdir -p '" + folder + "'";
  const bool made = std::system(command.c_str()) == 0;
  fdb::Job back;
  std::string error;
  const bool written = made && fdb::write_job(folder + "/job0.txt", job) &&
                       fdb::write_history_faults(folder, 0, job);
  const bool read = fdb::read_job(folder + "/job0.txt", back, error) &&
                    fdb::read_history_faults(folder, 0, back, error);
  bool same = read && back.temporal_en == job.temporal_en && back.hist_thr == job.hist_thr &&
              back.age_limit == job.age_limit && back.hist_errors.size() == 1 &&
              back.write_errors.size() == 1 && back.hist_errors[0].row == 7 &&
              back.hist_errors[0].stream == fdb::HIST_CHROMA && back.write_errors[0].row == 9;
  for (int e = 0; e < 2; ++e)
    same = same && back.hist_addr[e] == job.hist_addr[e] && back.hist_stride[e] == job.hist_stride[e];
  same = same && std::equal(job.motion_rot, job.motion_rot + 9, back.motion_rot) &&
         std::equal(job.motion_trans, job.motion_trans + 3, back.motion_trans);
  fdb::Job old;
  const bool old_off = fdb::read_job(scenes + "/general/job0.txt", old, error) &&
                       fdb::read_history_faults(scenes + "/general", 0, old, error) &&
                       old.temporal_en == 0 && old.hist_errors.empty() && old.write_errors.empty();
  check(written && same && old_off, "temporal_case_files",
        "written %d, read back equal %d, release job file reads as temporal off %d %s", written,
        same, old_off, error.c_str());
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2) {
    std::fprintf(stderr, "usage: fdb_model_test SCENES [--band N] [--depth-bits N] [--mesh-rows N]\n");
    return 2;
  }
  const std::string scenes = argv[1];
  fdb::BuildParams build;
  for (int i = 2; i + 1 < argc; i += 2) {
    const std::string arg = argv[i];
    if (arg == "--band") build.band = std::atoi(argv[i + 1]);
    if (arg == "--depth-bits") build.depth_bits = std::atoi(argv[i + 1]);
    if (arg == "--mesh-rows") build.mesh_rows = std::atoi(argv[i + 1]);
  }

  test_recip();
  test_identity(scenes, build);
  test_rotation(scenes, build);
  test_positions(build);
  test_half_pixel(build);
  test_target_pixels(scenes, build);
  test_bound(build);
  test_ztest(scenes, build);
  test_band_edge(scenes, build);
  test_psnr(scenes, build);
  test_invalid_row(scenes, build);
  test_wide_border(scenes, build);
  test_mesh_identity(scenes, build);
  test_mesh_shift(scenes, build);
  test_mesh_exact();
  test_mesh_saturation();
  test_mesh_outside_fill();
  test_mesh_counters(scenes, build);
  test_mesh_projection(build);
  test_mesh_reduction();
  test_mesh_push(scenes, build);
  test_mesh_files(scenes);
  test_strip_identity(scenes, build);
  test_strip_rows(scenes, build);
  test_strip_equal_codes();
  test_strip_pose_error(scenes, build);
  test_strip_positions(build);
  test_strip_scenes(scenes, build);
  test_strip_pose_flag(scenes, build);
  test_strip_meshes(scenes, build);
  test_strip_select();
  test_strip_push(scenes, build);
  test_strip_files(scenes, build);
  test_temporal_word();
  test_temporal_identity(build);
  test_temporal_static_scene(scenes, build);
  test_temporal_age(build);
  test_temporal_threshold(build);
  test_temporal_chroma_sites(build);
  test_temporal_faults(build);
  test_temporal_take(build);
  test_temporal_off(scenes, build);
  test_temporal_bound(build);
  test_temporal_window(build);
  test_temporal_unmapped(build);
  test_temporal_positions(build);
  test_temporal_walk(scenes, build);
  test_temporal_push(build);
  test_temporal_files(scenes);

  std::printf("model: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
