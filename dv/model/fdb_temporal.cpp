// ============================================================================
// fdb_temporal.cpp : temporal hole filling from the previous output
// ============================================================================

#include "fdb_internal.h"

#include <algorithm>
#include <cmath>
#include <fstream>
#include <set>
#include <tuple>

namespace fdb {

// ============================================================================
// History words and fault lists
// ============================================================================
uint16_t history_word(int age, int64_t q) {
  const int64_t rounded = q < 0 ? 0 : (q + (int64_t(1) << (QDEPTH_FRAC - 1))) >> QDEPTH_FRAC;
  const int64_t qi = std::min<int64_t>(HIST_Q_MAX, rounded);
  return uint16_t((age << HIST_AGE_SHIFT) | int(qi));
}

bool read_history_faults(const std::string& folder, int index, Job& job, std::string& error) {
  const std::string tag = std::to_string(index);
  job.hist_errors.clear();
  job.write_errors.clear();

  // Failed history bursts, EYE STREAM ROW BURST
  std::ifstream reads(folder + "/h" + tag + "_fail.txt");
  HistBurst burst;
  while (reads >> burst.eye >> burst.stream >> burst.row >> burst.burst) {
    if (burst.eye < 0 || burst.eye > 1 || burst.stream < 0 || burst.stream > 2 || burst.row < 0 ||
        burst.burst < 0) {
      error = "bad history burst in h" + tag + "_fail.txt";
      return false;
    }
    job.hist_errors.push_back(burst);
  }
  if (reads.is_open() && !reads.eof()) {
    error = "unreadable h" + tag + "_fail.txt";
    return false;
  }

  // Failed output rows, EYE PLANE ROW
  std::ifstream writes(folder + "/w" + tag + "_fail.txt");
  RowWrite row;
  while (writes >> row.eye >> row.plane >> row.row) {
    if (row.eye < 0 || row.eye > 1 || row.plane < 0 || row.plane > 2 || row.row < 0) {
      error = "bad output row in w" + tag + "_fail.txt";
      return false;
    }
    job.write_errors.push_back(row);
  }
  if (writes.is_open() && !writes.eof()) {
    error = "unreadable w" + tag + "_fail.txt";
    return false;
  }
  return true;
}

bool write_history_faults(const std::string& folder, int index, const Job& job) {
  const std::string tag = std::to_string(index);
  bool ok = true;
  if (!job.hist_errors.empty()) {
    std::ofstream out(folder + "/h" + tag + "_fail.txt");
    for (const HistBurst& b : job.hist_errors)
      out << b.eye << " " << b.stream << " " << b.row << " " << b.burst << "\n";
    ok = ok && bool(out);
  }
  if (!job.write_errors.empty()) {
    std::ofstream out(folder + "/w" + tag + "_fail.txt");
    for (const RowWrite& r : job.write_errors)
      out << r.eye << " " << r.plane << " " << r.row << "\n";
    ok = ok && bool(out);
  }
  return ok;
}

// ============================================================================
// Take
// ============================================================================
FrameRecord take_record(const Job& job, const History& history) {
  FrameRecord record;
  if (!(job.temporal_en & 1) || !history.taken) return record;
  const Job& prev = history.job;
  record.usable = (prev.temporal_en & 1) && (prev.width & 0xFFFF) == (job.width & 0xFFFF) &&
                  (prev.height & 0xFFFF) == (job.height & 0xFFFF) &&
                  prev.near_mm == job.near_mm && prev.far_mm == job.far_mm;
  for (int e = 0; e < 2; ++e) {
    record.eye[e] = prev.cam[2 + e];
    record.plane_addr[e][HIST_LUMA] = prev.plane_addr[6 + 2 * e];
    record.plane_addr[e][HIST_CHROMA] = prev.plane_addr[7 + 2 * e];
    record.plane_addr[e][HIST_WORDS] = prev.hist_addr[e];
    record.plane_stride[e][HIST_LUMA] = prev.plane_stride[6 + 2 * e];
    record.plane_stride[e][HIST_CHROMA] = prev.plane_stride[7 + 2 * e];
    record.plane_stride[e][HIST_WORDS] = prev.hist_stride[e];
  }
  return record;
}

// Rows of a job's output whose write failed, per eye. A CbCr row belongs to
// the even eye row that writes it.
std::vector<bool> failed_rows(const Job& job, int eye) {
  const int height = int(job.height & 0xFFFF);
  std::vector<bool> rows(size_t(height), false);
  for (const RowWrite& w : job.write_errors) {
    if (w.eye != eye) continue;
    const int row = w.plane == HIST_CHROMA ? 2 * w.row : w.row;
    if (row >= 0 && row < height) rows[size_t(row)] = true;
  }
  return rows;
}

// ============================================================================
// Burst errors of the history band
// ============================================================================
namespace {

// Error bit per 256-byte span of every luma and CbCr row of one eye. A luma
// span fails with its luma or word burst, and a CbCr span with its CbCr burst
// or with the word burst of its co-sited luma row.
struct SpanErrors {
  int spans = 0;
  std::vector<uint8_t> luma;
  std::vector<uint8_t> chroma;

