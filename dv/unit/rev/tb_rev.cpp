// ============================================================================
// tb_rev.cpp : texture band and reverse warper unit test
// ============================================================================

#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <array>
#include <random>
#include <vector>

#include "Vtb_rev_top.h"
#include "rev_model.h"
#include "verilated.h"

using namespace rev_model;

// ============================================================================
// Build constants
// ============================================================================
#ifndef MESH_ROWS
#define MESH_ROWS 32
#endif

constexpr int CODE_MAX   = (1 << DEPTH_BITS) - 1;
constexpr int TEX_ROWS   = ((3 * BAND > 2 * BAND + 16) ? 3 * BAND : 2 * BAND + 16) + MESH_ROWS;
constexpr int TEX_CROWS  = TEX_ROWS / 2;
constexpr int ZROWS      = MESH_ROWS + 4;
constexpr int WORD_PIX   = 16;
constexpr int PIX_BITS   = 10;
constexpr int MAX_HEIGHT = 2048;
constexpr int Y_BITS     = 11;
constexpr int CELL       = 32;
constexpr int KNOT_FRAC  = 8;
constexpr int ZRING_LAT  = 2;
constexpr long WATCHDOG  = 200000;

constexpr int clog2(int n) { return n <= 1 ? 0 : 1 + clog2((n + 1) / 2); }
constexpr int X_BITS     = clog2(MAX_WIDTH);
constexpr int ZSLOT_BITS = clog2(ZROWS);

// Strips: the smallest strip covers the source rows of one output row
constexpr int STRIP_MIN_LOG2 = clog2(ZROWS + 2 * BAND + 2);
constexpr int STRIP_SLOTS    = 4;
constexpr int RUN_MASK       = 255;
constexpr int SLOT_WORDS     = 128;

// Running luma rows wrap at ROW_BITS and CbCr rows at CROW_BITS, which the
// makefile reads from the package
#if !defined(ROW_BITS) || !defined(CROW_BITS)
#error "ROW_BITS or CROW_BITS is not defined"
#endif
constexpr uint64_t ROW_MASK  = (uint64_t(1) << ROW_BITS) - 1;
constexpr uint64_t CROW_MASK = (uint64_t(1) << CROW_BITS) - 1;

// The running row nearest to near whose low bits are value
static long unwrap_row(uint64_t value, long near, int bits = ROW_BITS) {
  uint64_t mask = (uint64_t(1) << bits) - 1;
  int64_t step = int64_t((value - uint64_t(near)) & mask);
  if (step >= (int64_t(1) << (bits - 1))) step -= int64_t(1) << bits;
  return near + step;
}

// Reference whose readers are under test
#ifndef REF
#define REF 0
#endif

static std::mt19937_64 rng(20261220);

