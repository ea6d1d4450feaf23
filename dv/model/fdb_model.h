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
  int mesh_rows  = 32;
};

// Rows a mesh may fall behind the forward path before it holds a shared ring
inline int pace_slack(const BuildParams& build) {
  const int wide = build.band > 16 ? build.band : 16;
  return build.band - 1 < wide - 8 ? build.band - 1 : wide - 8;
}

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
constexpr int QDEPTH_FRAC    = 4;
constexpr int HQ_BITS        = 18;
constexpr int WEIGHT_ONE     = 1024;
constexpr int PIX_MAX        = 1023;
constexpr int NUM_PLANES     = 12;
constexpr int KNOT_FRAC      = 8;
constexpr int KNOT_BITS      = 21;
constexpr int CELL_LOG2      = 5;
constexpr int CELL           = 1 << CELL_LOG2;
constexpr int MESH_FRAC      = KNOT_FRAC + 2 * CELL_LOG2;
constexpr int POSE_ENTRY     = 64;
constexpr int POSE_BURST     = 256;
constexpr int STRIP_PIX_MIN  = 4096;
constexpr int HIST_AGE_SHIFT = 13;
constexpr int HIST_Q_MAX     = 8191;
constexpr int HIST_AGE_MAX   = 7;
constexpr int HIST_BURST_PIX = 128;

// Smallest power of two that covers every window one pixel's codes come from
inline int strip_min(const BuildParams& build) {
  const int window = build.mesh_rows + 4 + 2 * build.band + 2;
  int rows = 1;
  while (rows < window) rows *= 2;
  return rows;
}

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

// History streams of one eye: previous luma, CbCr and history words
enum HistStream { HIST_LUMA = 0, HIST_CHROMA = 1, HIST_WORDS = 2 };

// Burst b of row `row` of one history stream, 256 bytes of the row from 256b.
// CbCr rows are counted at chroma resolution.
struct HistBurst {
  int eye = 0;
  int stream = 0;
  int row = 0;
  int burst = 0;
};

// Row of one output plane (luma, CbCr or history, in HistStream order)
struct RowWrite {
  int eye = 0;
  int plane = 0;
  int row = 0;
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
  uint32_t mesh_en = 0;
  uint32_t out_width = 0;
  uint32_t out_height = 0;
  uint64_t plane_addr[NUM_PLANES] = {};
  uint32_t plane_stride[NUM_PLANES] = {};

  // Knots per eye as in DRAM: knot row j, knot i at 2 * (j * NK + i), x then y
  std::vector<int32_t> knots[2];

  // Per-strip poses of the references
  uint32_t strip_en = 0;
  uint32_t strip_rows = 0;
  uint64_t pose_addr[2] = {};

  // Pose table per reference as in DRAM, POSE_ENTRY bytes per strip, and the
  // table bursts (entries 4b to 4b + 3) answered with a read error
  std::vector<uint8_t> pose_table[2];
  std::vector<int> pose_errors[2];

  // Temporal filling: history plane per eye, rig motion from the previous
  // frame to this one in the camera register formats, depth threshold in
  // Q20.4 code units and age limit
  uint32_t temporal_en = 0;
  uint64_t hist_addr[2] = {};
  uint32_t hist_stride[2] = {};
  uint32_t motion_rot[9] = {};
  uint32_t motion_trans[3] = {};
  uint32_t hist_thr = 0;
  uint32_t age_limit = 0;

  // History bursts of this job answered with a read error, and rows of this
  // job's own output whose write failed
  std::vector<HistBurst> hist_errors;
  std::vector<RowWrite> write_errors;
};

// Missing MESH_EN, OUT_WIDTH, OUT_HEIGHT and PLANE10/11 keys read as the mesh
// off, and missing STRIP_EN, STRIP_ROWS and POSEr_ADDR keys as strips off
bool read_job(const std::string& path, Job& job, std::string& error);

// Push checks of the register map; false with a reason when a push is refused
bool job_accepted(const Job& job, const BuildParams& build, std::string& reason);
bool write_job(const std::string& path, const Job& job);

// ============================================================================
// Mesh output grid
// ============================================================================
// Output frame size, the frame size when the mesh is off
int output_width(const Job& job);
int output_height(const Job& job);

// NK knots per knot row and NKR knot rows
int mesh_knot_columns(const Job& job);
int mesh_knot_rows(const Job& job);

// Knots of one eye, NKR x NK pairs of little-endian int32 without padding
bool read_knots(const std::string& path, const Job& job, std::vector<int32_t>& knots);
bool write_knots(const std::string& path, const std::vector<int32_t>& knots);

// Loads k{j}_{e}.raw of both eyes into the job when its mesh is on
bool read_mesh(const std::string& folder, int index, Job& job, std::string& error);

