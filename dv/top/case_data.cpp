// ============================================================================
// case_data.cpp : case folder reader and double-precision maps
// ============================================================================
#include "case_data.h"

#include <cmath>
#include <algorithm>
#include <climits>
#include <cstring>
#include <fstream>
#include <sstream>

// ----------------------------------------------------------------------------
// Matrix helpers
// ----------------------------------------------------------------------------
static Mat3 mul(const Mat3& a, const Mat3& b) {
  Mat3 r;
  for (int i = 0; i < 3; i++)
    for (int j = 0; j < 3; j++)
      for (int k = 0; k < 3; k++) r.m[i][j] += a.m[i][k] * b.m[k][j];
  return r;
}

static Mat3 transpose(const Mat3& a) {
  Mat3 r;
  for (int i = 0; i < 3; i++)
    for (int j = 0; j < 3; j++) r.m[i][j] = a.m[j][i];
  return r;
}

static Mat3 add_scaled(const Mat3& a, const Mat3& b, double scale) {
  Mat3 r;
  for (int i = 0; i < 3; i++)
    for (int j = 0; j < 3; j++) r.m[i][j] = a.m[i][j] + scale * b.m[i][j];
  return r;
}

static Mat3 scaled(const Mat3& a, double scale) { return add_scaled(Mat3(), a, scale); }

static Mat3 intrinsics(const Camera& c) {
  Mat3 k;
  k.m[0][0] = c.fx;
  k.m[0][2] = c.cx;
  k.m[1][1] = c.fy;
  k.m[1][2] = c.cy;
  k.m[2][2] = 1;
  return k;
}

static Mat3 intrinsics_inverse(const Camera& c) {
  Mat3 k;
  k.m[0][0] = 1 / c.fx;
  k.m[0][2] = -c.cx / c.fx;
  k.m[1][1] = 1 / c.fy;
  k.m[1][2] = -c.cy / c.fy;
  k.m[2][2] = 1;
  return k;
}

static Mat3 rotation(const Camera& c) {
  Mat3 r;
  std::memcpy(r.m, c.rot, sizeof(r.m));
  return r;
}

bool DoubleMap::position(double x, double y, double code, double& u, double& v) const {
  double p[3];
  for (int i = 0; i < 3; i++)
    p[i] = (h0.m[i][0] + code * h1.m[i][0]) * x + (h0.m[i][1] + code * h1.m[i][1]) * y +
           (h0.m[i][2] + code * h1.m[i][2]);
  if (p[2] <= 0) return false;
  u = p[0] / p[2];
  v = p[1] / p[2];
  return true;
}

// ----------------------------------------------------------------------------
// Forward and reverse maps
// ----------------------------------------------------------------------------
static double signed_fixed(uint64_t reg, int frac) { return double(int32_t(uint32_t(reg))) / double(1ull << frac); }
static double unsigned_fixed(uint64_t reg, int frac) { return double(uint32_t(reg)) / double(1ull << frac); }

static void camera_maps(const Camera cam[4], double near_mm, double far_mm, int depth_bits, DoubleMap map[8]) {
  const double w_far = 1.0 / far_mm;
  const double dw = (1.0 / near_mm - 1.0 / far_mm) / double((1 << depth_bits) - 1);

  for (int r = 0; r < 2; r++) {
    for (int e = 0; e < 2; e++) {
      const Camera& src = cam[r];
      const Camera& dst = cam[2 + e];
      Mat3 rel = mul(transpose(rotation(dst)), rotation(src));
      double dt[3] = {src.trans[0] - dst.trans[0], src.trans[1] - dst.trans[1], src.trans[2] - dst.trans[2]};
      double t[3] = {0, 0, 0};
      for (int i = 0; i < 3; i++)
        for (int k = 0; k < 3; k++) t[i] += dst.rot[k][i] * dt[k];

      // forward, reference r to eye e
      Mat3 kd = intrinsics(dst);
      Mat3 kt_e3;
      for (int i = 0; i < 3; i++) kt_e3.m[i][2] = kd.m[i][0] * t[0] + kd.m[i][1] * t[1] + kd.m[i][2] * t[2];
      DoubleMap& fwd = map[2 * r + e];
      fwd.h0 = add_scaled(mul(mul(kd, rel), intrinsics_inverse(src)), kt_e3, w_far);
      fwd.h1 = scaled(kt_e3, dw);

      // reverse, eye e to reference r
      Mat3 rp = transpose(rel);
      double tp[3] = {0, 0, 0};
      for (int i = 0; i < 3; i++)
        for (int k = 0; k < 3; k++) tp[i] -= rel.m[k][i] * t[k];
      Mat3 ks = intrinsics(src);
      Mat3 m = mul(ks, rp);
      double ev[3] = {0, 0, 0};
      for (int i = 0; i < 3; i++)
        for (int k = 0; k < 3; k++) ev[i] += ks.m[i][k] * tp[k];
      Mat3 slope;
      for (int i = 0; i < 3; i++)
        for (int j = 0; j < 3; j++) slope.m[i][j] = ev[i] * rp.m[2][j] - tp[2] * m.m[i][j];
      Mat3 kdi = intrinsics_inverse(dst);
      DoubleMap& rev = map[4 + 2 * e + r];
      rev.h0 = mul(add_scaled(m, slope, w_far), kdi);
      rev.h1 = mul(scaled(slope, dw), kdi);
    }
  }
}

