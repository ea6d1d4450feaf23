// ============================================================================
// tb_fwd_band.cpp : warper, depth band and post-filter testbench
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <string>
#include <vector>

#include "Vtb_fwd_band.h"
#include "fwd_model.h"
#include "verilated.h"

using namespace fwd_model;

#ifndef MAX_WIDTH
#define MAX_WIDTH 2048
#endif
#ifndef BAND
#define BAND 32
#endif
#ifndef DEPTH_BITS
#define DEPTH_BITS 12
#endif
#ifndef MESH_ROWS
#define MESH_ROWS 32
#endif

static const int WORD_PIX = 16;
static const int PF_WAIT_MAX = 4;

// Strips
static const int Y_BITS = 11;
static const int MAX_HEIGHT = 2048;
static const int ROW_MASK = (1 << 14) - 1;

static int strip_min_log2() {
  const int span = MESH_ROWS + 4 + 2 * BAND + 2;
  int log2 = 0;
  while ((1 << log2) < span) log2++;
  return log2;
}

static const int STRIP_MIN_LOG2 = strip_min_log2();
static const int STRIP_MIN = 1 << STRIP_MIN_LOG2;
static const int STRIPS_MAX = MAX_HEIGHT / STRIP_MIN;

static int strip_idx_width() {
  int bits = 1;
  while ((1 << (bits - 1)) < STRIPS_MAX) bits++;
  return bits;
}

static const int STRIP_IDX_WIDTH = strip_idx_width();

// ============================================================================
// Jobs and the reference of the warp and the median
// ============================================================================
struct Job {
  int width, height;
  int strip_log2;         // Y_BITS with strips off
  int strips;
  Map map;
  std::vector<Map> maps;  // per strip
  int strip_delay;        // cycles a strip's maps may come late, at most
  int release_delay;      // cycles a release may wait for the reverse side, at most
  std::vector<int> depth;
  std::vector<int> expect;  // key of each filtered pixel
  long drops;
  long median_ties;   // windows whose median code comes with both tags
  long filled_tag1;   // holes filled from an entry of tag 1
  long filled_tag0;   // holes filled from an entry of tag 0
  long half_below;  // sources at exactly half a pixel in u or v, rounded down
  int gap;          // idle cycles before its bank is loaded
  double dep_gap;   // probability of an idle cycle on the depth input
  double out_stall; // probability of a stalled output cycle
  const char* kind;
};

// Strip of a source row within its frame, and its tag
static int strip_of(const Job& job, int row) {
  return std::min(row >> job.strip_log2, job.strips - 1);
}

static int row_tag(const Job& job, int row) { return strip_of(job, row) & 1; }

// Strips of STRIP_ROWS = 2^log2 rows, made longer where the frame would have
// more strips than the largest legal count. Every strip takes the frame map.
static void set_strips(Job& job, int log2) {
  while (log2 < Y_BITS && (job.height >> log2) > STRIPS_MAX) log2++;
  job.strip_log2 = log2;
  job.strips = std::max(1, job.height >> log2);
  job.maps.assign(job.strips, job.map);
}

// First and last row of a strip within its frame
static int strip_first(const Job& job, int k) { return k << job.strip_log2; }
static int strip_last(const Job& job, int k) {
  return (k == job.strips - 1) ? job.height - 1 : ((k + 1) << job.strip_log2) - 1;
}

// The z-test and the median order entries by the key {code, inverted tag}.
// An empty entry (code 0, tag 0) has key 1.
static int key_of(int code, int tag) { return (code << 1) | (tag ^ 1); }
static int code_of(int key) { return key >> 1; }
static int tag_of(int key) { return (key & 1) ^ 1; }

static void reference(Job& job) {
  const int w = job.width, h = job.height;
  std::vector<int> band(w * h, key_of(0, 0));
  job.drops = 0;
  job.median_ties = 0;
  job.filled_tag1 = 0;
  job.filled_tag0 = 0;
  job.half_below = 0;
  for (int s = 0; s < h; s++)
    for (int x = 0; x < w; x++) {
      const int d = job.depth[s * w + x];
      if (d == 0) continue;
      const Proj p = project(job.maps[strip_of(job, s)], x, s, d);
      if (!p.ok) continue;
      const int tx = p.tx;
      const int ty = p.ty;
      if (tx < 0 || tx >= w || ty < 0 || ty >= h) continue;
      if (std::abs(ty - s) > BAND) {
        job.drops++;
        continue;
      }
      job.half_below += ((p.u & 255) == 128 && p.tx == p.u >> 8) ||
                        ((p.v & 255) == 128 && p.ty == p.v >> 8);
      int& entry = band[ty * w + tx];
      entry = std::max(entry, key_of(d, row_tag(job, s)));
    }
  job.expect.assign(w * h, 0);
  for (int t = 0; t < h; t++)
    for (int x = 0; x < w; x++) {
      int window[9], n = 0;
      for (int j = -1; j <= 1; j++)
        for (int i = -1; i <= 1; i++) {
          const int yy = std::min(h - 1, std::max(0, t + j));
          const int xx = std::min(w - 1, std::max(0, x + i));
          window[n++] = band[yy * w + xx];
        }
      std::sort(window, window + 9);
      job.expect[t * w + x] = window[4];
      bool tag0 = false, tag1 = false;
      for (int k = 0; k < 9; k++)
        if (code_of(window[k]) == code_of(window[4]) && window[4] != key_of(0, 0)) {
          tag0 |= tag_of(window[k]) == 0;
          tag1 |= tag_of(window[k]) == 1;
        }
      job.median_ties += tag0 && tag1;
      job.filled_tag1 += band[t * w + x] == key_of(0, 0) && tag_of(window[4]) == 1;
      job.filled_tag0 += band[t * w + x] == key_of(0, 0) && window[4] != key_of(0, 0) &&
                         tag_of(window[4]) == 0;
    }
}

