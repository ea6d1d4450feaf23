// ============================================================================
// fdb_model.h : Farandole-DIBR transaction-level reference model
// ============================================================================

#ifndef FDB_MODEL_H
#define FDB_MODEL_H

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

namespace fdb {

// ============================================================================
// Build parameters and formats
// ============================================================================
struct BuildParams {
  int max_width  = 2048;
  int band       = 32;
  int depth_bits = 12;
};

constexpr int MAX_HEIGHT     = 2048;
constexpr int MAP_XY_FRAC    = 28;
constexpr int MAP_H1_XY_FRAC = 40;
constexpr int MAP_W_FRAC     = 44;
constexpr int MAP_BITS       = 48;
constexpr int POS_FRAC       = 8;
constexpr int POS_BITS       = 24;
constexpr int G_BITS         = 28;
constexpr int G_FRAC         = 8;
constexpr int QDEPTH_BITS    = 24;
constexpr int WEIGHT_ONE     = 1024;
constexpr int PIX_MAX        = 1023;
constexpr int NUM_PLANES     = 10;

// ============================================================================
// Job registers, as software writes them
// ============================================================================
struct CameraRegs {
  uint32_t fx = 0;
  uint32_t fy = 0;
  uint32_t cx = 0;
  uint32_t cy = 0;
  uint32_t rot[9] = {};
  uint32_t trans[3] = {};
};

// Cameras: 0 reference 0, 1 reference 1, 2 eye 0, 3 eye 1
struct Job {
  CameraRegs cam[4];
  uint32_t near_mm = 0;
  uint32_t far_mm = 0;
  uint32_t width = 0;
  uint32_t height = 0;
  uint32_t blend_thr = 0;
  uint32_t bg_thr = 0;
  uint32_t expand = 0;
  uint32_t narrow = 0;
  uint32_t isp_frame[2] = {};
  uint64_t plane_addr[NUM_PLANES] = {};
  uint32_t plane_stride[NUM_PLANES] = {};
};

bool read_job(const std::string& path, Job& job, std::string& error);

// Push checks of the register map; false with a reason when a push is refused
bool job_accepted(const Job& job, const BuildParams& build, std::string& reason);
bool write_job(const std::string& path, const Job& job);

// ============================================================================
// Table bank
// ============================================================================
// Entries are 48-bit signed values held in int64_t, row-major.
struct Map {
  int64_t h0[9] = {};
  int64_t h1[9] = {};
};

// Forward map index 2*ref + eye, reverse map index 2*eye + ref
struct Bank {
  Map fwd[4];
  Map rev[4];
  int64_t c0[4] = {};
  int64_t c1[4] = {};
  uint32_t g = 0;
  uint32_t weight[2] = {};
  bool dir_left[4] = {};
  uint32_t bound[4] = {};
  bool pose_flag = false;
};

Bank generate_bank(const Job& job, const BuildParams& build);

// ============================================================================
// Fixed-point arithmetic units
// ============================================================================
struct Recip {
  uint32_t r = 0;  // 31 bits, 30 fraction bits
  int p = 0;       // leading one of the input
};

uint32_t recip_seed(int index);
Recip recip_fixed(uint64_t x);

struct ProjFixed {
  bool ok = false;
  int32_t u = 0;  // POS_FRAC fraction bits
  int32_t v = 0;
  int32_t tx = 0;  // target pixel
  int32_t ty = 0;
  int64_t w = 0;  // exact W, MAP_W_FRAC fraction bits
};

ProjFixed project_fixed(const Map& map, int x, int y, int code);

// ============================================================================
// Double-precision geometry
// ============================================================================
struct PosDouble {
  bool ok = false;
  double u = 0.0;
  double v = 0.0;
};

class Geometry {
 public:
  Geometry(const Job& job, const BuildParams& build);

  PosDouble forward(int ref, int eye, double x, double s, int code) const;
  PosDouble reverse(int eye, int ref, double x, double t, int code) const;
  double eye_inverse_depth(int eye, int ref, double x, double t, int code) const;
  double inverse_depth(int code) const;
  double weight0(int eye) const;

 private:
  double fx_[4], fy_[4], cx_[4], cy_[4];
  double rot_[4][9];
  double trans_[4][3];
  double w_far_;
  double dw_;
};

// ============================================================================
// Frames
// ============================================================================
// Luma and depth hold W x H samples, CbCr holds H/2 rows of W/2 Cb,Cr pairs.
struct RefFrame {
  std::vector<uint16_t> luma;
  std::vector<uint16_t> chroma;
  std::vector<uint16_t> depth;
};

struct EyeFrame {
  std::vector<uint16_t> luma;
  std::vector<uint16_t> chroma;
};

struct ForwardRecord {
  int ref, eye, x, s, code;
  bool ok;
  int32_t u, v;
};

struct ReverseRecord {
  int eye, ref, x, t, code;
  bool ok;
  int32_t u, v;
};

struct Options {
  bool run_double = true;
  bool keep_positions = false;
  std::function<void(const ForwardRecord&)> on_forward;
  std::function<void(const ReverseRecord&)> on_reverse;
};

struct Result {
  Bank bank;
  EyeFrame eye[2];
  uint64_t band_drops = 0;
  uint64_t win_drops = 0;
  uint64_t band_drops_map[4] = {};
  uint64_t win_drops_map[4] = {};
  bool pose = false;
  uint32_t eye_rows[2] = {};

  // Filtered codes per forward map index, fixed and double paths
  std::vector<uint16_t> codes[4];
  std::vector<uint16_t> codes_double[4];

  std::vector<double> luma_double[2];

  std::vector<ForwardRecord> forward_positions;
  std::vector<ReverseRecord> reverse_positions;
};

Result run_frame(const Job& job, const RefFrame ref[2], const BuildParams& build,
                 const Options& options = Options());

// ============================================================================
// Stages, exposed for the self-tests
// ============================================================================
// Forward warp of one reference into one eye, sources taken in the given order
// (raster order when empty). Returns the band and counts band drops.
std::vector<uint16_t> forward_warp(const Map& map, const std::vector<uint16_t>& depth, int width,
                                   int height, int band, uint64_t& band_drops,
                                   const std::vector<uint32_t>& order = {});

std::vector<uint16_t> median3x3(const std::vector<uint16_t>& codes, int width, int height);

double psnr(const std::vector<uint16_t>& image, const std::vector<uint16_t>& truth);
double psnr(const std::vector<double>& image, const std::vector<uint16_t>& truth);

// ============================================================================
// Case folders
// ============================================================================
bool read_plane(const std::string& path, size_t count, std::vector<uint16_t>& plane);
bool write_plane(const std::string& path, const std::vector<uint16_t>& plane);

}  // namespace fdb

#endif
