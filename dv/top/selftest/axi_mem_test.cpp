// ============================================================================
// axi_mem_test.cpp : checks of the memory model's history read port
// ============================================================================
#include <cstdio>
#include <cstring>
#include <map>
#include <string>
#include <vector>

#include "axi_mem.h"
#include "case_data.h"

namespace {

int failures = 0;

void check(bool ok, const char* name, const std::string& text) {
  std::printf("%s axi_mem_%s: %s\n", ok ? "PASS" : "FAIL", name, text.c_str());
  failures += !ok;
}

// Two equal jobs of 64 x 8 pixels, so that the second writes the same
// addresses again
Job small_job() {
  Job job;
  job.width = job.out_width = 64;
  job.height = job.out_height = 8;
  for (int p = 0; p < 10; p++) {
    job.plane[p].addr = 0x100000 + uint64_t(p) * 0x1000;
    job.plane[p].stride = 256;
    job.image[p].assign(size_t(job.plane_rows(p)) * job.row_bytes(p), uint8_t(p * 16 + 1));
  }
  return job;
}

struct Bench {
  Job jobs[2] = {small_job(), small_job()};
  PlaneTracker tracker;
  Random random{5};
  AxiMemory mem{tracker, random};
  uint64_t cycle = 0;
  ReadDrive rd, hd;
  WriteDrive wd;
  ReadPins rp, hp;
  WritePins wp;

  explicit Bench(bool history) {
    tracker.row_ready = [](int, int, int) { return true; };
    for (const Job& job : jobs) tracker.add_job(&job);
    mem.history_enabled = history;
    mem.reset();
  }

  // One clock: outputs, then the pins the master drives, then the edge
  template <typename Master>
  void step(Master master) {
    mem.drive(rd, wd);
    mem.drive_history(hd);
    master();
    mem.sample_history(hp, cycle);
    mem.sample(rp, wp, cycle);
    cycle++;
  }
};

// Writes one four-beat burst of VALUE at ADDR, a whole eye row, with BREADY
// as the caller gives it
struct Writer {
  uint64_t addr;
  uint8_t value;
  int beats_sent = 0;
  bool aw_done = false, b_seen = false;

  void pins(const WriteDrive& wd, WritePins& wp, bool bready) {
    wp = WritePins();
    if (!aw_done) {
      wp.awvalid = true;
      wp.awaddr = addr;
      wp.awlen = 3;
      wp.awsize = 5;
      wp.awburst = 1;
    }
    if (beats_sent < 4) {
      wp.wvalid = true;
      std::memset(wp.wdata, value, sizeof wp.wdata);
      wp.wstrb = 0xFFFFFFFFu;
      wp.wlast = beats_sent == 3;
    }
    wp.bready = bready;
    (void)wd;
  }
  void edge(const WriteDrive& wd, const WritePins& wp) {
    if (wp.awvalid && wd.awready) aw_done = true;
    if (wp.wvalid && wd.wready) beats_sent++;
    if (wd.bvalid && wp.bready) b_seen = true;
  }
};

// A read request of LEN + 1 beats, with RREADY high
ReadPins read_request(uint32_t id, uint64_t addr, uint32_t len) {
  ReadPins pins;
  pins.arvalid = true;
  pins.arid = id;
  pins.araddr = addr;
  pins.arlen = len;
  pins.arsize = 5;
  pins.arburst = 1;
  pins.rready = true;
  return pins;
}

// Reads one four-beat burst at ADDR on the history port
struct Reader {
  uint64_t addr;
  uint32_t id;
  bool ar_done = false;
  std::vector<uint8_t> data;
  std::vector<uint32_t> resp;