// Maps of the job's own cameras, and of every strip with the strip's reference poses
void Job::build_maps(int depth_bits) {
  camera_maps(cam, near_mm, far_mm, depth_bits, map);
  strip_map.assign(size_t(strips), {});
  for (int s = 0; s < strips; s++) {
    Camera strip_cam[4] = {cam[0], cam[1], cam[2], cam[3]};
    for (int r = 0; r < 2 && strip_en; r++) {
      const fdb::PoseRegs pose = fdb::strip_pose(model_job, r, s);
      for (int k = 0; k < 9; k++) strip_cam[r].rot[k / 3][k % 3] = signed_fixed(pose.rot[k], 30);
      for (int k = 0; k < 3; k++) strip_cam[r].trans[k] = signed_fixed(pose.trans[k], 20);
    }
    camera_maps(strip_cam, near_mm, far_mm, depth_bits, strip_map[s].data());
  }
}

std::vector<int> Job::row_strips(int index, int row) const {
  if (index < 4) return {strip_of_row(row)};
  const int eye = (index - 4) / 2;
  std::vector<int> found;
  if (!strip_en) return {0};
  if (row >= int(ranges[eye].size()) || !ranges[eye][row].holds()) return found;
  const int first = std::max(0, ranges[eye][row].lo_eff - FDB_BAND - 1);
  const int last = std::min(height - 1, ranges[eye][row].y_top + FDB_BAND + 1);
  for (int s = strip_of_row(first); s <= strip_of_row(last); s++) found.push_back(s);
  return found;
}

// Position from the model's double path: evaluators 0..3 forward 2*r+e, 4..7 reverse 4+2*e+r. A
// reverse evaluator of a mesh job reports output pixel (x, y) and evaluates the view at p(x, y).
bool Job::model_position(int index, int x, int y, int code, double& u, double& v, double near_u,
                         double near_v) const {
  double px = x, py = y;
  if (index >= 4 && mesh_en) fdb::mesh_position_double(model_job, (index - 4) / 2, x, y, px, py);
  bool ok = false;
  double best = 0;
  for (int s : row_strips(index, y)) {
    const fdb::Geometry& g = *strip_geometry[size_t(s)];
    fdb::PosDouble p = index < 4 ? g.forward(index / 2, index % 2, px, py, code)
                                 : g.reverse((index - 4) / 2, (index - 4) % 2, px, py, code);
    if (!p.ok) continue;
    double distance = std::max(std::fabs(p.u - near_u), std::fabs(p.v - near_v));
    if (ok && distance >= best) continue;
    ok = true;
    best = distance;
    u = p.u;
    v = p.v;
  }
  return ok;
}

