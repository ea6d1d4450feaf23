// ============================================================================
// pos_monitor.h : evaluator positions against the double-precision maps
// ============================================================================
#pragma once

#include <cstdint>
#include <deque>
#include <set>
#include <utility>
#include <vector>

#include "plane_tracker.h"

constexpr int NUM_EVALUATORS = 8;
constexpr double POS_LIMIT = 1.0 / 32.0;

// Fraction bits of the map entries, as the package sets them
struct MapFormat {
  int xy_frac;
  int h1_xy_frac;
  int w_frac;
};

class PosMonitor {
public:
  PlaneTracker* tracker = nullptr;
  int code_max = 4095;
  bool enabled = true;

  struct Stats {
    uint64_t checked = 0, not_ok = 0, double_behind = 0, failures = 0;
    uint64_t rows_without_strip = 0, positions_without_strip = 0;
    double max_error = 0;
  };
  Stats stats[NUM_EVALUATORS];
  uint64_t zero_increment_maps = 0, identity_maps = 0;

  void reset() {
    for (auto& q : rows) q.clear();
    for (auto& a : announced) a.clear();
    reported.clear();
  }
  void row(int index, int row_y, const uint32_t* map_words, const MapFormat& format);
  void position(int index, bool ok, int32_t u, int32_t v, int x, int y, int code);
  void check_row_count(int index, int slot);
  void release(int slot);  // drops the row counts of a retired slot

private:
  struct Announced {
    int row;
    int slot;
    bool has_strip;
  };
  std::deque<Announced> rows[NUM_EVALUATORS];
  std::vector<std::vector<uint16_t>> announced[NUM_EVALUATORS];  // per job slot, announcements of each row
  std::set<std::pair<int, int>> reported;  // evaluator and job already reported for a table mismatch
  int match_job(int index, const DoubleMap& seen, double& best_distance);
  int stripless_job(int index, int row_y) const;
  uint64_t announced_rows(int index, int slot) const;
  void check_exact(int index, int row_y, const Job& job, const uint32_t* map_words, const MapFormat& format);
};

PosMonitor& pos_monitor();
