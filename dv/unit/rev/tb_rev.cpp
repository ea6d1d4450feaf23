// ============================================================================
// tb_rev.cpp : texture band and reverse warper unit test
// ============================================================================

#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vtb_rev_top.h"
#include "rev_model.h"
#include "verilated.h"

using namespace rev_model;

// ============================================================================
// Build constants
// ============================================================================
constexpr int CODE_MAX   = (1 << DEPTH_BITS) - 1;
constexpr int TEX_ROWS   = (3 * BAND > 2 * BAND + 16) ? 3 * BAND : 2 * BAND + 16;
constexpr int TEX_CROWS  = TEX_ROWS / 2;
constexpr int WORD_PIX   = 16;
constexpr int PIX_BITS   = 10;
constexpr int MAX_HEIGHT = 2048;
constexpr long WATCHDOG  = 200000;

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
// Frames
// ============================================================================
struct Frame {
  Texture tex;
  Params prm[2];
  std::vector<uint16_t> code[2];
  long lbase = 0;
  long cbase = 0;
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
  return f;
}

// ============================================================================
// Harness
// ============================================================================
struct Options {
  double tex_word_gap  = 0.0;   // idle probability per texture word
  double tex_late      = 0.0;   // probability that a row arrives late
  double med_gap       = 0.0;   // idle probability on the post-filter stream
  bool   backpressure  = false;
  long   reset_after   = -1;    // outputs of eye 0 before a reset in mid-frame
  int    reset_cycles  = 1;
};

struct Result {
  long passed = 0;
  long failed = 0;
};

class Bench {
 public:
  Bench() : ctx_(new VerilatedContext), top_(new Vtb_rev_top(ctx_.get())) {}