  void pins(ReadPins& pins) const {
    pins = read_request(id, addr, 3);
    pins.arvalid = !ar_done;
  }
};

// A read accepted while the write's response is pending returns the old
// data, and one accepted after the response the new data
void test_stale() {
  const int errors = Log::get().errors;
  Bench bench(true);
  const uint64_t addr = bench.jobs[0].plane[6].addr;
  Writer first{addr, 0x5A}, second{addr, 0xC3};
  int cycles = 0;
  while (!first.b_seen && cycles++ < 2000) {
    bench.step([&] { first.pins(bench.wd, bench.wp, true); });
    first.edge(bench.wd, bench.wp);
  }

  // Second write, its response held back while the history port reads
  Reader before{addr, 3, false, {}, {}};
  bool ready_seen = false;
  auto read_into = [&](Reader& reader, const ReadDrive& hd, const ReadPins& hp) {
    if (hp.arvalid && hd.arready && !reader.ar_done) reader.ar_done = true;
    if (hd.rvalid && hp.rready) {
      reader.data.insert(reader.data.end(), (const uint8_t*)hd.rdata, (const uint8_t*)hd.rdata + 32);
      reader.resp.push_back(hd.rresp);
    }
  };
  cycles = 0;
  while (before.data.size() < 128 && cycles++ < 5000) {
    bench.step([&] {
      second.pins(bench.wd, bench.wp, false);
      if (second.beats_sent == 4) before.pins(bench.hp);
      else bench.hp = ReadPins();
    });
    second.edge(bench.wd, bench.wp);
    ready_seen = ready_seen || bench.wd.bvalid;
    if (second.beats_sent == 4) read_into(before, bench.hd, bench.hp);
  }

  // Response released, then a new read
  Reader after{addr, 4, false, {}, {}};
  cycles = 0;
  while (after.data.size() < 128 && cycles++ < 5000) {
    bench.step([&] {
      second.pins(bench.wd, bench.wp, true);
      if (second.b_seen) after.pins(bench.hp);
      else bench.hp = ReadPins();
    });
    second.edge(bench.wd, bench.wp);
    if (second.b_seen) read_into(after, bench.hd, bench.hp);
  }
  const bool old = before.data.size() == 128 && before.data[0] == 0x5A && before.data[127] == 0x5A;
  const bool fresh = after.data.size() == 128 && after.data[0] == 0xC3 && after.data[127] == 0xC3;
  char text[160];
  std::snprintf(text, sizeof text, "read during the pending response sees 0x%02x, after it 0x%02x, %llu stale reads",
                before.data.empty() ? 0 : before.data[0], after.data.empty() ? 0 : after.data[0],
                (unsigned long long)bench.mem.stats.stale_reads);
  check(old && fresh && ready_seen && bench.mem.stats.stale_reads == 1 && Log::get().errors == errors, "stale",
        text);
}

// Latency of every burst within 200 to 600 cycles plus the beat spacing, and
// bursts returned out of order
void test_latency() {
  Bench bench(true);
  bench.mem.history_read_errors.insert(0x1000);
  std::map<uint32_t, uint64_t> accepted, first_beat;
  std::vector<uint32_t> order;
  uint32_t next = 0;
  int errors = 0;
  for (int cycles = 0; cycles < 6000; cycles++) {
    bench.step([&] {
      bench.hp = read_request(next, uint64_t(next) * 256, 7);
      bench.hp.arvalid = next < 32;
    });
    if (bench.hp.arvalid && bench.hd.arready) accepted[next++] = bench.cycle - 1;
    if (bench.hd.rvalid) {
      if (!first_beat.count(bench.hd.rid)) {
        first_beat[bench.hd.rid] = bench.cycle - 1;
        order.push_back(bench.hd.rid);
      }
      errors += bench.hd.rresp != 0;
    }
  }
  uint64_t shortest = ~0ull, longest = 0;
  for (const auto& beat : first_beat) {
    const uint64_t latency = beat.second - accepted[beat.first];
    shortest = std::min(shortest, latency);
    longest = std::max(longest, latency);
  }
  bool reordered = false;
  for (size_t k = 1; k < order.size(); k++) reordered = reordered || order[k] < order[k - 1];
  char text[160];
  std::snprintf(text, sizeof text, "%zu bursts, first beats %llu to %llu cycles after their request, reordered %d, "
                "%d error beats", first_beat.size(), (unsigned long long)shortest, (unsigned long long)longest,
                reordered, errors);
  check(first_beat.size() == 32 && shortest >= 200 && longest <= 700 && reordered && errors == 1, "latency", text);
}

// The first port's outputs are the same whether the history port is off,
// or on and busy
void test_first_port() {
  const int errors = Log::get().errors;
  std::vector<std::string> traces[2];
  for (int history = 0; history < 2; history++) {
    Bench bench(history != 0);
    uint32_t next = 0, history_next = 0;
    for (int cycles = 0; cycles < 3000; cycles++) {
      bench.step([&] {
        bench.rp = read_request(next, bench.jobs[0].plane[next % 6].addr + uint64_t(next / 6) * 256, 3);
        bench.rp.arvalid = next < 16;
        bench.rp.rready = cycles % 3 != 0;
        bench.hp = read_request(history_next, 0x800000 + uint64_t(history_next) * 256, 7);
        bench.hp.arvalid = history_next < 32;
      });
      if (bench.rp.arvalid && bench.rd.arready) next++;
      if (bench.hp.arvalid && bench.hd.arready) history_next++;
      char line[64];
      std::snprintf(line, sizeof line, "%d %d %u %u %02x", bench.rd.arready, bench.rd.rvalid, bench.rd.rid,
                    bench.rd.rresp, bench.rd.rvalid ? unsigned(bench.rd.rdata[0] & 0xFF) : 0u);
      traces[history].push_back(line);
    }
  }
  size_t differ = 0;
  for (size_t k = 0; k < traces[0].size(); k++) differ += traces[0][k] != traces[1][k];
  const int new_errors = Log::get().errors - errors;
  check(differ == 0 && new_errors == 0, "first_port",
        std::to_string(differ) + " of " + std::to_string(traces[0].size()) +
            " cycles of the first port differ with the history port busy, " + std::to_string(new_errors) +
            " protocol errors");
}

}  // namespace

int main() {
  test_stale();
  test_latency();
  test_first_port();
  std::printf("axi_mem: %d failed\n", failures);
  return failures == 0 ? 0 : 1;
}