// p of output pixel (X, Y) of one eye: exact in units of 2^-MESH_FRAC px, and
// the bilinear interpolation of the same saturated knots in double
void mesh_position_fixed(const Job& job, int eye, int X, int Y, int64_t& x, int64_t& y);
void mesh_position_double(const Job& job, int eye, int X, int Y, double& x, double& y);

// Clamped, rounded pinhole row range of one output row
struct MeshRange {
  bool lit = false;
  int y_lo = 0;
  int y_hi = 0;
};

std::vector<MeshRange> mesh_ranges(const Job& job, int eye);

// ============================================================================
// Per-strip poses
// ============================================================================
struct PoseRegs {
  uint32_t rot[9] = {};
  uint32_t trans[3] = {};
};

// Strips of a frame, one when strips are off, and the strip of a source row
int strip_count(const Job& job);
int strip_of_row(const Job& job, int row);

// Pose that strip s of a reference is warped with: its table entry, or the
// job's pose when strips are off or the entry's burst had a read error
PoseRegs strip_pose(const Job& job, int ref, int strip);
bool strip_pose_failed(const Job& job, int ref, int strip);

// The job with both references' poses replaced by those of strip s
Job strip_job(const Job& job, int strip);

// Table entry bytes of a pose, and a whole table of one reference
void pose_to_entry(const PoseRegs& pose, uint8_t entry[POSE_ENTRY]);
PoseRegs entry_to_pose(const uint8_t entry[POSE_ENTRY]);
std::vector<uint8_t> pose_table_of(const std::vector<PoseRegs>& poses);

// Loads s{j}_{r}.raw of both references when strips are on, and the failed
// bursts of s{j}_fail.txt when that file exists
bool read_poses(const std::string& folder, int index, Job& job, std::string& error);
bool write_poses(const std::string& folder, int index, const Job& job);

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

// Maps of every strip, formed from strip_job. Strip s uses fwd, rev, c0, c1
// and bound of its entry, and the weights and directions stay the frame's.
std::vector<Bank> generate_strips(const Job& job, const BuildParams& build);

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

// Reverse evaluation at a mesh position in units of 2^-MESH_FRAC px
ProjFixed project_fixed_mesh(const Map& map, int64_t x, int64_t y, int code);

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
// Eye frames are OUT_W x OUT_H in the same layout.
struct RefFrame {
  std::vector<uint16_t> luma;
  std::vector<uint16_t> chroma;
  std::vector<uint16_t> depth;
};

struct EyeFrame {
  std::vector<uint16_t> luma;
  std::vector<uint16_t> chroma;
};

// ----------------------------------------------------------------------------
// Temporal filling
// ----------------------------------------------------------------------------
// History word: age in [15:13], qi = min(8191, rhu(q, 4)) in [12:0]
uint16_t history_word(int age, int64_t q);
inline int word_age(uint16_t word) { return word >> HIST_AGE_SHIFT; }
inline int word_depth(uint16_t word) { return word & HIST_Q_MAX; }

// Loads h{j}_fail.txt (EYE STREAM ROW BURST a line) and w{j}_fail.txt (EYE
// PLANE ROW a line) when they exist
bool read_history_faults(const std::string& folder, int index, Job& job, std::string& error);
bool write_history_faults(const std::string& folder, int index, const Job& job);

// The previous job's part of a frame record, copied at the take. Planes are
// luma, CbCr and history per eye.
struct FrameRecord {
  bool usable = false;
  CameraRegs eye[2];
  uint64_t plane_addr[2][3] = {};
  uint32_t plane_stride[2][3] = {};
};

// Output of the job taken last. A reset clears it.
struct History {
  bool taken = false;
  Job job;
  EyeFrame eye[2];
  std::vector<uint16_t> words[2];

  // Double-path output and history, age -1 where the pixel serves nothing
  std::vector<double> luma_double[2];
  std::vector<double> q_double[2];
  std::vector<int> age_double[2];
};

// Take decision and record of a job that follows the history's job
FrameRecord take_record(const Job& job, const History& history);

// History maps of both eyes (current eye to previous eye, q as the depth
// variable) as table entries and in binary64, the largest q of each eye in
// code units and the map bounds
struct HistoryMaps {
  Map map[2];
  double h0[2][9] = {};
  double h1[2][9] = {};
  double q_hi[2] = {};
  uint32_t bound[2] = {};
  bool flag = false;
};

HistoryMaps generate_history(const Job& job, const FrameRecord& record, const BuildParams& build);

// History-map evaluation with q in Q20.4, and q' = q / W in Q20.4
struct HistProj {
  ProjFixed pos;
  int64_t q_prev = 0;
};

HistProj project_history(const Map& map, int x, int y, int64_t q);

struct ForwardRecord {
  int ref, eye, x, s, code;
  bool ok;
  int32_t u, v;
  int strip = 0;
};

