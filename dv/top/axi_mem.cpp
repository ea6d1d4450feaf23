// ============================================================================
// axi_mem.cpp : AXI4 memory model for the read and write masters
// ============================================================================
#include "axi_mem.h"

#include <algorithm>
#include <cstring>

constexpr uint32_t RESP_OKAY = 0;
constexpr uint32_t RESP_SLVERR = 2;
constexpr uint32_t BURST_INCR = 1;
constexpr uint32_t SIZE_32B = 5;
constexpr int BEAT_BYTES = 32;

static void check_burst(const char* channel, uint64_t addr, uint32_t len, uint32_t size, uint32_t burst) {
  if (size != SIZE_32B) TB_ERROR("AXI %s: size %u, expected 5", channel, size);
  if (burst != BURST_INCR) TB_ERROR("AXI %s: burst type %u, expected INCR", channel, burst);
  if (addr % BEAT_BYTES) TB_ERROR("AXI %s: address 0x%llx not beat aligned", channel, (unsigned long long)addr);
  if ((addr % 256) + uint64_t(len + 1) * BEAT_BYTES > 256)
    TB_ERROR("AXI %s: burst at 0x%llx of %u beats crosses a 256-byte boundary", channel, (unsigned long long)addr,
             len + 1);
}

// ----------------------------------------------------------------------------
// Read port
// ----------------------------------------------------------------------------
void ReadPort::reset() {
  bursts.clear();
  current = -1;
  out = ReadDrive();
  last = ReadPins();
  last_valid = false;
}

void ReadPort::drive(ReadDrive& read, uint64_t cycle) {
  out.arready = random.chance(config.arready_rate) && !config.hold_arready;

  // a beat on R stays until taken
  if (!out.rvalid && !random.chance(config.rvalid_gap)) {
    eligible.clear();
    for (int i = 0; i < int(bursts.size()); i++)
      if (bursts[i].ready_cycle <= cycle) eligible.push_back(i);
    int pick = -1;
    bool keep = current >= 0 && current < int(bursts.size()) && bursts[current].sent > 0;
    if (keep && !random.chance(config.beat_switch)) pick = current;
    else if (!eligible.empty()) pick = eligible[random.range(0, uint32_t(eligible.size() - 1))];
    if (pick >= 0) {
      Burst& b = bursts[pick];
      current = pick;
      out.rvalid = true;
      out.rid = b.id;
      std::memcpy(out.rdata, &b.data[size_t(b.sent) * BEAT_BYTES], BEAT_BYTES);
      out.rresp = (int(b.sent) == b.error_beat) ? RESP_SLVERR : RESP_OKAY;
      out.rlast = b.sent + 1 == b.beats;
    }
  }
  read = out;
}

void ReadPort::check_stable(const ReadPins& read) const {
  if (!last_valid) return;
  if (last.arvalid && !last_arready &&
      (!read.arvalid || read.arid != last.arid || read.araddr != last.araddr || read.arlen != last.arlen ||
       read.arsize != last.arsize || read.arburst != last.arburst))
    TB_ERROR("AXI %s: request dropped or changed while waiting for ARREADY", channel);
}

ReadPort::Burst& ReadPort::accept(const ReadPins& pins, uint64_t cycle) {
  check_burst(channel, pins.araddr, pins.arlen, pins.arsize, pins.arburst);
  if (int(bursts.size()) >= config.max_reads)
    TB_ERROR("AXI %s: more than %d reads outstanding", channel, config.max_reads);
  if (pins.arid >= uint32_t(config.max_reads)) TB_ERROR("AXI %s: ARID %u out of range", channel, pins.arid);
  for (const Burst& b : bursts)
    if (b.id == pins.arid) TB_ERROR("AXI %s: ARID %u reused while its burst is outstanding", channel, pins.arid);

  Burst burst;
  burst.id = pins.arid;
  burst.addr = pins.araddr;
  burst.beats = pins.arlen + 1;
  burst.ready_cycle = cycle + random.range(config.latency_min, config.latency_max);
  burst.data.assign(size_t(burst.beats) * BEAT_BYTES, 0);
  bursts.push_back(std::move(burst));
  return bursts.back();
}

