// ============================================================================
// tb_fwd_proj.cpp : evaluator and reciprocal testbench
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <vector>

#include "Vtb_fwd_proj.h"
#include "fwd_model.h"
#include "verilated.h"

using namespace fwd_model;

#ifndef MAX_WIDTH
#define MAX_WIDTH 2048
#endif
#ifndef DEPTH_BITS
#define DEPTH_BITS 12
#endif

static const int PROJ_LAT = 16;
static const int PROJ_ROW_SETUP = 16;
static const int RECIP_LAT = 8;
static const int PROJ_CELL_SETUP = 30;
static const int MAX_HEIGHT = 2048;

// ============================================================================
// Wide port access
// ============================================================================
template <typename W>
static void set_bits(W& wide, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; b++) {
    const int bit = lsb + b;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1)
      wide[bit / 32] |= mask;
    else
      wide[bit / 32] &= ~mask;
  }
}

template <typename W>
static void set_map(W& wide, const Map& map) {
  // map_t packs h0 above h1 and entry 0 lowest within each
  for (int k = 0; k < 9; k++) {
    set_bits(wide, 48 * k, 48, (uint64_t)map.h1[k]);
    set_bits(wide, 432 + 48 * k, 48, (uint64_t)map.h0[k]);
  }
}

static int64_t sext(uint64_t value, int bits) {
  return (int64_t)(value << (64 - bits)) >> (64 - bits);
}

struct Expect {
  uint64_t due;
  Proj proj;
  int x, y, code, tag;
  double truth_u, truth_v;
  bool has_truth;
};

struct RecipExpect {
  uint64_t due;
  uint64_t x;
  Recip value;
};