// x and t are the output pixel. An outside or mesh-dropped pixel reads no
// code and reports code 0 and ok false.
struct ReverseRecord {
  int eye, ref, x, t, code;
  bool ok;
  int32_t u, v;
  int64_t px = 0;  // p in units of 2^-MESH_FRAC px
  int64_t py = 0;
  bool outside = false;
  bool mesh_drop = false;
  int strip = 0;  // strip of the code, 0 without a code
};

struct Options {
  bool run_double = true;
  bool keep_positions = false;
  std::function<void(const ForwardRecord&)> on_forward;
  std::function<void(const ReverseRecord&)> on_reverse;
};

struct Result {
  Bank bank;
  std::vector<Bank> strips;
  std::vector<bool> strip_pose_flag;
  EyeFrame eye[2];
  uint64_t band_drops = 0;
  uint64_t win_drops = 0;
  uint64_t ztests = 0;
  uint64_t band_drops_map[4] = {};
  uint64_t win_drops_map[4] = {};
  bool pose = false;
  uint32_t eye_rows[2] = {};

  // Mesh counters, map index 2*eye + ref
  uint64_t mesh_drops = 0;
  uint64_t mesh_drops_map[4] = {};
  bool mesh_flag = false;
  uint32_t mesh_flag_rows[2] = {};
  bool mesh_pace[2] = {};

  // Filtered codes per forward map index, fixed and double paths, and the
  // strip each code came from
  std::vector<uint16_t> codes[4];
  std::vector<uint16_t> codes_double[4];
  std::vector<uint16_t> code_strips[4];
  std::vector<uint16_t> code_strips_double[4];

  // Double-path luma of each eye, OUT_W x OUT_H
  std::vector<double> luma_double[2];

  std::vector<ForwardRecord> forward_positions;
  std::vector<ReverseRecord> reverse_positions;

  // Temporal filling. hist_used is set when the frame fills from history,
  // hist_skipped when temporal filling is enabled and the history is not
  // usable. History planes are written whenever temporal filling is enabled.
  FrameRecord record;
  HistoryMaps history_maps;
  bool hist_used = false;
  bool hist_skipped = false;
  uint64_t hist_drops = 0;
  uint64_t hist_read_errors = 0;
  uint64_t hist_taken[2] = {};
  std::vector<uint16_t> hist_words[2];

  // Pixels that the hole filler filled, fixed and double path, the hole
  // filler's depth q of every pixel, and the double-path luma with spatial
  // filling alone
  std::vector<uint8_t> filled[2];
  std::vector<int64_t> depth[2];
  std::vector<uint8_t> filled_double[2];
  std::vector<double> luma_spatial_double[2];
  uint64_t hist_taken_double[2] = {};
};

Result run_frame(const Job& job, const RefFrame ref[2], const BuildParams& build,
                 const Options& options = Options());

// A frame of a sequence: takes its history from the job before it and leaves
// its own output for the next
Result run_frame(const Job& job, const RefFrame ref[2], const BuildParams& build,
                 const Options& options, History& history);

// ============================================================================
// Stages, exposed for the self-tests
// ============================================================================
// Forward warp of one reference into one eye, sources taken in the given order
// (raster order when empty). Returns the band and counts band drops, and
// the pixels that reach the z-test when given a counter.
std::vector<uint16_t> forward_warp(const Map& map, const std::vector<uint16_t>& depth, int width,
                                   int height, int band, uint64_t& band_drops,
                                   const std::vector<uint32_t>& order = {},
                                   uint64_t* ztests = nullptr);

std::vector<uint16_t> median3x3(const std::vector<uint16_t>& codes, int width, int height);

// Codes with the strip each came from. The z-test and the median order them
// by the key {code, inverted tag}, the tag being the strip's parity.
struct StripCodes {
  std::vector<uint16_t> codes;
  std::vector<uint16_t> strips;
};

inline uint32_t strip_key(int code, int strip) {
  return code == 0 ? 1u : (uint32_t(code) << 1) | uint32_t(~strip & 1);
}

// Forward warp of one reference into one eye with the map of each source
// row's strip, row_strip giving the strip of every source row
StripCodes forward_warp_strips(const std::vector<const Map*>& maps,
                               const std::vector<int>& row_strip,
                               const std::vector<uint16_t>& depth, int width, int height,
                               int band, uint64_t& band_drops,
                               const std::vector<uint32_t>& order = {},
                               uint64_t* ztests = nullptr);

StripCodes median3x3_strips(const StripCodes& band, int width, int height);

// Strip of every source row of a job
std::vector<int> row_strips(const Job& job);

double psnr(const std::vector<uint16_t>& image, const std::vector<uint16_t>& truth);
double psnr(const std::vector<double>& image, const std::vector<uint16_t>& truth);

// ============================================================================
// Case folders
// ============================================================================
bool read_plane(const std::string& path, size_t count, std::vector<uint16_t>& plane);
bool write_plane(const std::string& path, const std::vector<uint16_t>& plane);

}  // namespace fdb

#endif