// The harness derives its own maps from the registers and the pose tables, and they must agree with
// the model's geometry.
static void cross_check_maps(const Job& job) {
  double worst = 0;
  for (int s = 0; s < job.strips; s++)
    for (int i = 0; i < 8; i++)
      for (int x : {0, job.width / 2, job.width - 1})
        for (int y : {0, job.height / 3, job.height - 1})
          for (int code : {0, 1, 200}) {
            double u0, v0;
            bool a = job.strip_map[size_t(s)][size_t(i)].position(x, y, code, u0, v0);
            const fdb::Geometry& g = *job.strip_geometry[size_t(s)];
            fdb::PosDouble p = i < 4 ? g.forward(i / 2, i % 2, x, y, code) : g.reverse((i - 4) / 2, (i - 4) % 2, x, y, code);
            if (a != p.ok) {
              TB_ERROR("job %d strip %d evaluator %d (%d, %d) code %d: harness and model disagree on W > 0", job.index,
                       s, i, x, y, code);
              return;
            }
            if (a) worst = std::max(worst, std::max(std::fabs(u0 - p.u), std::fabs(v0 - p.v)));
          }
  if (worst > 1e-6) TB_ERROR("job %d: harness and model double maps differ by %.3g px", job.index, worst);
}

// ----------------------------------------------------------------------------
// Mesh rows
// ----------------------------------------------------------------------------
constexpr int KNOT_BITS = 21;
constexpr int KNOT_FRAC = 8;
constexpr int CELL_LOG2 = 5;

static int64_t floor_shift(int64_t value, int bits) {
  int64_t unit = int64_t(1) << bits;
  return value >= 0 ? value / unit : -((-value + unit - 1) / unit);
}

static int64_t knot_value(const std::vector<uint8_t>& knots, int row_bytes, int i, int j, int axis) {
  size_t at = size_t(j) * row_bytes + size_t(i) * 8 + size_t(axis) * 4;
  int64_t value = int32_t(uint32_t(knots[at]) | (uint32_t(knots[at + 1]) << 8) | (uint32_t(knots[at + 2]) << 16) |
                          (uint32_t(knots[at + 3]) << 24));
  const int64_t limit = int64_t(1) << (KNOT_BITS - 1);
  return std::min(std::max(value, -limit), limit - 1);
}

// Knot column values of output row Y, 13 fraction bits, x and y interleaved
static std::vector<int64_t> knot_columns_at(const std::vector<uint8_t>& knots, int columns, int row_bytes, int y) {
  int j = y >> CELL_LOG2, fy = y & ((1 << CELL_LOG2) - 1);
  std::vector<int64_t> column(2 * size_t(columns));
  for (int i = 0; i < columns; i++)
    for (int axis = 0; axis < 2; axis++) {
      int64_t top = knot_value(knots, row_bytes, i, j, axis);
      int64_t below = knot_value(knots, row_bytes, i, j + 1, axis);
      column[2 * i + axis] = (top << CELL_LOG2) + fy * (below - top);
    }
  return column;
}

std::vector<MeshRow> mesh_rows(const std::vector<uint8_t>& knots, int columns, int row_bytes, int out_height,
                               int height) {
  const int frac = KNOT_FRAC + CELL_LOG2;
  std::vector<MeshRow> rows(static_cast<size_t>(out_height));
  for (int y = 0; y < out_height; y++) {
    std::vector<int64_t> column = knot_columns_at(knots, columns, row_bytes, y);
    int64_t lo = INT64_MAX, hi = INT64_MIN;
    for (int i = 0; i < columns; i++) {
      int64_t r = floor_shift(column[2 * i + 1] + (int64_t(1) << (frac - 1)), frac);
      lo = std::min(lo, r);
      hi = std::max(hi, r);
    }
    MeshRow& row = rows[y];
    row.lit = hi >= 0 && lo <= height - 1;
    row.y_lo = int(std::min<int64_t>(std::max<int64_t>(lo, 0), height - 1));
    row.y_hi = int(std::min<int64_t>(std::max<int64_t>(hi, 0), height - 1));
  }
  return rows;
}

// Release before each lit row, and the rows from it that the ring holds
void hold_rows(std::vector<MeshRow>& rows, int zrows) {
  int release = 0;
  for (MeshRow& row : rows) {
    if (!row.lit) continue;
    row.lo_eff = std::max(row.y_lo, release);
    row.y_top = std::min(row.y_hi, row.lo_eff + zrows - 1);
    release = row.lo_eff;
  }
}

