// ============================================================================
// axi_mem.h : AXI4 memory model for the read and write masters
// ============================================================================
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <unordered_map>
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
  bool hold_arready = false;  // ready held low while set
  bool hold_awready = false;
  bool hold_wready = false;
};

struct MemStats {
  uint64_t read_bursts = 0, read_beats = 0, read_errors = 0;
  uint64_t write_bursts = 0, write_beats = 0, write_errors = 0;
  uint64_t read_bytes_outside = 0, write_bytes_outside = 0, early_reads = 0;
  uint64_t mesh_bursts = 0, mesh_errors = 0;
  uint64_t pose_bursts = 0, pose_errors = 0;
  uint64_t history_bursts = 0, history_beats = 0, history_errors = 0;
  uint64_t stale_reads = 0, unwritten_bytes = 0;
};

// ----------------------------------------------------------------------------
// One read port: request checks, latency, reordering across IDs
// ----------------------------------------------------------------------------
class ReadPort {
public:
  struct Burst {
    uint32_t id;
    uint64_t addr;
    uint32_t beats;
    uint32_t sent = 0;
    uint64_t ready_cycle;
    int error_beat = -1;
    BurstKey key = BurstKey(-1, -1, -1, -1);  // job, plane, row and chunk of the first byte
    std::vector<uint8_t> data;
  };

  // CHANNEL names the AR channel in messages ("AR" for the first port)
  ReadPort(const char* channel, const MemConfig& config, Random& random)
      : channel(channel), config(config), random(random) {}

  void reset();
  void drive(ReadDrive& read, uint64_t cycle);
  void check_stable(const ReadPins& read) const;
  bool request(const ReadPins& read) const { return read.arvalid && out.arready; }
  Burst& accept(const ReadPins& read, uint64_t cycle);  // data left zero for the caller
  void fail(Burst& burst);                              // answers one random beat with SLVERR
  bool take_beat(const ReadPins& read);                 // true when a beat was taken at the edge
  void end_cycle(const ReadPins& read);
  int outstanding() const { return int(bursts.size()); }
  int outstanding(int slot) const;
  std::function<void(const Burst&)> on_last;  // at the RLAST handshake of every burst

private:
  const char* channel;
  const MemConfig& config;
  Random& random;
  std::vector<Burst> bursts;
  std::vector<int> eligible;  // bursts past their latency, kept to avoid an allocation per cycle
  int current = -1;           // burst whose beat is on the R channel
  ReadDrive out;
  ReadPins last;
  bool last_valid = false, last_arready = false;
};

class AxiMemory {
public:
  MemConfig config;
  MemStats stats;
  std::set<BurstKey> read_errors;   // chosen read bursts answered with SLVERR
  std::set<BurstKey> write_errors;  // chosen write bursts answered with SLVERR
  std::vector<int> read_errors_per_slot, write_errors_per_slot;
  std::function<void(const ByteOwner&)> on_read;  // first byte of every accepted read burst

  // Chosen read bursts answered after a fixed latency, and the cycles of their
  // AR and RLAST handshakes
  struct TimedRead {
    uint32_t latency = 0;
    uint64_t accepted = 0, last = 0;
    bool seen = false, done = false;
  };
  std::map<BurstKey, TimedRead> timed_reads;

  // Second read port for the history streams. It draws from its own random
  // source, so the first port behaves the same with it or without it. While
  // it is enabled every written byte is kept, and a read returns the data that
  // was there before any write whose response has not been sent.
  bool history_enabled = false;
  MemConfig history_config;
  std::set<uint64_t> history_read_errors;  // 256-byte spans answered with SLVERR on that port

  AxiMemory(PlaneTracker& tracker, Random& random, uint64_t history_seed = 0x9e3779b97f4a7c15ull)
      : tracker(tracker), random(random), history_random(history_seed), port("AR", config, random),
        history("history AR", history_config, history_random) {
    port.on_last = [this](const ReadPort::Burst& burst) {
      auto timed = timed_reads.find(burst.key);
      if (timed == timed_reads.end()) return;
      timed->second.last = cycle;
      timed->second.done = true;
    };
  }

  void reset();
  void drive(ReadDrive& read, WriteDrive& write);                     // outputs for the coming edge
  void sample(const ReadPins& read, const WritePins& write, uint64_t cycle);  // handshakes at the edge

  // The history port's outputs and handshakes. Sample it ahead of sample() in
  // each cycle, so that a read accepted at the edge of a write response still
  // reads the old data, as AXI orders it only after the response.
  void drive_history(ReadDrive& read);
  void sample_history(const ReadPins& read, uint64_t cycle);

  int reads_outstanding() const { return port.outstanding(); }
  int reads_outstanding(int slot) const { return port.outstanding(slot); }
  int history_outstanding() const { return history.outstanding(); }
  bool quiet() const {
    return port.outstanding() == 0 && history.outstanding() == 0 && aw_queue.empty() && w_queue.empty() &&
           b_queue.empty();
  }

  // Memory as the history port sees it now, zero where nothing was written
  uint8_t history_byte(uint64_t addr) const;

private:
  struct WriteBurst {
    uint64_t addr;
    uint32_t beats;
    uint32_t received = 0;
    bool error = false;
    int slot = -1;
    std::vector<uint8_t> old;  // bytes before this burst, kept for the history port
  };
  struct WriteResponse {
    uint64_t ready_cycle;
    uint32_t resp;
    uint64_t addr = 0;
    std::vector<uint8_t> old;
  };

  PlaneTracker& tracker;
  Random& random;
  Random history_random;
  ReadPort port;
  ReadPort history;
  std::unordered_map<uint64_t, std::vector<uint8_t>> pages;  // written bytes, 4 KB pages
  std::deque<WriteBurst> aw_queue;
  std::deque<std::vector<uint8_t>> w_queue;  // beats that arrived ahead of their address
  std::deque<bool> w_last_queue;
  std::deque<WriteResponse> b_queue;

  WriteDrive write_out;
  WritePins last_write;
  bool last_valid = false;
  bool last_awready = false, last_wready = false;
  uint64_t cycle = 0;

  void accept_read(const ReadPins& pins);
  void accept_history_read(const ReadPins& pins);
  void accept_write_address(const WritePins& pins);
  void accept_write_beat(const std::vector<uint8_t>& beat, bool last);
  void check_stable(const WritePins& write);
  uint8_t* written_byte(uint64_t addr);
};