int ReadPort::outstanding(int slot) const {
  int count = 0;
  for (const Burst& b : bursts) count += std::get<0>(b.key) == slot;
  return count;
}

void ReadPort::fail(Burst& burst) { burst.error_beat = int(random.range(0, burst.beats - 1)); }

bool ReadPort::take_beat(const ReadPins& read) {
  if (!out.rvalid || !read.rready) return false;
  Burst& b = bursts[current];
  b.sent++;
  out.rvalid = false;
  if (b.sent == b.beats) {
    if (on_last) on_last(b);
    bursts.erase(bursts.begin() + current);
    current = -1;
  }
  return true;
}

void ReadPort::end_cycle(const ReadPins& read) {
  last = read;
  last_arready = out.arready;
  last_valid = true;
}

// ----------------------------------------------------------------------------
// Reset
// ----------------------------------------------------------------------------
void AxiMemory::reset() {
  port.reset();
  history.reset();
  aw_queue.clear();
  w_queue.clear();
  w_last_queue.clear();
  b_queue.clear();
  write_out = WriteDrive();
  last_write = WritePins();
  last_valid = false;
}

// ----------------------------------------------------------------------------
// Outputs for the coming edge
// ----------------------------------------------------------------------------
void AxiMemory::drive(ReadDrive& read, WriteDrive& write) {
  port.drive(read, cycle);

  // write channel backpressure
  write_out.awready = !random.chance(config.write_stall) && !config.hold_awready;
  write_out.wready = !random.chance(config.write_stall) && !config.hold_wready;
  if (!write_out.bvalid && !b_queue.empty() && b_queue.front().ready_cycle <= cycle &&
      !random.chance(config.write_stall)) {
    write_out.bvalid = true;
    write_out.bid = 0;
    write_out.bresp = b_queue.front().resp;
  }

  write = write_out;
}

void AxiMemory::drive_history(ReadDrive& read) {
  if (!history_enabled) {
    read = ReadDrive();
    return;
  }
  history.drive(read, cycle);
}

// ----------------------------------------------------------------------------
// Handshakes at the edge
// ----------------------------------------------------------------------------
void AxiMemory::sample(const ReadPins& read, const WritePins& write, uint64_t now) {
  cycle = now;
  port.check_stable(read);
  check_stable(write);

  if (port.request(read)) accept_read(read);
  if (port.take_beat(read)) stats.read_beats++;

  if (write.awvalid && write_out.awready) accept_write_address(write);
  if (write.wvalid && write_out.wready) {
    if (write.wstrb != 0xFFFFFFFFu) TB_ERROR("AXI W: WSTRB 0x%08x is not all ones", write.wstrb);
    std::vector<uint8_t> beat(BEAT_BYTES);
    std::memcpy(beat.data(), write.wdata, BEAT_BYTES);
    w_queue.push_back(beat);
    w_last_queue.push_back(write.wlast);
  }
  while (!aw_queue.empty() && !w_queue.empty()) {
    accept_write_beat(w_queue.front(), w_last_queue.front());
    w_queue.pop_front();
    w_last_queue.pop_front();
  }

  if (write_out.bvalid && write.bready) {
    write_out.bvalid = false;
    b_queue.pop_front();
  }

  port.end_cycle(read);
  last_write = write;
  last_awready = write_out.awready;
  last_wready = write_out.wready;
  last_valid = true;
}

void AxiMemory::sample_history(const ReadPins& read, uint64_t now) {
  if (!history_enabled) return;
  cycle = now;
  history.check_stable(read);
  if (history.request(read)) accept_history_read(read);
  if (history.take_beat(read)) stats.history_beats++;
  history.end_cycle(read);
}