// Output pixels of one eye whose p rounds outside the W x H view
static int outside_count(const std::vector<uint8_t>& knots, int columns, int row_bytes, int out_width,
                         int out_height, int width, int height) {
  const int frac = KNOT_FRAC + 2 * CELL_LOG2;
  int count = 0;
  for (int y = 0; y < out_height; y++) {
    std::vector<int64_t> column = knot_columns_at(knots, columns, row_bytes, y);
    for (int x = 0; x < out_width; x++) {
      int i = x >> CELL_LOG2, fx = x & ((1 << CELL_LOG2) - 1);
      int64_t p[2];
      for (int axis = 0; axis < 2; axis++)
        p[axis] = (column[2 * i + axis] << CELL_LOG2) + fx * (column[2 * (i + 1) + axis] - column[2 * i + axis]);
      int64_t rx = floor_shift(p[0] + (int64_t(1) << (frac - 1)), frac);
      int64_t ry = floor_shift(p[1] + (int64_t(1) << (frac - 1)), frac);
      count += rx < 0 || rx > width - 1 || ry < 0 || ry > height - 1;
    }
  }
  return count;
}

// Reference row from which output row Y's latency counts: the hole filler needs rows Y + 1 and Y + 2
// Output rows are written in order, so a row also waits for the reference
// rows of every row above it. Unlit rows need no row of their own.
int Job::reference_row(int eye, int row) const {
  auto top = [&](int y) { return ranges[eye][y].lit ? ranges[eye][y].y_hi : 0; };
  int ref = 0;
  for (int y = 0; y <= row; y++) {
    ref = std::max(ref, top(y));
    if (y + 1 < out_height) ref = std::max(ref, top(y + 1) - 1);
    if (y + 2 < out_height) ref = std::max(ref, top(y + 2) - 2);
  }
  return std::min(height - 1, ref);
}

// ----------------------------------------------------------------------------
// File readers
// ----------------------------------------------------------------------------
bool read_raw(const std::string& path, std::vector<uint8_t>& bytes, size_t expected_size) {
  std::ifstream in(path, std::ios::binary);
  if (!in) {
    TB_ERROR("cannot open %s", path.c_str());
    return false;
  }
  in.seekg(0, std::ios::end);
  bytes.resize(size_t(in.tellg()));
  in.seekg(0, std::ios::beg);
  in.read(reinterpret_cast<char*>(bytes.data()), std::streamsize(bytes.size()));
  if (!in) {
    TB_ERROR("cannot read %s", path.c_str());
    return false;
  }
  if (expected_size && bytes.size() != expected_size) {
    TB_ERROR("%s holds %zu bytes, expected %zu", path.c_str(), bytes.size(), expected_size);
    return false;
  }
  return true;
}

std::vector<uint16_t> bytes_to_u16(const std::vector<uint8_t>& bytes) {
  std::vector<uint16_t> out(bytes.size() / 2);
  for (size_t i = 0; i < out.size(); i++) out[i] = uint16_t(bytes[2 * i] | (bytes[2 * i + 1] << 8));
  return out;
}

double psnr_y(const std::vector<uint16_t>& a, const std::vector<uint16_t>& b) {
  if (a.size() != b.size() || a.empty()) return -1;
  double sum = 0;
  for (size_t i = 0; i < a.size(); i++) {
    double diff = double(a[i]) - double(b[i]);
    sum += diff * diff;
  }
  double mse = sum / double(a.size());
  if (mse == 0) return INFINITY;
  return 10.0 * std::log10(1023.0 * 1023.0 / mse);
}

static bool parse_pairs(const std::string& path, std::map<std::string, std::string>& out) {
  std::ifstream in(path);
  if (!in) {
    TB_ERROR("cannot open %s", path.c_str());
    return false;
  }
  std::string line;
  while (std::getline(in, line)) {
    std::istringstream words(line);
    std::string name, value;
    if (!(words >> name) || name[0] == '#') continue;
    if (!(words >> value)) {
      TB_ERROR("%s: no value for %s", path.c_str(), name.c_str());
      return false;
    }
    out[name] = value;
  }
  return true;
}

