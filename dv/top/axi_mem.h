// ============================================================================
// axi_mem.h : AXI4 memory model for the read and write masters
// ============================================================================
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <set>
#include <vector>

#include "plane_tracker.h"
#include "tb_common.h"

// ----------------------------------------------------------------------------
// Pin-level views, sampled before the clock edge
// ----------------------------------------------------------------------------
struct ReadPins {
  bool arvalid = false;
  uint32_t arid = 0;
  uint64_t araddr = 0;
  uint32_t arlen = 0, arsize = 0, arburst = 0;
  bool rready = false;
};

struct ReadDrive {
  bool arready = false;
  bool rvalid = false;
  uint32_t rid = 0;
  uint32_t rdata[8] = {0};
  uint32_t rresp = 0;
  bool rlast = false;
};

struct WritePins {
  bool awvalid = false;
  uint32_t awid = 0;
  uint64_t awaddr = 0;
  uint32_t awlen = 0, awsize = 0, awburst = 0;
  bool wvalid = false;
  uint32_t wdata[8] = {0};
  uint32_t wstrb = 0;
  bool wlast = false;
  bool bready = false;
};

struct WriteDrive {
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  uint32_t bid = 0;
  uint32_t bresp = 0;
};

struct MemConfig {
  uint32_t latency_min = 200;
  uint32_t latency_max = 600;
  double arready_rate = 0.8;
  double rvalid_gap = 0.2;
  double beat_switch = 0.3;      // chance of moving to another ready burst between beats
  double write_stall = 0.3;      // AWREADY, WREADY and BVALID backpressure
  uint32_t write_resp_min = 20;  // cycles from the last beat to the response
  uint32_t write_resp_max = 120;
  int max_reads = 32;
};

struct MemStats {
  uint64_t read_bursts = 0, read_beats = 0, read_errors = 0;
  uint64_t write_bursts = 0, write_beats = 0, write_errors = 0;
  uint64_t read_bytes_outside = 0, write_bytes_outside = 0, early_reads = 0;
  uint64_t mesh_bursts = 0, mesh_errors = 0;
  uint64_t pose_bursts = 0, pose_errors = 0;
};

class AxiMemory {
public:
  MemConfig config;
  MemStats stats;
  std::set<BurstKey> read_errors;   // chosen read bursts answered with SLVERR
  std::set<BurstKey> write_errors;  // chosen write bursts answered with SLVERR
  std::vector<int> read_errors_per_slot, write_errors_per_slot;
  std::function<void(const ByteOwner&)> on_read;  // first byte of every accepted read burst

  AxiMemory(PlaneTracker& tracker, Random& random) : tracker(tracker), random(random) {}

  void reset();
  void drive(ReadDrive& read, WriteDrive& write);                     // outputs for the coming edge
  void sample(const ReadPins& read, const WritePins& write, uint64_t cycle);  // handshakes at the edge
  int reads_outstanding() const { return int(bursts.size()); }
  bool quiet() const { return bursts.empty() && aw_queue.empty() && w_queue.empty() && b_queue.empty(); }

private:
  struct ReadBurst {
    uint32_t id;
    uint64_t addr;
    uint32_t beats;
    uint32_t sent = 0;
    uint64_t ready_cycle;
    int error_beat = -1;
    std::vector<uint8_t> data;
  };
  struct WriteBurst {
    uint64_t addr;
    uint32_t beats;
    uint32_t received = 0;
    bool error = false;
    int slot = -1;
  };
  struct WriteResponse {
    uint64_t ready_cycle;
    uint32_t resp;
  };

  PlaneTracker& tracker;
  Random& random;
  std::vector<ReadBurst> bursts;
  std::vector<int> eligible;  // bursts past their latency, kept to avoid an allocation per cycle
  int current = -1;  // burst whose beat is on the R channel
  std::deque<WriteBurst> aw_queue;
  std::deque<std::vector<uint8_t>> w_queue;  // beats that arrived ahead of their address
  std::deque<bool> w_last_queue;
  std::deque<WriteResponse> b_queue;

  ReadDrive read_out;
  WriteDrive write_out;
  ReadPins last_read;
  WritePins last_write;
  bool last_valid = false;
  bool last_arready = false, last_awready = false, last_wready = false;
  uint64_t cycle = 0;

  void accept_read(const ReadPins& pins);
  void accept_write_address(const WritePins& pins);
  void accept_write_beat(const std::vector<uint8_t>& beat, bool last);
  void check_stable(const ReadPins& read, const WritePins& write);
  void check_burst(const char* channel, uint64_t addr, uint32_t len, uint32_t size, uint32_t burst);
};
