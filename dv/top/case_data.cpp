// ============================================================================
// case_data.cpp : case folder reader and double-precision maps
// ============================================================================
#include "case_data.h"

#include <cmath>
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
void Job::build_maps(int depth_bits) {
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

// Position from the model's double path: evaluators 0..3 forward 2*r+e, 4..7 reverse 4+2*e+r
bool Job::model_position(int index, int x, int y, int code, double& u, double& v) const {
  fdb::PosDouble p = index < 4 ? geometry->forward(index / 2, index % 2, x, y, code)
                               : geometry->reverse((index - 4) / 2, (index - 4) % 2, x, y, code);
  u = p.u;
  v = p.v;
  return p.ok;
}

// The harness derives its own maps from the registers, and they must agree with the model's geometry.
static void cross_check_maps(const Job& job) {
  double worst = 0;
  for (int i = 0; i < 8; i++)
    for (int x : {0, job.width / 2, job.width - 1})
      for (int y : {0, job.height / 3, job.height - 1})
        for (int code : {0, 1, 200}) {
          double u0, v0, u1, v1;
          bool a = job.map[i].position(x, y, code, u0, v0);
          bool b = job.model_position(i, x, y, code, u1, v1);
          if (a != b) {
            TB_ERROR("job %d evaluator %d (%d, %d) code %d: harness and model disagree on W > 0", job.index, i, x, y,
                     code);
            return;
          }
          if (a) worst = std::max(worst, std::max(std::fabs(u0 - u1), std::fabs(v0 - v1)));
        }
  if (worst > 1e-6) TB_ERROR("job %d: harness and model double maps differ by %.3g px", job.index, worst);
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
  bytes.assign(std::istreambuf_iterator<char>(in), std::istreambuf_iterator<char>());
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

static double signed_fixed(uint64_t reg, int frac) { return double(int32_t(uint32_t(reg))) / double(1ull << frac); }
static double unsigned_fixed(uint64_t reg, int frac) { return double(uint32_t(reg)) / double(1ull << frac); }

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

  // planes
  for (int p = 0; p < NUM_PLANES; p++) {
    std::string name = "PLANE" + std::to_string(p) + "_";
    job.plane[p].addr = value(name + "ADDR");
    job.plane[p].stride = uint32_t(value(name + "STRIDE"));
    reg(0x220 + 0x10 * p, job.plane[p].addr & 0xFFFFFFFFu);
    reg(0x224 + 0x10 * p, (job.plane[p].addr >> 32) & 0xFF);
    reg(0x228 + 0x10 * p, job.plane[p].stride);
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
  job.geometry = std::make_shared<fdb::Geometry>(model_job, model_build);
  job.bank = fdb::generate_bank(model_job, model_build);
  job.build_maps(FDB_DEPTH_BITS);
  cross_check_maps(job);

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
  if (!need_expected) return true;

  // expected outputs and true views
  std::vector<uint8_t> bytes;
  for (int e = 0; e < 2; e++) {
    std::string eye = std::to_string(e);
    if (!read_raw(expect_dir + "/m" + tag + "_" + eye + "_y.raw", job.image[6 + 2 * e], luma_bytes)) return false;
    if (!read_raw(expect_dir + "/m" + tag + "_" + eye + "_c.raw", job.image[7 + 2 * e], chroma_bytes)) return false;
    if (!read_raw(expect_dir + "/t" + tag + "_" + eye + "_y.raw", bytes, luma_bytes)) return false;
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
  return true;
}