// ----------------------------------------------------------------------------
// Job loader
// ----------------------------------------------------------------------------
bool load_job(const std::string& dir, const std::string& expect_dir, int j, Job& job, bool need_expected) {
  job.index = j;
  std::map<std::string, std::string> text;
  if (!parse_pairs(dir + "/job" + std::to_string(j) + ".txt", text)) return false;
  for (auto& kv : text) job.values[kv.first] = std::stoull(kv.second, nullptr, 0);

  auto value = [&](const std::string& name) -> uint64_t {
    auto it = job.values.find(name);
    if (it == job.values.end()) {
      TB_ERROR("job%d.txt lacks %s", j, name.c_str());
      return 0;
    }
    return it->second;
  };
  auto reg = [&](uint32_t offset, uint64_t data) { job.registers.push_back({offset, uint32_t(data)}); };

  // camera registers
  static const char* axes[3] = {"TX", "TY", "TZ"};
  for (int c = 0; c < 4; c++) {
    std::string p = "CAM" + std::to_string(c) + "_";
    uint32_t base = 0x100 + 0x40 * c;
    uint64_t fx = value(p + "FX"), fy = value(p + "FY"), cx = value(p + "CX"), cy = value(p + "CY");
    reg(base + 0x0, fx);
    reg(base + 0x4, fy);
    reg(base + 0x8, cx);
    reg(base + 0xC, cy);
    job.cam[c].fx = unsigned_fixed(fx, 16);
    job.cam[c].fy = unsigned_fixed(fy, 16);
    job.cam[c].cx = unsigned_fixed(cx, 16);
    job.cam[c].cy = unsigned_fixed(cy, 16);
    for (int k = 0; k < 9; k++) {
      uint64_t r = value(p + "R" + std::to_string(k / 3) + std::to_string(k % 3));
      reg(base + 0x10 + 4 * k, r);
      job.cam[c].rot[k / 3][k % 3] = signed_fixed(r, 30);
    }
    for (int k = 0; k < 3; k++) {
      uint64_t t = value(p + axes[k]);
      reg(base + 0x34 + 4 * k, t);
      job.cam[c].trans[k] = signed_fixed(t, 20);
    }
  }

  // frame and thresholds
  uint64_t near_reg = value("NEAR"), far_reg = value("FAR");
  job.width = int(value("WIDTH"));
  job.height = int(value("HEIGHT"));
  job.near_mm = unsigned_fixed(near_reg, 16);
  job.far_mm = unsigned_fixed(far_reg, 16);
  reg(0x200, near_reg);
  reg(0x204, far_reg);
  reg(0x208, (uint64_t(job.height) << 16) | uint64_t(job.width));
  reg(0x20C, value("BLEND_THR"));
  reg(0x210, value("BG_THR"));
  reg(0x214, (value("EXPAND") & 3) | ((value("NARROW") & 7) << 4));
  // ISP_FRAME (0x218) is written by the harness from its own frame plan.

  // output grid
  job.mesh_keys = job.values.count("MESH_EN") != 0;
  job.out_width = job.width;
  job.out_height = job.height;
  if (job.mesh_keys) {
    job.mesh_en = value("MESH_EN") & 1;
    job.out_width = int(value("OUT_WIDTH"));
    job.out_height = int(value("OUT_HEIGHT"));
    reg(0x2E0, (uint64_t(job.out_height) << 16) | uint64_t(job.out_width));
    reg(0x2E4, job.mesh_en ? 1 : 0);
  }
  if (job.mesh_en) {
    job.knot_columns = job.out_width / 32 + 1;
    job.knot_rows = (job.out_height + 31) / 32 + 1;
  }

  // planes
  for (int p = 0; p < (job.mesh_keys ? NUM_REG_PLANES : NUM_OLD_PLANES); p++) {
    std::string name = "PLANE" + std::to_string(p) + "_";
    job.plane[p].addr = value(name + "ADDR");
    job.plane[p].stride = uint32_t(value(name + "STRIDE"));
    reg(0x220 + 0x10 * p, job.plane[p].addr & 0xFFFFFFFFu);
    reg(0x224 + 0x10 * p, (job.plane[p].addr >> 32) & 0xFF);
    reg(0x228 + 0x10 * p, job.plane[p].stride);
  }

  // strips and pose tables
  job.strip_keys = job.values.count("STRIP_EN") != 0;
  if (job.strip_keys) {
    job.strip_en = value("STRIP_EN") & 1;
    job.strip_rows = int(value("STRIP_ROWS"));
    reg(0x2E8, (uint64_t(job.strip_rows & 0xFFFF) << 16) | (job.strip_en ? 1 : 0));
    for (int r = 0; r < 2; r++) {
      job.pose_addr[r] = value("POSE" + std::to_string(r) + "_ADDR");
      reg(0x2EC + 8 * r, job.pose_addr[r] & 0xFFFFFFFFu);
      reg(0x2F0 + 8 * r, (job.pose_addr[r] >> 32) & 0xFF);
    }
  }
  if (Log::get().errors) return false;

  // the model's double path
  fdb::Job model_job;
  std::string problem;
  if (!fdb::read_job(dir + "/job" + std::to_string(j) + ".txt", model_job, problem)) {
    TB_ERROR("model cannot read job%d.txt: %s", j, problem.c_str());
    return false;
  }
  fdb::BuildParams model_build;
  model_build.max_width = FDB_MAX_WIDTH;
  model_build.band = FDB_BAND;
  model_build.depth_bits = FDB_DEPTH_BITS;
  model_build.mesh_rows = FDB_MESH_ROWS;
  if (!fdb::read_poses(dir, j, model_job, problem)) {
    TB_ERROR("model cannot read the pose tables of job %d: %s", j, problem.c_str());
    return false;
  }
  job.model_job = model_job;
  job.geometry = std::make_shared<fdb::Geometry>(model_job, model_build);
  job.bank = fdb::generate_bank(model_job, model_build);
  job.strips = fdb::strip_count(model_job);
  job.strip_bank = job.strip_en ? fdb::generate_strips(model_job, model_build) : std::vector<fdb::Bank>{job.bank};
  for (int s = 0; s < job.strips; s++)
    job.strip_geometry.push_back(
        job.strip_en ? std::make_shared<fdb::Geometry>(fdb::strip_job(model_job, s), model_build) : job.geometry);
  if (int(job.strip_bank.size()) != job.strips) {
    TB_ERROR("job %d: the model formed %zu strips, expected %d", j, job.strip_bank.size(), job.strips);
    return false;
  }
  job.build_maps(FDB_DEPTH_BITS);
  cross_check_maps(job);

  // Each table is one row of NS entries. Failed bursts come from s{j}_fail.txt as the model reads it.
  for (int r = 0; r < 2 && job.strip_en; r++) {
    const int p = FIRST_POSE_PLANE + r;
    job.plane[p].addr = job.pose_addr[r];
    job.plane[p].stride = uint32_t((job.row_bytes(p) + 255) / 256 * 256);
    job.image[p] = model_job.pose_table[r];
    for (int burst : model_job.pose_errors[r]) job.pose_fails.push_back({r, burst});
  }

  // reference planes
  const size_t luma_bytes = size_t(job.width) * job.height * 2;
  const size_t chroma_bytes = luma_bytes / 2;
  std::string tag = std::to_string(j);
  for (int r = 0; r < 2; r++) {
    std::string stem = dir + "/r" + tag + "_" + std::to_string(r);
    if (!read_raw(stem + "_y.raw", job.image[3 * r + 0], luma_bytes)) return false;
    if (!read_raw(stem + "_c.raw", job.image[3 * r + 1], chroma_bytes)) return false;
    if (!read_raw(stem + "_d.raw", job.image[3 * r + 2], luma_bytes)) return false;
  }

  // Knots go into memory row by row at the plane's stride, each row padded to whole beats. The
  // ranges, outside pixels and model positions use the expected folder's knots where it has them,
  // which are those of a case whose failed mesh bursts read as zero.
  const size_t knot_bytes = size_t(job.knot_columns) * 8;
  for (int e = 0; job.mesh_en && e < 2; e++) {
    const int p = FIRST_MESH_PLANE + e;
    std::string name = "/k" + tag + "_" + std::to_string(e) + ".raw";
    std::vector<uint8_t> packed;
    if (!read_raw(dir + name, packed, knot_bytes * job.knot_rows)) return false;
    job.image[p].assign(size_t(job.plane_rows(p)) * job.row_bytes(p), 0);
    for (int row = 0; row < job.knot_rows; row++)
      std::copy(packed.begin() + row * knot_bytes, packed.begin() + (row + 1) * knot_bytes,
                job.image[p].begin() + size_t(row) * job.row_bytes(p));
  }
  if (job.mesh_en) {
    std::string knot_dir = std::ifstream(expect_dir + "/k" + tag + "_0.raw") ? expect_dir : dir;
    if (!fdb::read_mesh(knot_dir, j, job.model_job, problem)) {
      TB_ERROR("model cannot read the knots of job %d in %s: %s", j, knot_dir.c_str(), problem.c_str());
      return false;
    }
    for (int e = 0; e < 2; e++) {
      std::vector<uint8_t> seen;
      if (!read_raw(knot_dir + "/k" + tag + "_" + std::to_string(e) + ".raw", seen, knot_bytes * job.knot_rows))
        return false;
      int row_bytes = int(knot_bytes);
      job.ranges[e] = mesh_rows(seen, job.knot_columns, row_bytes, job.out_height, job.height);
      std::vector<fdb::MeshRange> model_ranges = fdb::mesh_ranges(job.model_job, e);
      for (int y = 0; y < job.out_height; y++) {
        const MeshRow& mine = job.ranges[e][y];
        if (y >= int(model_ranges.size()) || model_ranges[y].lit != mine.lit ||
            (mine.lit && (model_ranges[y].y_lo != mine.y_lo || model_ranges[y].y_hi != mine.y_hi))) {
          TB_ERROR("job %d eye %d row %d: harness and model disagree on the row range", j, e, y);
          break;
        }
      }
      job.outside_pixels +=
          outside_count(seen, job.knot_columns, row_bytes, job.out_width, job.out_height, job.width, job.height);
    }
  } else {
    for (int e = 0; e < 2; e++) {
      job.ranges[e].resize(size_t(job.height));
      for (int y = 0; y < job.height; y++) job.ranges[e][y] = MeshRow{true, y, y};
    }
  }
  for (int e = 0; e < 2; e++) hold_rows(job.ranges[e], FDB_MESH_ROWS + 4);
  if (!need_expected) return true;

  // expected outputs and true views
  const size_t out_luma_bytes = size_t(job.out_width) * job.out_height * 2;
  const size_t out_chroma_bytes = out_luma_bytes / 2;
  std::vector<uint8_t> bytes;
  for (int e = 0; e < 2; e++) {
    std::string eye = std::to_string(e);
    if (!read_raw(expect_dir + "/m" + tag + "_" + eye + "_y.raw", job.image[6 + 2 * e], out_luma_bytes)) return false;
    if (!read_raw(expect_dir + "/m" + tag + "_" + eye + "_c.raw", job.image[7 + 2 * e], out_chroma_bytes))
      return false;
    if (!read_raw(expect_dir + "/t" + tag + "_" + eye + "_y.raw", bytes, out_luma_bytes)) return false;
    job.truth_y[e] = bytes_to_u16(bytes);
  }

  std::map<std::string, std::string> counters;
  if (!parse_pairs(expect_dir + "/m" + tag + "_counters.txt", counters)) return false;
  const char* needed[] = {"BAND_DROPS", "WIN_DROPS", "POSE", "PSNR_DOUBLE_E0", "PSNR_DOUBLE_E1", "PSNR_FIXED_E0",
                          "PSNR_FIXED_E1"};
  for (const char* name : needed)
    if (!counters.count(name)) {
      TB_ERROR("m%d_counters.txt lacks %s", j, name);
      return false;
    }
  job.band_drops = std::stoll(counters["BAND_DROPS"], nullptr, 0);
  job.win_drops = std::stoll(counters["WIN_DROPS"], nullptr, 0);
  job.pose = std::stoll(counters["POSE"], nullptr, 0) != 0;
  job.psnr_double[0] = std::stod(counters["PSNR_DOUBLE_E0"]);
  job.psnr_double[1] = std::stod(counters["PSNR_DOUBLE_E1"]);
  job.psnr_fixed[0] = std::stod(counters["PSNR_FIXED_E0"]);
  job.psnr_fixed[1] = std::stod(counters["PSNR_FIXED_E1"]);

  // mesh counters, absent from the results of a model run without the mesh
  auto optional = [&](const char* name) { return counters.count(name) ? std::stoll(counters[name], nullptr, 0) : 0; };
  if (job.mesh_en && !counters.count("MESH_DROPS")) {
    TB_ERROR("m%d_counters.txt of a mesh job lacks MESH_DROPS", j);
    return false;
  }
  job.mesh_drops = optional("MESH_DROPS");
  job.mesh_flag = optional("MESH_FLAG") != 0;
  job.mesh_pace[0] = optional("MESH_PACE0") != 0;
  job.mesh_pace[1] = optional("MESH_PACE1") != 0;
  job.ztests = optional("ZTESTS");
  return true;
}