void AxiMemory::check_stable(const WritePins& write) {
  if (!last_valid) return;
  const WritePins& lw = last_write;
  if (lw.awvalid && !last_awready &&
      (!write.awvalid || write.awid != lw.awid || write.awaddr != lw.awaddr || write.awlen != lw.awlen ||
       write.awsize != lw.awsize || write.awburst != lw.awburst))
    TB_ERROR("AXI AW: request dropped or changed while waiting for AWREADY");
  if (lw.wvalid && !last_wready &&
      (!write.wvalid || std::memcmp(write.wdata, lw.wdata, BEAT_BYTES) || write.wstrb != lw.wstrb ||
       write.wlast != lw.wlast))
    TB_ERROR("AXI W: beat dropped or changed while waiting for WREADY");
}

// ----------------------------------------------------------------------------
// Read requests
// ----------------------------------------------------------------------------
void AxiMemory::accept_read(const ReadPins& pins) {
  ReadPort::Burst& burst = port.accept(pins, cycle);

  bool outside = false, early = false;
  ByteOwner first;
  for (size_t i = 0; i < burst.data.size(); i++) {
    ByteOwner owner;
    uint8_t data = 0;
    if (!tracker.read_byte(pins.araddr + i, owner, data)) {
      outside = true;
      stats.read_bytes_outside++;
      continue;
    }
    if (first.slot < 0) first = owner;
    burst.data[i] = data;
    if (!tracker.ready(owner)) early = true;
  }
  if (outside)
    TB_ERROR("AXI AR: burst at 0x%llx (%u beats) reads outside the reference and mesh planes",
             (unsigned long long)pins.araddr, burst.beats);
  if (early) {
    stats.early_reads++;
    TB_ERROR("AXI AR: burst at 0x%llx (job %d %s row %d) read before its row is ready",
             (unsigned long long)pins.araddr, first.slot, plane_name(first.plane), first.row);
  }
  const BurstKey key(first.slot, first.plane, first.row, first.column / 256);
  if (first.slot >= 0) burst.key = key;
  auto timed = first.slot >= 0 ? timed_reads.find(key) : timed_reads.end();
  if (timed != timed_reads.end()) {
    burst.ready_cycle = cycle + timed->second.latency;
    timed->second.accepted = cycle;
    timed->second.seen = true;
  }
  if (first.slot >= 0 && read_errors.count(key)) {
    port.fail(burst);
    stats.read_errors++;
    if (int(read_errors_per_slot.size()) <= first.slot) read_errors_per_slot.resize(first.slot + 1, 0);
    read_errors_per_slot[first.slot]++;
  }
  if (first.slot >= 0 && plane_is_mesh(first.plane)) {
    stats.mesh_bursts++;
    if (burst.error_beat >= 0) stats.mesh_errors++;
  }

  // A pose burst is one whole 256-byte chunk of its table, or the table's end.
  if (first.slot >= 0 && plane_is_pose(first.plane)) {
    stats.pose_bursts++;
    if (burst.error_beat >= 0) stats.pose_errors++;
    const int table_bytes = tracker.job(first.slot)->row_bytes(first.plane);
    const uint32_t beats = uint32_t(std::min(256, table_bytes - first.column / 256 * 256) / BEAT_BYTES);
    if (first.column % 256 || burst.beats != beats)
      TB_ERROR("AXI AR: pose burst of job %d %s at byte %d has %u beats, expected a chunk start and %u beats",
               first.slot, plane_name(first.plane), first.column, burst.beats, beats);
  }
  if (on_read && first.slot >= 0) on_read(first);
  stats.read_bursts++;
}

// ----------------------------------------------------------------------------
// History reads
// ----------------------------------------------------------------------------
uint8_t* AxiMemory::written_byte(uint64_t addr) {
  std::vector<uint8_t>& page = pages[addr >> 12];
  if (page.empty()) page.assign(4096, 0);
  return &page[addr & 4095];
}

