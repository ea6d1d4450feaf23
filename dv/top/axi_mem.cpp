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

void AxiMemory::reset() {
  bursts.clear();
  current = -1;
  aw_queue.clear();
  w_queue.clear();
  w_last_queue.clear();
  b_queue.clear();
  read_out = ReadDrive();
  write_out = WriteDrive();
  last_read = ReadPins();
  last_write = WritePins();
  last_valid = false;
}

// ----------------------------------------------------------------------------
// Outputs for the coming edge
// ----------------------------------------------------------------------------
void AxiMemory::drive(ReadDrive& read, WriteDrive& write) {
  read_out.arready = random.chance(config.arready_rate);

  // a beat on R stays until taken
  if (!read_out.rvalid && !random.chance(config.rvalid_gap)) {
    eligible.clear();
    for (int i = 0; i < int(bursts.size()); i++)
      if (bursts[i].ready_cycle <= cycle) eligible.push_back(i);
    int pick = -1;
    bool keep = current >= 0 && current < int(bursts.size()) && bursts[current].sent > 0;
    if (keep && !random.chance(config.beat_switch)) pick = current;
    else if (!eligible.empty()) pick = eligible[random.range(0, uint32_t(eligible.size() - 1))];
    if (pick >= 0) {
      ReadBurst& b = bursts[pick];
      current = pick;
      read_out.rvalid = true;
      read_out.rid = b.id;
      std::memcpy(read_out.rdata, &b.data[size_t(b.sent) * BEAT_BYTES], BEAT_BYTES);
      read_out.rresp = (int(b.sent) == b.error_beat) ? RESP_SLVERR : RESP_OKAY;
      read_out.rlast = b.sent + 1 == b.beats;
    }
  }

  // write channel backpressure
  write_out.awready = !random.chance(config.write_stall);
  write_out.wready = !random.chance(config.write_stall);
  if (!write_out.bvalid && !b_queue.empty() && b_queue.front().ready_cycle <= cycle &&
      !random.chance(config.write_stall)) {
    write_out.bvalid = true;
    write_out.bid = 0;
    write_out.bresp = b_queue.front().resp;
  }

  read = read_out;
  write = write_out;
}

// ----------------------------------------------------------------------------
// Handshakes at the edge
// ----------------------------------------------------------------------------
void AxiMemory::sample(const ReadPins& read, const WritePins& write, uint64_t now) {
  cycle = now;
  check_stable(read, write);

  if (read.arvalid && read_out.arready) accept_read(read);

  if (read_out.rvalid && read.rready) {
    ReadBurst& b = bursts[current];
    b.sent++;
    stats.read_beats++;
    read_out.rvalid = false;
    if (b.sent == b.beats) {
      bursts.erase(bursts.begin() + current);
      current = -1;
    }
  }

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

  last_read = read;
  last_write = write;
  last_arready = read_out.arready;
  last_awready = write_out.awready;
  last_wready = write_out.wready;
  last_valid = true;
}

void AxiMemory::check_burst(const char* channel, uint64_t addr, uint32_t len, uint32_t size, uint32_t burst) {
  if (size != SIZE_32B) TB_ERROR("AXI %s: size %u, expected 5", channel, size);
  if (burst != BURST_INCR) TB_ERROR("AXI %s: burst type %u, expected INCR", channel, burst);
  if (addr % BEAT_BYTES) TB_ERROR("AXI %s: address 0x%llx not beat aligned", channel, (unsigned long long)addr);
  if ((addr % 256) + uint64_t(len + 1) * BEAT_BYTES > 256)
    TB_ERROR("AXI %s: burst at 0x%llx of %u beats crosses a 256-byte boundary", channel, (unsigned long long)addr,
             len + 1);
}

void AxiMemory::check_stable(const ReadPins& read, const WritePins& write) {
  if (!last_valid) return;
  const ReadPins& lr = last_read;
  const WritePins& lw = last_write;
  if (lr.arvalid && !last_arready &&
      (!read.arvalid || read.arid != lr.arid || read.araddr != lr.araddr || read.arlen != lr.arlen ||
       read.arsize != lr.arsize || read.arburst != lr.arburst))
    TB_ERROR("AXI AR: request dropped or changed while waiting for ARREADY");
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
  check_burst("AR", pins.araddr, pins.arlen, pins.arsize, pins.arburst);
  if (int(bursts.size()) >= config.max_reads)
    TB_ERROR("AXI AR: more than %d reads outstanding", config.max_reads);
  if (pins.arid >= uint32_t(config.max_reads)) TB_ERROR("AXI AR: ARID %u out of range", pins.arid);
  for (const ReadBurst& b : bursts)
    if (b.id == pins.arid) TB_ERROR("AXI AR: ARID %u reused while its burst is outstanding", pins.arid);

  ReadBurst burst;
  burst.id = pins.arid;
  burst.addr = pins.araddr;
  burst.beats = pins.arlen + 1;
  burst.ready_cycle = cycle + random.range(config.latency_min, config.latency_max);
  burst.data.assign(size_t(burst.beats) * BEAT_BYTES, 0);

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
  if (first.slot >= 0 && read_errors.count(BurstKey(first.slot, first.plane, first.row, first.column / 256))) {
    burst.error_beat = int(random.range(0, burst.beats - 1));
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
  bursts.push_back(std::move(burst));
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
    if (b.error) {
      stats.write_errors++;
      if (int(write_errors_per_slot.size()) <= b.slot) write_errors_per_slot.resize(b.slot + 1, 0);
      write_errors_per_slot[b.slot]++;
    }
    b_queue.push_back(response);
    aw_queue.pop_front();
  }
}
