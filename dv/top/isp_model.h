// ============================================================================
// isp_model.h : frame-start and row-done pulses of both references
// ============================================================================
#pragma once

#include <algorithm>
#include <cstdint>
#include <functional>
#include <vector>

#include "tb_common.h"

struct IspFrame {
  int height = 0;
  uint32_t delay = 0;  // cycles after the previous frame's last row, or after the gate opens
  uint32_t pace = 1;   // cycles per row, 1 delivers every row at once
};

class IspModel {
public:
  uint32_t skew = 0;                  // reference 1 runs this many cycles behind reference 0
  std::function<bool(int)> may_start;  // gate on the start of a frame of the plan
  uint64_t orphan_rows = 0;            // row pulses of frames cut by a block reset

  IspModel() { plan_reset(); }

  // New plan of frames, numbered from 0 as the block counts them after its reset.
  void plan_reset() {
    frames.clear();
    for (int r = 0; r < 2; r++) {
      Ref& ref = refs[r];
      ref.next_frame = 0;
      ref.started = false;
      ref.current = 0;
      ref.rows = 0;
      ref.row_done.clear();
      ref.gate_cycle = UINT64_MAX;
    }
  }

  void add_frame(const IspFrame& frame) { frames.push_back(frame); }
  int planned() const { return int(frames.size()); }

  // One cycle: pulses to drive in this cycle
  void step(uint64_t cycle, bool start[2], bool row[2]) {
    for (int r = 0; r < 2; r++) {
      Ref& ref = refs[r];
      start[r] = row[r] = false;
      if (ref.in_frame) {
        if (cycle >= ref.next_event) {
          row[r] = true;
          if (!ref.orphan) {
            ref.row_done[ref.frame].push_back(cycle);
            if (ref.started) ref.rows++;
          } else {
            orphan_rows++;
          }
          if (++ref.sent == ref.height) {
            ref.in_frame = false;
            ref.orphan = false;
            ref.last_end = cycle;
            ref.gate_cycle = UINT64_MAX;
          } else {
            ref.next_event = cycle + ref.pace;
          }
        }
        continue;
      }

      if (ref.next_frame >= int(frames.size())) continue;
      const IspFrame& f = frames[ref.next_frame];
      if (ref.gate_cycle == UINT64_MAX) {
        if (may_start && !may_start(ref.next_frame)) continue;
        ref.gate_cycle = std::max(cycle, ref.last_end + 1);
      }
      if (cycle < ref.gate_cycle + f.delay + (r ? skew : 0)) continue;

      start[r] = true;
      if (ref.started) ref.current++;
      ref.started = true;
      ref.rows = 0;
      ref.frame = ref.next_frame++;
      ref.row_done.resize(ref.frame + 1);
      ref.in_frame = true;
      ref.height = f.height;
      ref.pace = f.pace;
      ref.sent = 0;
      ref.next_event = cycle + f.pace;
    }
  }

  // The block was reset: the frame in progress runs to its end unseen, later frames follow a new plan.
  void block_reset() {
    for (int r = 0; r < 2; r++) {
      if (refs[r].in_frame) refs[r].orphan = true;
      refs[r].gate_cycle = UINT64_MAX;
    }
    plan_reset();
  }

  // A row may be read once the ISP is past the frame, or has finished more than that row of it.
  bool row_ready(int r, int frame, int luma_row) const {
    const Ref& ref = refs[r];
    if (!ref.started) return false;
    if (ref.current > frame) return true;
    return ref.current == frame && ref.rows > luma_row;
  }

  // Cycle of the row-done pulse, or 0 if not yet issued
  uint64_t row_done_cycle(int r, int frame, int row) const {
    const Ref& ref = refs[r];
    if (frame >= int(ref.row_done.size()) || row >= int(ref.row_done[frame].size())) return 0;
    return ref.row_done[frame][row];
  }

private:
  struct Ref {
    int next_frame = 0;
    bool in_frame = false, orphan = false;
    int frame = 0, height = 0, sent = 0;
    uint32_t pace = 1;
    uint64_t next_event = 0, last_end = 0, gate_cycle = UINT64_MAX;
    bool started = false;
    int current = 0, rows = 0;
    std::vector<std::vector<uint64_t>> row_done;
  };
  std::vector<IspFrame> frames;
  Ref refs[2];
};
