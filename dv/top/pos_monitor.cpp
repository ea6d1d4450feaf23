// ============================================================================
// pos_monitor.cpp : evaluator positions against the double-precision maps
// ============================================================================
#include "pos_monitor.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

#include "svdpi.h"

constexpr int MAP_ENTRY_BITS = 48;
constexpr int MAP_H1_ENTRIES = 9;

PosMonitor& pos_monitor() {
  static PosMonitor monitor;
  return monitor;
}

static int64_t entry_bits(const uint32_t* words, int lsb) {
  uint64_t value = 0;
  for (int i = 0; i < MAP_ENTRY_BITS; i++) {
    int bit = lsb + i;
    value |= uint64_t((words[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  if (value >> (MAP_ENTRY_BITS - 1)) value |= ~((1ull << MAP_ENTRY_BITS) - 1);
  return int64_t(value);
}

// h1 occupies the low half of map_t and h0 the high half, entry k of each at 48*k.
static DoubleMap decode_map(const uint32_t* words, const MapFormat& format) {
  DoubleMap map;
  for (int k = 0; k < 9; k++) {
    bool w_row = k >= 6;
    double h0_scale = std::ldexp(1.0, -(w_row ? format.w_frac : format.xy_frac));
    double h1_scale = std::ldexp(1.0, -(w_row ? format.w_frac : format.h1_xy_frac));
    map.h1.m[k / 3][k % 3] = double(entry_bits(words, MAP_ENTRY_BITS * k)) * h1_scale;
    map.h0.m[k / 3][k % 3] = double(entry_bits(words, MAP_ENTRY_BITS * (MAP_H1_ENTRIES + k))) * h0_scale;
  }
  return map;
}

// Largest position difference between two maps over the corners, centre and code extremes
static double map_distance(const DoubleMap& a, const DoubleMap& b, int width, int height, int code_max) {
  const double xs[3] = {0.0, width / 2.0, width - 1.0};
  const double ys[3] = {0.0, height / 2.0, height - 1.0};
  const double codes[2] = {1.0, double(code_max)};
  double worst = 0;
  int compared = 0;
  for (double x : xs)
    for (double y : ys)
      for (double d : codes) {
        double ua, va, ub, vb;
        bool oka = a.position(x, y, d, ua, va);
        bool okb = b.position(x, y, d, ub, vb);
        if (oka != okb) return 1e9;
        if (!oka) continue;
        worst = std::max(worst, std::max(std::fabs(ua - ub), std::fabs(va - vb)));
        compared++;
      }
  return compared ? worst : 1e9;
}

// A pair of cameras with one centre must get a zero increment, and a pair of identical cameras the
// identity map, both exactly.
void PosMonitor::check_exact(int index, int row_y, const Job& job, const uint32_t* map_words,
                             const MapFormat& format) {
  int r = index < 4 ? index / 2 : (index - 4) % 2;
  int e = index < 4 ? index % 2 : (index - 4) / 2;
  auto reg = [&](int camera, const char* name) { return job.values.at("CAM" + std::to_string(camera) + "_" + name); };
  bool same_centre = true, same_camera = true;
  for (const char* name : {"TX", "TY", "TZ"}) same_centre &= reg(r, name) == reg(2 + e, name);
  for (const char* name : {"FX", "FY", "CX", "CY", "R00", "R01", "R02", "R10", "R11", "R12", "R20", "R21", "R22"})
    same_camera &= reg(r, name) == reg(2 + e, name);
  same_camera &= same_centre;

  if (same_centre) {
    zero_increment_maps++;
    for (int k = 0; k < 9; k++)
      if (entry_bits(map_words, MAP_ENTRY_BITS * k)) {
        TB_ERROR("evaluator %d row %d: cameras share a centre but increment entry %d is 0x%llx", index, row_y, k,
                 (unsigned long long)entry_bits(map_words, MAP_ENTRY_BITS * k));
        break;
      }
  }
  if (same_camera) {
    identity_maps++;
    for (int k = 0; k < 9; k++) {
      int64_t want = (k == 0 || k == 4) ? (int64_t(1) << format.xy_frac) : (k == 8) ? (int64_t(1) << format.w_frac) : 0;
      int64_t seen = entry_bits(map_words, MAP_ENTRY_BITS * (MAP_H1_ENTRIES + k));
      if (seen != want) {
        TB_ERROR("evaluator %d row %d: identical cameras but base entry %d is 0x%llx, expected 0x%llx", index, row_y,
                 k, (unsigned long long)seen, (unsigned long long)want);
        break;
      }
    }
  }
}

uint64_t PosMonitor::announced_rows(int index, int slot) const {
  uint64_t total = 0;
  if (slot < int(announced[index].size()))
    for (uint16_t n : announced[index][slot]) total += n;
  return total;
}

// Nearest job by map distance. Jobs with the same map, such as repeated poses, are told apart by
// taking the oldest one whose frame still lacks rows on this evaluator.
int PosMonitor::match_job(int index, const DoubleMap& seen, double& best_distance) {
  std::vector<double> distance(tracker->num_jobs());
  for (int slot = tracker->first_live(); slot < tracker->num_jobs(); slot++) {
    const Job* job = tracker->job(slot);
    distance[slot] = 1e18;
    for (const auto& maps : job->strip_map)
      distance[slot] = std::min(distance[slot], map_distance(seen, maps[index], job->width, job->height, code_max));
    best_distance = std::min(best_distance, distance[slot]);
  }
  int best = -1;
  for (int slot = tracker->first_live(); slot < tracker->num_jobs(); slot++) {
    if (distance[slot] > best_distance + 1e-9) continue;
    if (best < 0) best = slot;
    if (announced_rows(index, slot) < uint64_t(tracker->job(slot)->eye_rows(index))) return slot;
  }
  return best;
}

// The frame that evaluator INDEX is on, when its row ROW_Y holds no rows with strips on. Frames
// run in order, so it is the oldest live job still short of that row on this evaluator.
int PosMonitor::stripless_job(int index, int row_y) const {
  for (int slot = tracker->first_live(); slot < tracker->num_jobs(); slot++) {
    const Job& job = *tracker->job(slot);
    const auto& counts = announced[index];
    if (slot < int(counts.size()) && row_y < int(counts[slot].size()) && counts[slot][size_t(row_y)] > 0) continue;
    if (announced_rows(index, slot) >= uint64_t(job.eye_rows(index))) continue;
    return index >= 4 && job.strip_en && row_y < job.eye_rows(index) && job.row_strips(index, row_y).empty() ? slot
                                                                                                             : -1;
  }
  return -1;
}

// Every evaluator must announce each row of a frame exactly once.
void PosMonitor::check_row_count(int index, int slot) {
  const Job& job = *tracker->job(slot);
  const int height = job.eye_rows(index);
  std::vector<uint16_t> counts(size_t(height), 0);
  if (slot < int(announced[index].size()) && !announced[index][slot].empty()) counts = announced[index][slot];
  uint64_t total = 0;
  int repeated = -1, missing = -1;
  for (int y = 0; y < height; y++) {
    total += counts[y];
    if (counts[y] > 1 && repeated < 0) repeated = y;
    if (counts[y] == 0 && missing < 0) missing = y;
  }
  if (total == uint64_t(height) && repeated < 0) return;
  char detail[96] = "";
  if (repeated >= 0)
    std::snprintf(detail, sizeof(detail), ", row %d announced %u times", repeated, unsigned(counts[repeated]));
  else if (missing >= 0)
    std::snprintf(detail, sizeof(detail), ", row %d never announced", missing);
  TB_ERROR("evaluator %d job %d: %llu row announcements in a %d-row frame%s", index, slot,
           (unsigned long long)total, height, detail);
}

void PosMonitor::release(int slot) {
  for (auto& counts : announced)
    if (slot < int(counts.size())) std::vector<uint16_t>().swap(counts[slot]);
}

void PosMonitor::row(int index, int row_y, const uint32_t* map_words, const MapFormat& format) {
  if (!enabled || !tracker) return;
  if (index < 0 || index >= NUM_EVALUATORS) {
    TB_ERROR("position monitor: evaluator index %d out of range", index);
    return;
  }
  // A row that holds no rows reads no code, so its map and positions are not checked. Its job is
  // taken from the frame order, because the map may match no job.
  int best = stripless_job(index, row_y);
  const bool has_strip = best < 0;
  if (has_strip) {
    DoubleMap seen = decode_map(map_words, format);
    double best_distance = 1e18;
    best = match_job(index, seen, best_distance);
    if (best < 0) {
      TB_ERROR("evaluator %d row %d: map announced with no job pushed", index, row_y);
      return;
    }
    if (best_distance > 0.5 && reported.insert({index, best}).second)
      TB_ERROR("evaluator %d row %d: map is %.3f px from the nearest job (%d), positions are checked against it",
               index, row_y, best_distance, best);
  } else {
    stats[index].rows_without_strip++;
  }
  const Job& job = *tracker->job(best);

  // table entries against the model's generator, bit for bit, for the strip of the row or one of
  // the strips that the output row holds
  const std::vector<int> strips = has_strip ? job.row_strips(index, row_y) : std::vector<int>();
  if (has_strip && strips.empty() && reported.insert({index + 200, best}).second)
    TB_ERROR("evaluator %d job %d row %d: map announced for a row that holds no rows", index, best, row_y);
  for (size_t n = 0; n < strips.size(); n++) {
    const fdb::Map& want = job.model_map(index, strips[n]);
    int k = 0;
    int64_t expected = 0, seen = 0;
    for (; k < 18; k++) {
      expected = k < 9 ? want.h0[k] : want.h1[k - 9];
      seen = entry_bits(map_words, MAP_ENTRY_BITS * (k < 9 ? MAP_H1_ENTRIES + k : k - 9));
      if (seen != expected) break;
    }
    if (k == 18) break;
    if (n + 1 == strips.size() && reported.insert({index + 100, best}).second)
      TB_ERROR("evaluator %d job %d row %d: %s[%d] = %lld, model %lld (strip %d)", index, best, row_y,
               k < 9 ? "h0" : "h1", k % 9, (long long)seen, (long long)expected, strips[n]);
  }
  if (has_strip) check_exact(index, row_y, job, map_words, format);

  auto& counts = announced[index];
  if (int(counts.size()) <= best) counts.resize(best + 1);
  const int height = job.eye_rows(index);
  if (counts[best].empty()) counts[best].assign(size_t(height), 0);
  if (row_y < height) counts[best][row_y]++;
  else TB_ERROR("evaluator %d job %d: row %d announced in a %d-row frame", index, best, row_y, height);

  rows[index].push_back(Announced{row_y, best, has_strip});
  if (rows[index].size() > 64) rows[index].pop_front();
}

void PosMonitor::position(int index, bool ok, int32_t u, int32_t v, int x, int y, int code) {
  if (!enabled || !tracker || index < 0 || index >= NUM_EVALUATORS) return;
  // Take the newest announcement of the row. At a height of 2048 the reverse evaluators
  // announce one row past the last, whose number wraps to 0 and so matches the next frame's row 0.
  auto& queue = rows[index];
  size_t found = queue.size();
  while (found > 0 && queue[found - 1].row != y) found--;
  if (found == 0) {
    TB_ERROR("evaluator %d: output at (%d, %d) from a row that was never announced", index, x, y);
    return;
  }
  queue.erase(queue.begin(), queue.begin() + (found - 1));

  Stats& s = stats[index];
  if (!queue.front().has_strip) {
    s.positions_without_strip++;
    return;
  }
  if (!ok) {
    s.not_ok++;
    return;
  }
  const Job* job = tracker->job(queue.front().slot);
  double ud, vd;
  if (!job->model_position(index, x, y, code, ud, vd, u / 256.0, v / 256.0)) {
    s.double_behind++;
    TB_ERROR("evaluator %d (%d, %d) code %d: position reported valid where the double map has W <= 0", index, x, y,
             code);
    return;
  }
  double error = std::max(std::fabs(u / 256.0 - ud), std::fabs(v / 256.0 - vd));
  s.checked++;
  s.max_error = std::max(s.max_error, error);
  if (error > POS_LIMIT) {
    s.failures++;
    TB_ERROR("evaluator %d job %d (%d, %d) code %d: position (%.5f, %.5f), double (%.5f, %.5f)", index,
             queue.front().slot, x, y, code, u / 256.0, v / 256.0, ud, vd);
  }
}

// ----------------------------------------------------------------------------
// DPI entry points of the bound monitor
// ----------------------------------------------------------------------------
extern "C" void fdb_mon_row(int index, int row_y, const svBitVecVal* map, int xy_frac, int h1_xy_frac, int w_frac) {
  pos_monitor().row(index, row_y, reinterpret_cast<const uint32_t*>(map), MapFormat{xy_frac, h1_xy_frac, w_frac});
}

extern "C" void fdb_mon_pos(int index, int ok, int u, int v, int x, int y, int code) {
  pos_monitor().position(index, ok != 0, u, v, x, y, code);
}