// A crack inside a field of one code, with one-row strips, takes the code of
// the field and the tag of the rows above and below it, which hold six of the
// nine keys. Returns the cracks checked, or -1 when one differs.
static long median_rule(const Job& job) {
  const int w = job.width, h = job.height;
  const int field = job.depth[0];
  long checked = 0;
  for (int y = 1; y < h - 1; y++)
    for (int x = 1; x < w - 1; x++) {
      if (job.depth[y * w + x] != 0) continue;
      bool uniform = true;
      for (int j = -1; j <= 1; j++)
        for (int i = -1; i <= 1; i++)
          if ((i || j) && job.depth[(y + j) * w + x + i] != field) uniform = false;
      if (!uniform) continue;
      if (job.expect[y * w + x] != key_of(field, 1 - row_tag(job, y))) return -1;
      checked++;
    }
  return checked;
}

// ============================================================================
// Map generators
// ============================================================================
static Map affine(double ax, double bx, double cx, double ay, double by, double cy,
                  double kx, double ky, double wx = 0) {
  DoubleMap dm{};
  dm.h0.m[0][0] = ax;
  dm.h0.m[0][1] = bx;
  dm.h0.m[0][2] = cx;
  dm.h0.m[1][0] = ay;
  dm.h0.m[1][1] = by;
  dm.h0.m[1][2] = cy;
  dm.h0.m[2][0] = wx;
  dm.h0.m[2][2] = 1.0;
  dm.h1.m[0][2] = kx;
  dm.h1.m[1][2] = ky;
  return quantize(dm);
}