static double uniform(double lo, double hi) {
  return std::uniform_real_distribution<double>(lo, hi)(rng);
}
static int irand(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
static bool chance(double p) { return uniform(0.0, 1.0) < p; }

static int64_t fixed(double value, int frac) { return int64_t(std::llround(std::ldexp(value, frac))); }

// ============================================================================
// Mesh items
// ============================================================================
struct Item {
  bool head;
  bool lit;
  int y_lo, y_hi;
  int64_t x, y, dx, dy;  // MESH_FRAC fraction bits
};

struct Knot {
  int64_t x, y;  // KNOT_FRAC fraction bits
};

// Knot grid of an output frame, knot (i, j) at output pixel (32 i, 32 j)
struct Knots {
  int nk = 0, nkr = 0;
  std::vector<Knot> k;
  Knot &at(int i, int j) { return k[size_t(j) * nk + i]; }
  const Knot &at(int i, int j) const { return k[size_t(j) * nk + i]; }
};

static Knots make_knots(int out_w, int out_h) {
  Knots g;
  g.nk  = out_w / CELL + 1;
  g.nkr = (out_h + CELL - 1) / CELL + 1;
  g.k.resize(size_t(g.nk) * g.nkr);
  return g;
}

static int64_t round13(int64_t v) { return (v + (int64_t(1) << 12)) >> 13; }

// Interpolates the knots exactly: knot column values with 13 fraction bits
// down the cell, positions with 18 along the row.
static std::vector<Item> items_from_knots(const Knots &g, int out_w, int out_h, int height) {
  std::vector<Item> items;
  for (int Y = 0; Y < out_h; ++Y) {
    int j = Y >> 5, fy = Y & 31;
    std::vector<int64_t> px(g.nk), py(g.nk);
    int64_t lo = INT64_MAX, hi = INT64_MIN;
    for (int i = 0; i < g.nk; ++i) {
      const Knot &a = g.at(i, j), &b = g.at(i, j + 1);
      px[i] = 32 * a.x + fy * (b.x - a.x);
      py[i] = 32 * a.y + fy * (b.y - a.y);
      lo = std::min(lo, round13(py[i]));
      hi = std::max(hi, round13(py[i]));
    }
    Item h{};
    h.head = true;
    h.lit  = hi >= 0 && lo <= height - 1;
    h.y_lo = int(std::min<int64_t>(std::max<int64_t>(lo, 0), height - 1));
    h.y_hi = int(std::min<int64_t>(std::max<int64_t>(hi, 0), height - 1));
    items.push_back(h);
    for (int i = 0; i < out_w / CELL; ++i) {
      Item s{};
      s.x  = 32 * px[i];
      s.y  = 32 * py[i];
      s.dx = px[i + 1] - px[i];
      s.dy = py[i + 1] - py[i];
      items.push_back(s);
    }
  }
  return items;
}

// The seeds of the disabled mesh, formed without knots
static std::vector<Item> identity_items(int out_w, int out_h) {
  std::vector<Item> items;
  for (int Y = 0; Y < out_h; ++Y) {
    items.push_back(Item{true, true, Y, Y, 0, 0, 0, 0});
    for (int i = 0; i < out_w / CELL; ++i) {
      items.push_back(Item{false, false, 0, 0, int64_t(CELL * i) << MESH_FRAC,
                           int64_t(Y) << MESH_FRAC, int64_t(1) << MESH_FRAC, 0});
    }
  }
  return items;
}

enum class MeshKind { OFF, OFFSET, RADIAL, ROLLED, BACK };

// Knots of one kind, in eye-view pixels before the 1/256 scaling
static Knots kind_knots(MeshKind kind, int out_w, int out_h, int width, int height, double a,
                        double b) {
  Knots g = make_knots(out_w, out_h);
  const double cx = 0.5 * width, cy = 0.5 * height;
  for (int j = 0; j < g.nkr; ++j) {
    for (int i = 0; i < g.nk; ++i) {
      double X = CELL * i, Y = CELL * j, x = X, y = Y;
      switch (kind) {
        case MeshKind::OFF:
          break;
        case MeshKind::OFFSET:
          x = X + a;
          y = Y + b;
          break;
        case MeshKind::RADIAL: {
          // Output centred on the view, scaled by b, barrel term a
          double u = (X - 0.5 * out_w) * b, v = (Y - 0.5 * out_h) * b;
          double r2 = (u * u + v * v) / (cy * cy);
          x = cx + u * (1.0 + a * r2);
          y = cy + v * (1.0 + a * r2);
          break;
        }
        case MeshKind::ROLLED: {
          double u = X - 0.5 * out_w, v = Y - 0.5 * out_h;
          x = cx + u * std::cos(a) - v * std::sin(a);
          y = cy + u * std::sin(a) + v * std::cos(a);
          break;
        }
        case MeshKind::BACK:
          // Every third knot row lies b rows above the one before it
          y = (j % 3 == 2) ? CELL * (j - 1) - b : Y;
          x = X + a * std::sin(0.05 * Y);
          break;
      }
      bool exact = kind == MeshKind::OFF || kind == MeshKind::OFFSET;
      g.at(i, j).x = exact ? int64_t(std::llround(x)) << KNOT_FRAC : fixed(x, KNOT_FRAC);
      g.at(i, j).y = exact ? int64_t(std::llround(y)) << KNOT_FRAC : fixed(y, KNOT_FRAC);
      if (!exact) {
        g.at(i, j).x += irand(-40, 40);
        g.at(i, j).y += irand(-40, 40);
      }
    }
  }
  return g;
}

// ============================================================================
// Frames
// ============================================================================
struct Frame {
  Texture tex;
  Params prm[2];
  std::vector<uint16_t> code[2];  // eye-view codes, the rows of the filtered ring
  int out_w = 0;
  int out_h = 0;
  bool mesh = false;              // reference from the mesh path
  std::vector<Item> items[2];
  long lbase = 0;
  long cbase = 0;
  // Strips: constants per strip and eye, and the strip each code came from
  int strip_log2 = Y_BITS;
  int strips = 1;
  std::vector<std::array<Params, 2>> sprm;
  std::vector<uint8_t> code_strip[2];
  long run_base = 0;
  int strip_of_row(int y) const { return std::min(y >> strip_log2, strips - 1); }
  const Params &code_params(int e, int row, int col) const {
    return sprm[code_strip[e][size_t(row) * tex.width + col]][e];
  }
};

static Map random_map(int width, int height) {
  Map m{};
  double a[9], b[9];
  a[0] = 1.0 + uniform(-0.03, 0.03);
  a[1] = uniform(-0.03, 0.03);
  a[2] = uniform(-0.2, 0.2) * width;
  a[3] = uniform(-0.03, 0.03);
  a[4] = 1.0 + uniform(-0.03, 0.03);
  a[5] = uniform(-6.0, 6.0);
  a[6] = uniform(-2e-5, 2e-5);
  a[7] = uniform(-2e-5, 2e-5);
  a[8] = 1.0 + uniform(-0.05, 0.05);
  b[0] = uniform(-0.02, 0.02) / CODE_MAX;
  b[1] = uniform(-0.02, 0.02) / CODE_MAX;
  b[2] = uniform(-0.3, 0.3) * width / CODE_MAX;
  b[3] = uniform(-0.02, 0.02) / CODE_MAX;
  b[4] = uniform(-0.02, 0.02) / CODE_MAX;
  b[5] = uniform(-(BAND + 12), BAND + 12) / CODE_MAX;
  b[6] = b[7] = b[8] = 0.0;
  // Some maps turn W negative over part of the frame
  if (chance(0.15)) a[6] = -1.6 / width;
  (void)height;
  for (int k = 0; k < 9; ++k) {
    m.h0[k] = fixed(a[k], k < 6 ? MAP_XY_FRAC : MAP_W_FRAC);
    m.h1[k] = fixed(b[k], k < 6 ? MAP_H1_XY_FRAC : MAP_W_FRAC);
  }
  return m;
}

static Params random_params(int width, int height, double near, double far, bool behind) {
  Params prm{};
  prm.map = random_map(width, height);
  // With the near plane at 64 mm an offset beyond it drives c0 + d * c1 below zero
  double tz   = behind ? uniform(66.0, 80.0) : uniform(-80.0, 80.0);
  double wfar = 1.0 / far;
  double dw   = (1.0 / near - wfar) / CODE_MAX;
  prm.c0 = fixed(1.0 - tz * wfar, MAP_W_FRAC);
  prm.c1 = fixed(-tz * dw, MAP_W_FRAC);
  prm.g  = uint64_t(std::min(std::llround(wfar / dw * 256.0), (1ll << 28) - 1));
  return prm;
}

static Frame make_frame(int width, int height, double zero_rate, bool behind = false) {
  Frame f;
  f.tex.width  = width;
  f.tex.height = height;
  f.tex.luma.resize(size_t(width) * height);
  f.tex.cb.resize(size_t(width / 2) * (height / 2));
  f.tex.cr.resize(size_t(width / 2) * (height / 2));
  for (auto &s : f.tex.luma) s = uint16_t(irand(0, 1023));
  for (auto &s : f.tex.cb) s = uint16_t(irand(0, 1023));
  for (auto &s : f.tex.cr) s = uint16_t(irand(0, 1023));
  double near = (behind || chance(0.3)) ? 64.0 : uniform(64.0, 2000.0);
  double far  = std::min(65535.0, near * uniform(1.5, 30.0));
  for (int e = 0; e < 2; ++e) {
    f.prm[e] = random_params(width, height, near, far, behind && e == 1);
    f.code[e].resize(size_t(width) * height);
    for (auto &c : f.code[e]) c = chance(zero_rate) ? 0 : uint16_t(irand(1, CODE_MAX));
  }
  f.out_w = width;
  f.out_h = height;
  for (int e = 0; e < 2; ++e) f.items[e] = identity_items(width, height);
  f.sprm.assign(1, {f.prm[0], f.prm[1]});
  for (int e = 0; e < 2; ++e) f.code_strip[e].assign(f.code[e].size(), 0);
  return f;
}

// Splits a frame into strips of 2^log2 rows, each with maps and constants of
// its own. A code comes from one of the strips that rows r - BAND - 1 to
// r + BAND + 1 meet, as a code of the post-filter's window does, and a hole
// carries tag 0.
static void set_strips(Frame &f, int log2) {
  const int width = f.tex.width, height = f.tex.height;
  f.strip_log2 = log2;
  f.strips = std::max(1, height >> log2);
  f.sprm.assign(size_t(f.strips), {f.prm[0], f.prm[1]});
  for (int k = 1; k < f.strips; ++k) {
    for (int e = 0; e < 2; ++e) {
      Params &p = f.sprm[size_t(k)][size_t(e)];
      p.map = random_map(width, height);
      p.c0 += fixed(uniform(-0.02, 0.02), MAP_W_FRAC);
      p.c1 = int64_t(double(p.c1) * uniform(0.9, 1.1));
    }
  }
  for (int e = 0; e < 2; ++e) {
    for (int r = 0; r < height; ++r) {
      int first = f.strip_of_row(std::max(0, r - BAND - 1));
      int last = f.strip_of_row(std::min(height - 1, r + BAND + 1));
      for (int x = 0; x < width; ++x) {
        size_t at = size_t(r) * width + x;
        f.code_strip[e][at] = f.code[e][at] == 0 ? uint8_t(0) : uint8_t(irand(first, last));
      }
    }
  }
}

// Puts a mesh of one kind on eye e, on an output of out_w x out_h
static void set_mesh(Frame &f, int e, MeshKind kind, int out_w, int out_h, double a = 0.0,
                     double b = 0.0) {
  f.mesh  = true;
  f.out_w = out_w;
  f.out_h = out_h;
  Knots g = kind_knots(kind, out_w, out_h, f.tex.width, f.tex.height, a, b);
  f.items[e] = items_from_knots(g, out_w, out_h, f.tex.height);
}

// ============================================================================
// Harness
// ============================================================================
struct Options {
  double tex_word_gap  = 0.0;   // idle probability per texture word
  double tex_late      = 0.0;   // probability that a row arrives late
  double item_gap      = 0.0;   // idle probability on the mesh item stream
  double ring_late     = 0.0;   // probability that a filtered row arrives late
  double slot_late     = 0.0;   // probability that a strip slot is written late
  int    slot_late_max = 3000;  // longest delay of a late slot in cycles
  bool   slot_hold     = false; // strip 1 waits until the warpers need it
  int    ring_row_gap  = 0;     // idle cycles after each filtered row
  bool   backpressure  = false;
  long   reset_after   = -1;    // outputs of eye 0 before a reset in mid-frame
  int    reset_cycles  = 1;
};

struct Result {
  long passed = 0;
  long failed = 0;
};

// Filtered depth ring of one reader: rows written in order into slot
// row % ZROWS, row r only once r < release + ZROWS.
struct Ring {
  std::vector<uint16_t> data;
  std::vector<uint8_t> tag;
  std::vector<long> slot_row;
  long next_row = 0;
  long total = 0;
  long gap = 0;
  int cols = 0;  // codes of next_row already written, a word at a time
  struct Read {
    long due;
    unsigned code;
    unsigned tag;
  };
  std::deque<Read> reads;
  void clear() {
    data.assign(size_t(ZROWS) * MAX_WIDTH, 0);
    tag.assign(size_t(ZROWS) * MAX_WIDTH, 0);
    slot_row.assign(ZROWS, -1);
    next_row = 0;
    gap = 0;
    cols = 0;
    reads.clear();
  }
};

class Bench {
 public:
  Bench() : ctx_(new VerilatedContext), top_(new Vtb_rev_top(ctx_.get())) {}

  Result result;
  Stats stats;       // frames with the mesh disabled
  Stats mesh_stats;  // frames with a mesh
  long cycle = 0;
  long slots_written = 0;
  long slots_late = 0;
  long tag_reads[2] = {0, 0};  // code reads by tag
  long strip_waits[2] = {0, 0};  // cycles a warper waited for a strip's maps
  char rate_text[160] = "rev: throughput not measured";

  // Holds reset for a number of cycles. Configuration words of a preloaded
  // frame are written meanwhile, all but its valid word, which reset clears.
  void reset(int cycles) {
    if (!preloaded_) {
      cfg_.clear();
      bank_frame_[0] = bank_frame_[1] = -1;
      loaded_ = 0;
    }
    preloaded_ = false;
    top_->i_rst_n = 0;
    clear_inputs();
    for (int i = 0; i < cycles; ++i) {
      top_->i_cfg_we = 0;
      if (!cfg_.empty() && cfg_.front().first % 64 != 0) {
        top_->i_cfg_we   = 1;
        top_->i_cfg_addr = cfg_.front().first;
        top_->i_cfg_data = cfg_.front().second;
        cfg_.pop_front();
      }
      tick();
    }
    top_->i_rst_n = 1;
  }

  // Runs frames to completion, or up to a reset in mid-frame when asked.
  // Returns false when the run stopped for a reset.
  bool run(std::vector<Frame> frames, const Options &opt, double *rate = nullptr) {
    frames_ = std::move(frames);
    opt_    = opt;
    start_run();
    long idle = 0;
    // Throughput counts from the first code read, the first pixel's entry
    long first_take = -1, last_pop = -1;
    while (!done()) {
      top_->i_rst_n = 1;
      drive_cfg();
      drive_tex();
      drive_ring();
      drive_items();
      drive_ready();
      top_->eval();

      bool progress = false;
      for (int e = 0; e < 2; ++e) {
        if ((top_->i_item_valid >> e & 1) && (top_->o_item_ready >> e & 1)) {
          item_taken(e);
          progress = true;
        }
        if ((top_->o_pix_valid >> e & 1) && (top_->i_pix_ready >> e & 1)) {
          check_pixel(e);
          progress = true;
          if (e == 0) last_pop = cycle;
        }
        if (top_->o_win_drop >> e & 1) check_event(e, drops_[e], top_->o_win_drop_bank >> e & 1,
                                                   "window drop");
        if (top_->o_mesh_drop >> e & 1) check_event(e, mesh_drops_[e],
                                                    top_->o_mesh_drop_bank >> e & 1, "mesh drop");
        if (top_->o_zr_en >> e & 1) {
          ring_read(e);
          if (e == 0 && first_take < 0) first_take = cycle;
        }
        check_releases(e);
        if (top_->o_strip_wait >> e & 1) ++strip_waits[e];
      }
      tick();
      if (ctx_->gotFinish() || ctx_->gotError()) {
        std::printf("rev: simulation stopped on an assertion at cycle %ld\n", cycle);
        ++result.failed;
        return true;
      }
      idle = progress ? 0 : idle + 1;
      if (idle > WATCHDOG) {
        std::printf("rev: watchdog, no progress for %ld cycles at cycle %ld\n", WATCHDOG, cycle);
        dump_state();
        ++result.failed;
        return true;
      }
      if (opt_.reset_after >= 0 && popped_[0] >= opt_.reset_after) {
        std::printf("rev: reset for %d cycles in mid-frame at cycle %ld\n", opt_.reset_cycles, cycle);
        return false;
      }
    }
    for (int e = 0; e < 2; ++e) {
      if (!drops_[e].empty()) {
        std::printf("rev: eye %d missed %zu window drop pulses\n", e, drops_[e].size());
        ++result.failed;
      }
      if (!mesh_drops_[e].empty()) {
        std::printf("rev: eye %d missed %zu mesh drop pulses\n", e, mesh_drops_[e].size());
        ++result.failed;
      }
    }
    drain_releases();
    if (rate) {
      long pixels = 0;
      for (auto &f : frames_) pixels += long(f.out_w) * f.out_h;
      std::snprintf(rate_text, sizeof rate_text,
                    "rev: eye 0 %.4f pixels per clock end to end over %ld cycles",
                    double(pixels) / double(last_pop - first_take + 1), last_pop - first_take + 1);
      *rate = double(pixels) / double(last_pop - first_take + 1);
    }
    return true;
  }

  // Queues the next run's first frame so that its bank fills during reset
  void preload(const Frame &f) {
    cfg_.clear();
    bank_frame_[0] = bank_frame_[1] = -1;
    queue_bank(0, 0, f);
    preloaded_ = true;
  }

  void finish() { top_->final(); }

 private:
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vtb_rev_top> top_;
  std::vector<Frame> frames_;
  Options opt_;

  // Configuration writes
  std::deque<std::pair<int, uint64_t>> cfg_;
  int bank_frame_[2] = {-1, -1};
  int loaded_ = 0;
  bool preloaded_ = false;

  // Texture writer state
  long lrow_next_ = 0, crow_next_ = 0;
  long lrows_total_ = 0, crows_total_ = 0;
  bool busy_ = false, busy_chroma_ = false;
  long busy_row_ = 0;
  int  busy_word_ = 0;
  long gap_ = 0;

  // Mesh item streams and rings, per eye
  size_t item_frame_[2] = {0, 0};
  size_t item_index_[2] = {0, 0};
  bool   item_valid_[2] = {false, false};
  int    head_frame_[2] = {-1, -1};      // frame of the last header taken
  int    head_row_[2] = {-1, -1};        // its output row
  int    held_lo_[2] = {0, 0};           // lo of the newest lit row of that frame
  Ring   ring_[2];
  uint64_t last_release_[2] = {0, 0};
  uint64_t last_lneed_[2] = {0, 0};
  uint64_t last_cneed_[2] = {0, 0};

  // Expected outputs
  struct Expect {
    Pixel pixel;
    int frame, x, t;
  };
  std::deque<Expect> expect_[2];
  std::deque<int> drops_[2];
  std::deque<int> mesh_drops_[2];
  std::vector<long> remaining_[2];
  long popped_[2] = {0, 0};

  int ready_phase_ = 0;
  double ready_rate_[2] = {1.0, 1.0};

  void tick() {
    top_->i_clk = 0;
    top_->eval();
    top_->i_clk = 1;
    top_->eval();
    top_->i_clk = 0;
    top_->eval();
    ++cycle;
  }

  void clear_inputs() {
    top_->i_cfg_we     = 0;
    top_->i_tex_wvalid = 0;
    top_->i_item_valid = 0;
    top_->i_pix_ready  = 0;
    top_->i_zr_rows    = 0;
    top_->i_zr_cols    = 0;
    top_->i_zr_code    = 0;
    top_->i_zr_tag     = 0;
    for (int e = 0; e < 2; ++e) ring_[e].clear();
  }

  void dump_state() {
    std::printf("  lfree %u cfree %u, written luma %ld CbCr %ld, items frame %zu/%zu index %zu/%zu, "
                "ring rows %ld %ld, releases %lu %lu, expected left %zu %zu\n",
                top_->o_lfree, top_->o_cfree, lrow_next_, crow_next_, item_frame_[0],
                item_frame_[1], item_index_[0], item_index_[1], ring_[0].next_row,
                ring_[1].next_row, (unsigned long)release(0), (unsigned long)release(1),
                expect_[0].size(), expect_[1].size());
  }

  uint64_t field(uint64_t packed, int e, int bits) const {
    return (packed >> (e * bits)) & ((uint64_t(1) << bits) - 1);
  }
  uint64_t release(int e) const {
    return uint64_t(unwrap_row(field(top_->o_zr_release, e, ROW_BITS), long(last_release_[e])));
  }
  long lneed(int e) const {
    return unwrap_row(field(top_->o_lneed, e, ROW_BITS), long(last_lneed_[e]));
  }
  long cneed(int e) const {
    return unwrap_row(field(top_->o_cneed, e, CROW_BITS), long(last_cneed_[e]), CROW_BITS);
  }

  void start_run() {
    lrow_next_ = crow_next_ = 0;
    busy_ = false;
    gap_ = 0;
    long lb = 0, cb = 0, run = 0;
    strip_list_.clear();
    for (size_t n = 0; n < frames_.size(); ++n) {
      Frame &f = frames_[n];
      f.lbase = lb;
      f.cbase = cb;
      f.run_base = run;
      for (int k = 0; k < f.strips; ++k) {
        long last = k == f.strips - 1 ? f.tex.height - 1 : ((k + 1) << f.strip_log2) - 1;
        strip_list_.push_back({int(n), k, lb + last});
      }
      run += f.strips;
      lb += f.tex.height;
      cb += f.tex.height / 2;
    }
    next_strip_ = 0;
    slot_wait_ = -1;
    for (long &slot : slot_strip_) slot = -1;
    lrows_total_ = lb;
    crows_total_ = cb;
    top_->i_tex_rows  = 0;
    top_->i_tex_crows = 0;
    for (int e = 0; e < 2; ++e) {
      item_frame_[e] = item_index_[e] = 0;
      item_valid_[e] = false;
      head_frame_[e] = head_row_[e] = -1;
      held_lo_[e] = 0;
      ring_[e].clear();
      ring_[e].total = lb;
      last_release_[e] = last_lneed_[e] = last_cneed_[e] = 0;
      expect_[e].clear();
      drops_[e].clear();
      mesh_drops_[e].clear();
      popped_[e] = 0;
      remaining_[e].assign(frames_.size(), 0);
    }
    for (size_t n = 0; n < frames_.size(); ++n) {
      for (int e = 0; e < 2; ++e) expect_frame(int(n), e);
    }
  }

  // Expected results of one frame and eye. Without a mesh the release 1.0
  // warp gives them, with one the mesh path with the held-row rule.
  void expect_frame(int n, int e) {
    const Frame &f = frames_[n];
    if (!f.mesh) {
      for (int t = 0; t < f.tex.height; ++t) {
        for (int x = 0; x < f.tex.width; ++x) {
          bool drop;
          Pixel p = warp(f.code_params(e, t, x), f.tex, BAND, x, t,
                         f.code[e][size_t(t) * f.tex.width + x], drop, stats);
          expect_[e].push_back({p, n, x, t});
          if (drop) drops_[e].push_back(n % 2);
        }
      }
      remaining_[e][n] = long(f.tex.width) * f.tex.height;
      return;
    }
    size_t k = 0;
    int rel_prev = 0;
    for (int Y = 0; Y < f.out_h; ++Y) {
      const Item &h = f.items[e][k++];
      int lo = 0, top = -1;
      if (h.lit) {
        lo  = std::max(h.y_lo, rel_prev);
        top = std::min(h.y_hi, lo + ZROWS - 1);
        rel_prev = lo;
      }
      for (int c = 0; c < f.out_w / CELL; ++c) {
        const Item &s = f.items[e][k++];
        for (int i = 0; i < CELL; ++i) {
          int X = CELL * c + i;
          bool drop, mesh_drop;
          int64_t px = s.x + i * s.dx, py = s.y + i * s.dy;
          int64_t rx = round_mesh(px), ry = round_mesh(py);
          bool inside = rx >= 0 && rx < f.tex.width && ry >= 0 && ry < f.tex.height;
          const Params &prm = inside ? f.code_params(e, int(ry), int(rx)) : f.sprm[0][size_t(e)];
          Pixel p = warp_mesh(prm, f.tex, f.code[e], BAND, X, Y, px, py, h.lit, lo, top, drop,
                              mesh_drop, mesh_stats);
          expect_[e].push_back({p, n, X, Y});
          if (drop) drops_[e].push_back(n % 2);
          if (mesh_drop) mesh_drops_[e].push_back(n % 2);
        }
      }
    }
    remaining_[e][n] = long(f.out_w) * f.out_h;
  }

  bool done() const { return expect_[0].empty() && expect_[1].empty(); }

  // ------------------------------------------------------------------------
  // Table banks: frame n uses bank n % 2 with sequence number n
  // ------------------------------------------------------------------------
  void queue_bank(int bank, int n, const Frame &f) {
    int base = 64 * bank;
    cfg_.push_back({base + 1, uint64_t(n)});
    cfg_.push_back({base + 2, uint64_t(f.tex.width)});
    cfg_.push_back({base + 3, uint64_t(f.tex.height)});
    cfg_.push_back({base + 4, f.prm[0].g});
    cfg_.push_back({base + 5, uint64_t(f.out_w)});
    cfg_.push_back({base + 6, uint64_t(f.out_h)});
    cfg_.push_back({base + 7, uint64_t(f.run_base & RUN_MASK)});
    cfg_.push_back({base + 8, uint64_t(f.strip_log2)});
    cfg_.push_back({base + 9, uint64_t(f.strips)});
    cfg_.push_back({base, 1});
    bank_frame_[bank] = n;
    loaded_ = n + 1;
  }

  // ------------------------------------------------------------------------
  // Strip slots: running strip s goes into slot s % 4 once both readers'
  // luma needs have passed the last row of strip s - 4. Its valid word is
  // cleared first and set last, as the generator does.
  // ------------------------------------------------------------------------
  struct StripRef {
    int frame, index;
    long last_row;  // running luma row
  };
  std::vector<StripRef> strip_list_;
  size_t next_strip_ = 0;
  long slot_strip_[STRIP_SLOTS] = {-1, -1, -1, -1};
  long slot_wait_ = 0;

  bool slot_free(int slot) {
    long old = slot_strip_[slot];
    if (old < 0) return true;
    long last = strip_list_[size_t(old)].last_row;
    return lneed(0) > last && lneed(1) > last;
  }

  // Both warpers have output every row whose window ends above row first of
  // frame n, so the next row waits for the strip that starts there.
  bool strip_needed(int n, int first) const {
    for (int e = 0; e < 2; ++e) {
      if (expect_[e].empty()) continue;
      const Expect &next = expect_[e].front();
      if (next.frame < n || (next.frame == n && next.t + BAND + 1 < first)) return false;
    }
    return true;
  }

  void queue_slot() {
    if (next_strip_ >= strip_list_.size()) return;
    int slot = int(next_strip_ % STRIP_SLOTS);
    if (!slot_free(slot)) return;
    if (slot_wait_ < 0) {
      slot_wait_ = (opt_.slot_late > 0 && chance(opt_.slot_late)) ? irand(200, opt_.slot_late_max) : 0;
      if (slot_wait_ > 0) ++slots_late;
    }
    if (slot_wait_ > 0) {
      --slot_wait_;
      return;
    }
    slot_wait_ = -1;
    const StripRef &sr = strip_list_[next_strip_];
    const Frame &f = frames_[size_t(sr.frame)];
    if (opt_.slot_hold && sr.index == 1 && !f.mesh && !strip_needed(sr.frame, 1 << f.strip_log2)) {
      return;
    }
    int base = SLOT_WORDS + 64 * slot;
    cfg_.push_back({base, 0});
    cfg_.push_back({base + 1, uint64_t(long(f.run_base + sr.index) & RUN_MASK)});
    // Each eye's valid bit is set once its own map is written, eye 0 first
    // unless the draw swaps them
    int first_eye = chance(0.5) ? 1 : 0;
    uint64_t valid = 0;
    for (int step = 0; step < 2; ++step) {
      int e = step ^ first_eye;
      const Params &p = f.sprm[size_t(sr.index)][size_t(e)];
      cfg_.push_back({base + 2 + 2 * e, uint64_t(p.c0)});
      cfg_.push_back({base + 3 + 2 * e, uint64_t(p.c1)});
      for (int k = 0; k < 9; ++k) {
        cfg_.push_back({base + 8 + 18 * e + k, uint64_t(p.map.h0[k])});
        cfg_.push_back({base + 17 + 18 * e + k, uint64_t(p.map.h1[k])});
      }
      valid |= uint64_t(1) << e;
      cfg_.push_back({base, valid});
    }
    slot_strip_[slot] = long(next_strip_);
    ++next_strip_;
    ++slots_written;
  }

  void drive_cfg() {
    // Release banks of frames both eyes have finished
    for (int b = 0; b < 2; ++b) {
      int n = bank_frame_[b];
      if (n >= 0 && size_t(n) < frames_.size() && remaining_[0][n] == 0 &&
          remaining_[1][n] == 0 && cfg_.empty()) {
        cfg_.push_back({64 * b, 0});
        bank_frame_[b] = -1;
      }
    }
    if (cfg_.empty()) queue_slot();
    if (cfg_.empty() && size_t(loaded_) < frames_.size() && bank_frame_[loaded_ % 2] < 0) {
      queue_bank(loaded_ % 2, loaded_, frames_[loaded_]);
    }
    top_->i_cfg_we = 0;
    if (!cfg_.empty()) {
      top_->i_cfg_we   = 1;
      top_->i_cfg_addr = cfg_.front().first;
      top_->i_cfg_data = cfg_.front().second;
      cfg_.pop_front();
    }
  }

  // ------------------------------------------------------------------------
  // Read engine: rows in order per plane, words one per clock with gaps
  // ------------------------------------------------------------------------
  const Frame *frame_of(long row, bool chroma, int &local) const {
    for (const auto &f : frames_) {
      long base = chroma ? f.cbase : f.lbase;
      long rows = chroma ? f.tex.height / 2 : f.tex.height;
      if (row >= base && row < base + rows) {
        local = int(row - base);
        return &f;
      }
    }
    return nullptr;
  }

  void drive_tex() {
    top_->i_tex_wvalid = 0;
    if (gap_ > 0) {
      --gap_;
      return;
    }
    if (!busy_) {
      bool lok = lrow_next_ < lrows_total_ && unwrap_row(top_->o_lfree, lrow_next_) > lrow_next_;
      bool cok = crow_next_ < crows_total_ && unwrap_row(top_->o_cfree, crow_next_, CROW_BITS) > crow_next_;
      if (!lok && !cok) return;
      busy_chroma_ = cok && (!lok || chance(0.5));
      busy_row_    = busy_chroma_ ? crow_next_ : lrow_next_;
      busy_word_   = 0;
      busy_        = true;
    }
    if (opt_.tex_word_gap > 0 && chance(opt_.tex_word_gap)) return;

    int local;
    const Frame *f = frame_of(busy_row_, busy_chroma_, local);
    int words = f->tex.width / WORD_PIX;
    for (int k = 0; k < 5; ++k) top_->i_tex_data[k] = 0;
    for (int i = 0; i < WORD_PIX; ++i) {
      unsigned s;
      if (busy_chroma_) {
        int pair = busy_word_ * (WORD_PIX / 2) + i / 2;
        s = (i % 2 == 0) ? f->tex.b(local, pair) : f->tex.r(local, pair);
      } else {
        s = f->tex.l(local, busy_word_ * WORD_PIX + i);
      }
      int bit = i * PIX_BITS;
      top_->i_tex_data[bit / 32] |= s << (bit % 32);
      if (bit % 32 > 32 - PIX_BITS) top_->i_tex_data[bit / 32 + 1] |= s >> (32 - bit % 32);
    }
    top_->i_tex_wvalid = 1;
    top_->i_tex_chroma = busy_chroma_;
    top_->i_tex_slot   = uint32_t(busy_row_ % (busy_chroma_ ? TEX_CROWS : TEX_ROWS));
    top_->i_tex_word   = busy_word_;
    if (++busy_word_ == words) {
      busy_ = false;
      if (busy_chroma_) {
        top_->i_tex_crows = uint32_t(++crow_next_ & CROW_MASK);
      } else {
        top_->i_tex_rows = uint32_t(++lrow_next_ & ROW_MASK);
      }
      if (opt_.tex_late > 0 && chance(opt_.tex_late)) gap_ = irand(200, 3000);
    }
  }

  // ------------------------------------------------------------------------
  // Filtered depth rings: a row is written one word of WORD_PIX codes a
  // clock once its slot is free, the written columns of the row in progress
  // are reported like the ring's, and codes return ZRING_LAT clocks after the
  // read
  // ------------------------------------------------------------------------
  void drive_ring() {
    uint64_t rows = 0, codes = 0;
    uint32_t cols = 0, tags = 0;
    for (int e = 0; e < 2; ++e) {
      Ring &r = ring_[e];
      unsigned code = 0, tag = 0;
      while (!r.reads.empty() && r.reads.front().due <= cycle) {
        if (r.reads.front().due == cycle) {
          code = r.reads.front().code;
          tag = r.reads.front().tag;
        }
        r.reads.pop_front();
      }
      codes |= uint64_t(code) << (e * DEPTH_BITS);
      tags |= tag << e;
      if (r.gap > 0) {
        --r.gap;
      } else if (r.next_row < r.total && r.next_row < long(release(e)) + ZROWS) {
        int local;
        const Frame *f = frame_of(r.next_row, false, local);
        int slot = int(r.next_row % ZROWS);
        if (r.cols == 0) {
          if (r.slot_row[slot] >= long(release(e))) {
            std::printf("rev: eye %d ring row %ld overwritten while held\n", e, r.slot_row[slot]);
            ++result.failed;
          }
          r.slot_row[slot] = r.next_row;
        }
        for (int x = r.cols; x < r.cols + WORD_PIX; ++x) {
          r.data[size_t(slot) * MAX_WIDTH + x] = f->code[e][size_t(local) * f->tex.width + x];
          r.tag[size_t(slot) * MAX_WIDTH + x] = f->code_strip[e][size_t(local) * f->tex.width + x] & 1;
        }
        r.cols += WORD_PIX;
        if (r.cols == f->tex.width) {
          r.cols = 0;
          r.next_row++;
          r.gap = opt_.ring_row_gap;
          if (opt_.ring_late > 0 && chance(opt_.ring_late)) r.gap += irand(200, 3000);
        }
      }
      rows |= (uint64_t(r.next_row) & ROW_MASK) << (ROW_BITS * e);
      cols |= uint32_t(r.cols) << (16 * e);
    }
    top_->i_zr_rows = rows;
    top_->i_zr_cols = cols;
    top_->i_zr_code = codes;
    top_->i_zr_tag  = tags;
  }

  void ring_read(int e) {
    Ring &r = ring_[e];
    int slot = int(field(top_->o_zr_slot, e, ZSLOT_BITS));
    int x = int(field(top_->o_zr_x, e, X_BITS));
    long rows = unwrap_row(field(top_->i_zr_rows, e, ROW_BITS), r.next_row);
    int cols = int(field(top_->i_zr_cols, e, 16));
    bool written = slot < ZROWS && r.slot_row[slot] >= 0 &&
                   (r.slot_row[slot] < rows || (r.slot_row[slot] == rows && x < cols));
    if (slot >= ZROWS || !written || r.slot_row[slot] < long(release(e))) {
      std::printf("rev: eye %d ring read of slot %d holding row %ld, rows %ld release %lu\n", e,
                  slot, slot < ZROWS ? r.slot_row[slot] : -1, rows, (unsigned long)release(e));
      ++result.failed;
      r.reads.push_back({cycle + ZRING_LAT, 0, 0});
      return;
    }
    size_t at = size_t(slot) * MAX_WIDTH + x;
    r.reads.push_back({cycle + ZRING_LAT, r.data[at], r.tag[at]});
    if (r.data[at] != 0) ++tag_reads[r.tag[at]];
  }

  // Releases and needs never go back, never pass the held rows of the newest
  // header, and never pass the end of its frame.
  void check_releases(int e) {
    uint64_t rel = release(e);
    uint64_t lneed = uint64_t(this->lneed(e)), cneed = uint64_t(this->cneed(e));
    if (int32_t(rel - last_release_[e]) < 0 || int32_t(lneed - last_lneed_[e]) < 0 ||
        int32_t(cneed - last_cneed_[e]) < 0) {
      std::printf("rev: eye %d release moved backward at cycle %ld\n", e, cycle);
      ++result.failed;
    }
    last_release_[e] = rel;
    last_lneed_[e] = lneed;
    last_cneed_[e] = cneed;
    int n = head_frame_[e];
    if (n < 0) {
      if (rel != 0 && frames_.size() && long(rel) > frames_[0].lbase) {
        std::printf("rev: eye %d release before any header\n", e);
        ++result.failed;
      }
      return;
    }
    const Frame &f = frames_[n];
    bool last = head_row_[e] == f.out_h - 1;
    long zlimit = f.lbase + (last ? f.tex.height : held_lo_[e]);
    long llimit = last ? f.lbase + f.tex.height : f.lbase + std::max(0, held_lo_[e] - BAND - 1);
    long climit = last ? f.cbase + f.tex.height / 2
                       : f.cbase + std::max(0, (held_lo_[e] - BAND - 1) >> 1);
    if (long(rel) > zlimit || long(lneed) > llimit || long(cneed) > climit) {
      std::printf("rev: eye %d frame %d row %d: release %lu need %lu %lu past %ld %ld %ld\n", e, n,
                  head_row_[e], (unsigned long)rel, (unsigned long)lneed, (unsigned long)cneed,
                  zlimit, llimit, climit);
      ++result.failed;
    }
  }

  // Every row of the run is released once the last frame has ended
  void drain_releases() {
    for (int i = 0; i < 4 * MAX_HEIGHT + 200; ++i) {
      bool all = true;
      for (int e = 0; e < 2; ++e) {
        all = all && long(release(e)) == lrows_total_ &&
              lneed(e) == lrows_total_ && cneed(e) == crows_total_;
      }
      if (all) {
        ++result.passed;
        return;
      }
      top_->i_item_valid = 0;
      top_->i_tex_wvalid = 0;
      top_->eval();
      for (int e = 0; e < 2; ++e) check_releases(e);
      tick();
    }
    std::printf("rev: rows not all released at the end, release %lu %lu of %ld\n",
                (unsigned long)release(0), (unsigned long)release(1), lrows_total_);
    ++result.failed;
  }

  // ------------------------------------------------------------------------
  // Mesh item streams and output backpressure
  // ------------------------------------------------------------------------
  void drive_items() {
    unsigned valid = 0, head = 0, lit = 0;
    uint64_t ylo = 0, yhi = 0, x = 0, y = 0, dx = 0, dy = 0;
    for (int e = 0; e < 2; ++e) {
      if (!item_valid_[e] && item_frame_[e] < frames_.size()) {
        item_valid_[e] = !(opt_.item_gap > 0 && chance(opt_.item_gap));
      }
      if (!item_valid_[e]) continue;
      const Item &it = frames_[item_frame_[e]].items[e][item_index_[e]];
      valid |= 1u << e;
      head |= unsigned(it.head) << e;
      lit |= unsigned(it.lit) << e;
      ylo |= uint64_t(it.y_lo) << (e * Y_BITS);
      yhi |= uint64_t(it.y_hi) << (e * Y_BITS);
      x |= uint64_t(uint32_t(it.x)) << (32 * e);
      y |= uint64_t(uint32_t(it.y)) << (32 * e);
      dx |= uint64_t(uint32_t(it.dx)) << (32 * e);
      dy |= uint64_t(uint32_t(it.dy)) << (32 * e);
    }
    top_->i_item_valid = valid;
    top_->i_item_head  = head;
    top_->i_item_lit   = lit;
    top_->i_item_y_lo  = ylo;
    top_->i_item_y_hi  = yhi;
    top_->i_item_x     = x;
    top_->i_item_y     = y;
    top_->i_item_dx    = dx;
    top_->i_item_dy    = dy;
  }

  void item_taken(int e) {
    const Frame &f = frames_[item_frame_[e]];
    const Item &it = f.items[e][item_index_[e]];
    if (it.head) {
      if (head_frame_[e] != int(item_frame_[e])) held_lo_[e] = 0;
      head_frame_[e] = int(item_frame_[e]);
      head_row_[e] = int(item_index_[e] / (1 + f.out_w / CELL));
      if (it.lit) held_lo_[e] = std::max(held_lo_[e], it.y_lo);
    }
    item_valid_[e] = false;
    if (++item_index_[e] == f.items[e].size()) {
      item_index_[e] = 0;
      ++item_frame_[e];
    }
  }

  void drive_ready() {
    if (!opt_.backpressure) {
      top_->i_pix_ready = 3;
      return;
    }
    if (++ready_phase_ >= 700) {
      ready_phase_ = 0;
      static const double rates[] = {1.0, 0.7, 0.3, 0.05};
      for (int e = 0; e < 2; ++e) ready_rate_[e] = rates[irand(0, 3)];
    }
    unsigned ready = 0;
    for (int e = 0; e < 2; ++e) ready |= unsigned(chance(ready_rate_[e])) << e;
    top_->i_pix_ready = ready;
  }

  // ------------------------------------------------------------------------
  // Checks
  // ------------------------------------------------------------------------
  void check_pixel(int e) {
    Pixel got;
    got.valid   = top_->o_pix_v >> e & 1;
    got.outside = top_->o_pix_outside >> e & 1;
    got.y       = (top_->o_pix_y >> (e * PIX_BITS)) & 1023;
    got.cb      = (top_->o_pix_cb >> (e * PIX_BITS)) & 1023;
    got.cr      = (top_->o_pix_cr >> (e * PIX_BITS)) & 1023;
    got.q       = unsigned((top_->o_pix_q >> (e * 24)) & 0xFFFFFF);
    ++popped_[e];
    if (expect_[e].empty()) {
      std::printf("rev: eye %d produced a pixel beyond the frames\n", e);
      ++result.failed;
      return;
    }
    Expect ex = expect_[e].front();
    expect_[e].pop_front();
    --remaining_[e][ex.frame];
    if (got == ex.pixel) {
      ++result.passed;
      return;
    }
    if (++result.failed <= 10) {
      std::printf("rev: eye %d frame %d pixel (%d, %d): got o%d v%d y%u cb%u cr%u q%u, "
                  "expected o%d v%d y%u cb%u cr%u q%u\n",
                  e, ex.frame, ex.x, ex.t, got.outside, got.valid, got.y, got.cb, got.cr, got.q,
                  ex.pixel.outside, ex.pixel.valid, ex.pixel.y, ex.pixel.cb, ex.pixel.cr,
                  ex.pixel.q);
    }
  }

  void check_event(int e, std::deque<int> &expected, int bank, const char *what) {
    if (expected.empty()) {
      std::printf("rev: eye %d %s pulse not expected\n", e, what);
      ++result.failed;
      return;
    }
    if (expected.front() != bank) {
      std::printf("rev: eye %d %s on bank %d, expected %d\n", e, what, bank, expected.front());
      ++result.failed;
    } else {
      ++result.passed;
    }
    expected.pop_front();
  }
};

// ============================================================================
// Scenarios
// ============================================================================
static int random_width() {
  int steps = std::min(MAX_WIDTH, 256) / 64;
  return 64 * irand(1, steps);
}

// Identity seeds formed from knots equal the seeds of the disabled mesh
static bool identity_check() {
  for (int w : {64, 128}) {
    for (int h : {2, 34, 64}) {
      Knots g = kind_knots(MeshKind::OFF, w, h, w, h, 0.0, 0.0);
      std::vector<Item> a = items_from_knots(g, w, h, h), b = identity_items(w, h);
      for (size_t k = 0; k < a.size(); ++k) {
        const Item &p = a[k], &q = b[k];
        if (p.head != q.head || p.lit != q.lit || p.y_lo != q.y_lo || p.y_hi != q.y_hi ||
            p.x != q.x || p.y != q.y || p.dx != q.dx || p.dy != q.dy) {
          std::printf("rev: identity knots give other seeds at item %zu of %dx%d\n", k, w, h);
          return false;
        }
      }
    }
  }
  return true;
}

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Bench bench;
  Options opt;
  std::printf("rev: readers of reference %d\n", REF);

  // Seed sanity of the model's reciprocal table
  if (seed(0) != 65504 || seed(1023) != 32776) {
    std::printf("rev: reciprocal seed table wrong in the model\n");
    return 1;
  }
  if (!identity_check()) ++bench.result.failed;

  // Throughput with texture and filtered rows ahead and no backpressure
  bench.reset(4);
  double rate = 0.0;
  {
    int width = std::min(MAX_WIDTH, 256);
    std::vector<Frame> frames{make_frame(width, 64, 0.02), make_frame(width, 64, 0.02)};
    bench.run(frames, opt, &rate);
  }

  // Random traffic with late rows, gaps and backpressure, frames back to back
  opt.tex_word_gap = 0.15;
  opt.tex_late     = 0.03;
  opt.item_gap     = 0.2;
  opt.ring_late    = 0.01;
  opt.backpressure = true;
  for (int round = 0; round < 2; ++round) {
    std::vector<Frame> frames;
    for (int n = 0; n < 4; ++n) {
      // One frame of two rows, and one short frame at the full build width
      bool full = (n == 3 && round == 1);
      int height = (n == 1 && round == 0) ? 2 : full ? 6 : 2 * irand(BAND / 2 + 4, BAND + 20);
      frames.push_back(make_frame(full ? MAX_WIDTH : random_width(), height, 0.1, n == 2));
    }
    bench.reset(2);
    bench.run(frames, opt);
  }

  // A frame of the greatest height, then a short one
  {
    std::vector<Frame> frames{make_frame(64, MAX_HEIGHT, 0.1), make_frame(64, 2 * (BAND + 4), 0.1)};
    bench.reset(2);
    bench.run(frames, opt);
  }

  // Reset in mid-frame, then frames that start in the first cycle after it
  for (int reset_cycles : {60, 1}) {
    Options cut = opt;
    cut.reset_after  = 3000;
    cut.reset_cycles = reset_cycles;
    std::vector<Frame> frames{make_frame(128, 2 * (BAND + 8), 0.1),
                              make_frame(64, 2 * (BAND + 8), 0.1)};
    bench.reset(2);
    if (!bench.run(frames, cut)) {
      std::vector<Frame> next{make_frame(random_width(), 2 * (BAND + 6), 0.1),
                              make_frame(random_width(), 2 * (BAND + 10), 0.1)};
      bench.preload(next[0]);
      bench.reset(reset_cycles);
      bench.run(next, opt);
    } else {
      std::printf("rev: reset scenario ended before the reset point\n");
      ++bench.result.failed;
    }
  }

  // Meshes: identity on a smaller output, whole-pixel offsets (one past the
  // ring), then fractional radial, rolled and backward meshes, back to back
  {
    const int w = std::min(MAX_WIDTH, 256), h = 2 * (BAND + 24);
    std::vector<Frame> frames;
    Frame f = make_frame(w, h, 0.05);
    set_mesh(f, 0, MeshKind::OFF, w - 64, h - 6);
    set_mesh(f, 1, MeshKind::OFF, w - 64, h - 6);
    frames.push_back(f);
    f = make_frame(w, h, 0.05);
    set_mesh(f, 0, MeshKind::OFFSET, w, h, 8.0, 3.0);
    set_mesh(f, 1, MeshKind::OFFSET, w, h, -40.0, ZROWS + 4);
    frames.push_back(f);
    f = make_frame(w, h, 0.05);
    set_mesh(f, 0, MeshKind::RADIAL, w, h, 0.03, 0.9);
    set_mesh(f, 1, MeshKind::ROLLED, w, h, 0.04);
    frames.push_back(f);
    f = make_frame(w, h, 0.05);
    set_mesh(f, 0, MeshKind::BACK, w, h, 1.5, 10.0);
    set_mesh(f, 1, MeshKind::ROLLED, w, h, std::asin(double(ZROWS + 6) / w));
    frames.push_back(f);
    bench.reset(2);
    bench.run(frames, opt);
  }

  // A large vertical offset moves the releases by many rows at once, and a
  // minifying mesh walks a small output over a tall view
  {
    const int w = 64, h = 2 * (BAND + 300);
    std::vector<Frame> frames;
    Frame f = make_frame(w, h, 0.05);
    set_mesh(f, 0, MeshKind::OFFSET, w, h, 0.0, 512.0);
    set_mesh(f, 1, MeshKind::OFFSET, w, h, 3.0, 100.0);
    frames.push_back(f);
    f = make_frame(w, h, 0.05);
    set_mesh(f, 0, MeshKind::RADIAL, w, 64, -0.02, 3.5);
    set_mesh(f, 1, MeshKind::OFFSET, w, 64, 0.0, 400.0);
    frames.push_back(f);
    Options slow = opt;
    slow.ring_row_gap = w / 2;
    bench.reset(2);
    bench.run(frames, slow);
  }
  // Strips at STRIP_MIN and at twice that, beside frames without strips,
  // with slots written late so that the warpers wait for them. The windows
  // of rows near a strip boundary meet two strips, whose codes carry both
  // tags, and a mesh frame widens the windows up to the ring.
  {
    const int smin = 1 << STRIP_MIN_LOG2;
    Options late = opt;
    // The slot writer runs up to three strips ahead of the warpers, so some
    // delays must exceed three strips' time for a warper to wait.
    late.slot_late = 0.4;
    late.slot_late_max = 4 * 128 * (1 << STRIP_MIN_LOG2);
    late.slot_hold = true;
    std::vector<Frame> frames;
    Frame f = make_frame(64, 3 * smin + 2 * (BAND + 2), 0.1);
    set_strips(f, STRIP_MIN_LOG2);
    frames.push_back(f);
    frames.push_back(make_frame(random_width(), 2 * (BAND + 8), 0.1));
    f = make_frame(128, 4 * smin, 0.1);
    set_strips(f, STRIP_MIN_LOG2 + 1);
    frames.push_back(f);
    f = make_frame(64, 2 * smin + 2 * BAND, 0.05);
    set_mesh(f, 0, MeshKind::ROLLED, 64, f.tex.height, std::asin(double(ZROWS + 6) / 64));
    set_mesh(f, 1, MeshKind::OFFSET, 64, f.tex.height, 3.0, double(ZROWS + 4));
    set_strips(f, STRIP_MIN_LOG2);
    frames.push_back(f);
    f = make_frame(64, 5 * smin, 0.1);
    set_strips(f, STRIP_MIN_LOG2);
    frames.push_back(f);
    bench.reset(2);
    long reads_before[2] = {bench.tag_reads[0], bench.tag_reads[1]};
    long waits_before[2] = {bench.strip_waits[0], bench.strip_waits[1]};
    bench.run(frames, late);
    long even = bench.tag_reads[0] - reads_before[0], odd = bench.tag_reads[1] - reads_before[1];
    long waits[2] = {bench.strip_waits[0] - waits_before[0], bench.strip_waits[1] - waits_before[1]};
    std::printf("rev: strips: %ld slots written, %ld of them late, code reads with tag 0 %ld, "
                "tag 1 %ld, cycles waiting for strips %ld and %ld\n", bench.slots_written,
                bench.slots_late, even, odd, waits[0], waits[1]);
    if (bench.slots_late == 0 || even == 0 || odd == 0 || waits[0] == 0 || waits[1] == 0) {
      std::printf("rev: strip scenario missed late slots, a tag or a wait\n");
      ++bench.result.failed;
    }
  }
  bench.finish();

  // Every reachable case must have been exercised. A CbCr window drop cannot
  // occur without a mesh, because the CbCr window covers the luma window.
  const Stats &s = bench.stats;
  const Stats &m = bench.mesh_stats;
  if (s.drops_chroma != 0) {
    std::printf("rev: the model dropped a pixel for its CbCr window alone\n");
    ++bench.result.failed;
  }
  std::printf("rev: holes code %ld eval %ld den %ld, drops luma %ld chroma %ld, clamps left %ld "
              "right %ld top %ld bottom %ld, chroma sites %ld, saturated %ld\n",
              s.holes_code, s.holes_eval, s.holes_den, s.drops_luma, s.drops_chroma, s.clamp_left,
              s.clamp_right, s.clamp_top, s.clamp_bottom, s.chroma_sites, s.saturated);
  std::printf("rev: mesh outside %ld, mesh drops %ld, fractional %ld, holes code %ld eval %ld, "
              "drops luma %ld chroma %ld, chroma sites %ld\n",
              m.outside, m.mesh_drops, m.fractional, m.holes_code, m.holes_eval, m.drops_luma,
              m.drops_chroma, m.chroma_sites);
  long missing = (s.holes_code == 0) + (s.holes_eval == 0) + (s.holes_den == 0) +
                 (s.drops_luma == 0) + (s.clamp_left == 0) +
                 (s.clamp_right == 0) + (s.clamp_top == 0) + (s.clamp_bottom == 0) +
                 (m.outside == 0) + (m.mesh_drops == 0) + (m.fractional == 0) +
                 (m.drops_luma == 0) + (m.chroma_sites == 0);
  if (missing) {
    std::printf("rev: %ld cases not exercised\n", missing);
    bench.result.failed += missing;
  }
  std::printf("%s\n", bench.rate_text);
  if (rate < 0.95) {
    std::printf("rev: throughput %.4f below 0.95 pixels per clock\n", rate);
    ++bench.result.failed;
  }
  std::printf("rev: %ld passed, %ld failed\n", bench.result.passed, bench.result.failed);
  return bench.result.failed ? 1 : 0;
}