  Result result;
  Stats stats;
  long cycle = 0;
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
    long first_take = -1, last_take = -1, takes = 0, last_pop = -1;
    while (!done()) {
      top_->i_rst_n = 1;
      drive_cfg();
      drive_tex();
      drive_med();
      drive_ready();
      top_->eval();

      bool progress = false;
      for (int e = 0; e < 2; ++e) {
        if ((top_->i_med_valid >> e & 1) && (top_->o_med_ready >> e & 1)) {
          med_taken(e);
          progress = true;
          if (e == 0) {
            if (first_take < 0) first_take = cycle;
            last_take = cycle;
            ++takes;
          }
        }
        if ((top_->o_pix_valid >> e & 1) && (top_->i_pix_ready >> e & 1)) {
          check_pixel(e);
          progress = true;
          if (e == 0) last_pop = cycle;
        }
        if (top_->o_win_drop >> e & 1) check_drop(e, top_->o_win_drop_bank >> e & 1);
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
    }
    if (rate) {
      long pixels = 0;
      for (auto &f : frames_) pixels += long(f.tex.width) * f.tex.height;
      std::snprintf(rate_text, sizeof rate_text,
                    "rev: eye 0 entry %.4f pixels per clock over %ld cycles, "
                    "end to end %.4f pixels per clock",
                    double(takes) / double(last_take - first_take + 1),
                    last_take - first_take + 1, double(pixels) / double(last_pop - first_take + 1));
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

  // Post-filter stream state, per eye
  size_t med_frame_[2] = {0, 0};
  size_t med_index_[2] = {0, 0};
  bool   med_valid_[2] = {false, false};

  // Expected outputs
  struct Expect {
    Pixel pixel;
    int frame, x, t;
  };
  std::deque<Expect> expect_[2];
  std::deque<int> drops_[2];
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
    top_->i_med_valid  = 0;
    top_->i_pix_ready  = 0;
  }

  void dump_state() {
    std::printf("  lfree %u cfree %u, written luma %ld CbCr %ld, med frame %zu/%zu index %zu/%zu, "
                "expected left %zu %zu\n",
                top_->o_lfree, top_->o_cfree, lrow_next_, crow_next_, med_frame_[0], med_frame_[1],
                med_index_[0], med_index_[1], expect_[0].size(), expect_[1].size());
  }

  void start_run() {
    lrow_next_ = crow_next_ = 0;
    busy_ = false;
    gap_ = 0;
    long lb = 0, cb = 0;
    for (auto &f : frames_) {
      f.lbase = lb;
      f.cbase = cb;
      lb += f.tex.height;
      cb += f.tex.height / 2;
    }
    lrows_total_ = lb;
    crows_total_ = cb;
    top_->i_tex_rows  = 0;
    top_->i_tex_crows = 0;
    for (int e = 0; e < 2; ++e) {
      med_frame_[e] = med_index_[e] = 0;
      med_valid_[e] = false;
      expect_[e].clear();
      drops_[e].clear();
      popped_[e] = 0;
      remaining_[e].assign(frames_.size(), 0);
    }
    // Expected results of every frame
    for (size_t n = 0; n < frames_.size(); ++n) {
      const Frame &f = frames_[n];
      for (int e = 0; e < 2; ++e) {
        for (int t = 0; t < f.tex.height; ++t) {
          for (int x = 0; x < f.tex.width; ++x) {
            bool drop;
            Pixel p = warp(f.prm[e], f.tex, BAND, x, t, f.code[e][size_t(t) * f.tex.width + x],
                           drop, stats);
            expect_[e].push_back({p, int(n), x, t});
            if (drop) drops_[e].push_back(int(n % 2));
          }
        }
        remaining_[e][n] = long(f.tex.width) * f.tex.height;
      }
    }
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
    for (int e = 0; e < 2; ++e) {
      // Reverse map index 2e + REF; g is shared by the frame's maps
      const int map = 2 * e + REF;
      cfg_.push_back({base + 8 + 2 * map, uint64_t(f.prm[e].c0)});
      cfg_.push_back({base + 9 + 2 * map, uint64_t(f.prm[e].c1)});
      for (int k = 0; k < 9; ++k) {
        cfg_.push_back({base + 16 + 18 * e + k, uint64_t(f.prm[e].map.h0[k])});
        cfg_.push_back({base + 25 + 18 * e + k, uint64_t(f.prm[e].map.h1[k])});
      }
    }
    cfg_.push_back({base, 1});
    bank_frame_[bank] = n;
    loaded_ = n + 1;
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
      bool lok = lrow_next_ < lrows_total_ && int32_t(uint32_t(lrow_next_) - top_->o_lfree) < 0;
      bool cok = crow_next_ < crows_total_ && int32_t(uint32_t(crow_next_) - top_->o_cfree) < 0;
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
        top_->i_tex_crows = uint32_t(++crow_next_);
      } else {
        top_->i_tex_rows = uint32_t(++lrow_next_);
      }
      if (opt_.tex_late > 0 && chance(opt_.tex_late)) gap_ = irand(200, 3000);
    }
  }

  // ------------------------------------------------------------------------
  // Post-filter streams and output backpressure
  // ------------------------------------------------------------------------
  void drive_med() {
    unsigned valid = 0, codes = 0;
    for (int e = 0; e < 2; ++e) {
      if (!med_valid_[e] && med_frame_[e] < frames_.size()) {
        med_valid_[e] = !(opt_.med_gap > 0 && chance(opt_.med_gap));
      }
      if (med_valid_[e]) {
        valid |= 1u << e;
        codes |= unsigned(frames_[med_frame_[e]].code[e][med_index_[e]]) << (e * DEPTH_BITS);
      }
    }
    top_->i_med_valid = valid;
    top_->i_med_code  = codes;
  }

  void med_taken(int e) {
    med_valid_[e] = false;
    if (++med_index_[e] == frames_[med_frame_[e]].code[e].size()) {
      med_index_[e] = 0;
      ++med_frame_[e];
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
    got.valid = top_->o_pix_v >> e & 1;
    got.y     = (top_->o_pix_y >> (e * PIX_BITS)) & 1023;
    got.cb    = (top_->o_pix_cb >> (e * PIX_BITS)) & 1023;
    got.cr    = (top_->o_pix_cr >> (e * PIX_BITS)) & 1023;
    got.q     = unsigned((top_->o_pix_q >> (e * 24)) & 0xFFFFFF);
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
      std::printf("rev: eye %d frame %d pixel (%d, %d): got v%d y%u cb%u cr%u q%u, "
                  "expected v%d y%u cb%u cr%u q%u\n",
                  e, ex.frame, ex.x, ex.t, got.valid, got.y, got.cb, got.cr, got.q,
                  ex.pixel.valid, ex.pixel.y, ex.pixel.cb, ex.pixel.cr, ex.pixel.q);
    }
  }

  void check_drop(int e, int bank) {
    if (drops_[e].empty()) {
      std::printf("rev: eye %d window drop pulse not expected\n", e);
      ++result.failed;
      return;
    }
    if (drops_[e].front() != bank) {
      std::printf("rev: eye %d window drop on bank %d, expected %d\n", e, bank, drops_[e].front());
      ++result.failed;
    } else {
      ++result.passed;
    }
    drops_[e].pop_front();
  }
};

// ============================================================================
// Scenarios
// ============================================================================
static int random_width() {
  int steps = std::min(MAX_WIDTH, 256) / 64;
  return 64 * irand(1, steps);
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

  // Throughput with texture ahead and no backpressure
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
  opt.med_gap      = 0.2;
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
  bench.finish();

  // Every reachable case must have been exercised. A CbCr window drop cannot
  // occur, because the CbCr window covers the luma window.
  const Stats &s = bench.stats;
  if (s.drops_chroma != 0) {
    std::printf("rev: the model dropped a pixel for its CbCr window alone\n");
    ++bench.result.failed;
  }
  std::printf("rev: holes code %ld eval %ld den %ld, drops luma %ld chroma %ld, clamps left %ld "
              "right %ld top %ld bottom %ld, chroma sites %ld, saturated %ld\n",
              s.holes_code, s.holes_eval, s.holes_den, s.drops_luma, s.drops_chroma, s.clamp_left,
              s.clamp_right, s.clamp_top, s.clamp_bottom, s.chroma_sites, s.saturated);
  long missing = (s.holes_code == 0) + (s.holes_eval == 0) + (s.holes_den == 0) +
                 (s.drops_luma == 0) + (s.clamp_left == 0) +
                 (s.clamp_right == 0) + (s.clamp_top == 0) + (s.clamp_bottom == 0);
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