static Job make_job(std::mt19937_64& rng, int width, int height, int kind) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  const double codes = (double)((1 << DEPTH_BITS) - 1);
  Job job{};
  job.width = width;
  job.height = height;
  switch (kind) {
    case 0:
      job.kind = "identity";
      job.map = affine(1, 0, 0, 0, 1, 0, 0, 0);
      break;
    case 1: {
      // vertical shift at the band edge, and a code-dependent part that
      // crosses it
      const int edge = (rng() % 2) ? BAND : BAND + 1;
      const double sign = (rng() % 2) ? 1.0 : -1.0;
      job.kind = "band edge";
      job.map = affine(1, 0, (double)(rng() % 7) - 3, 0, 1, sign * edge, 0,
                       (rng() % 2) ? sign * 6.0 / codes : 0);
      break;
    }
    case 2:
      job.kind = "flip";
      job.map = affine(-1, 0, width - 1, 0, -1, height - 1, 0, 0);
      break;
    case 3:
      job.kind = "compress";
      job.map = affine(0.25 + 0.2 * unit(rng), 0.05, 3 * unit(rng), 0.02, 0.5 + 0.3 * unit(rng),
                       2 * unit(rng), 4.0 / codes, -3.0 / codes);
      break;
    case 4: {
      job.kind = "disparity";
      const double spread = (2.5 * BAND) / codes;
      job.map = affine(1, 0, -8 * unit(rng), 0, 1, -BAND * unit(rng), 40.0 / codes,
                       spread * unit(rng));
      break;
    }
    case 5: {
      job.kind = "perspective";
      const double a = (unit(rng) - 0.5) * 0.3;
      job.map = affine(std::cos(a), -std::sin(a), width * 0.1, std::sin(a), std::cos(a),
                       -height * 0.05, 10.0 / codes, 5.0 / codes, (unit(rng) - 0.5) * 4e-4);
      break;
    }
    case 7:
      // every pixel lands on a word chosen by its code, so the band is read
      // and written back almost every cycle
      job.kind = "scatter";
      job.map = affine(1, 0, -width / 4.0, 0, 1, -BAND / 2.0, (width / 2.0) / codes,
                       (double)BAND / codes);
      break;
    case 8:
      // every row moves up by exactly BAND rows, so target row t is last
      // written by source row t + BAND, the row that makes it final
      job.kind = "shift up";
      job.map = affine(1, 0, 0, 0, 1, -BAND, 0, 0);
      break;
    case 9:
      // codes alternate between words 0 and 2 of one row, so the warper reads
      // one of banks 0 and 2 and writes the other in every cycle
      job.kind = "two banks";
      job.map = affine(0, 0, 8, 0, 1, 0, 32.0 / codes, 0);
      break;
    case 10: {
      // W is about 2 and its reciprocal exactly 2^29, so a position is Xt / 2^17
      // exactly. Every pixel sits half a pixel right of and below its source,
      // moved by one unit of Xt and Yt per code away from the middle code.
      job.kind = "half pixel";
      const int64_t middle = (int64_t)1 << (DEPTH_BITS - 1);
      job.map = Map{};
      job.map.h0[0] = (int64_t)1 << 29;
      job.map.h0[2] = ((int64_t)1 << 28) - (middle << 12);
      job.map.h0[4] = (int64_t)1 << 29;
      job.map.h0[5] = ((int64_t)1 << 28) - (middle << 12);
      job.map.h0[8] = (int64_t)0x7fffff80 << 14;
      job.map.h1[2] = (int64_t)1 << 24;
      job.map.h1[5] = (int64_t)1 << 24;
      break;
    }
    case 11:
      // pairs of source rows land on one target row, and every pixel sends
      // its code alternately to words 0 and 2, so a word is read back while
      // its write-back is still forwarded
      job.kind = "strip fwd";
      job.map = affine(0, 0, -1, 0, 0.5, 0.1, 1.0, 0);
      break;
    case 12:
      job.kind = "strip median";
      job.map = affine(1, 0, 0, 0, 1, 0, 0, 0);
      break;
    case 13:
      // pairs of source rows land on one target row, and a row's pixels merge
      // into the write-back word that holds the other row's codes
      job.kind = "strip merge";
      job.map = affine(1, 0, 0, 0, 0.5, 0.1, 0, 0);
      break;
    case 14:
      job.kind = "strip maps";
      job.map = affine(1, 0, 0, 0, 1, 0, 0, 0);
      break;
    case 15:
      job.kind = "strip near";
      job.map = affine(0, 0, -1, 0, 1, 0, 1.0, 0);
      break;
    case 16:
      job.kind = "strip far";
      job.map = affine(0, 0, -1, 0, 1, 0, 1.0, 0);
      break;
    case 17:
      job.kind = "median key";
      job.map = affine(1, 0, 0, 0, 1, 0, 0, 0);
      break;
    case 6:
    default: {
      job.kind = "camera";
      const Scene s = random_scene(rng, width, height);
      double w_far, dw;
      depth_steps(s, DEPTH_BITS, w_far, dw);
      job.map = quantize(forward_map(s.ref, s.eye, w_far, dw));
      break;
    }
  }
  job.depth.resize(width * height);
  const int dead_row = (rng() % 3 == 0) ? (int)(rng() % height) : -1;
  const int low = 1 + (int)(rng() % ((1 << DEPTH_BITS) - 2));
  for (int s = 0; s < height; s++)
    for (int x = 0; x < width; x++) {
      int d = (rng() % 8 == 0) ? 0 : 1 + (int)(rng() % ((1 << DEPTH_BITS) - 1));
      if (s == dead_row) d = 0;
      if (kind == 9) d = (x % 2) ? (1 << DEPTH_BITS) - 1 : 1;
      // codes that depend on the column only, so the rows of a pair tie
      if (kind == 11) d = 1 + (x % 2) * 32 + (x / 2) % 16;
      if (kind == 13) d = (x % 11 == 0) ? 0 : 1 + (x * 5) % ((1 << DEPTH_BITS) - 1);
      if (kind == 12) d = (rng() % 4 == 0) ? 0 : low + (int)(rng() % 2);
      if (kind == 15 || kind == 16) d = 1 + (x % 2) * 32 + (x / 2) % 16;
      // cracks in a field of one code, with a few pixels one code nearer
      if (kind == 17) d = (x % 5 == 2 && s % 3 == 1) ? 0 : (x % 7 == 3) ? low + 1 : low;
      job.depth[s * width + x] = d;
    }
  const int log2 = (kind == 11 || kind == 13) ? 1
                   : (kind == 12)             ? (int)(rng() % 3)
                   : (kind == 17)             ? 0
                   : (kind >= 14)             ? STRIP_MIN_LOG2
                                              : Y_BITS;
  set_strips(job, log2);
  // Per-strip maps. Strip k of a tie frame moves its rows by an offset that
  // falls by one row (near) or by BAND / 2 rows (far) per strip, so the last
  // rows of a strip and the first rows of the next land on the same target
  // rows in either tag order.
  for (int k = 0; k < job.strips; k++) {
    if (kind == 14) {
      const double codes = (double)((1 << DEPTH_BITS) - 1);
      job.maps[k] = affine(1, 0, (double)(rng() % 7) - 3, 0, 1,
                           (double)(rng() % (BAND + 1)) - BAND / 2, (rng() % 2) ? 6.0 / codes : 0,
                           (rng() % 2) ? -4.0 / codes : 0);
    } else if (kind == 15 || kind == 16) {
      const int step = (kind == 15) ? 1 : BAND / 2;
      const double offset = step * ((job.strips - 1) / 2.0 - k) + 0.1;
      job.maps[k] = affine(0, 0, -1, 0, 1, offset, 1.0, 0);
    }
  }
  job.strip_delay = 0;
  job.release_delay = 0;
  reference(job);
  return job;
}

// ============================================================================
// Testbench
// ============================================================================
struct Session {
  const char* name;
  std::vector<Job> jobs;
  long reset_at;  // cycle offset of a reset inside the session, or -1
};

// ============================================================================
// Strip ring
// ============================================================================
// Stands in for the transform generator. Strips are formed one at a time in
// running order, each into slot run mod 4 once the strip four before has been
// released. A slot is released, and its map overwritten with noise, once the
// warper's done count passes the strip's last running row and a random delay
// that stands in for the reverse warpers has passed.
template <typename T>
static void put_field(T& word, int width, int index, uint32_t value) {
  const T mask = (T)(((1ull << width) - 1) << (width * index));
  word = (T)((word & ~mask) | (((T)value << (width * index)) & mask));
}

