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

struct EyePixel {
  bool valid = false;
  int y = 0;
  int cb = 0;
  int cr = 0;
  int64_t q = 0;
};

struct FrameContext {
  const Job& job;
  const Bank& bank;
  const RefFrame* ref;
  int width;
  int height;
  int band;
};

std::vector<EyePixel> reverse_warp(const FrameContext& ctx, int eye, int ref,
                                   const std::vector<uint16_t>& codes, uint64_t& win_drops,
                                   const std::function<void(const ReverseRecord&)>& report);
std::vector<EyePixel> blend(const FrameContext& ctx, int eye, const std::vector<EyePixel>& p0,
                            const std::vector<EyePixel>& p1);
EyeFrame hole_fill(const FrameContext& ctx, const std::vector<EyePixel>& in);

struct PixelDouble {
  bool valid = false;
  double y = 0.0;
  double q = 0.0;
};

// Double-precision path of one eye, luma only
std::vector<PixelDouble> blend_double(const FrameContext& ctx, const Geometry& geometry, int eye,
                                      const std::vector<uint16_t> codes[4]);
std::vector<double> run_double_eye(const FrameContext& ctx, const Geometry& geometry, int eye,
                                   const std::vector<uint16_t> codes[4]);
std::vector<uint16_t> forward_warp_double(const Geometry& geometry, int ref, int eye,
                                          const std::vector<uint16_t>& depth, int width,
                                          int height, int band);

}  // namespace fdb

#endif