  bool luma_failed(int row, int col) const {
    return luma[size_t(row) * spans + size_t(col / HIST_BURST_PIX)] != 0;
  }
  bool chroma_failed(int row, int col) const {
    return chroma[size_t(row) * spans + size_t(2 * col / HIST_BURST_PIX)] != 0;
  }
};

SpanErrors span_errors(const Job& job, int eye, uint64_t& bursts) {
  const int width = int(job.width & 0xFFFF);
  const int height = int(job.height & 0xFFFF);
  SpanErrors errors;
  errors.spans = (width + HIST_BURST_PIX - 1) / HIST_BURST_PIX;
  errors.luma.assign(size_t(height) * errors.spans, 0);
  errors.chroma.assign(size_t(height / 2) * errors.spans, 0);
  std::set<std::tuple<int, int, int>> seen;
  for (const HistBurst& b : job.hist_errors) {
    if (b.eye != eye || b.burst >= errors.spans) continue;
    const int rows = b.stream == HIST_CHROMA ? height / 2 : height;
    if (b.row >= rows || !seen.insert({b.stream, b.row, b.burst}).second) continue;
    ++bursts;
    if (b.stream == HIST_CHROMA) {
      errors.chroma[size_t(b.row) * errors.spans + b.burst] = 1;
      continue;
    }
    errors.luma[size_t(b.row) * errors.spans + b.burst] = 1;
    if (b.stream == HIST_WORDS && b.row % 2 == 0)
      errors.chroma[size_t(b.row / 2) * errors.spans + b.burst] = 1;
  }
  return errors;
}

// Age and depth check of one word
bool word_passes(uint16_t word, int64_t q_prev, int age_limit, int64_t threshold) {
  if (word == 0 || word_age(word) >= age_limit) return false;
  return std::llabs((int64_t(word_depth(word)) << QDEPTH_FRAC) - q_prev) <= threshold;
}

struct EyeCounts {
  uint64_t drops = 0;
  uint64_t taken = 0;
};

// ============================================================================
// Fixed-point temporal filler of one eye
// ============================================================================
EyeCounts temporal_fill(const FrameContext& ctx, const Job& job, const Map* map,
                        const History& history, int eye, const SpanErrors& errors,
                        const std::vector<bool>& row_failed, const std::vector<EyePixel>& blended,
                        const std::vector<int64_t>& depth, EyeFrame& frame,
                        std::vector<uint16_t>& words) {
  const int width = ctx.width;
  const int height = ctx.height;
  const int cwidth = width / 2;
  const int cheight = height / 2;
  const int band = ctx.band;
  const int age_limit = int(job.age_limit & 7);
  const int64_t threshold = job.hist_thr & 0xFFFFFF;
  EyeCounts counts;
  words.assign(size_t(width) * height, 0);

  for (int t = 0; t < height; ++t) {
    for (int x = 0; x < width; ++x) {
      const size_t at = size_t(t) * width + x;
      const EyePixel& pixel = blended[at];
      if (pixel.valid) {
        words[at] = history_word(0, depth[at]);
        continue;
      }
      if (pixel.outside || !map) continue;

      // Position and depth in the previous eye
      const int64_t q = depth[at];
      const HistProj hp = project_history(*map, x, t, q);
      if (!hp.pos.ok) continue;
      const int rx = (hp.pos.u + 128) >> 8;
      const int ry = (hp.pos.v + 128) >> 8;
      if (rx < 0 || rx > width - 1 || ry < 0 || ry > height - 1) continue;

      // Luma footprint against the window, the failed rows and failed reads
      const Footprint lf = footprint(hp.pos.u, hp.pos.v, 2, width, height);
      const int c0 = lf.c0, c1 = lf.c1, r0 = lf.r0, r1 = lf.r1;
      if (r0 < t - band - 1 || r1 > t + band + 1 || row_failed[size_t(r0)] ||
          row_failed[size_t(r1)] || errors.luma_failed(r0, c0) || errors.luma_failed(r0, c1) ||
          errors.luma_failed(r1, c0) || errors.luma_failed(r1, c1)) {
        ++counts.drops;
        continue;
      }

      // Four words
      const std::vector<uint16_t>& hw = history.words[eye];
      const uint16_t w4[4] = {hw[size_t(r0) * width + c0], hw[size_t(r0) * width + c1],
                              hw[size_t(r1) * width + c0], hw[size_t(r1) * width + c1]};
      bool pass = true;
      int age = 0;
      for (uint16_t w : w4) {
        pass = pass && word_passes(w, hp.q_prev, age_limit, threshold);
        age = std::max(age, word_age(w));
      }
      if (!pass) continue;

      const std::vector<uint16_t>& prev = history.eye[eye].luma;
      const auto luma = [&](int r, int c) { return int(prev[size_t(r) * width + c]); };
      frame.luma[at] =
          uint16_t(bilinear(luma(r0, c0), luma(r0, c1), luma(r1, c0), luma(r1, c1), lf.fx, lf.fy));
      words[at] = history_word(age + 1, q);
      ++counts.taken;

      // Chroma site, its own four co-sited words
      if ((x % 2) != 0 || (t % 2) != 0) continue;
      const Footprint cf = footprint(hp.pos.u, hp.pos.v, 3, cwidth, cheight);
      const int cc0 = cf.c0, cc1 = cf.c1, cr0 = cf.r0, cr1 = cf.r1;
      if (row_failed[size_t(2 * cr0)] || row_failed[size_t(2 * cr0 + 1)] ||
          row_failed[size_t(2 * cr1)] || row_failed[size_t(2 * cr1 + 1)] ||
          errors.chroma_failed(cr0, cc0) || errors.chroma_failed(cr0, cc1) ||
          errors.chroma_failed(cr1, cc0) || errors.chroma_failed(cr1, cc1)) {
        ++counts.drops;
        continue;
      }
      const auto site = [&](int r, int c) { return hw[size_t(2 * r) * width + 2 * c]; };
      if (!word_passes(site(cr0, cc0), hp.q_prev, age_limit, threshold) ||
          !word_passes(site(cr0, cc1), hp.q_prev, age_limit, threshold) ||
          !word_passes(site(cr1, cc0), hp.q_prev, age_limit, threshold) ||
          !word_passes(site(cr1, cc1), hp.q_prev, age_limit, threshold))
        continue;
      const std::vector<uint16_t>& pairs = history.eye[eye].chroma;
      const auto chroma = [&](int r, int c, int k) {
        return int(pairs[size_t(r) * width + 2 * c + k]);
      };
      const size_t cat = size_t(t / 2) * width + x;
      for (int k = 0; k < 2; ++k)
        frame.chroma[cat + k] = uint16_t(bilinear(chroma(cr0, cc0, k), chroma(cr0, cc1, k),
                                                  chroma(cr1, cc0, k), chroma(cr1, cc1, k), cf.fx,
                                                  cf.fy));
    }
  }
  return counts;
}

// ============================================================================
// Double-precision temporal filler of one eye
// ============================================================================
// Binary64 history map of one eye at q in code units
PosDouble map_double(const HistoryMaps& maps, int eye, double x, double y, double q,
                     double& q_prev) {
  PosDouble out;
  double sums[3];
  for (int i = 0; i < 3; ++i)
    sums[i] = (maps.h0[eye][3 * i] + q * maps.h1[eye][3 * i]) * x +
              (maps.h0[eye][3 * i + 1] + q * maps.h1[eye][3 * i + 1]) * y +
              (maps.h0[eye][3 * i + 2] + q * maps.h1[eye][3 * i + 2]);
  if (!(sums[2] > 0.0)) return out;
  out.ok = true;
  out.u = sums[0] / sums[2];
  out.v = sums[1] / sums[2];
  q_prev = q / sums[2];
  return out;
}

uint64_t temporal_fill_double(const FrameContext& ctx, const Job& job,
                              const HistoryMaps& maps, const History& history, int eye,
                              const SpanErrors& errors, const std::vector<bool>& row_failed,
                              const DoubleFill& fill, std::vector<double>& luma,
                              std::vector<int>& age_out) {
  const int width = ctx.width;
  const int height = ctx.height;
  const int band = ctx.band;
  const int age_limit = int(job.age_limit & 7);
  const double threshold = double(job.hist_thr & 0xFFFFFF) / 16.0;
  const std::vector<int>& ages = history.age_double[eye];
  const std::vector<double>& depths = history.q_double[eye];
  const std::vector<double>& prev = history.luma_double[eye];
  uint64_t taken = 0;

  for (int t = 0; t < height; ++t) {
    for (int x = 0; x < width; ++x) {
      const size_t at = size_t(t) * width + x;
      if (!fill.filled[at]) continue;
      double q_prev = 0.0;
      const PosDouble pos = map_double(maps, eye, x, t, fill.q[at], q_prev);
      if (!pos.ok || std::fabs(pos.u) > 1e6 || std::fabs(pos.v) > 1e6) continue;
      const double rx = std::floor(pos.u + 0.5), ry = std::floor(pos.v + 0.5);
      if (rx < 0.0 || rx > width - 1.0 || ry < 0.0 || ry > height - 1.0) continue;

      const double fu = std::floor(pos.u), fv = std::floor(pos.v);
      const double ax = pos.u - fu, ay = pos.v - fv;
      const int c0 = std::clamp(int(fu), 0, width - 1);
      const int c1 = std::clamp(int(fu) + 1, 0, width - 1);
      const int r0 = std::clamp(int(fv), 0, height - 1);
      const int r1 = std::clamp(int(fv) + 1, 0, height - 1);
      if (r0 < t - band - 1 || r1 > t + band + 1 || row_failed[size_t(r0)] ||
          row_failed[size_t(r1)])
        continue;
      if (errors.luma_failed(r0, c0) || errors.luma_failed(r0, c1) ||
          errors.luma_failed(r1, c0) || errors.luma_failed(r1, c1))
        continue;

      const size_t k4[4] = {size_t(r0) * width + c0, size_t(r0) * width + c1,
                            size_t(r1) * width + c0, size_t(r1) * width + c1};
      bool pass = true;
      int age = 0;
      for (size_t k : k4) {
        pass = pass && ages[k] >= 0 && ages[k] < age_limit &&
               std::fabs(depths[k] - q_prev) <= threshold;
        age = std::max(age, ages[k]);
      }
      if (!pass) continue;
      luma[at] = (1 - ax) * (1 - ay) * prev[k4[0]] + ax * (1 - ay) * prev[k4[1]] +
                 (1 - ax) * ay * prev[k4[2]] + ax * ay * prev[k4[3]];
      age_out[at] = age + 1;
      ++taken;
    }
  }
  return taken;
}

}  // namespace

// ============================================================================
// Frame
// ============================================================================
void temporal_frame(const FrameContext& ctx, const Job& job, const BuildParams& build,
                    const History& history, const std::vector<EyePixel> blended[2],
                    const std::vector<int64_t> depth[2], Result& result) {
  result.record = take_record(job, history);
  result.hist_used = result.record.usable;
  result.hist_skipped = !result.record.usable;
  if (result.hist_used) {
    result.history_maps = generate_history(job, result.record, build);
  }

  for (int e = 0; e < 2; ++e) {
    SpanErrors errors;
    std::vector<bool> row_failed;
    if (result.hist_used) {
      errors = span_errors(job, e, result.hist_read_errors);
      row_failed = failed_rows(history.job, e);
    }
    const EyeCounts counts =
        temporal_fill(ctx, job, result.hist_used ? &result.history_maps.map[e] : nullptr, history,
                      e, errors, row_failed, blended[e], depth[e], result.eye[e],
                      result.hist_words[e]);
    result.hist_drops += counts.drops;
    result.hist_taken[e] = counts.taken;
  }
}

void temporal_frame_double(const FrameContext& ctx, const Job& job, const History& history,
                           const DoubleFill fill[2], Result& result, std::vector<int> age[2]) {
  for (int e = 0; e < 2; ++e) {
    age[e].assign(fill[e].q.size(), -1);
    for (size_t i = 0; i < fill[e].q.size(); ++i)
      if (!fill[e].filled[i]) age[e][i] = 0;
    result.luma_spatial_double[e] = result.luma_double[e];
    result.filled_double[e] = fill[e].filled;
  }
  if (!result.hist_used) return;

  for (int e = 0; e < 2; ++e) {
    if (history.luma_double[e].size() != fill[e].q.size() ||
        history.age_double[e].size() != fill[e].q.size())
      continue;
    uint64_t unused = 0;
    const SpanErrors errors = span_errors(job, e, unused);
    const std::vector<bool> row_failed = failed_rows(history.job, e);
    result.hist_taken_double[e] =
        temporal_fill_double(ctx, job, result.history_maps, history, e, errors, row_failed, fill[e],
                             result.luma_double[e], age[e]);
  }
}

}  // namespace fdb