template <typename W>
static void put_map(W& words, int slot, const Map& map) {
  const int base = slot * 864;
  for (int k = 0; k < 9; k++)
    for (int bit = 0; bit < 48; bit++) {
      auto put = [&](int pos, uint64_t v) {
        const int at = base + pos + bit;
        if ((v >> bit) & 1)
          words[at / 32] |= 1u << (at % 32);
        else
          words[at / 32] &= ~(1u << (at % 32));
      };
      put(48 * k, (uint64_t)map.h1[k]);
      put(432 + 48 * k, (uint64_t)map.h0[k]);
    }
}

static Map noise_map(std::mt19937_64& rng) {
  Map map;
  for (int k = 0; k < 9; k++) {
    map.h0[k] = (int64_t)(rng() >> 16);
    map.h1[k] = (int64_t)(rng() >> 16);
  }
  return map;
}

struct RingStrip {
  size_t job;
  int index;
  int run;
  int last_row;  // running row
  int delay;
};

struct Ring {
  enum { FREE, FORMING, VALID };
  int state[4];
  int run[4];
  int last_row[4];
  int release_delay[4];
  bool releasing[4];
  uint64_t valid_at[4];
  uint64_t release_at[4];
  Map map[4];
  std::deque<RingStrip> pending;
  int next_run;
  int next_row;
  long formed;

  void reset(int run_start) {
    for (int j = 0; j < 4; j++) {
      state[j] = FREE;
      run[j] = 0;
      last_row[j] = 0;
      release_delay[j] = 0;
      releasing[j] = false;
      valid_at[j] = 0;
      release_at[j] = 0;
    }
    pending.clear();
    next_run = run_start & 255;
    next_row = 0;
    formed = 0;
  }

