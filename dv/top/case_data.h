// ============================================================================
// case_data.h : job parameters, planes and expected outputs of a case
// ============================================================================
#pragma once

#include <algorithm>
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

// Clamped, rounded pinhole row range of one output row, and the ring rows it holds
struct MeshRow {
  bool lit = false;
  int y_lo = 0;
  int y_hi = 0;
  int lo_eff = 0;
  int y_top = -1;
  bool holds() const { return lit && y_top >= lo_eff; }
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

  // Output grid. A job file without MESH_EN names no mesh register, and the harness writes none.
  bool mesh_keys = false;
  bool mesh_en = false;
  int out_width = 0, out_height = 0;
  int knot_columns = 0, knot_rows = 0;
  std::vector<MeshRow> ranges[2];  // per eye, from the knots the block is expected to see
  int outside_pixels = 0;          // luma samples of both eyes whose p rounds outside the view

  // Per-strip poses. A job file without STRIP_EN names no strip register, and the harness writes none.
  bool strip_keys = false;
  bool strip_en = false;
  int strip_rows = 0;
  int strips = 1;                               // NS, 1 with strips disabled
  uint64_t pose_addr[2] = {0, 0};
  std::vector<std::pair<int, int>> pose_fails;  // reference and burst answered with an error

  std::vector<uint8_t> image[NUM_PLANES];  // reference inputs, expected eye planes, knots in memory
  std::vector<uint16_t> truth_y[2];

  int64_t band_drops = 0, win_drops = 0, mesh_drops = 0, ztests = 0;
  bool pose = false, mesh_flag = false, mesh_pace[2] = {false, false};
  double psnr_double[2] = {0, 0};
  double psnr_fixed[2] = {0, 0};

  DoubleMap map[8];  // 0..3 forward 2*r+e, 4..7 reverse 4+2*e+r
  std::shared_ptr<fdb::Geometry> geometry;  // the model's double path
  fdb::Bank bank;                            // the model's table bank

  // Maps of every strip, one entry with strips disabled
  std::vector<std::array<DoubleMap, 8>> strip_map;
  std::vector<std::shared_ptr<fdb::Geometry>> strip_geometry;
  std::vector<fdb::Bank> strip_bank;
  fdb::Job model_job;                        // with the knots the block is expected to see

  int plane_rows(int p) const {
    if (plane_is_pose(p)) return strip_en ? 1 : 0;
    if (plane_is_mesh(p)) return mesh_en ? knot_rows : 0;
    int rows = plane_is_eye(p) ? out_height : height;
    return plane_is_chroma(p) ? rows / 2 : rows;
  }
  // Mesh rows are read in whole 32-byte beats.
  int row_bytes(int p) const {
    if (plane_is_pose(p)) return strips * fdb::POSE_ENTRY;
    if (plane_is_mesh(p)) return (knot_columns * 8 + 31) / 32 * 32;
    return 2 * (plane_is_eye(p) ? out_width : width);
  }
  int eye_rows(int index) const { return index >= 4 ? out_height : height; }
  int reference_row(int eye, int row) const;
  void build_maps(int depth_bits);
  int strip_of_row(int row) const { return strip_en && strip_rows > 0 ? std::min(row / strip_rows, strips - 1) : 0; }
  // Strips whose maps evaluator INDEX may use in row ROW: the strip of a source row, or the strips
  // of the rows an output row holds. An output row that holds no rows has none while strips are on.
  std::vector<int> row_strips(int index, int row) const;
  const fdb::Map& model_map(int index, int strip) const {
    return index < 4 ? strip_bank[strip].fwd[index] : strip_bank[strip].rev[index - 4];
  }
  // A reverse position of an output row that meets two strips is taken from the strip whose
  // position lies nearer (near_u, near_v), because the monitor does not see the code's tag.
  bool model_position(int index, int x, int y, int code, double& u, double& v, double near_u = 0,
                      double near_v = 0) const;
};

// Loads job{j}.txt, its planes and, when need_expected is set, the model outputs from expect_dir
bool load_job(const std::string& dir, const std::string& expect_dir, int j, Job& job, bool need_expected);
bool read_raw(const std::string& path, std::vector<uint8_t>& bytes, size_t expected_size);
std::vector<MeshRow> mesh_rows(const std::vector<uint8_t>& knots, int columns, int row_bytes, int out_height,
                               int height);
void hold_rows(std::vector<MeshRow>& rows, int zrows);
double psnr_y(const std::vector<uint16_t>& a, const std::vector<uint16_t>& b);
std::vector<uint16_t> bytes_to_u16(const std::vector<uint8_t>& bytes);