struct Row {
  Map map;
  DoubleMap truth;
  bool has_truth;
  int y;
  int width;
};

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::mt19937_64 rng(0x5eed0007ull);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  Vtb_fwd_proj* dut = new Vtb_fwd_proj;
  dut->i_mesh_row_valid = 0;
  dut->i_mesh_valid = 0;
  dut->i_seed_valid = 0;
  dut->i_cell_first = 0;

  long passed = 0, failed = 0;
  uint64_t cycle = 0;
  std::deque<Expect> expect;
  std::deque<RecipExpect> recip_expect;
  double max_err_exact = 0, max_err_truth = 0;
  long accuracy_points = 0;

  auto fail = [&](const char* what) {
    if (failed < 20) std::printf("FAIL cycle %llu: %s\n", (unsigned long long)cycle, what);
    failed++;
  };

  // ==========================================================================
  // Stimulus generators
  // ==========================================================================
  auto random_map_row = [&](void) {
    Row row{};
    const int width = 64 * (1 + (int)(rng() % (MAX_WIDTH / 64)));
    const int height = 2 * (1 + (int)(rng() % (MAX_HEIGHT / 2)));
    row.width = width;
    row.y = (int)(rng() % height);
    const int kind = (int)(rng() % 8);
    if (kind < 6) {
      const Scene s = random_scene(rng, width, height);
      double w_far, dw;
      depth_steps(s, DEPTH_BITS, w_far, dw);
      row.truth = (kind < 3) ? forward_map(s.ref, s.eye, w_far, dw)
                             : reverse_map(s.ref, s.eye, w_far, dw);
      row.map = quantize(row.truth);
      row.has_truth = true;
    } else {
      // raw random entries exercise the wrap and the failure paths
      for (int k = 0; k < 9; k++) {
        row.map.h0[k] = sext(rng(), 48 - (int)(rng() % 24));
        row.map.h1[k] = sext(rng(), 48 - (int)(rng() % 24));
      }
      if (kind == 7) {
        row.map.h0[6] = 0;
        row.map.h0[7] = 0;
        row.map.h0[8] = (int64_t)1 << 44;
        row.map.h1[6] = row.map.h1[7] = row.map.h1[8] = 0;
      }
      row.has_truth = false;
    }
    return row;
  };

  auto tick = [&](void) {
    dut->i_clk = 0;
    dut->eval();
    dut->i_clk = 1;
    dut->eval();
    cycle++;
  };

  // ==========================================================================
  // Output checks
  // ==========================================================================
  auto check_outputs = [&](void) {
    if (dut->o_valid) {
      if (expect.empty() || expect.front().due != cycle) {
        fail("unexpected evaluator output");
      } else {
        const Expect& e = expect.front();
        bool good = dut->o_ok == e.proj.ok && (int)dut->o_code == e.code &&
                    (int)dut->o_x == e.x && (int)dut->o_y == e.y && (int)dut->o_tag == e.tag &&
                    sext(dut->o_w, 48) == e.proj.w;
        if (e.proj.ok)
          good = good && sext(dut->o_u, 24) == e.proj.u && sext(dut->o_v, 24) == e.proj.v;
        else
          good = good && dut->o_u == 0 && dut->o_v == 0;
        if (!good) {
          char text[256];
          std::snprintf(text, sizeof text,
                        "x %d y %d code %d: ok %d/%d u %lld/%d v %lld/%d w %lld/%lld", e.x, e.y,
                        e.code, dut->o_ok, e.proj.ok, (long long)sext(dut->o_u, 24), e.proj.u,
                        (long long)sext(dut->o_v, 24), e.proj.v,
                        (long long)sext(dut->o_w, 48), (long long)e.proj.w);
          fail(text);
        } else {
          passed++;
        }
        if (dut->o_ok) {
          const double u = sext(dut->o_u, 24) / 256.0;
          const double v = sext(dut->o_v, 24) / 256.0;
          const double exact = (double)e.proj.x_hom / 268435456.0 /
                               ((double)e.proj.w_hom / 17592186044416.0);
          max_err_exact = std::max(max_err_exact, std::fabs(u - exact));
          if (e.has_truth) {
            max_err_truth = std::max(max_err_truth, std::fabs(u - e.truth_u));
            max_err_truth = std::max(max_err_truth, std::fabs(v - e.truth_v));
            accuracy_points++;
          }
        }
        expect.pop_front();
      }
    }
    if (!expect.empty() && expect.front().due < cycle) {
      fail("evaluator output missing");
      expect.pop_front();
    }
    if (dut->o_recip_valid) {
      if (recip_expect.empty() || recip_expect.front().due != cycle) {
        fail("unexpected reciprocal output");
      } else {
        const RecipExpect& e = recip_expect.front();
        if (dut->o_recip_r != e.value.r || (int)dut->o_recip_p != e.value.p) {
          char text[160];
          std::snprintf(text, sizeof text, "recip %llx: r %x/%x p %d/%d",
                        (unsigned long long)e.x, dut->o_recip_r, e.value.r, dut->o_recip_p,
                        e.value.p);
          fail(text);
        } else {
          passed++;
        }
        recip_expect.pop_front();
      }
    }
    if (!recip_expect.empty() && recip_expect.front().due < cycle) {
      fail("reciprocal output missing");
      recip_expect.pop_front();
    }
  };

  // ==========================================================================
  // Reciprocal operands: edges first, then random magnitudes
  // ==========================================================================
  std::vector<uint64_t> recip_edges = {1, 2, 3, (1ull << 47), (1ull << 48) - 1, (1ull << 30),
                                       (1ull << 30) - 1, (1ull << 47) + 1};
  for (int i = 0; i < 1024; i += 97) recip_edges.push_back((1ull << 40) | ((uint64_t)i << 30));
  size_t recip_next = 0;

  auto drive_recip = [&](void) {
    dut->i_recip_valid = 0;
    if (unit(rng) < 0.85) {
      uint64_t x;
      if (recip_next < recip_edges.size()) {
        x = recip_edges[recip_next++];
      } else {
        const int p = (int)(rng() % 48);
        x = (1ull << p) | (rng() & ((1ull << p) - 1));
      }
      dut->i_recip_valid = 1;
      dut->i_recip_x = x;
      recip_expect.push_back({cycle + RECIP_LAT, x, recip(x)});
    }
  };

  // ==========================================================================
  // Row and pixel scheduling
  // ==========================================================================
  // A row is announced once the previous row's first pixel has entered, and
  // its own first pixel waits PROJ_ROW_SETUP cycles or a little more.
  const long total_rows = 260;
  long rows_done = 0;
  bool have_cur = false, have_next = false;
  Row cur{}, next{};
  int cur_x = 0;
  uint64_t next_ready = 0;
  const uint64_t reset_at = 30000;
  bool reset_done = false;
  bool force_announce = true;

  auto reset = [&](int cycles) {
    dut->i_rst_n = 0;
    dut->i_row_valid = 0;
    dut->i_valid = 0;
    dut->i_recip_valid = 0;
    for (int i = 0; i < cycles; i++) tick();
    dut->i_rst_n = 1;
    expect.clear();
    recip_expect.clear();
    have_cur = have_next = false;
  };

  reset(4);
  while (rows_done < total_rows || !expect.empty() || !recip_expect.empty() || have_cur) {
    if (!reset_done && cycle >= reset_at) {
      reset_done = true;
      std::printf("reset in mid-row at cycle %llu, x %d\n", (unsigned long long)cycle, cur_x);
      reset(3);
      force_announce = true;
    }
    dut->i_row_valid = 0;
    dut->i_valid = 0;
    drive_recip();

    // pixel
    if (!have_cur && have_next && cycle >= next_ready) {
      cur = next;
      have_cur = true;
      have_next = false;
      cur_x = 0;
    }
    const double gap = (rows_done % 5 == 0) ? 0.0 : 0.25;
    if (have_cur && unit(rng) >= gap) {
      const int code = (rng() % 16 == 0) ? 0 : (int)(rng() % (1 << DEPTH_BITS));
      const int tag = (int)(rng() % 256);
      dut->i_valid = 1;
      dut->i_x = cur_x;
      dut->i_code = code;
      dut->i_tag = tag;
      Expect e{};
      e.due = cycle + PROJ_LAT;
      e.proj = project(cur.map, cur_x, cur.y, code);
      e.x = cur_x;
      e.y = cur.y;
      e.code = code;
      e.tag = tag;
      e.has_truth = cur.has_truth;
      if (cur.has_truth) {
        double h[3];
        for (int i = 0; i < 3; i++)
          h[i] = (cur.truth.h0.m[i][0] + code * cur.truth.h1.m[i][0]) * cur_x +
                 (cur.truth.h0.m[i][1] + code * cur.truth.h1.m[i][1]) * cur.y +
                 (cur.truth.h0.m[i][2] + code * cur.truth.h1.m[i][2]);
        e.truth_u = h[0] / h[2];
        e.truth_v = h[1] / h[2];
      }
      expect.push_back(e);
      if (++cur_x == cur.width) {
        have_cur = false;
        rows_done++;
      }
    }

    // announce, possibly in the cycle of the current row's first pixel
    if (!have_next && rows_done + (have_cur ? 1 : 0) < total_rows &&
        (!have_cur || cur_x > 0) && (force_announce || unit(rng) < 0.5)) {
      force_announce = false;
      next = random_map_row();
      set_map(dut->i_map, next.map);
      dut->i_row_y = next.y;
      dut->i_row_valid = 1;
      have_next = true;
      next_ready = cycle + PROJ_ROW_SETUP + ((rng() % 4 == 0) ? rng() % 5 : 0);
    } else if (unit(rng) < 0.3) {
      // the map is sampled only at the announcement
      for (int w = 0; w < (int)(sizeof(dut->i_map) / sizeof(dut->i_map[0])); w++)
        dut->i_map[w] = (uint32_t)rng();
    }

    tick();
    check_outputs();
    if (cycle > 5000000) {
      fail("watchdog");
      break;
    }
  }
  for (int i = 0; i < PROJ_LAT + 4; i++) {
    tick();
    check_outputs();
  }

  std::printf("accuracy: %ld points from camera maps, max |u - X/W| %.6f px (exact X, W), "
              "max error against the double model %.6f px\n",
              accuracy_points, max_err_exact, max_err_truth);
  if (accuracy_points < 1000) fail("too few accuracy points");
  if (max_err_exact >= 1.0 / 32 || max_err_truth >= 1.0 / 32) {
    fail("position error not below 1/32 pixel");
  } else {
    passed++;
  }

  // ==========================================================================
  // Mesh use
  // ==========================================================================
  // The mesh instance is driven by its own sender, which follows the rules of
  // the evaluator's interface: a row is announced once the first pixel of the
  // previous row's last cell has entered, the row's first seed follows at
  // least a cycle later, a seed follows the first pixel of the previous cell,
  // and a cell starts no earlier than PROJ_CELL_SETUP cycles after its seed.
  // In the lockstep session both instances see the same rows and pixels, the
  // mesh instance with integer seeds, and their outputs must be equal.
  std::mt19937_64 mesh_rng(0x5eed0107ull);
  std::uniform_real_distribution<double> mesh_unit(0.0, 1.0);

  struct Seed {
    int32_t x, y, dx, dy;
  };

  struct MeshRow {
    Row row;
    int height;
    std::vector<Seed> seeds;
  };

  struct MeshExpect {
    uint64_t due;
    Proj proj;
    int x, y, code, tag;
    bool has_truth;
    double truth_u, truth_v;
  };

  auto set_seed = [&](const Seed& seed) {
    // mseed_t packs x above y, dx and dy
    set_bits(dut->i_seed, 96, 32, (uint32_t)seed.x);
    set_bits(dut->i_seed, 64, 32, (uint32_t)seed.y);
    set_bits(dut->i_seed, 32, 32, (uint32_t)seed.dx);
    set_bits(dut->i_seed, 0, 32, (uint32_t)seed.dy);
  };

  auto uniform = [&](int64_t lo, int64_t hi) {
    return lo + (int64_t)(mesh_rng() % (uint64_t)(hi - lo + 1));
  };

  auto mesh_row = [&](bool integer_p) {
    MeshRow m{};
    const int width = 64 * (1 + (int)(mesh_rng() % (MAX_WIDTH / 64)));
    const int height = 2 * (1 + (int)(mesh_rng() % (MAX_HEIGHT / 2)));
    m.row.width = width;
    m.height = height;
    m.row.y = (int)(mesh_rng() % height);
    const int kind = (int)(mesh_rng() % 8);
    if (kind < 6) {
      const Scene s = random_scene(mesh_rng, width, height);
      double w_far, dw;
      depth_steps(s, DEPTH_BITS, w_far, dw);
      // mostly reverse maps, as in the reverse warper
      m.row.truth = (kind < 1) ? forward_map(s.ref, s.eye, w_far, dw)
                               : reverse_map(s.ref, s.eye, w_far, dw);
      m.row.map = quantize(m.row.truth);
      m.row.has_truth = true;
    } else {
      // Raw random entries wrap X and Y. With W fixed at one and the other
      // row zero, a wrapped X or Y is often mapped, so that the top bits of
      // the wide terms reach the outputs.
      for (int k = 0; k < 9; k++) {
        m.row.map.h0[k] = sext(mesh_rng(), 48 - (int)(mesh_rng() % 24));
        m.row.map.h1[k] = sext(mesh_rng(), 48 - (int)(mesh_rng() % 24));
      }
      if (kind == 7) {
        const int zero_row = (int)(mesh_rng() % 2);
        for (int k = 0; k < 3; k++) {
          m.row.map.h0[3 * zero_row + k] = 0;
          m.row.map.h1[3 * zero_row + k] = 0;
          m.row.map.h0[6 + k] = (k == 2) ? (int64_t)1 << 44 : 0;
          m.row.map.h1[6 + k] = 0;
        }
      }
      m.row.has_truth = false;
    }
    const int cells = width / 32;
    const int64_t one = (int64_t)1 << MESH_FRAC;
    const bool wide = mesh_rng() % 2;
    for (int i = 0; i < cells; i++) {
      Seed seed{};
      if (integer_p) {
        seed = {(int32_t)(32 * i * one), (int32_t)(m.row.y * one), (int32_t)one, 0};
      } else if (wide) {
        // anywhere within +-4096 pixels, steps within +-256 pixels a pixel
        seed.x = (int32_t)uniform(-(4096 * one), 4096 * one - 1);
        seed.y = (int32_t)uniform(-(4096 * one), 4096 * one - 1);
        seed.dx = (int32_t)uniform(-(256 * one), 256 * one);
        seed.dy = (int32_t)uniform(-(256 * one), 256 * one);
      } else {
        // a lens-like mesh near the output pixel
        seed.x = (int32_t)(32 * i * one + uniform(-8 * one, 8 * one));
        seed.y = (int32_t)(m.row.y * one + uniform(-8 * one, 8 * one));
        seed.dx = (int32_t)(one + uniform(-one / 8, one / 8));
        seed.dy = (int32_t)uniform(-one / 8, one / 8);
      }
      m.seeds.push_back(seed);
    }
    return m;
  };

  long mesh_passed = 0, lockstep_equal = 0, tight_cells = 0;
  double mesh_err_exact = 0, mesh_err_truth = 0;
  long mesh_points = 0;

  auto run_mesh_session = [&](bool lockstep, long total, long reset_row) {
    std::vector<MeshRow> rows;
    for (long r = 0; r < total; r++) rows.push_back(mesh_row(lockstep));
    std::deque<MeshExpect> mesh_expect;
    expect.clear();

    // sender state: next stream item (cell -1 is the announcement)
    long item_row = 0;
    int item_cell = -1;
    uint64_t item_cycle = 0;
    bool restart = true;
    // pixel state and the cell whose first pixel entered last
    long pix_row = 0;
    int pix_x = 0;
    long started_row = -1;
    int started_cell = -1;
    uint64_t seed_cycle = 0;
    long seed_row = -1;
    int seed_cell = -1;
    bool reset_done = reset_row < 0;

    auto check_mesh = [&](void) {
      if (dut->o_mesh_valid) {
        if (mesh_expect.empty() || mesh_expect.front().due != cycle) {
          fail("unexpected mesh evaluator output");
        } else {
          const MeshExpect& e = mesh_expect.front();
          bool good = dut->o_mesh_ok == e.proj.ok && (int)dut->o_mesh_code == e.code &&
                      (int)dut->o_mesh_x == e.x && (int)dut->o_mesh_y == e.y &&
                      (int)dut->o_mesh_tag == e.tag && sext(dut->o_mesh_w, 48) == e.proj.w;
          if (e.proj.ok)
            good = good && sext(dut->o_mesh_u, 24) == e.proj.u &&
                   sext(dut->o_mesh_v, 24) == e.proj.v && dut->o_mesh_u_guard == e.proj.u_guard &&
                   dut->o_mesh_v_guard == e.proj.v_guard;
          else
            good = good && dut->o_mesh_u == 0 && dut->o_mesh_v == 0 && !dut->o_mesh_u_guard &&
                   !dut->o_mesh_v_guard;
          if (!good) {
            char text[256];
            std::snprintf(text, sizeof text,
                          "mesh x %d y %d code %d: ok %d/%d u %lld/%d v %lld/%d w %lld/%lld", e.x,
                          e.y, e.code, dut->o_mesh_ok, e.proj.ok,
                          (long long)sext(dut->o_mesh_u, 24), e.proj.u,
                          (long long)sext(dut->o_mesh_v, 24), e.proj.v,
                          (long long)sext(dut->o_mesh_w, 48), (long long)e.proj.w);
            fail(text);
          } else {
            passed++;
            mesh_passed++;
          }
          if (dut->o_mesh_ok && e.proj.ok) {
            const double u = sext(dut->o_mesh_u, 24) / 256.0;
            const double exact = (double)e.proj.x_hom / 268435456.0 /
                                 ((double)e.proj.w_hom / 17592186044416.0);
            mesh_err_exact = std::max(mesh_err_exact, std::fabs(u - exact));
            if (e.has_truth) {
              const double v = sext(dut->o_mesh_v, 24) / 256.0;
              mesh_err_truth = std::max(mesh_err_truth, std::fabs(u - e.truth_u));
              mesh_err_truth = std::max(mesh_err_truth, std::fabs(v - e.truth_v));
              mesh_points++;
            }
          }
          mesh_expect.pop_front();
        }
      }
      if (!mesh_expect.empty() && mesh_expect.front().due < cycle) {
        fail("mesh evaluator output missing");
        mesh_expect.pop_front();
      }
      if (lockstep && (dut->o_valid || dut->o_mesh_valid)) {
        const bool equal =
            dut->o_valid == dut->o_mesh_valid && dut->o_ok == dut->o_mesh_ok &&
            dut->o_u == dut->o_mesh_u && dut->o_v == dut->o_mesh_v &&
            dut->o_u_guard == dut->o_mesh_u_guard && dut->o_v_guard == dut->o_mesh_v_guard &&
            dut->o_w == dut->o_mesh_w && dut->o_code == dut->o_mesh_code &&
            dut->o_x == dut->o_mesh_x && dut->o_y == dut->o_mesh_y && dut->o_tag == dut->o_mesh_tag;
        if (!equal) {
          fail("mesh use differs from forward use at integer positions");
        } else {
          passed++;
          lockstep_equal++;
        }
      }
    };

    while (pix_row < total || !mesh_expect.empty() || !expect.empty()) {
      if (!reset_done && pix_row == reset_row && pix_x > rows[pix_row].row.width / 2) {
        reset_done = true;
        std::printf("mesh reset in mid-row at cycle %llu, x %d\n", (unsigned long long)cycle,
                    pix_x);
        dut->i_mesh_row_valid = 0;
        dut->i_mesh_valid = 0;
        dut->i_seed_valid = 0;
        dut->i_cell_first = 0;
        reset(3);
        mesh_expect.clear();
        // start again with the announcement of the next row
        pix_row++;
        pix_x = 0;
        item_row = pix_row;
        item_cell = -1;
        restart = true;
        started_row = -1;
        seed_row = -1;
      }
      dut->i_row_valid = 0;
      dut->i_valid = 0;
      dut->i_mesh_row_valid = 0;
      dut->i_mesh_valid = 0;
      dut->i_seed_valid = 0;
      dut->i_cell_first = 0;

      // pixel
      if (pix_row < total) {
        const MeshRow& m = rows[pix_row];
        const int cell = pix_x / 32;
        const bool cell_first = pix_x % 32 == 0;
        bool allowed = true;
        if (cell_first) {
          allowed = seed_row == pix_row && seed_cell == cell &&
                    cycle >= seed_cycle + PROJ_CELL_SETUP;
          if (allowed && cycle == seed_cycle + PROJ_CELL_SETUP) tight_cells++;
        }
        const double gap = (pix_row % 3 == 0) ? 0.0 : 0.2;
        if (allowed && mesh_unit(mesh_rng) >= gap) {
          const int code = (mesh_rng() % 16 == 0) ? 0 : (int)(mesh_rng() % (1 << DEPTH_BITS));
          const int tag = (int)(mesh_rng() % 256);
          const Seed& seed = m.seeds[cell];
          const int fx = pix_x % 32;
          const int64_t px = (int64_t)seed.x + (int64_t)fx * seed.dx;
          const int64_t py = (int64_t)seed.y + (int64_t)fx * seed.dy;
          dut->i_mesh_valid = 1;
          dut->i_cell_first = cell_first;
          dut->i_x = pix_x;
          dut->i_code = code;
          dut->i_tag = tag;
          MeshExpect e{};
          e.due = cycle + PROJ_LAT;
          e.proj = project_mesh(m.row.map, px, py, code);
          e.x = pix_x;
          e.y = m.row.y;
          e.code = code;
          e.tag = tag;
          const double pxd = std::ldexp((double)px, -MESH_FRAC);
          const double pyd = std::ldexp((double)py, -MESH_FRAC);
          e.has_truth = m.row.has_truth && pxd >= 0 && pxd < m.row.width && pyd >= 0 &&
                        pyd < m.height;
          if (e.has_truth) {
            double h[3];
            for (int i = 0; i < 3; i++)
              h[i] = (m.row.truth.h0.m[i][0] + code * m.row.truth.h1.m[i][0]) * pxd +
                     (m.row.truth.h0.m[i][1] + code * m.row.truth.h1.m[i][1]) * pyd +
                     (m.row.truth.h0.m[i][2] + code * m.row.truth.h1.m[i][2]);
            e.truth_u = h[0] / h[2];
            e.truth_v = h[1] / h[2];
          }
          mesh_expect.push_back(e);
          if (lockstep) {
            // the integer position of the forward use, checked against its own model
            const Proj direct = project(m.row.map, pix_x, m.row.y, code);
            if (direct.ok != e.proj.ok || direct.u != e.proj.u || direct.v != e.proj.v ||
                direct.w != e.proj.w || direct.u_guard != e.proj.u_guard ||
                direct.v_guard != e.proj.v_guard || direct.x_hom != e.proj.x_hom ||
                direct.w_hom != e.proj.w_hom) {
              fail("mesh model differs from the forward model at an integer position");
            }
            dut->i_valid = 1;
            Expect f{};
            f.due = cycle + PROJ_LAT;
            f.proj = direct;
            f.x = pix_x;
            f.y = m.row.y;
            f.code = code;
            f.tag = tag;
            f.has_truth = false;
            expect.push_back(f);
          }
          if (cell_first) {
            started_row = pix_row;
            started_cell = cell;
          }
          if (++pix_x == m.row.width) {
            pix_row++;
            pix_x = 0;
          }
        }
      }

      // announcement or seed, possibly in the cycle of a cell's first pixel
      if (item_row < total) {
        const MeshRow& m = rows[item_row];
        bool allowed;
        if (item_cell < 0) {
          allowed = restart || (started_row == item_row - 1 &&
                                started_cell == rows[item_row - 1].row.width / 32 - 1);
        } else {
          allowed = cycle > item_cycle &&
                    (item_cell == 0 || (started_row == item_row && started_cell == item_cell - 1));
        }
        const double hold = (item_row % 4 == 1) ? 0.0 : 0.4;
        if (allowed && mesh_unit(mesh_rng) >= hold) {
          if (item_cell < 0) {
            set_map(dut->i_map, m.row.map);
            dut->i_row_y = m.row.y;
            dut->i_mesh_row_valid = 1;
            dut->i_row_valid = lockstep;
            restart = false;
          } else {
            set_seed(m.seeds[item_cell]);
            dut->i_seed_valid = 1;
            seed_cycle = cycle;
            seed_row = item_row;
            seed_cell = item_cell;
          }
          item_cycle = cycle;
          if (++item_cell == m.row.width / 32) {
            item_row++;
            item_cell = -1;
          }
        } else if (mesh_unit(mesh_rng) < 0.3) {
          // the map and the seed are sampled only when given
          for (int w = 0; w < (int)(sizeof(dut->i_map) / sizeof(dut->i_map[0])); w++)
            dut->i_map[w] = (uint32_t)mesh_rng();
          for (int w = 0; w < (int)(sizeof(dut->i_seed) / sizeof(dut->i_seed[0])); w++)
            dut->i_seed[w] = (uint32_t)mesh_rng();
        }
      }

      tick();
      check_mesh();
      if (lockstep) check_outputs();
      if (cycle > 20000000) {
        fail("mesh watchdog");
        break;
      }
    }
    for (int i = 0; i < PROJ_LAT + 4; i++) {
      dut->i_row_valid = 0;
      dut->i_valid = 0;
      dut->i_mesh_row_valid = 0;
      dut->i_mesh_valid = 0;
      dut->i_seed_valid = 0;
      tick();
      check_mesh();
      if (lockstep) check_outputs();
    }
  };

  run_mesh_session(true, 100, -1);
  std::printf("mesh lockstep: %ld outputs equal to the forward use at integer positions\n",
              lockstep_equal);
  if (lockstep_equal < 5000) fail("too few lockstep outputs");
  run_mesh_session(false, 160, 80);
  std::printf("mesh: %ld outputs checked, %ld cells started %d cycles after their seed, "
              "%ld points from camera maps, max |u - X/W| %.6f px, "
              "max error against the double model %.6f px\n",
              mesh_passed, tight_cells, PROJ_CELL_SETUP, mesh_points, mesh_err_exact,
              mesh_err_truth);
  if (tight_cells == 0) fail("no cell started at the seed deadline");
  if (mesh_points < 1000) fail("too few mesh accuracy points");
  if (mesh_err_exact >= 1.0 / 32 || mesh_err_truth >= 1.0 / 32) {
    fail("mesh position error not below 1/32 pixel");
  } else {
    passed++;
  }

  dut->final();
  delete dut;
  std::printf("fwd proj: %ld passed, %ld failed\n", passed, failed);
  return failed ? 1 : 0;
}
