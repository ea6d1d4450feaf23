// ============================================================================
// case_data.h : job parameters, planes and expected outputs of a case
// ============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "fdb_model.h"
#include "tb_common.h"

struct Mat3 {
  double m[3][3] = {{0, 0, 0}, {0, 0, 0}, {0, 0, 0}};
};

struct Camera {
  double fx = 0, fy = 0, cx = 0, cy = 0;
  double rot[3][3] = {{0, 0, 0}, {0, 0, 0}, {0, 0, 0}};
  double trans[3] = {0, 0, 0};
};

struct PlaneDesc {
  uint64_t addr = 0;
  uint32_t stride = 0;
};

// Double-precision map of one evaluator: (X, Y, W) = (h0 + d * h1) * (x, y, 1)
struct DoubleMap {
  Mat3 h0;
  Mat3 h1;
  bool position(double x, double y, double code, double& u, double& v) const;
};

struct Job {
  int index = 0;
  std::map<std::string, uint64_t> values;
  std::vector<std::pair<uint32_t, uint32_t>> registers;  // staging writes, offset and value

  Camera cam[4];
  double near_mm = 0, far_mm = 0;
  int width = 0, height = 0;
  PlaneDesc plane[NUM_PLANES];

  std::vector<uint8_t> image[NUM_PLANES];     // reference inputs and expected eye planes
  std::vector<uint16_t> truth_y[2];

  int64_t band_drops = 0, win_drops = 0;
  bool pose = false;
  double psnr_double[2] = {0, 0};
  double psnr_fixed[2] = {0, 0};

  DoubleMap map[8];  // 0..3 forward 2*r+e, 4..7 reverse 4+2*e+r
  std::shared_ptr<fdb::Geometry> geometry;  // the model's double path
  fdb::Bank bank;                            // the model's table bank

  int plane_rows(int p) const { return plane_is_chroma(p) ? height / 2 : height; }
  int row_bytes() const { return 2 * width; }
  void build_maps(int depth_bits);
  bool model_position(int index, int x, int y, int code, double& u, double& v) const;
};

// Loads job{j}.txt, its planes and, when need_expected is set, the model outputs from expect_dir
bool load_job(const std::string& dir, const std::string& expect_dir, int j, Job& job, bool need_expected);
bool read_raw(const std::string& path, std::vector<uint8_t>& bytes, size_t expected_size);
double psnr_y(const std::vector<uint16_t>& a, const std::vector<uint16_t>& b);
std::vector<uint16_t> bytes_to_u16(const std::vector<uint8_t>& bytes);