  // A frame taken into a bank: its strip base, and its strips queued
  int take(size_t index, const Job& job, std::mt19937_64& rng) {
    const int base = next_run;
    for (int k = 0; k < job.strips; k++) {
      const int delay = job.strip_delay ? (int)(rng() % job.strip_delay) : 0;
      pending.push_back({index, k, (base + k) & 255, (next_row + strip_last(job, k)) & ROW_MASK,
                         delay});
    }
    next_run = (base + job.strips) & 255;
    next_row = (next_row + job.height) & ROW_MASK;
    return base;
  }
};

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::mt19937_64 rng(0xfd0b0a9dull);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  Vtb_fwd_band* dut = new Vtb_fwd_band;

  long passed = 0, failed = 0;
  uint64_t cycle = 0;
  auto fail = [&](const char* what) {
    if (failed < 20) std::printf("FAIL cycle %llu: %s\n", (unsigned long long)cycle, what);
    failed++;
  };
  auto tick = [&](void) {
    dut->i_clk = 0;
    dut->eval();
    dut->i_clk = 1;
    dut->eval();
    cycle++;
  };

  // ==========================================================================
  // Sessions
  // ==========================================================================
  std::vector<Session> sessions;
  {
    Session s{"throughput", {}, -1};
    Job big = make_job(rng, MAX_WIDTH, 3 * BAND + 8, 0);
    big.dep_gap = 0;
    big.out_stall = 0;
    s.jobs.push_back(big);
    sessions.push_back(s);
  }
  {
    // a slow depth input keeps the post-filter waiting on final rows
    Session s{"final rows", {}, -1};
    for (int k = 0; k < 2; k++) {
      Job job = make_job(rng, 64 * (1 + k), 3 * BAND + 2 * k, 8);
      job.dep_gap = 0.75;
      job.out_stall = 0;
      s.jobs.push_back(job);
    }
    sessions.push_back(s);
  }
  {
    Session s{"random", {}, 40000};
    for (int k = 0; k < 12; k++) {
      const int width = 64 * (1 + (int)(rng() % std::min(4, MAX_WIDTH / 64)));
      const int height = (k == 3) ? 2 : 2 * (1 + (int)(rng() % (2 * BAND)));
      Job job = make_job(rng, width, height, k % 8);
      job.gap = (k % 4 == 2) ? 300 : 0;
      job.dep_gap = (k % 3) * 0.2;
      job.out_stall = (k % 2) ? 0.3 : 0.05;
      s.jobs.push_back(job);
    }
    sessions.push_back(s);
  }
  {
    Session s{"after reset", {}, -1};
    for (int k = 0; k < 14; k++) {
      const int width = 64 * (1 + (int)(rng() % std::min(3, MAX_WIDTH / 64)));
      const int height = 2 * (1 + (int)(rng() % (3 * BAND / 2)));
      Job job = make_job(rng, width, height, (k % 3 == 0) ? 1 : (k % 3 == 1) ? 7 : (k + 3) % 7);
      job.gap = (k == 5) ? 500 : 0;
      job.dep_gap = 0.3 * unit(rng);
      job.out_stall = 0.4 * unit(rng);
      s.jobs.push_back(job);
    }
    sessions.push_back(s);
  }

  {
    // A slightly slow depth input keeps the post-filter waiting on each row,
    // so its first words meet the warper's busy banks. The session runs on a
    // generator of its own, to leave the earlier sessions unchanged.
    std::mt19937_64 streak_rng(0x5feaull);
    Session s{"bank streak", {}, -1};
    for (int k = 0; k < 2; k++) {
      Job job = make_job(streak_rng, 64 * (1 + k), 3 * BAND + 4, 9);
      job.dep_gap = 0.5;
      job.out_stall = 0;
      s.jobs.push_back(job);
    }
    sessions.push_back(s);
  }
  {
    // Positions on half-pixel boundaries, on a generator of their own
    std::mt19937_64 half_rng(0x4a1full);
    Session s{"half pixel", {}, -1};
    for (int k = 0; k < 2; k++) {
      Job job = make_job(half_rng, 64 * (1 + k), 3 * BAND + 4, 10);
      job.dep_gap = 0.1;
      job.out_stall = 0.1;
      s.jobs.push_back(job);
    }
    sessions.push_back(s);
  }

  {
    // Strip tags: equal codes of two strips meet in the z-test through the
    // band read, the write-back merge and the forwarded write-back, in both
    // arrival orders, and in the median window. On a generator of its own.
    std::mt19937_64 strip_rng(0x57a9ull);
    Session s{"strip tags", {}, -1};
    const int kinds[] = {11, 13, 12, 11, 13, 12, 6, 7, 9};
    for (int k = 0; k < 9; k++) {
      const int width = 64 * (1 + k % 2);
      const int height = (kinds[k] == 11 || kinds[k] == 13) ? 2 * std::min(BAND, STRIPS_MAX)
                                                            : 2 * (2 + (int)(strip_rng() % BAND));
      Job job = make_job(strip_rng, width, height, kinds[k]);
      if (job.strips == 1) {
        set_strips(job, (int)(strip_rng() % 4));
        reference(job);
      }
      job.dep_gap = (k % 3) * 0.2;
      job.out_stall = (k % 2) ? 0.3 : 0.05;
      s.jobs.push_back(job);
    }
    sessions.push_back(s);
  }
  {
    // Maps of their own per strip at STRIP_MIN and twice that, strip maps
    // made valid late, slots released late so that a row finds the strip four
    // before still valid, and the tie frames, on a generator of their own.
    // The running strip numbers pass 255.
    std::mt19937_64 slot_rng(0x510full);
    Session s{"strip slots", {}, -1};
    const int kinds[] = {14, 15, 16, 14, 16, 15, 14};
    for (int k = 0; k < 7; k++) {
      const int rows = (k == 3) ? 2 * STRIP_MIN : STRIP_MIN;
      const int height =
          (k == 3) ? 2 * rows + rows / 2 : 3 * rows + 2 * (int)(slot_rng() % (rows / 2));
      Job job = make_job(slot_rng, 64 * (1 + k % 2), height, kinds[k]);
      if (k == 3) {
        set_strips(job, STRIP_MIN_LOG2 + 1);
        for (int j = 0; j < job.strips; j++)
          job.maps[j] = affine(1, 0, (double)j, 0, 1, (double)(BAND / 4) * (j % 2 ? -1 : 1), 0, 0);
        reference(job);
      }
      job.strip_delay = (k % 3 == 1) ? 0 : 4 * rows * job.width;
      job.release_delay = (k % 3 == 1) ? 6 * rows * job.width : 0;
      job.dep_gap = (k % 3) * 0.2;
      job.out_stall = (k % 2) ? 0.3 : 0.05;
      s.jobs.push_back(job);
    }
    sessions.push_back(s);
  }
  {
    // Median on the key: one-row strips, so that the tags of a window
    // alternate by row, over cracks in a field of one code
    std::mt19937_64 median_rng(0x3ed1ull);
    Session s{"median key", {}, -1};
    for (int k = 0; k < 3; k++) {
      Job job = make_job(median_rng, 64, std::min(16, STRIPS_MAX), 17);
      job.strip_delay = 200 * k;
      job.dep_gap = 0.1 * k;
      job.out_stall = 0.1 * k;
      s.jobs.push_back(job);
    }
    sessions.push_back(s);
  }

  double fwd_rate = 0, pf_rate = 0;
  long sessions_run = 0;
  long ties[4][2] = {};
  long holds = 0, merges = 0, forwards = 0;
  long pf_streak = 0, pf_longest = 0, pf_won = 0;

  // ==========================================================================
  // Run
  // ==========================================================================
  dut->i_rst_n = 0;
  for (int i = 0; i < 5; i++) tick();

  for (Session& ses : sessions) {
    std::printf("session %s: %zu frames\n", ses.name, ses.jobs.size());
    const size_t n = ses.jobs.size();
    size_t loaded = 0, dep_job = 0, out_job = 0;
    size_t dep_beat = 0, out_pixel = 0;
    int bank_job[2] = {-1, -1};
    uint64_t bank_free_at[2] = {cycle, cycle};
    long drops[2] = {0, 0};
    uint64_t last_progress = cycle;
    const uint64_t start = cycle;
    uint64_t first_feed = 0, last_feed = 0, first_out = 0, last_out = 0;
    size_t ann_job = 0;
    int ann_row = 0;
    long feeds = 0;
    bool cut = false;
    long session_won = 0;
    pf_streak = 0;

    dut->i_rst_n = 1;
    dut->i_bank_valid = 0;
    dut->i_dep_valid = 0;
    dut->i_med_ready = 0;

    // running strip numbers start anywhere, as after earlier jobs
    std::mt19937_64 ring_rng(0x41a9ull + sessions_run);
    std::vector<int> strip_base(n, 0);
    long strips_taken = 0;
    Ring ring;
    ring.reset(std::string(ses.name) == "strip slots" ? 250 : (int)(61 * sessions_run));
    sessions_run++;
    dut->i_slot_valid = 0;
    for (int j = 0; j < 4; j++) {
      ring.map[j] = noise_map(ring_rng);
      put_map(dut->i_slot_map, j, ring.map[j]);
      put_field(dut->i_slot_run, 8, j, (uint32_t)j);
    }
    long strip_waits = 0, waited_rows = 0, stale_waits = 0;
    bool was_waiting = false;
    long session_ties[4][2] = {};

    while (out_job < n) {
      // reset in mid-frame: the session ends here with its frames unfinished
      if (ses.reset_at >= 0 && cycle - start == (uint64_t)ses.reset_at) {
        std::printf("reset in frame %zu of the output, pixel %zu\n", out_job, out_pixel);
        cut = true;
        break;
      }

      // banks load in sequence order, each after its frame's idle gap
      dut->i_bank_valid = (bank_job[0] >= 0 ? 1 : 0) | (bank_job[1] >= 0 ? 2 : 0);
      if (loaded < n) {
        const int b = loaded % 2;
        if (bank_job[b] < 0 && cycle >= bank_free_at[b] + ses.jobs[loaded].gap) {
          const Job& job = ses.jobs[loaded];
          bank_job[b] = (int)loaded;
          auto set16 = [&](uint32_t& field, uint32_t value) {
            field = (field & ~(0xffffu << (16 * b))) | ((value & 0xffffu) << (16 * b));
          };
          set16(dut->i_bank_seq, (uint32_t)loaded);
          set16(dut->i_bank_width, (uint32_t)job.width);
          set16(dut->i_bank_height, (uint32_t)job.height);
          strip_base[loaded] = ring.take(loaded, job, ring_rng);
          strips_taken += job.strips;
          put_field(dut->i_bank_strip_base, 8, b, (uint32_t)strip_base[loaded]);
          put_field(dut->i_bank_strip_log2, 4, b, (uint32_t)job.strip_log2);
          put_field(dut->i_bank_strips, STRIP_IDX_WIDTH, b, (uint32_t)job.strips);
          loaded++;
        }
      }

      // strip ring: releases, then the next strip's maps, late by its delay
      const int done_rows = dut->o_done_rows;
      for (int j = 0; j < 4; j++) {
        if (ring.state[j] == Ring::VALID && !ring.releasing[j] &&
            ((done_rows - ring.last_row[j] - 1) & ROW_MASK) < (ROW_MASK + 1) / 2) {
          ring.releasing[j] = true;
          ring.release_at[j] =
              cycle + (ring.release_delay[j] ? ring_rng() % ring.release_delay[j] : 0);
        }
        if (ring.releasing[j] && cycle >= ring.release_at[j]) {
          ring.releasing[j] = false;
          ring.state[j] = Ring::FREE;
          dut->i_slot_valid &= ~(1u << j);
          put_map(dut->i_slot_map, j, noise_map(ring_rng));
        }
        if (ring.state[j] == Ring::FORMING && cycle >= ring.valid_at[j]) {
          ring.state[j] = Ring::VALID;
          dut->i_slot_valid |= 1u << j;
          put_map(dut->i_slot_map, j, ring.map[j]);
        }
      }
      bool forming = false;
      for (int j = 0; j < 4; j++) forming |= ring.state[j] == Ring::FORMING;
      if (!forming && !ring.pending.empty()) {
        const RingStrip next = ring.pending.front();
        const int j = next.run & 3;
        if (ring.state[j] == Ring::FREE) {
          ring.pending.pop_front();
          ring.state[j] = Ring::FORMING;
          ring.run[j] = next.run;
          ring.last_row[j] = next.last_row;
          ring.release_delay[j] = ses.jobs[next.job].release_delay;
          ring.valid_at[j] = cycle + next.delay;
          ring.map[j] = ses.jobs[next.job].maps[next.index];
          ring.formed++;
          put_field(dut->i_slot_run, 8, j, (uint32_t)next.run);
        }
      }

      // depth beats of every loaded frame, in order, with random gaps
      bool offered = false;
      if (dep_job < loaded) {
        const Job& job = ses.jobs[dep_job];
        if (dut->i_dep_valid || unit(rng) >= job.dep_gap) {
          offered = true;
          for (int i = 0; i < WORD_PIX; i++) {
            const int code = job.depth[dep_beat * WORD_PIX + i];
            for (int bit = 0; bit < DEPTH_BITS; bit++) {
              const int at = i * DEPTH_BITS + bit;
              if ((code >> bit) & 1)
                dut->i_dep_data[at / 32] |= 1u << (at % 32);
              else
                dut->i_dep_data[at / 32] &= ~(1u << (at % 32));
            }
          }
        }
      }
      dut->i_dep_valid = offered;

      // output backpressure
      const double stall = (out_job < n) ? ses.jobs[out_job].out_stall : 0;
      dut->i_med_ready = unit(rng) >= stall;

      dut->i_clk = 0;
      dut->eval();
      const bool announce = dut->o_announce;
      if (dut->o_tie) {
        ties[dut->o_tie_path][dut->o_tie_tag]++;
        session_ties[dut->o_tie_path][dut->o_tie_tag]++;
      }
      strip_waits += dut->o_strip_wait;
      if (dut->o_strip_wait && ann_job < n) {
        const int run = (strip_base[ann_job] + strip_of(ses.jobs[ann_job], ann_row)) & 255;
        stale_waits += ring.state[run & 3] == Ring::VALID && ring.run[run & 3] != run;
      }
      waited_rows += dut->o_strip_wait && !was_waiting;
      was_waiting = dut->o_strip_wait;
      const bool dep_take = dut->i_dep_valid && dut->o_dep_ready;
      const bool out_take = dut->o_med_valid && dut->i_med_ready;
      const int out_code = dut->o_med_code;
      const int out_tag = dut->o_med_tag;
      const bool out_last = dut->o_med_last;
      const bool feed = dut->o_feed;
      const bool drop = dut->o_band_drop;
      holds += dut->o_hold;
      merges += dut->o_merge;
      forwards += dut->o_forward;
      const int drop_bank = dut->o_band_drop_bank;
      if (dut->o_pf_req && !dut->o_pf_gnt) {
        pf_streak++;
      } else {
        if (dut->o_pf_gnt && pf_streak >= PF_WAIT_MAX) session_won++;
        pf_streak = 0;
      }
      pf_longest = std::max(pf_longest, pf_streak);
      dut->i_clk = 1;
      dut->eval();
      cycle++;

      // a row starts only with the maps of its strip in place
      if (announce && ann_job < n) {
        const int run = (strip_base[ann_job] + strip_of(ses.jobs[ann_job], ann_row)) & 255;
        if (ring.state[run & 3] != Ring::VALID || ring.run[run & 3] != run) {
          char text[160];
          std::snprintf(text, sizeof text, "%s frame %zu row %d: started without strip %d",
                        ses.name, ann_job, ann_row, run);
          fail(text);
        } else {
          passed++;
        }
      }
      if (announce && ann_job < n && ++ann_row == ses.jobs[ann_job].height) {
        ann_row = 0;
        ann_job++;
      }
      if (feed) {
        if (!feeds) first_feed = cycle;
        last_feed = cycle;
        feeds++;
      }
      if (drop) drops[drop_bank]++;
      if (dep_take) {
        const Job& job = ses.jobs[dep_job];
        if (++dep_beat == (size_t)job.width * job.height / WORD_PIX) {
          dep_beat = 0;
          dep_job++;
        }
        dut->i_dep_valid = 0;
      }
      if (out_take) {
        Job& job = ses.jobs[out_job];
        if (!first_out) first_out = cycle;
        last_out = cycle;
        last_progress = cycle;
        if (out_last != (out_pixel % job.width == (size_t)job.width - 1)) {
          char text[200];
          std::snprintf(text, sizeof text, "%s frame %zu pixel %zu: last flag %d", ses.name, out_job, out_pixel, (int)out_last);
          fail(text);
        } else {
          passed++;
        }
        const int want = job.expect[out_pixel];
        if (out_code != code_of(want) || out_tag != tag_of(want)) {
          char text[200];
          std::snprintf(text, sizeof text,
                        "%s frame %zu (%s %dx%d) pixel (%zu, %zu): code %d tag %d, expected %d tag %d",
                        ses.name, out_job, job.kind, job.width, job.height, out_pixel % job.width,
                        out_pixel / job.width, out_code, out_tag, code_of(want), tag_of(want));
          fail(text);
        } else {
          passed++;
        }
        if (++out_pixel == job.expect.size()) {
          const int b = out_job % 2;
          bank_job[b] = -1;
          bank_free_at[b] = cycle;
          out_pixel = 0;
          out_job++;
        }
      }
      if (cycle - last_progress > 400000) {
        fail("watchdog: no output progress");
        break;
      }
    }

    if (!cut) {
      // every stage goes idle once the last frame is out
      dut->i_dep_valid = 0;
      int idle_wait = 0;
      while (dut->o_busy && idle_wait < 100) {
        tick();
        idle_wait++;
      }
      if (dut->o_busy || dut->o_med_valid) {
        fail("still busy after the last frame");
      } else {
        passed++;
      }
      for (size_t k = 0; k < n; k++)
        std::printf("  frame %zu: %-11s %4dx%-4d drops %ld\n", k, ses.jobs[k].kind,
                    ses.jobs[k].width, ses.jobs[k].height, ses.jobs[k].drops);
      // drop counts per bank, from the model
      long want[2] = {0, 0};
      for (size_t k = 0; k < n; k++) want[k % 2] += ses.jobs[k].drops;
      for (int b = 0; b < 2; b++) {
        if (drops[b] != want[b]) {
          char text[120];
          std::snprintf(text, sizeof text, "%s: bank %d band drops %ld, expected %ld", ses.name,
                        b, drops[b], want[b]);
          fail(text);
        } else {
          passed++;
        }
      }
      std::printf("session %s: band drops %ld and %ld\n", ses.name, drops[0], drops[1]);
    }

    pf_won += session_won;
    std::printf("session %s: %ld post-filter reads won after the wait\n", ses.name, session_won);
    if (std::string(ses.name) == "bank streak" && !session_won)
      fail("bank streak: no post-filter read refused for the whole wait");

    long half_below = 0;
    for (const Job& job : ses.jobs) half_below += job.half_below;
    std::printf("session %s: %ld sources at exactly half a pixel rounded down\n", ses.name,
                half_below);
    if (std::string(ses.name) == "half pixel" && !half_below)
      fail("half pixel: no source at exactly half a pixel rounded down");

    long median_ties = 0, filled_tag1 = 0, filled_tag0 = 0;
    for (const Job& job : ses.jobs) {
      median_ties += job.median_ties;
      filled_tag1 += job.filled_tag1;
      filled_tag0 += job.filled_tag0;
    }
    std::printf("session %s: %ld median windows tied across tags, %ld holes filled with tag 1, "
                "%ld with tag 0\n",
                ses.name, median_ties, filled_tag1, filled_tag0);
    if (std::string(ses.name) == "strip tags" && (!median_ties || !filled_tag1))
      fail("strip tags: no median tie across tags or no hole filled with tag 1");

    if (std::string(ses.name) == "median key") {
      long cracks = 0;
      for (const Job& job : ses.jobs) {
        const long checked = median_rule(job);
        if (checked < 0)
          fail("median key: a crack in a uniform field breaks the majority tag rule");
        cracks += std::max(0L, checked);
      }
      std::printf("session %s: %ld cracks in a uniform field take the tag of their neighbours\n",
                  ses.name, cracks);
      if (!cracks || !median_ties || !filled_tag0 || !filled_tag1)
        fail("median key: no crack, median tie or hole filled with each tag");
      else
        passed++;
    }

    // strips: every taken strip formed, waits for late maps, ties of two strips
    std::printf("session %s: %ld strips formed, %ld rows waited %ld cycles for their maps, %ld "
                "of those cycles on a slot still valid for an older strip\n",
                ses.name, ring.formed, waited_rows, strip_waits, stale_waits);
    std::printf("session %s: ties of two strips, tag 0 / tag 1 arriving: band read %ld / %ld, "
                "merge %ld / %ld, forwarded %ld / %ld\n",
                ses.name, session_ties[1][0], session_ties[1][1], session_ties[2][0],
                session_ties[2][1], session_ties[3][0], session_ties[3][1]);
    if (!cut && ring.formed != strips_taken) fail("strip ring: a taken strip was never formed");
    if (std::string(ses.name) == "strip slots") {
      if (!waited_rows || !stale_waits)
        fail("strip slots: no row waited for its strip's maps, or none on an older strip");
      if (!(session_ties[1][0] && session_ties[1][1]) ||
          !(session_ties[2][0] + session_ties[3][0]) || !(session_ties[2][1] + session_ties[3][1]))
        fail("strip slots: a tie of two strips was not met in both arrival orders");
    }

    if (std::string(ses.name) == "throughput") {
      const Job& job = ses.jobs[0];
      const double pixels = (double)job.width * job.height;
      fwd_rate = pixels / (double)(last_feed - first_feed + 1);
      pf_rate = pixels / (double)(last_out - first_out + 1);
      std::printf("throughput %dx%d: forward warper %.4f pixels/clock, post-filter %.4f "
                  "pixels/clock\n",
                  job.width, job.height, fwd_rate, pf_rate);
      if (feeds != (long)pixels) fail("forward warper fed a wrong pixel count");
    }

    // reset between sessions, with traffic offered in the first cycle after
    dut->i_rst_n = 0;
    dut->i_bank_valid = 0;
    dut->i_dep_valid = 1;
    dut->i_med_ready = 1;
    tick();
    if (dut->o_dep_ready || dut->o_med_valid) fail("handshake active during reset");
    tick();
    tick();
  }

  // the ring sweep after the last reset must finish before the first frame
  dut->i_rst_n = 1;
  dut->i_dep_valid = 0;
  long sweep = 0;
  while (!dut->o_init_done && sweep < 100000) {
    tick();
    sweep++;
  }
  std::printf("initialization sweep: %ld cycles\n", sweep);
  if (!dut->o_init_done) fail("initialization sweep did not finish");

  std::printf("z-test: %ld merged hits, %ld forwarded write-backs, %ld post-filter holds\n",
              merges, forwards, holds);
  const char* paths[4] = {"", "band read", "merge", "forwarded"};
  for (int path = 1; path < 4; path++) {
    std::printf("z-test ties of two strips, %s: %ld with tag 0 arriving, %ld with tag 1 arriving\n",
                paths[path], ties[path][0], ties[path][1]);
    if (!ties[path][0] || !ties[path][1]) fail("a z-test tie of two strips was never exercised");
  }
  if (!merges || !forwards || !holds) fail("a z-test or arbitration path was never exercised");
  std::printf("post-filter: %ld reads won after the wait, longest refusal %ld cycles\n", pf_won,
              pf_longest);
  if (pf_longest > PF_WAIT_MAX) fail("post-filter read refused beyond the bounded wait");
  if (fwd_rate < 0.9 || pf_rate < 0.9) fail("throughput below 0.9 pixels per clock");
  dut->final();
  delete dut;
  std::printf("fwd band: %ld passed, %ld failed\n", passed, failed);
  return failed ? 1 : 0;
}
