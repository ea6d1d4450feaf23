// ============================================================================
// fdb_internal.h : stage interfaces shared inside the model
// ============================================================================

#ifndef FDB_INTERNAL_H
#define FDB_INTERNAL_H

#include "fdb_model.h"

namespace fdb {

using i128 = __int128;

// Register conversions
double reg_intrinsic(uint32_t reg);
double reg_rotation(uint32_t reg);
double reg_translation(uint32_t reg);
double reg_plane(uint32_t reg);

// Mesh knots, saturated, or the identity grid when the mesh is off
int32_t mesh_knot(const Job& job, int eye, int i, int j, int axis);

// Knot column value P_i(Y) in units of 2^-(KNOT_FRAC + CELL_LOG2) px
int64_t mesh_column(const Job& job, int eye, int i, int Y, int axis);

// Nearest pixel, halves up, of a value with `frac` fraction bits
inline int round_pixel(int64_t value, int frac) {
  return int((value + (int64_t(1) << (frac - 1))) >> frac);
}

struct EyePixel {
  bool outside = false;
  bool valid = false;
  int y = 0;
  int cb = 0;
  int cr = 0;
  int64_t q = 0;
};

// Held rows of one output row, the same for both reverse warpers of an eye
struct RowWindow {
  bool lit = false;
  int lo_eff = 0;
  int y_top = 0;
};

struct MeshFrame {
  std::vector<RowWindow> rows[2];
  uint32_t flag_rows[2] = {};
  bool pace[2] = {};
};

MeshFrame mesh_frame(const Job& job, const BuildParams& build);

struct FrameContext {
  const Job& job;
  const Bank& bank;
  const RefFrame* ref;
  int width;
  int height;
  int band;
  int out_width;
  int out_height;
  MeshFrame mesh;

  // Maps and double geometry of every strip, and the strip of each source row
  std::vector<Bank> strips;
  std::vector<Geometry> strip_geometry;
  std::vector<int> row_strip;
};

// Strips are formed from the job unless given
FrameContext frame_context(const Job& job, const Bank& bank, const RefFrame* ref,
                           const BuildParams& build, const std::vector<Bank>* strips = nullptr);

// Strip whose parity equals the tag among the one or two strips of the source
// rows that output row t holds. Throws when that is not the strip the code
// came from, which the window rule excludes for every accepted job.
int select_strip(const FrameContext& ctx, int eye, int t, int strip);

// Bilinear sample with six-bit weights, as the reverse warper forms it
int bilinear(int s00, int s01, int s10, int s11, int fx, int fy);

// Clamped 2 x 2 footprint and weights of a position with 8 fraction bits, at
// luma (shift 2) or chroma (shift 3) resolution
struct Footprint {
  int c0, c1, r0, r1;
  int fx, fy;
};

Footprint footprint(int32_t u, int32_t v, int shift, int width, int height);

// Codes without strips are taken as strip 0
std::vector<EyePixel> reverse_warp(const FrameContext& ctx, int eye, int ref,
                                   const std::vector<uint16_t>& codes, uint64_t& win_drops,
                                   uint64_t& mesh_drops,
                                   const std::function<void(const ReverseRecord&)>& report,
                                   const std::vector<uint16_t>* strips = nullptr);
std::vector<EyePixel> blend(const FrameContext& ctx, int eye, const std::vector<EyePixel>& p0,
                            const std::vector<EyePixel>& p1);
// The filled depth q of every pixel is returned on request
EyeFrame hole_fill(const FrameContext& ctx, const std::vector<EyePixel>& in,
                   std::vector<int64_t>* depth = nullptr);

struct PixelDouble {
  bool outside = false;
  bool valid = false;
  double y = 0.0;
  double q = 0.0;
};

// Double-precision path of one eye, luma only
// The frame geometry gives the weights, and each pixel is warped back with
// the strip geometry of its code when strips are given
std::vector<PixelDouble> blend_double(const FrameContext& ctx, const Geometry& geometry, int eye,
                                      const std::vector<uint16_t> codes[4],
                                      const std::vector<uint16_t>* strips = nullptr);
// Filled depth in code units and the hole filler's class of every pixel
struct DoubleFill {
  std::vector<double> q;
  std::vector<uint8_t> filled;
};

std::vector<double> run_double_eye(const FrameContext& ctx, const Geometry& geometry, int eye,
                                   const std::vector<uint16_t> codes[4],
                                   const std::vector<uint16_t>* strips = nullptr,
                                   DoubleFill* fill = nullptr);
std::vector<uint16_t> forward_warp_double(const Geometry& geometry, int ref, int eye,
                                          const std::vector<uint16_t>& depth, int width,
                                          int height, int band);
StripCodes forward_warp_double_strips(const std::vector<Geometry>& geometry,
                                      const std::vector<int>& row_strip, int ref, int eye,
                                      const std::vector<uint16_t>& depth, int width, int height,
                                      int band);

// ============================================================================
// Temporal filling
// ============================================================================
// Current eye pixel at eye inverse depth q (code units) to the previous eye,
// placed in the current rig by the job's rig motion
class HistoryGeometry {
 public:
  HistoryGeometry(const Job& job, const FrameRecord& record, const BuildParams& build);
  PosDouble map(int eye, double x, double y, double q, double& q_prev) const;

 private:
  double fx_[2][2], fy_[2][2], cx_[2][2], cy_[2][2];  // [current, previous][eye]
  double rot_[2][2][9];
  double trans_[2][2][3];
  double dw_;
};

// Output rows of a job whose write failed, CbCr rows on their even eye row
std::vector<bool> failed_rows(const Job& job, int eye);

// Fixed path: record, history maps, temporal filler of both eyes and every
// history word, applied to the hole-filled frames of the result
void temporal_frame(const FrameContext& ctx, const Job& job, const BuildParams& build,
                    const History& history, const std::vector<EyePixel> blended[2],
                    const std::vector<int64_t> depth[2], Result& result);

// Double path of the same frame, after temporal_frame. Returns the age of
// every pixel, -1 where the pixel serves nothing.
void temporal_frame_double(const FrameContext& ctx, const Job& job, const History& history,
                           const DoubleFill fill[2], Result& result, std::vector<int> age[2]);

}  // namespace fdb

#endif
