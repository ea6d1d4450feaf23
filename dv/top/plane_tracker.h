// ============================================================================
// plane_tracker.h : byte ownership of reference and eye planes
// ============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <set>
#include <tuple>
#include <vector>

#include "case_data.h"

// One byte of a plane, attributed to the job whose frame it belongs to
struct ByteOwner {
  int slot = -1;  // job position since the last reset
  int plane = -1;
  int row = 0;
  int column = 0;  // byte within the row
};

// Chosen bursts, by job slot, plane, row and 256-byte chunk of the row
using BurstKey = std::tuple<int, int, int, int>;

class PlaneTracker {
public:
  // Row readiness from the ISP model, by reference, job slot and luma row
  std::function<bool(int, int, int)> row_ready;

  // Planted fault of the harness self-checks: the next eye byte is kept with its lowest bit inverted
  bool corrupt_next_eye_byte = false;

  void clear() {
    jobs.clear();
    offsets.clear();
    count.clear();
    written.clear();
    kept_missing.clear();
    live = 0;
  }

  // A job runs at its planes' addresses plus OFFSET, so that repeats of one job stay apart.
  void add_job(const Job* job, uint64_t offset = 0) {
    jobs.push_back(job);
    offsets.push_back(offset);
    count.emplace_back();
    written.emplace_back();
    kept_missing.emplace_back();
    for (int p = 0; p < NUM_PLANES; p++) count.back()[p].assign(size_t(job->plane_rows(p)) * job->row_bytes(p), 0);
    for (int k = 0; k < 4; k++) written.back()[k].assign(job->image[6 + k].size(), 0);
  }

  int num_jobs() const { return int(jobs.size()); }
  int first_live() const { return live; }
  const Job* job(int slot) const { return jobs[slot]; }

  // Retires the oldest live slot. Its byte maps are dropped and only its counts of bytes not
  // accessed exactly once are kept, so that long runs look up an address among a few slots.
  void retire() {
    for (int p = 0; p < NUM_PLANES; p++) {
      kept_missing[live][p] = missing(live, p, p + 1);
      std::vector<uint8_t>().swap(count[live][p]);
    }
    for (auto& plane : written[live]) std::vector<uint8_t>().swap(plane);
    live++;
  }

  // Attributes one read byte: the earliest job covering the address that has not read it yet.
  bool read_byte(uint64_t addr, ByteOwner& owner, uint8_t& data) {
    if (!locate(addr, false, owner)) return false;
    size_t index = size_t(owner.row) * jobs[owner.slot]->row_bytes(owner.plane) + owner.column;
    uint8_t& n = count[owner.slot][owner.plane][index];
    if (n)
      TB_ERROR("%s byte 0x%llx (%s row %d) read twice",
               plane_is_pose(owner.plane) ? "pose table" : plane_is_mesh(owner.plane) ? "mesh" : "reference",
               (unsigned long long)addr, plane_name(owner.plane), owner.row);
    n++;
    data = jobs[owner.slot]->image[owner.plane][index];
    return true;
  }

  bool write_byte(uint64_t addr, uint8_t data, ByteOwner& owner) {
    if (!locate(addr, true, owner)) return false;
    size_t index = size_t(owner.row) * jobs[owner.slot]->row_bytes(owner.plane) + owner.column;
    uint8_t& n = count[owner.slot][owner.plane][index];
    if (n) TB_ERROR("eye byte 0x%llx (%s row %d) written twice", (unsigned long long)addr, plane_name(owner.plane), owner.row);
    n++;
    written[owner.slot][owner.plane - 6][index] = corrupt_next_eye_byte ? data ^ 1 : data;
    corrupt_next_eye_byte = false;
    return true;
  }

  // Mesh and pose table reads wait for no ISP row.
  bool ready(const ByteOwner& owner) const {
    if (plane_is_mesh(owner.plane) || plane_is_pose(owner.plane)) return true;
    int luma_row = plane_is_chroma(owner.plane) ? 2 * owner.row + 1 : owner.row;
    return row_ready(plane_reference(owner.plane), owner.slot, luma_row);
  }

  // Bytes of a job's planes not accessed exactly once
  size_t missing(int slot, int first_plane, int end_plane) const {
    size_t n = 0;
    for (int p = first_plane; p < end_plane; p++) {
      if (slot < live) {
        n += kept_missing[slot][p];
        continue;
      }
      for (uint8_t c : count[slot][p]) n += (c != 1);
    }
    return n;
  }

  const std::vector<uint8_t>& eye_image(int slot, int plane) const { return written[slot][plane - 6]; }

private:
  std::vector<const Job*> jobs;
  std::vector<uint64_t> offsets;
  std::vector<std::array<std::vector<uint8_t>, NUM_PLANES>> count;
  std::vector<std::array<std::vector<uint8_t>, 4>> written;
  std::vector<std::array<size_t, NUM_PLANES>> kept_missing;
  int live = 0;  // slots below are retired

  // Eye planes for writes, reference and mesh planes for reads
  bool locate(uint64_t addr, bool eye, ByteOwner& owner) const {
    ByteOwner last;
    for (int slot = live; slot < int(jobs.size()); slot++) {
      const Job* j = jobs[slot];
      for (int p = 0; p < NUM_PLANES; p++) {
        if (plane_is_eye(p) != eye) continue;
        const PlaneDesc& d = j->plane[p];
        const uint64_t base = d.addr + offsets[slot];
        if (addr < base || d.stride == 0) continue;
        uint64_t offset = addr - base;
        uint64_t row = offset / d.stride;
        uint64_t column = offset % d.stride;
        if (row >= uint64_t(j->plane_rows(p)) || column >= uint64_t(j->row_bytes(p))) continue;
        ByteOwner o{slot, p, int(row), int(column)};
        if (!count[slot][p][row * j->row_bytes(p) + column]) {
          owner = o;
          return true;
        }
        last = o;
      }
    }
    if (last.slot < 0) return false;
    owner = last;
    return true;
  }
};