uint8_t AxiMemory::history_byte(uint64_t addr) const {
  auto page = pages.find(addr >> 12);
  return page == pages.end() ? 0 : page->second[addr & 4095];
}

// Each byte is the oldest data that a pending write still holds for it, so
// a read ahead of a write response never sees that write.
void AxiMemory::accept_history_read(const ReadPins& pins) {
  ReadPort::Burst& burst = history.accept(pins, cycle);
  bool stale = false;
  for (size_t i = 0; i < burst.data.size(); i++) {
    const uint64_t addr = pins.araddr + i;
    uint8_t data = history_byte(addr);
    bool pending = false;
    for (const WriteResponse& r : b_queue)
      if (addr >= r.addr && addr < r.addr + r.old.size()) {
        data = r.old[addr - r.addr];
        pending = true;
        break;
      }
    if (!pending && !aw_queue.empty()) {
      const WriteBurst& w = aw_queue.front();
      if (addr >= w.addr && addr < w.addr + w.old.size()) {
        data = w.old[addr - w.addr];
        pending = true;
      }
    }
    stale = stale || pending;
    if (pages.find(addr >> 12) == pages.end() && !pending) stats.unwritten_bytes++;
    burst.data[i] = data;
  }
  if (stale) stats.stale_reads++;
  if (history_read_errors.count(pins.araddr & ~uint64_t(255))) {
    history.fail(burst);
    stats.history_errors++;
  }
  stats.history_bursts++;
}

// ----------------------------------------------------------------------------
// Write requests
// ----------------------------------------------------------------------------
void AxiMemory::accept_write_address(const WritePins& pins) {
  check_burst("AW", pins.awaddr, pins.awlen, pins.awsize, pins.awburst);
  if (pins.awid != 0) TB_ERROR("AXI AW: AWID %u, expected 0", pins.awid);
  WriteBurst burst;
  burst.addr = pins.awaddr;
  burst.beats = pins.awlen + 1;
  aw_queue.push_back(burst);
  stats.write_bursts++;
}

void AxiMemory::accept_write_beat(const std::vector<uint8_t>& beat, bool last) {
  WriteBurst& b = aw_queue.front();
  bool expect_last = b.received + 1 == b.beats;
  if (last != expect_last)
    TB_ERROR("AXI W: WLAST %d on beat %u of a %u-beat burst at 0x%llx", int(last), b.received, b.beats,
             (unsigned long long)b.addr);

  uint64_t addr = b.addr + uint64_t(b.received) * BEAT_BYTES;
  if (history_enabled)
    for (int i = 0; i < BEAT_BYTES; i++) {
      uint8_t* byte = written_byte(addr + i);
      b.old.push_back(*byte);
      *byte = beat[i];
    }
  bool outside = false;
  for (int i = 0; i < BEAT_BYTES; i++) {
    ByteOwner owner;
    if (!tracker.write_byte(addr + i, beat[i], owner)) {
      outside = true;
      stats.write_bytes_outside++;
      continue;
    }
    if (b.slot < 0) {
      b.slot = owner.slot;
      b.error = write_errors.count(BurstKey(owner.slot, owner.plane, owner.row, owner.column / 256)) != 0;
    }
  }
  if (outside) TB_ERROR("AXI W: beat at 0x%llx writes outside the eye planes", (unsigned long long)addr);
  stats.write_beats++;
  b.received++;

  if (b.received == b.beats) {
    WriteResponse response;
    response.ready_cycle = cycle + random.range(config.write_resp_min, config.write_resp_max);
    response.resp = b.error ? RESP_SLVERR : RESP_OKAY;
    response.addr = b.addr;
    response.old = std::move(b.old);
    if (b.error) {
      stats.write_errors++;
      if (int(write_errors_per_slot.size()) <= b.slot) write_errors_per_slot.resize(b.slot + 1, 0);
      write_errors_per_slot[b.slot]++;
    }
    b_queue.push_back(response);
    aw_queue.pop_front();
  }
}
