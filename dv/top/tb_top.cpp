// ============================================================================
// tb_top.cpp : top-level harness for fdb_top
// ============================================================================
#include <cmath>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <memory>
#include <string>
#include <vector>

#include "Vfdb_top.h"
#include "axi_mem.h"
#include "case_data.h"
#include "csr_master.h"
#include "isp_model.h"
#include "plane_tracker.h"
#include "pos_monitor.h"
#include "verilated.h"

// ----------------------------------------------------------------------------
// Register offsets
// ----------------------------------------------------------------------------
enum : uint32_t {
  REG_ID = 0x000,
  REG_BUILD = 0x004,
  REG_CTRL = 0x008,
  REG_STATUS = 0x00C,
  REG_IRQ_STATUS = 0x010,
  REG_IRQ_ENABLE = 0x014,
  REG_ERR_FLAGS = 0x018,
  REG_JOB_SEQ = 0x01C,
  REG_CNT_BAND = 0x020,
  REG_CNT_WIN = 0x024,
  REG_CNT_RD_ERR = 0x028,
  REG_CNT_WR_ERR = 0x02C,
  REG_CNT_REFUSED = 0x030,
  REG_CNT_FRAMES = 0x034,
  REG_CNT_MESH = 0x038,
  REG_MESH_STATUS = 0x03C,
  REG_DONE_INFO = 0x040,
  REG_EYE0_ROWS = 0x048,
  REG_ISP0 = 0x050,
  REG_BUILD_MESH = 0x058,
  REG_BUILD_STRIP = 0x05C,
  REG_ISP_FRAME = 0x218,
  REG_PLANE0 = 0x220,
  REG_PLANE10 = 0x2C0,
  REG_OUT_SIZE = 0x2E0,
  REG_MESH = 0x2E4,
  REG_STRIP = 0x2E8,
  REG_POSE0 = 0x2EC,
  REG_UNMAPPED = 0x3FC,
};

constexpr uint32_t ID_VALUE = 0x46444230;
constexpr uint32_t STATUS_IDLE = 1u << 4;
constexpr uint32_t CTRL_PUSH = 1u << 0;
constexpr uint32_t CTRL_DONE_POP = 1u << 2;
constexpr uint32_t RESP_SLVERR = 2;
constexpr uint32_t ERR_PUSH_BAD = 1u << 3;

// Exit status of a run whose only failures are missed latency or frame time targets. Any other
// error exits with 1, and a bad command line or case with 2.
constexpr int STATUS_FIGURES_MISSED = 3;

// ----------------------------------------------------------------------------
// Options
// ----------------------------------------------------------------------------
struct Options {
  std::string case_dir;
  std::string expect_dir;
  std::string prepare_dir;
  int jobs = 0;
  int frames = 0;  // frames of the plan, taking the case's jobs in turn
  uint64_t seed = 1;
  uint64_t max_cycles = 20000000;
  uint64_t stall_limit = 400000;
  std::string isp_mode = "paced";  // paced (one row time per row), burst, or a number of cycles per row
  uint32_t isp_delay = 0;
  uint32_t isp_gap = 0;
  uint32_t isp_skew = 3;
  int late_from = -1;
  uint32_t late_delay = 0;
  uint32_t late_pace = 0;
  std::vector<BurstKey> read_errors, write_errors;
  std::map<BurstKey, uint32_t> timed_reads;  // read bursts answered after a fixed latency
  int64_t reset_after_reads = -1;
  std::string reset_in_wait;                 // ar, aw or w: reset while that valid waits
  int64_t reset_wait_after = 0;              // handshakes on that channel before its ready is held low
  int reset_in_frame = -1;
  uint64_t wrap_rows = 0, wrap_knot_rows = 0;  // moduli of the running row and knot row numbers
  int wrap_margin = 0;                          // frames past the wraps
  bool reset_between_wraps = false;
  bool check_latency = false;
  bool check_frame_time = false;
  bool expect_identity = false;
  bool expect_rotation = false;
  bool garbage_out_size = false;
  bool check_mesh_ahead = false;
  bool pace_targets = false;  // frame time and latency checked also where the mesh falls behind
  bool strip_refusals = false;  // pushes that the strip checks must refuse ahead of the first job
  bool corrupt_eye_byte = false;  // planted fault in the first eye byte written
  std::string dump_dir;         // eye planes as written, per job slot
  uint32_t pos_mask = 0xFF;
  uint32_t read_latency_min = 0, read_latency_max = 0;
  int write_stall_percent = -1;
  std::string report;
  std::string coverage;
};

static BurstKey parse_burst(const char* text) {
  int j, p, r, c;
  if (std::sscanf(text, "%d:%d:%d:%d", &j, &p, &r, &c) != 4) {
    std::fprintf(stderr, "bad burst %s, expected job:plane:row:chunk\n", text);
    std::exit(2);
  }
  return BurstKey(j, p, r, c);
}

static Options parse_options(int argc, char** argv) {
  Options o;
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    auto next = [&]() -> const char* {
      if (i + 1 >= argc) {
        std::fprintf(stderr, "%s needs a value\n", a.c_str());
        std::exit(2);
      }
      return argv[++i];
    };
    if (a == "--case") o.case_dir = next();
    else if (a == "--expect") o.expect_dir = next();
    else if (a == "--prepare-error-case") o.prepare_dir = next();
    else if (a == "--jobs") o.jobs = std::atoi(next());
    else if (a == "--seed") o.seed = std::strtoull(next(), nullptr, 0);
    else if (a == "--max-cycles") o.max_cycles = std::strtoull(next(), nullptr, 0);
    else if (a == "--isp") o.isp_mode = next();
    else if (a == "--isp-delay") o.isp_delay = std::strtoul(next(), nullptr, 0);
    else if (a == "--isp-gap") o.isp_gap = std::strtoul(next(), nullptr, 0);
    else if (a == "--isp-skew") o.isp_skew = std::strtoul(next(), nullptr, 0);
    else if (a == "--late-from") o.late_from = std::atoi(next());
    else if (a == "--late-delay") o.late_delay = std::strtoul(next(), nullptr, 0);
    else if (a == "--late-pace") o.late_pace = std::strtoul(next(), nullptr, 0);
    else if (a == "--rd-err") o.read_errors.push_back(parse_burst(next()));
    else if (a == "--wr-err") o.write_errors.push_back(parse_burst(next()));
    else if (a == "--rd-slow") {
      int j, p, r, c;
      unsigned cycles;
      const char* text = next();
      if (std::sscanf(text, "%d:%d:%d:%d:%u", &j, &p, &r, &c, &cycles) != 5 || !cycles) {
        std::fprintf(stderr, "--rd-slow needs job:plane:row:chunk:cycles, got %s\n", text);
        std::exit(2);
      }
      o.timed_reads[BurstKey(j, p, r, c)] = cycles;
    } else if (a == "--reset-after-reads") o.reset_after_reads = std::atoll(next());
    else if (a == "--reset-in-wait") {
      char channel[3] = {0};
      long long count = -1;
      const char* text = next();
      std::sscanf(text, "%2[a-z]:%lld", channel, &count);
      o.reset_in_wait = channel;
      o.reset_wait_after = count;
      if (count < 0 || (o.reset_in_wait != "ar" && o.reset_in_wait != "aw" && o.reset_in_wait != "w")) {
        std::fprintf(stderr, "--reset-in-wait needs ar, aw or w and a count of handshakes, got %s\n", text);
        std::exit(2);
      }
    }
    else if (a == "--frames") o.frames = std::atoi(next());
    else if (a == "--reset-in-frame") o.reset_in_frame = std::atoi(next());
    else if (a == "--wrap") {
      unsigned long long rows = 0, knots = 0;
      const char* text = next();
      if (std::sscanf(text, "%llu:%llu", &rows, &knots) < 1 || !rows) {
        std::fprintf(stderr, "--wrap needs ROWS or ROWS:KNOT_ROWS, got %s\n", text);
        std::exit(2);
      }
      o.wrap_rows = rows;
      o.wrap_knot_rows = knots;
    } else if (a == "--wrap-margin") o.wrap_margin = std::atoi(next());
    else if (a == "--reset-between-wraps") o.reset_between_wraps = true;
    else if (a == "--check-latency") o.check_latency = true;
    else if (a == "--check-frame-time") o.check_frame_time = true;
    else if (a == "--expect-identity") o.expect_identity = true;
    else if (a == "--expect-rotation") o.expect_rotation = true;
    else if (a == "--garbage-out-size") o.garbage_out_size = true;
    else if (a == "--check-mesh-ahead") o.check_mesh_ahead = true;
    else if (a == "--pace-targets") o.pace_targets = true;
    else if (a == "--strip-refusals") o.strip_refusals = true;
    else if (a == "--corrupt-eye-byte") o.corrupt_eye_byte = true;
    else if (a == "--dump") o.dump_dir = next();
    else if (a == "--pos-mask") o.pos_mask = std::strtoul(next(), nullptr, 0);
    else if (a == "--read-latency") {
      if (std::sscanf(next(), "%u:%u", &o.read_latency_min, &o.read_latency_max) != 2 ||
          o.read_latency_min > o.read_latency_max) {
        std::fprintf(stderr, "--read-latency needs MIN:MAX cycles\n");
        std::exit(2);
      }
    } else if (a == "--write-stall") {
      o.write_stall_percent = std::atoi(next());
      if (o.write_stall_percent < 0 || o.write_stall_percent > 90) {
        std::fprintf(stderr, "--write-stall needs a percentage from 0 to 90\n");
        std::exit(2);
      }
    }
    else if (a == "--report") o.report = next();
    else if (a == "--coverage") o.coverage = next();
    else if (a[0] == '+') continue;
    else {
      std::fprintf(stderr, "unknown option %s\n", a.c_str());
      std::exit(2);
    }
  }
  if (o.case_dir.empty()) {
    std::fprintf(stderr, "--case DIR is required\n");
    std::exit(2);
  }
  if (o.expect_dir.empty()) o.expect_dir = o.case_dir;
  if (o.jobs == 0)
    while (std::ifstream(o.case_dir + "/job" + std::to_string(o.jobs) + ".txt")) o.jobs++;
  if (o.jobs == 0) {
    std::fprintf(stderr, "no job0.txt in %s\n", o.case_dir.c_str());
    std::exit(2);
  }
  if ((o.reset_in_frame >= 0) + (o.reset_after_reads >= 0) + !o.reset_in_wait.empty() > 1) {
    std::fprintf(stderr, "--reset-in-frame, --reset-after-reads and --reset-in-wait exclude each other\n");
    std::exit(2);
  }
  if (o.reset_between_wraps && (!o.wrap_rows || o.reset_in_frame >= 0 || o.reset_after_reads >= 0 ||
                                !o.reset_in_wait.empty())) {
    std::fprintf(stderr, "--reset-between-wraps needs --wrap and no other reset option\n");
    std::exit(2);
  }
  return o;
}

// ----------------------------------------------------------------------------
// Frame plan
// ----------------------------------------------------------------------------
// Slots are numbered by the 16-bit job sequence, so a plan stays well inside it.
constexpr int PLAN_FRAMES_MAX = 16384;
constexpr uint64_t AXI_ADDRESS_END = uint64_t(1) << 40;

// Frames taken in turn from the case until the running rows pass ROWS and the running knot rows
// pass KNOT_ROWS, or 0 if the plan would exceed PLAN_FRAMES_MAX
static int frames_to_pass(const std::vector<Job>& jobs, uint64_t rows, uint64_t knot_rows) {
  uint64_t seen_rows = 0, seen_knots = 0;
  int frames = 0;
  while (seen_rows < rows || seen_knots < knot_rows) {
    if (frames == PLAN_FRAMES_MAX) return 0;
    const Job& job = jobs[size_t(frames) % jobs.size()];
    seen_rows += uint64_t(job.height);
    seen_knots += job.mesh_en ? uint64_t(job.knot_rows) : 0;
    frames++;
  }
  return frames;
}

// Sets the frames of the plan and the frame of the reset from the wrap options
static bool plan_frames(Options& o, const std::vector<Job>& jobs) {
  if (o.wrap_rows) {
    bool mesh = false;
    for (const Job& job : jobs) mesh |= job.mesh_en;
    if (o.wrap_knot_rows && !mesh) {
      std::fprintf(stderr, "--wrap names knot rows, but no job of the case enables the mesh\n");
      return false;
    }
    const uint64_t wraps = o.reset_between_wraps ? 1 : 2;
    int frames = frames_to_pass(jobs, wraps * o.wrap_rows, wraps * o.wrap_knot_rows);
    if (!frames) {
      std::fprintf(stderr, "passing %llu running rows and %llu knot rows takes more than %d frames\n",
                   (unsigned long long)(wraps * o.wrap_rows), (unsigned long long)(wraps * o.wrap_knot_rows),
                   PLAN_FRAMES_MAX);
      return false;
    }
    frames += o.wrap_margin;
    // The reset comes in the frame after the first wraps, and the plan then runs again from its start.
    if (o.reset_between_wraps) o.reset_in_frame = frames++;
    o.frames = frames;
  }
  if (o.frames == 0) o.frames = o.jobs;
  if (o.frames < 1 || o.frames > PLAN_FRAMES_MAX) {
    std::fprintf(stderr, "a plan of %d frames is outside 1 to %d\n", o.frames, PLAN_FRAMES_MAX);
    return false;
  }
  if (o.reset_in_frame >= o.frames) {
    std::fprintf(stderr, "--reset-in-frame %d lies beyond the %d frames of the plan\n", o.reset_in_frame, o.frames);
    return false;
  }
  return true;
}

// Address range of the case's planes in whole MiB. Each repeat of the case is moved by it, so
// that every byte of the plan has an address of its own.
static uint64_t address_span(const std::vector<Job>& jobs, uint64_t& end) {
  const uint64_t mib = uint64_t(1) << 20;
  uint64_t low = UINT64_MAX;
  end = 0;
  for (const Job& job : jobs)
    for (int p = 0; p < NUM_PLANES; p++) {
      if (!job.plane[p].stride) continue;
      low = std::min(low, job.plane[p].addr);
      end = std::max(end, job.plane[p].addr + uint64_t(job.plane[p].stride) * uint64_t(job.plane_rows(p)));
    }
  return low < end ? (end - low + mib - 1) / mib * mib : mib;
}

// A plane or pose table address register of a repeated job, moved by the repeat's offset
static uint32_t moved_register(const Job& job, uint32_t reg, uint32_t value, uint64_t offset) {
  if (!offset) return value;
  if (reg >= REG_POSE0 && reg < REG_POSE0 + 16) {
    const uint64_t addr = job.pose_addr[(reg - REG_POSE0) / 8] + offset;
    return (reg - REG_POSE0) % 8 ? uint32_t(addr >> 32) & 0xFF : uint32_t(addr & 0xFFFFFFFFu);
  }
  if (reg < REG_PLANE0 || reg >= REG_PLANE0 + 0x10 * NUM_REG_PLANES) return value;
  const uint64_t addr = job.plane[(reg - REG_PLANE0) / 0x10].addr + offset;
  switch ((reg - REG_PLANE0) % 0x10) {
    case 0: return uint32_t(addr & 0xFFFFFFFFu);
    case 4: return uint32_t(addr >> 32) & 0xFF;
    default: return value;
  }
}

// ----------------------------------------------------------------------------
// Read-error case: the chosen bursts' row bytes are zeroed for the model
// ----------------------------------------------------------------------------
static int prepare_error_case(const Options& o, std::vector<Job>& jobs) {
  for (const BurstKey& key : o.read_errors) {
    int slot, plane, row, chunk;
    std::tie(slot, plane, row, chunk) = key;
    bool readable = plane < NUM_REF_PLANES || plane_is_mesh(plane);
    if (slot >= int(jobs.size()) || !readable || row >= jobs[slot].plane_rows(plane)) {
      std::fprintf(stderr, "read error %d:%d:%d:%d is outside the case (pose bursts fail through s{j}_fail.txt)\n",
                   slot, plane, row, chunk);
      return 1;
    }
    Job& job = jobs[slot];
    size_t begin = size_t(row) * job.row_bytes(plane) + size_t(chunk) * 256;
    size_t end = std::min(begin + 256, size_t(row + 1) * job.row_bytes(plane));
    if (begin >= end) {
      std::fprintf(stderr, "read error chunk %d is past the row end\n", chunk);
      return 1;
    }
    std::fill(job.image[plane].begin() + begin, job.image[plane].begin() + end, 0);
  }
  static const char* suffix[3] = {"_y.raw", "_c.raw", "_d.raw"};
  for (const Job& job : jobs)
    for (int p = 0; p < NUM_REF_PLANES; p++) {
      std::string name = o.prepare_dir + "/r" + std::to_string(job.index) + "_" + std::to_string(p / 3) + suffix[p % 3];
      std::ofstream out(name, std::ios::binary);
      out.write(reinterpret_cast<const char*>(job.image[p].data()), std::streamsize(job.image[p].size()));
      if (!out) {
        std::fprintf(stderr, "cannot write %s\n", name.c_str());
        return 1;
      }
    }

  // knots without the beat padding of memory
  for (const Job& job : jobs)
    for (int e = 0; job.mesh_en && e < 2; e++) {
      const int p = FIRST_MESH_PLANE + e;
      std::string name = o.prepare_dir + "/k" + std::to_string(job.index) + "_" + std::to_string(e) + ".raw";
      std::ofstream out(name, std::ios::binary);
      for (int row = 0; row < job.knot_rows; row++)
        out.write(reinterpret_cast<const char*>(job.image[p].data()) + size_t(row) * job.row_bytes(p),
                  std::streamsize(job.knot_columns) * 8);
      if (!out) {
        std::fprintf(stderr, "cannot write %s\n", name.c_str());
        return 1;
      }
    }

  // pose tables and their failed bursts, unchanged
  for (const Job& job : jobs)
    if (job.strip_en && !fdb::write_poses(o.prepare_dir, job.index, job.model_job)) {
      std::fprintf(stderr, "cannot write the pose tables of job %d\n", job.index);
      return 1;
    }
  return 0;
}

// ----------------------------------------------------------------------------
// Harness
// ----------------------------------------------------------------------------
class Harness {
public:
  Harness(const Options& options, std::vector<Job>& jobs, uint64_t repeat_span, VerilatedContext* context)
      : opt(options), jobs(jobs), repeat_span(repeat_span), context(context), random(options.seed),
        mem(tracker, random), csr(random) {
    for (int k = 0; k < opt.frames; k++) plan.push_back(&jobs[size_t(k) % jobs.size()]);
    context->fatalOnError(false);
    top = std::make_unique<Vfdb_top>(context);
    mem.read_errors.insert(opt.read_errors.begin(), opt.read_errors.end());
    mem.write_errors.insert(opt.write_errors.begin(), opt.write_errors.end());
    for (const auto& timed : opt.timed_reads) mem.timed_reads[timed.first].latency = timed.second;
    if (opt.read_latency_max) {
      mem.config.latency_min = opt.read_latency_min;
      mem.config.latency_max = opt.read_latency_max;
    }
    if (opt.write_stall_percent >= 0) mem.config.write_stall = opt.write_stall_percent / 100.0;
    tracker.row_ready = [this](int r, int slot, int row) { return isp.row_ready(r, slot, row); };
    tracker.corrupt_next_eye_byte = opt.corrupt_eye_byte;
    pos_monitor().tracker = &tracker;
    pos_monitor().code_max = (1 << build.depth_bits) - 1;
    isp.skew = opt.isp_skew;
    isp.may_start = [this](int frame) { return frame_gate(frame); };
    mem.on_read = [this](const ByteOwner& owner) {
      watch_mesh_read(owner);
      watch_pose_read(owner);
      if (int(last_reads.size()) <= owner.slot) last_reads.resize(owner.slot + 1);
      last_reads[owner.slot] = {owner, cycle};
    };
    row_time = 1.1 * jobs[0].width;
    for (const Job& job : jobs) mesh_case |= job.mesh_keys;
    for (const Job& job : jobs) strip_case |= job.strip_keys;
  }

  int run();

private:
  enum class Phase { Reset, Boot, Run, Final, Done };

  const Options& opt;
  std::vector<Job>& jobs;
  std::vector<const Job*> plan;  // per slot
  uint64_t repeat_span;
  VerilatedContext* context;
  std::unique_ptr<Vfdb_top> top;
  BuildParams build;
  Random random;
  PlaneTracker tracker;
  AxiMemory mem;
  CsrMaster csr;
  IspModel isp;

  uint64_t cycle = 0;
  uint64_t last_progress = 0;
  Phase phase = Phase::Reset;
  int reset_left = 0;
  int reset_held = 0;
  bool reset_done_once = false;
  int wait_cycles = 0;  // cycles in a row in which the valid of a held ready waited

  // per slot, the last read burst accepted and its cycle
  struct LastRead {
    ByteOwner owner;
    uint64_t cycle = 0;
  };
  std::vector<LastRead> last_reads;

  int pushed = 0;         // jobs pushed since reset
  int done = 0;           // frames done since reset
  int done_checked = 0;   // DONE_INFO entries read
  int done_info_compared = 0;
  bool busy_sequence = false;
  std::vector<uint64_t> done_cycles;
  std::vector<uint64_t> push_cycles;  // per slot, cycle in which the push took effect
  uint64_t csr_bvalid_rise = 0;
  bool csr_bvalid_last = false;

  uint32_t eye_rows[2] = {0, 0}, eye_seq[2] = {0xFFFF, 0xFFFF};
  bool eye_seen = false;
  uint64_t eye_rows_checked = 0;
  double row_time = 0;
  double worst_latency = 0;
  double latency_missed_max = 0;
  uint64_t latency_missed_rows = 0;
  uint64_t frame_time_missed_max = 0, frame_time_missed_frames = 0;
  std::vector<bool> latency_target;  // per slot, ISP delivers its rows no faster than one per row time
  std::vector<bool> behind;          // per slot, this job or an earlier one falls behind the forward path
  uint64_t frame_time_max = 0;
  double worst_psnr_margin = 1e9;
  uint64_t frames_compared = 0, mismatches = 0;
  uint32_t cnt_band = 0, cnt_win = 0;  // as read at the end
  uint64_t model_ztests = 0;           // of the jobs pushed, from the model

  // running rows and knot rows of the frames done, since the reset and before it
  uint64_t running_rows = 0, running_knot_rows = 0;
  uint64_t rows_before_reset = 0, knot_rows_before_reset = 0;

  // output grid
  bool mesh_case = false;        // some job names the mesh registers, which are then checked
  bool mesh_ahead_late[2] = {false, false};
  uint64_t mesh_ahead_bursts = 0;
  uint64_t cover_outside = 0, cover_drops = 0, cover_ring_limit = 0, cover_pace = 0, cover_smaller = 0;

  // per-strip poses
  bool strip_case = false;       // some job names the strip registers, and BUILD_STRIP is read
  bool refusals_done = false;
  int refused = 0;               // pushes refused since reset, as CNT_REFUSED must count them
  std::vector<int> pose_bursts;  // per slot, pose bursts requested in table order
  uint64_t cover_strip_frames = 0, cover_long_last = 0, cover_one_strip = 0;

  void start_reset(int cycles);
  void tick();
  void check_reset_outputs();
  void hold_ready();
  void report_timed_reads();
  void watch_eye_rows();
  void sequence();
  void boot();
  void push_job();
  void read_done_info();
  void final_checks();
  void frame_done();
  void compare_frame(int slot);
  bool frame_gate(int frame);
  bool reads_complete(int slot) const { return tracker.missing(slot, 0, NUM_REF_PLANES) == 0; }
  uint64_t slot_offset(int slot) const { return uint64_t(slot) / jobs.size() * repeat_span; }
  bool reset_due() const;
  void retire_slot();
  void check_wraps();
  void plan_isp();
  uint32_t job_seq(int slot) const { return uint32_t(slot) & 0xFFFF; }
  void summary();
  void watch_mesh_read(const ByteOwner& owner);
  void watch_pose_read(const ByteOwner& owner);
  void push_refusals(int slot, uint64_t offset);
  void dump_frame(int slot);
  void idle_poll(uint32_t status, Phase next);
  uint32_t expected_flags(int slot) const;
};

// ----------------------------------------------------------------------------
// ISP plan
// ----------------------------------------------------------------------------
void Harness::plan_isp() {
  uint32_t pace = 1;
  if (opt.isp_mode == "paced") pace = uint32_t(std::lround(row_time));
  else if (opt.isp_mode == "burst") pace = 1;
  else pace = uint32_t(std::strtoul(opt.isp_mode.c_str(), nullptr, 0));
  latency_target.assign(plan.size(), false);
  behind.assign(plan.size(), false);
  for (int j = 0; j < int(plan.size()); j++) {
    behind[j] = plan[j]->mesh_pace[0] || plan[j]->mesh_pace[1] || (j > 0 && behind[j - 1]);
    IspFrame f;
    f.height = plan[j]->height;
    f.pace = (opt.late_from >= 0 && j >= opt.late_from) ? opt.late_pace : pace;
    f.delay = j == 0 ? opt.isp_delay : (opt.late_from >= 0 && j >= opt.late_from) ? opt.late_delay : opt.isp_gap;
    isp.add_frame(f);
    latency_target[j] = f.pace >= uint32_t(std::lround(row_time));
  }
}

// No frame of the plan starts while the block is in reset, where its pulse would be lost. Late frames
// start, and their jobs are pushed, only once the previous frame has been read in full.
bool Harness::frame_gate(int frame) {
  if (phase == Phase::Reset) return false;
  if (opt.late_from < 0 || frame < opt.late_from) return true;
  return frame - 1 < pushed && reads_complete(frame - 1);
}

// Mesh reads wait for no ISP row, so the first job's knot rows 0 and 1 must be requested before its
// reference row 0 is ready when the ISP starts late.
void Harness::watch_mesh_read(const ByteOwner& owner) {
  if (!plane_is_mesh(owner.plane) || owner.slot != 0 || owner.row > 1 || reset_done_once) return;
  mesh_ahead_bursts++;
  if (isp.row_ready(0, 0, 0) && isp.row_ready(1, 0, 0)) mesh_ahead_late[owner.plane - FIRST_MESH_PLANE] = true;
}

// Pose bursts alternate between the tables, burst k of reference 0 before burst k of reference 1,
// and a frame's tables are read in full before any entry of the next frame.
void Harness::watch_pose_read(const ByteOwner& owner) {
  if (!plane_is_pose(owner.plane)) return;
  const int slot = owner.slot;
  if (int(pose_bursts.size()) <= slot) pose_bursts.resize(slot + 1, 0);
  const int seen = pose_bursts[slot]++;
  const int ref = plane_reference(owner.plane), burst = owner.column / 256;
  if (ref != seen % 2 || burst != seen / 2)
    TB_ERROR("job %d: pose burst %d of reference %d requested as burst %d of the tables, expected burst %d of "
             "reference %d", slot, burst, ref, seen, seen / 2, seen % 2);
  for (int earlier = tracker.first_live(); earlier < slot; earlier++) {
    const Job& job = *tracker.job(earlier);
    const int table_bursts = job.strip_en ? 2 * ((job.strips + 3) / 4) : 0;
    const int done_bursts = earlier < int(pose_bursts.size()) ? pose_bursts[earlier] : 0;
    if (done_bursts < table_bursts)
      TB_ERROR("job %d: pose table read while job %d has %d of its %d pose bursts to go", slot, earlier,
               table_bursts - done_bursts, table_bursts);
  }
}

// ----------------------------------------------------------------------------
// Reset
// ----------------------------------------------------------------------------
void Harness::start_reset(int cycles) {
  phase = Phase::Reset;
  reset_left = cycles;
  reset_held = 0;
  wait_cycles = 0;
  mem.reset();
  mem.config.hold_arready = mem.config.hold_awready = mem.config.hold_wready = false;
  mem.read_errors_per_slot.clear();
  mem.write_errors_per_slot.clear();
  mem.stats = MemStats();
  csr.reset();
  tracker.clear();
  rows_before_reset += running_rows;
  knot_rows_before_reset += running_knot_rows;
  running_rows = running_knot_rows = 0;
  pos_monitor().reset();
  isp.block_reset();
  plan_isp();
  pushed = done = done_checked = 0;
  refused = 0;
  pose_bursts.clear();
  last_reads.clear();
  busy_sequence = false;
  done_cycles.clear();
  push_cycles.clear();
  csr_bvalid_last = false;
  eye_seen = false;
}

// The reset comes after a number of read bursts, or while eye 0 of the chosen frame has written some
// but not all of its rows.
bool Harness::reset_due() const {
  if (opt.reset_after_reads >= 0) return int64_t(mem.stats.read_bursts) >= opt.reset_after_reads;
  if (!opt.reset_in_wait.empty()) return wait_cycles >= 2;
  const int slot = opt.reset_in_frame;
  if (slot < 0 || done != slot || !eye_seen || slot >= pushed) return false;
  return eye_seq[0] == job_seq(slot) && eye_rows[0] > 0 && int(eye_rows[0]) < plan[slot]->out_height;
}

// Once the chosen channel has had its handshakes, the slave holds that ready low, so that the
// master's valid waits for it when the reset comes.
void Harness::hold_ready() {
  const std::string& channel = opt.reset_in_wait;
  if (channel == "ar" && int64_t(mem.stats.read_bursts) >= opt.reset_wait_after) mem.config.hold_arready = true;
  if (channel == "aw" && int64_t(mem.stats.write_bursts) >= opt.reset_wait_after) mem.config.hold_awready = true;
  if (channel == "w" && int64_t(mem.stats.write_beats) >= opt.reset_wait_after) mem.config.hold_wready = true;
}

// AXI valids and readies and o_irq must be low from the first cycle with i_rst_n low, the other
// outputs once the reset has been held over a clock edge.
void Harness::check_reset_outputs() {
  std::string master, slave;
  auto note = [](std::string& list, const char* name, bool high) {
    if (high) list += list.empty() ? name : std::string(", ") + name;
  };
  note(master, "o_rd_arvalid", top->o_rd_arvalid);
  note(master, "o_rd_rready", top->o_rd_rready);
  note(master, "o_wr_awvalid", top->o_wr_awvalid);
  note(master, "o_wr_wvalid", top->o_wr_wvalid);
  note(master, "o_wr_bready", top->o_wr_bready);
  note(slave, "o_csr_awready", top->o_csr_awready);
  note(slave, "o_csr_wready", top->o_csr_wready);
  note(slave, "o_csr_bvalid", top->o_csr_bvalid);
  note(slave, "o_csr_arready", top->o_csr_arready);
  note(slave, "o_csr_rvalid", top->o_csr_rvalid);
  if (!master.empty()) TB_ERROR("reset cycle %d: AXI master valid or ready high (%s)", reset_held, master.c_str());
  if (!slave.empty()) TB_ERROR("reset cycle %d: CSR valid or ready high (%s)", reset_held, slave.c_str());
  if (top->o_irq) TB_ERROR("reset cycle %d: o_irq is high", reset_held);
  if (reset_held == 0) return;
  if (top->o_frame_done) TB_ERROR("reset: o_frame_done is high");
  if (uint32_t(top->o_eye_seq) != 0xFFFFFFFFu || top->o_eye_rows)
    TB_ERROR("reset: eye counters seq 0x%08x rows 0x%08x, expected 0xffffffff and 0", uint32_t(top->o_eye_seq),
             uint32_t(top->o_eye_rows));
}

// ----------------------------------------------------------------------------
// One clock
// ----------------------------------------------------------------------------
void Harness::tick() {
  Log::get().cycle = cycle;
  bool in_reset = phase == Phase::Reset;

  // inputs for this cycle
  ReadDrive rd;
  WriteDrive wd;
  CsrDrive cd;
  if (!in_reset) {
    mem.drive(rd, wd);
    csr.drive(cd);
  }
  bool start[2], row[2];
  isp.step(cycle, start, row);

  top->i_rst_n = !in_reset;
  top->i_rd_arready = rd.arready;
  top->i_rd_rvalid = rd.rvalid;
  top->i_rd_rid = rd.rid;
  for (int i = 0; i < 8; i++) top->i_rd_rdata[i] = rd.rdata[i];
  top->i_rd_rresp = rd.rresp;
  top->i_rd_rlast = rd.rlast;
  top->i_wr_awready = wd.awready;
  top->i_wr_wready = wd.wready;
  top->i_wr_bvalid = wd.bvalid;
  top->i_wr_bid = wd.bid;
  top->i_wr_bresp = wd.bresp;
  top->i_csr_awvalid = cd.awvalid;
  top->i_csr_awaddr = cd.awaddr;
  top->i_csr_awprot = 0;
  top->i_csr_wvalid = cd.wvalid;
  top->i_csr_wdata = cd.wdata;
  top->i_csr_wstrb = cd.wstrb;
  top->i_csr_bready = cd.bready;
  top->i_csr_arvalid = cd.arvalid;
  top->i_csr_araddr = cd.araddr;
  top->i_csr_arprot = 0;
  top->i_csr_rready = cd.rready;
  top->i_isp_frame_start = (start[0] ? 1 : 0) | (start[1] ? 2 : 0);
  top->i_isp_row_done = (row[0] ? 1 : 0) | (row[1] ? 2 : 0);
  top->i_clk = 0;
  top->eval();

  // handshakes at the coming edge
  if (in_reset) {
    check_reset_outputs();
  } else {
    ReadPins rp;
    rp.arvalid = top->o_rd_arvalid;
    rp.arid = top->o_rd_arid;
    rp.araddr = top->o_rd_araddr;
    rp.arlen = top->o_rd_arlen;
    rp.arsize = top->o_rd_arsize;
    rp.arburst = top->o_rd_arburst;
    rp.rready = top->o_rd_rready;
    WritePins wp;
    wp.awvalid = top->o_wr_awvalid;
    wp.awid = top->o_wr_awid;
    wp.awaddr = top->o_wr_awaddr;
    wp.awlen = top->o_wr_awlen;
    wp.awsize = top->o_wr_awsize;
    wp.awburst = top->o_wr_awburst;
    wp.wvalid = top->o_wr_wvalid;
    for (int i = 0; i < 8; i++) wp.wdata[i] = top->o_wr_wdata[i];
    wp.wstrb = top->o_wr_wstrb;
    wp.wlast = top->o_wr_wlast;
    wp.bready = top->o_wr_bready;
    if ((rp.arvalid && rd.arready) || (rd.rvalid && rp.rready) || (wp.awvalid && wd.awready) ||
        (wp.wvalid && wd.wready) || (wd.bvalid && wp.bready))
      last_progress = cycle;
    const MemConfig& held = mem.config;
    bool waits = (held.hold_arready && rp.arvalid) || (held.hold_awready && wp.awvalid) ||
                 (held.hold_wready && wp.wvalid);
    wait_cycles = waits ? wait_cycles + 1 : 0;
    mem.sample(rp, wp, cycle);

    CsrPins cp;
    cp.awready = top->o_csr_awready;
    cp.wready = top->o_csr_wready;
    cp.bvalid = top->o_csr_bvalid;
    cp.bresp = top->o_csr_bresp;
    cp.arready = top->o_csr_arready;
    cp.rvalid = top->o_csr_rvalid;
    cp.rdata = top->o_csr_rdata;
    cp.rresp = top->o_csr_rresp;
    // A write takes effect in the cycle before its BVALID rises.
    if (cp.bvalid && !csr_bvalid_last) csr_bvalid_rise = cycle;
    csr_bvalid_last = cp.bvalid;
    if (csr.sample(cp)) last_progress = cycle;

    watch_eye_rows();
    if (top->o_frame_done) frame_done();
  }

  context->timeInc(1);
  top->i_clk = 1;
  top->eval();
  cycle++;

  if (in_reset) {
    reset_held++;
    if (--reset_left == 0) {
      phase = Phase::Boot;
      boot();
    }
  }
}

// ----------------------------------------------------------------------------
// Eye row counters
// ----------------------------------------------------------------------------
void Harness::watch_eye_rows() {
  uint32_t rows_port = top->o_eye_rows, seq_port = top->o_eye_seq;
  for (int e = 0; e < 2; e++) {
    uint32_t rows = (rows_port >> (16 * e)) & 0xFFFF;
    uint32_t seq = (seq_port >> (16 * e)) & 0xFFFF;
    if (!eye_seen) {
      if (seq != 0xFFFF || rows != 0) TB_ERROR("eye %d counter after reset: seq 0x%04x rows %u, expected 0xffff and 0", e, seq, rows);
      eye_seq[e] = 0xFFFF;
      eye_rows[e] = 0;
      continue;
    }
    if (seq == eye_seq[e] && rows == eye_rows[e]) continue;

    int first = 0;
    int slot = int(seq);
    if (seq != eye_seq[e]) {
      int old_slot = int(eye_seq[e]);
      if (seq != ((eye_seq[e] + 1) & 0xFFFF)) TB_ERROR("eye %d: sequence went from 0x%04x to 0x%04x", e, eye_seq[e], seq);
      if (eye_seq[e] != 0xFFFF && old_slot < pushed && eye_rows[e] != uint32_t(tracker.job(old_slot)->out_height))
        TB_ERROR("eye %d: job %d left at %u rows", e, old_slot, eye_rows[e]);
      if (rows != 1) TB_ERROR("eye %d: job %d starts at %u rows, expected 1", e, slot, rows);
    } else {
      if (rows < eye_rows[e]) TB_ERROR("eye %d: rows of job %d fell from %u to %u", e, slot, eye_rows[e], rows);
      first = int(eye_rows[e]);
    }
    if (slot >= pushed) {
      TB_ERROR("eye %d: rows reported for job %d, which was never pushed", e, slot);
    } else {
      const Job& job = *tracker.job(slot);
      if (int(rows) > job.out_height) TB_ERROR("eye %d: %u rows of a %d-row frame", e, rows, job.out_height);
      for (int t = first; t < int(rows) && t < job.out_height; t++) {
        // With a mesh a row whose range exceeds the ring can complete before its reference row.
        int source = job.reference_row(e, t);
        uint64_t ready = std::max(isp.row_done_cycle(0, slot, source), isp.row_done_cycle(1, slot, source));
        if (!isp.row_done_cycle(0, slot, source) || !isp.row_done_cycle(1, slot, source)) {
          if (!job.mesh_en) TB_ERROR("eye %d job %d: row %d complete before reference row %d was ready", e, slot, t, source);
          continue;
        }
        // A row that was ready before its job was pushed counts from the push.
        if (slot >= int(push_cycles.size()) || push_cycles[slot] == 0) {
          TB_ERROR("eye %d job %d: row %d complete before the push of its job completed", e, slot, t);
          continue;
        }
        ready = std::max(ready, push_cycles[slot]);
        eye_rows_checked++;
        double latency = double(cycle - ready) / row_time;
        worst_latency = std::max(worst_latency, latency);
        bool paced = opt.pace_targets || !behind[slot];
        // An unlit row needs no reference row and follows the lit rows above it
        bool lit = job.ranges[e][t].lit;
        if (opt.check_latency && latency_target[slot] && paced && lit && latency > 48.0) {
          TB_MISS("eye %d job %d row %d: written %.1f row times after reference row %d was ready (limit 48)", e,
                  slot, t, latency, source);
          latency_missed_max = std::max(latency_missed_max, latency);
          latency_missed_rows++;
        }
      }
    }
    eye_seq[e] = seq;
    eye_rows[e] = rows;
  }
  eye_seen = true;
}

// ----------------------------------------------------------------------------
// Frame done and scoreboard
// ----------------------------------------------------------------------------
void Harness::frame_done() {
  last_progress = cycle;
  int slot = done;
  if (slot >= pushed) {
    TB_ERROR("frame done with no job outstanding");
    return;
  }
  done++;
  if (!done_cycles.empty()) {
    uint64_t interval = cycle - done_cycles.back();
    frame_time_max = std::max(frame_time_max, interval);
    double limit = 1.1 * jobs[0].width * jobs[0].height;
    TB_INFO("frame %d done, %llu cycles after the previous one (%.3f of W x H)", slot, (unsigned long long)interval,
            double(interval) / (jobs[0].width * jobs[0].height));
    // A mesh that falls behind the forward path's pace has its frame time reported, not checked.
    const Job& job = *tracker.job(slot);
    bool paced = opt.pace_targets || (!job.mesh_pace[0] && !job.mesh_pace[1]);
    if (!paced) TB_INFO("frame %d: mesh pace flag expected, frame time not checked", slot);
    if (opt.check_frame_time && paced && double(interval) > limit) {
      TB_MISS("frame %d took %llu cycles, above 1.1 x W x H = %.0f", slot, (unsigned long long)interval, limit);
      frame_time_missed_max = std::max(frame_time_missed_max, interval);
      frame_time_missed_frames++;
    }
  } else {
    TB_INFO("frame %d done", slot);
  }
  done_cycles.push_back(cycle);
  const int open = mem.reads_outstanding(slot);
  if (open) TB_ERROR("frame %d done with %d of its read bursts still to complete their RLAST", slot, open);
  running_rows += uint64_t(tracker.job(slot)->height);
  running_knot_rows += tracker.job(slot)->mesh_en ? uint64_t(tracker.job(slot)->knot_rows) : 0;

  for (int e = 0; e < 2; e++) {
    uint32_t rows = (uint32_t(top->o_eye_rows) >> (16 * e)) & 0xFFFF;
    uint32_t seq = (uint32_t(top->o_eye_seq) >> (16 * e)) & 0xFFFF;
    bool finished = seq == job_seq(slot) && int(rows) == tracker.job(slot)->out_height;
    bool moved_on = seq != job_seq(slot) && seq != 0xFFFF && ((seq - job_seq(slot)) & 0xFFFF) < 0x8000;
    if (!finished && !moved_on)
      TB_ERROR("frame %d done while eye %d reports seq 0x%04x rows %u", slot, e, seq, rows);
  }
  compare_frame(slot);

  // Two frames on, no access can belong to a slot any more.
  while (tracker.first_live() + 2 <= slot) retire_slot();
}

void Harness::dump_frame(int slot) {
  static const char* names[4] = {"0_y", "0_c", "1_y", "1_c"};
  for (int k = 0; k < 4; k++) {
    const std::vector<uint8_t>& seen = tracker.eye_image(slot, FIRST_EYE_PLANE + k);
    std::string name = opt.dump_dir + "/e" + std::to_string(slot) + "_" + names[k] + ".raw";
    std::ofstream out(name, std::ios::binary);
    out.write(reinterpret_cast<const char*>(seen.data()), std::streamsize(seen.size()));
    if (!out) TB_ERROR("cannot write %s", name.c_str());
  }
}

void Harness::retire_slot() {
  const int slot = tracker.first_live();
  for (int i = 0; i < NUM_EVALUATORS; i++)
    if ((opt.pos_mask >> i) & 1) pos_monitor().check_row_count(i, slot);
  pos_monitor().release(slot);
  tracker.retire();
}

void Harness::compare_frame(int slot) {
  const Job& job = *tracker.job(slot);
  frames_compared++;
  for (int p = FIRST_EYE_PLANE; p < FIRST_MESH_PLANE; p++) {
    size_t missing = tracker.missing(slot, p, p + 1);
    if (missing) TB_ERROR("job %d %s: %zu bytes not written exactly once", slot, plane_name(p), missing);
    const std::vector<uint8_t>& seen = tracker.eye_image(slot, p);
    const std::vector<uint8_t>& want = job.image[p];
    const int row_bytes = job.row_bytes(p);
    size_t bad = 0, first = 0;
    for (size_t i = 0; i + 1 < want.size(); i += 2)
      if (seen[i] != want[i] || seen[i + 1] != want[i + 1]) {
        if (!bad) first = i;
        bad++;
      }
    mismatches += bad;
    if (bad) {
      int row = int(first / row_bytes);
      int sample = int(first % row_bytes) / 2;
      const char* what = plane_is_chroma(p) ? (sample % 2 ? "Cr" : "Cb") : "Y";
      int column = plane_is_chroma(p) ? sample / 2 : sample;
      TB_ERROR("job %d %s: %zu samples differ from the model, first %s at (%d, %d): model %u, seen %u", slot,
               plane_name(p), bad, what, column, row, want[first] | (want[first + 1] << 8),
               seen[first] | (seen[first + 1] << 8));
    }
  }

  if (!opt.dump_dir.empty()) dump_frame(slot);

  // cover points of per-strip poses and of the output grid
  if (job.strip_en) {
    cover_strip_frames++;
    cover_long_last += job.height - (job.strips - 1) * job.strip_rows > job.strip_rows;
    cover_one_strip += job.height < job.strip_rows;
  }
  if (job.mesh_en) {
    const int zrows = FDB_MESH_ROWS + 4;
    cover_outside += uint64_t(job.outside_pixels);
    cover_drops += uint64_t(job.mesh_drops);
    cover_pace += job.mesh_pace[0] || job.mesh_pace[1];
    cover_smaller += job.out_width < job.width || job.out_height < job.height;
    for (int e = 0; e < 2; e++)
      for (const MeshRow& row : job.ranges[e]) cover_ring_limit += row.lit && row.y_hi - row.y_lo >= zrows - 1;
  }

  // an eye that coincides with a reference must return it bit for bit, unless a read of it failed
  int identities = 0;
  bool read_failed = slot < int(mem.read_errors_per_slot.size()) && mem.read_errors_per_slot[slot];
  for (int e = 0; e < 2 && !read_failed && !job.mesh_en && !job.strip_en; e++)
    for (int r = 0; r < 2; r++) {
      bool same = true;
      for (const char* key : {"FX", "FY", "CX", "CY", "R00", "R01", "R02", "R10", "R11", "R12", "R20", "R21", "R22",
                              "TX", "TY", "TZ"}) {
        std::string k = std::string(key);
        if (job.values.at("CAM" + std::to_string(r) + "_" + k) != job.values.at("CAM" + std::to_string(2 + e) + "_" + k))
          same = false;
      }
      if (!same) continue;
      identities++;
      for (int c = 0; c < 2; c++) {
        const std::vector<uint8_t>& seen = tracker.eye_image(slot, 6 + 2 * e + c);
        if (seen != job.image[3 * r + c])
          TB_ERROR("job %d: eye %d coincides with reference %d but its %s plane differs from the input", slot, e, r,
                   c ? "CbCr" : "luma");
      }
    }
  if (opt.expect_identity && !identities) TB_ERROR("job %d: no eye coincides with a reference", slot);

  // Y-PSNR against the true view
  for (int e = 0; e < 2; e++) {
    std::vector<uint16_t> seen = bytes_to_u16(tracker.eye_image(slot, 6 + 2 * e));
    double hw = psnr_y(seen, job.truth_y[e]);
    double fixed = psnr_y(bytes_to_u16(job.image[6 + 2 * e]), job.truth_y[e]);
    bool same = (std::isinf(fixed) && std::isinf(job.psnr_fixed[e])) || std::fabs(fixed - job.psnr_fixed[e]) <= 0.01;
    if (!same)
      TB_ERROR("job %d eye %d: model output gives %.3f dB against the true view, its counters file says %.3f dB", slot,
               e, fixed, job.psnr_fixed[e]);
    TB_INFO("job %d eye %d: Y-PSNR %.3f dB, double path %.3f dB", slot, e, hw, job.psnr_double[e]);
    if (std::isinf(job.psnr_double[e])) {
      if (!std::isinf(hw)) TB_ERROR("job %d eye %d: Y-PSNR %.3f dB where the double path is exact", slot, e, hw);
      continue;
    }
    double margin = hw - job.psnr_double[e];
    worst_psnr_margin = std::min(worst_psnr_margin, margin);
    if (margin < -0.1)
      TB_ERROR("job %d eye %d: Y-PSNR %.3f dB is more than 0.1 dB below the double path's %.3f dB", slot, e, hw,
               job.psnr_double[e]);
  }
}

// ----------------------------------------------------------------------------
// Register sequences
// ----------------------------------------------------------------------------
void Harness::boot() {
  busy_sequence = true;
  csr.immediate = true;
  csr.expect(REG_ID, ID_VALUE, ~0u, "ID in the first cycle after reset");
  uint32_t build_value = uint32_t(build.max_width) | (uint32_t(build.band) << 16) | (uint32_t(build.depth_bits) << 24);
  csr.expect(REG_BUILD, build_value, 0x0FFFFFFF, "BUILD");
  csr.write(REG_ID, 0, [](uint32_t, uint32_t resp) {
    if (resp) TB_ERROR("CSR write to ID: resp %u, expected OKAY", resp);
  });
  csr.expect(REG_ID, ID_VALUE, ~0u, "ID after a write to it");
  csr.read(REG_UNMAPPED, [](uint32_t data, uint32_t resp) {
    if (resp != RESP_SLVERR || data) TB_ERROR("CSR unmapped read: 0x%08x resp %u, expected 0 and SLVERR", data, resp);
  });
  csr.expect(REG_EYE0_ROWS, 0xFFFF0000, ~0u, "EYE0_ROWS after reset");
  csr.expect(REG_JOB_SEQ, 0, 0xFFFF, "JOB_SEQ after reset");
  csr.write(REG_IRQ_ENABLE, 0xF);
  csr.expect(REG_IRQ_ENABLE, 0xF, 0xF, "IRQ_ENABLE");
  if (mesh_case) csr.expect(REG_BUILD_MESH, uint32_t(build.mesh_rows), 0xFF, "BUILD_MESH");
  if (strip_case) {
    fdb::BuildParams model_build;
    model_build.band = build.band;
    model_build.mesh_rows = build.mesh_rows;
    csr.expect(REG_BUILD_STRIP, (uint32_t(fdb::STRIP_PIX_MIN) << 16) | uint32_t(fdb::strip_min(model_build)), ~0u,
               "BUILD_STRIP");
  }

  csr.read(REG_STATUS, [this](uint32_t status, uint32_t) { idle_poll(status, Phase::Run); });
}

// Polls STATUS until the block is idle, then moves on.
void Harness::idle_poll(uint32_t status, Phase next) {
  if (status & STATUS_IDLE) {
    busy_sequence = false;
    phase = next;
    if (next == Phase::Final) final_checks();
    return;
  }
  csr.read(REG_STATUS, [this, next](uint32_t value, uint32_t) { idle_poll(value, next); });
}

void Harness::push_job() {
  int slot = pushed;
  const Job& job = *plan[slot];
  const uint64_t offset = slot_offset(slot);
  if (opt.strip_refusals && !refusals_done) {
    push_refusals(slot, offset);
    return;
  }
  busy_sequence = true;
  csr.read(REG_STATUS, [this, slot, &job, offset](uint32_t status, uint32_t) {
    if ((status & 7) >= 4) {
      busy_sequence = false;
      return;
    }
    // With the mesh disabled the block must ignore OUT_SIZE and the mesh planes, so they may hold
    // values that a push with the mesh enabled would refuse.
    for (auto& reg : job.registers) {
      uint32_t value = moved_register(job, reg.first, reg.second, offset);
      if (opt.garbage_out_size && job.mesh_keys && !job.mesh_en) {
        if (reg.first == REG_OUT_SIZE) value = random.range(0, 0xFFFFFFFFu) | 0x00010001u;
        if (reg.first >= REG_PLANE10 && reg.first < REG_OUT_SIZE) value = random.range(1, 0xFFFF) | 0x8u;
      }
      const uint32_t reg_offset = reg.first;
      csr.write(reg.first, value, [reg_offset](uint32_t, uint32_t resp) {
        if (resp) TB_ERROR("CSR write to staging register 0x%03x: resp %u, expected OKAY", reg_offset, resp);
      });
    }
    csr.write(REG_ISP_FRAME, (uint32_t(slot) << 16) | uint32_t(slot));
    tracker.add_job(&job, offset);
    for (const auto& fail : job.pose_fails)
      mem.read_errors.insert(BurstKey(slot, FIRST_POSE_PLANE + fail.first, 0, fail.second));
    pushed++;
    csr.write(REG_CTRL, CTRL_PUSH, [this, slot](uint32_t, uint32_t) {
      if (int(push_cycles.size()) <= slot) push_cycles.resize(slot + 1, 0);
      push_cycles[slot] = csr_bvalid_rise - 1;
    });
    csr.expect(REG_JOB_SEQ, uint32_t(slot + 1), 0xFFFF, "JOB_SEQ after a push");
    // PUSH_BAD stays set from the refusals of this run, and JOB_SEQ shows a refusal instead
    csr.read(REG_ERR_FLAGS, [this, slot](uint32_t flags, uint32_t) {
      busy_sequence = false;
      if (flags & (refused ? 0x4 : 0xC)) TB_ERROR("push of job %d refused, ERR_FLAGS 0x%02x", slot, flags);
    });
  });
}

// Pushes of the first job with one strip field broken at a time. The model decides that each is
// refused, and the block must count it, set PUSH_BAD and take no sequence number.
void Harness::push_refusals(int slot, uint64_t offset) {
  const Job& job = *plan[slot];
  refusals_done = true;
  busy_sequence = true;
  fdb::BuildParams model_build;
  model_build.max_width = build.max_width;
  model_build.band = build.band;
  model_build.depth_bits = build.depth_bits;
  model_build.mesh_rows = build.mesh_rows;
  const int strip_min = fdb::strip_min(model_build);
  const uint32_t rows = job.strip_en ? uint32_t(job.strip_rows) : uint32_t(strip_min);
  int narrow_rows = 0;
  for (int r = strip_min; r <= 2048 && r * job.width < fdb::STRIP_PIX_MIN; r *= 2) narrow_rows = r;
  if (!narrow_rows)
    TB_ERROR("strip refusals: no STRIP_ROWS from %d gives a strip below %d pixels at width %d", strip_min,
             fdb::STRIP_PIX_MIN, job.width);

  struct Variant {
    const char* what;
    uint32_t rows;
    uint64_t pose_addr[2];
  };
  const uint64_t base0 = job.pose_addr[0] + offset, base1 = job.pose_addr[1] + offset;
  std::vector<Variant> variants = {
      {"STRIP_ROWS below STRIP_MIN", uint32_t(strip_min / 2), {base0, base1}},
      {"STRIP_ROWS not a power of two", uint32_t(strip_min + strip_min / 2), {base0, base1}},
      {"STRIP_ROWS above 2048", 4096, {base0, base1}},
      {"STRIP_ROWS x W below STRIP_PIX_MIN", uint32_t(narrow_rows), {base0, base1}},
      {"POSE0 base not a multiple of 256", rows, {base0 + 64, base1}},
      {"POSE1 base not a multiple of 256", rows, {base0, base1 + 128}},
  };
  for (const Variant& variant : variants) {
    if (!variant.rows) continue;
    fdb::Job model = job.model_job;
    model.strip_en = 1;
    model.strip_rows = variant.rows;
    for (int r = 0; r < 2; r++) model.pose_addr[r] = variant.pose_addr[r];
    std::string reason;
    if (fdb::job_accepted(model, model_build, reason)) {
      TB_ERROR("strip refusals: the model accepts the job with %s", variant.what);
      continue;
    }
    for (auto& reg : job.registers) csr.write(reg.first, moved_register(job, reg.first, reg.second, offset));
    csr.write(REG_STRIP, (variant.rows << 16) | 1u);
    for (int r = 0; r < 2; r++) {
      csr.write(REG_POSE0 + 8 * r, uint32_t(variant.pose_addr[r] & 0xFFFFFFFFu));
      csr.write(REG_POSE0 + 8 * r + 4, uint32_t(variant.pose_addr[r] >> 32) & 0xFF);
    }
    csr.write(REG_CTRL, CTRL_PUSH);
    refused++;
    TB_INFO("push with %s, refused by the model: %s", variant.what, reason.c_str());
    csr.expect(REG_JOB_SEQ, uint32_t(slot), 0xFFFF, "JOB_SEQ after a push the strip checks refuse");
    csr.expect(REG_ERR_FLAGS, ERR_PUSH_BAD, 0xC, "ERR_FLAGS PUSH_BAD and PUSH_FULL after a refused push");
    csr.expect(REG_CNT_REFUSED, uint32_t(refused), ~0u, "CNT_REFUSED after a refused push");
  }
  csr.read(REG_STATUS, [this](uint32_t status, uint32_t) {
    busy_sequence = false;
    if (status & 7) TB_ERROR("STATUS queue level %u after refused pushes only", status & 7);
  });
}

// Flags a frame must report, from the model and the errors injected into it
uint32_t Harness::expected_flags(int slot) const {
  const Job& job = *tracker.job(slot);
  uint32_t flags = 0;
  if (slot < int(mem.read_errors_per_slot.size()) && mem.read_errors_per_slot[slot]) flags |= 1u << 0;
  if (slot < int(mem.write_errors_per_slot.size()) && mem.write_errors_per_slot[slot]) flags |= 1u << 1;
  if (job.pose) flags |= 1u << 3;
  if (job.band_drops) flags |= 1u << 4;
  if (job.win_drops) flags |= 1u << 5;
  if (job.mesh_flag) flags |= 1u << 6;
  if (job.mesh_pace[0] || job.mesh_pace[1]) flags |= 1u << 7;
  return flags;
}

void Harness::read_done_info() {
  int slot = done_checked++;
  busy_sequence = true;
  csr.read(REG_DONE_INFO, [this, slot](uint32_t info, uint32_t resp) {
    uint32_t want = 0x80000000u | (expected_flags(slot) << 16) | job_seq(slot);
    done_info_compared++;
    if (resp || info != want)
      TB_ERROR("DONE_INFO of job %d: 0x%08x, expected 0x%08x (valid, flags, seq)", slot, info, want);
    csr.write(REG_CTRL, CTRL_DONE_POP, [this](uint32_t, uint32_t) { busy_sequence = false; });
  });
}

// ----------------------------------------------------------------------------
// Sequencer, run between CSR sequences
// ----------------------------------------------------------------------------
void Harness::sequence() {
  if (phase != Phase::Run || busy_sequence || !csr.idle()) return;
  if (done_checked < done) {
    read_done_info();
    return;
  }
  if (pushed < int(plan.size())) {
    bool gate = opt.late_from < 0 || pushed < opt.late_from || frame_gate(pushed);
    if (gate) push_job();
    return;
  }
  if (done == int(plan.size()) && done_checked == done) {
    busy_sequence = true;
    csr.read(REG_STATUS, [this](uint32_t status, uint32_t) { idle_poll(status, Phase::Final); });
  }
}

void Harness::final_checks() {
  busy_sequence = true;
  int64_t band = 0, win = 0, mesh_drops = 0, ztests = 0;
  uint32_t flags = 0, pace = 0;
  for (int slot = 0; slot < pushed; slot++) {
    const Job& job = *tracker.job(slot);
    band += job.band_drops;
    win += job.win_drops;
    ztests += job.ztests;
    mesh_drops += job.mesh_drops;
    uint32_t f = expected_flags(slot);
    if (f & 1) flags |= 1u << 0;
    if (f & 2) flags |= 1u << 1;
    if (f & 8) flags |= 1u << 5;
    if (f & 16) flags |= 1u << 6;
    if (f & 32) flags |= 1u << 7;
    if (f & 64) flags |= 1u << 8;
    pace |= (job.mesh_pace[0] ? 1u : 0u) | (job.mesh_pace[1] ? 2u : 0u);
  }
  model_ztests = uint64_t(ztests);
  csr.expect(REG_STATUS, STATUS_IDLE, 0xFF, "STATUS at the end (idle, queue empty, banks free)");
  csr.expect(REG_CNT_BAND, uint32_t(band), ~0u, "CNT_BAND", &cnt_band);
  csr.expect(REG_CNT_WIN, uint32_t(win), ~0u, "CNT_WIN", &cnt_win);
  csr.expect(REG_CNT_RD_ERR, uint32_t(mem.stats.read_errors), ~0u, "CNT_RD_ERR");
  csr.expect(REG_CNT_WR_ERR, uint32_t(mem.stats.write_errors), ~0u, "CNT_WR_ERR");
  csr.expect(REG_CNT_REFUSED, uint32_t(refused), ~0u, "CNT_REFUSED");
  if (refused) flags |= ERR_PUSH_BAD;
  csr.expect(REG_CNT_FRAMES, uint32_t(done), ~0u, "CNT_FRAMES");
  csr.expect(REG_ERR_FLAGS, flags, mesh_case ? 0x1FF : 0xFF, "ERR_FLAGS");
  csr.expect(REG_DONE_INFO, 0, 0xC0000000u, "DONE_INFO after every pop");
  if (mesh_case) {
    csr.expect(REG_CNT_MESH, uint32_t(mesh_drops), ~0u, "CNT_MESH");
    csr.expect(REG_MESH_STATUS, pace, 0x3, "MESH_STATUS");
  }

  int last = pushed - 1;
  const Job& job = *tracker.job(last);
  for (int e = 0; e < 2; e++)
    csr.expect(REG_EYE0_ROWS + 4 * e, (job_seq(last) << 16) | uint32_t(job.out_height), ~0u, "EYEe_ROWS at the end");
  for (int r = 0; r < 2; r++)
    csr.expect(REG_ISP0 + 4 * r, 0x80000000u | (uint32_t(job.height) << 16) | uint32_t(last), ~0u, "ISPr at the end");

  // interrupt causes and their clearing
  csr.read(REG_IRQ_STATUS, [this, flags](uint32_t status, uint32_t) {
    uint32_t want = 1u | (flags ? 4u : 0u) | ((flags >> 5) & 1u ? 8u : 0u);
    if ((status & 0xD) != want) TB_ERROR("IRQ_STATUS 0x%x, expected 0x%x in bits 0, 2 and 3", status, want);
    if (!top->o_irq) TB_ERROR("o_irq low with IRQ_STATUS 0x%x enabled", status);
  });
  csr.write(REG_ERR_FLAGS, mesh_case ? 0x1FF : 0xFF);
  csr.write(REG_IRQ_STATUS, 0xF);
  csr.expect(REG_ERR_FLAGS, 0, mesh_case ? 0x1FF : 0xFF, "ERR_FLAGS after clearing");
  if (mesh_case) {
    csr.write(REG_MESH_STATUS, 0x3);
    csr.expect(REG_MESH_STATUS, 0, 0x3, "MESH_STATUS after clearing");
  }
  csr.read(REG_IRQ_STATUS, [this](uint32_t status, uint32_t) {
    if (status & 0xF) TB_ERROR("IRQ_STATUS 0x%x after clearing", status);
    if (top->o_irq) TB_ERROR("o_irq high after clearing every cause");
    phase = Phase::Done;
  });
}

// ----------------------------------------------------------------------------
// Main loop
// ----------------------------------------------------------------------------
int Harness::run() {
  plan_isp();
  for (int j = 0; opt.check_latency && j < int(plan.size()); j++)
    if (!latency_target[j])
      TB_INFO("job %d: latency measured, not checked, as its ISP rows come faster than one per %.1f cycles", j,
              row_time);
    else if ((plan[j]->mesh_pace[0] || plan[j]->mesh_pace[1]) && !opt.pace_targets)
      TB_INFO("job %d: latency measured, not checked, as its mesh falls behind the forward path", j);
    else if (behind[j] && !opt.pace_targets)
      TB_INFO("job %d: latency measured, not checked, as an earlier job fell behind the forward path", j);
  start_reset(int(random.range(5, 15)));
  last_progress = cycle;
  while (phase != Phase::Done) {
    tick();
    if (phase == Phase::Run) sequence();
    if (!opt.reset_in_wait.empty() && !reset_done_once && phase == Phase::Run) hold_ready();

    if (!reset_done_once && phase == Phase::Run && reset_due()) {
      reset_done_once = true;
      TB_INFO("reset in mid-traffic: %d jobs pushed, %d done, %llu reads and %llu writes issued, %d reads outstanding",
              pushed, done, (unsigned long long)mem.stats.read_bursts, (unsigned long long)mem.stats.write_bursts,
              mem.reads_outstanding());
      if (!opt.reset_in_wait.empty())
        TB_INFO("reset for 3 cycles while the valid of channel %s has waited %d cycles for its ready, held low "
                "after %lld handshakes", opt.reset_in_wait.c_str(), wait_cycles, (long long)opt.reset_wait_after);
      start_reset(opt.reset_in_wait.empty() ? int(random.range(3, 12)) : 3);
      last_progress = cycle;
    }

    if (context->gotError() || context->gotFinish()) {
      Log::get().cycle = cycle;
      TB_ERROR("simulation stopped by an RTL assertion or $stop, printed above with its cycle as the time");
      break;
    }
    if (cycle >= opt.max_cycles) {
      TB_ERROR("watchdog: %llu cycles without finishing", (unsigned long long)cycle);
      break;
    }
    if (phase != Phase::Reset && cycle - last_progress > opt.stall_limit) {
      TB_ERROR("watchdog: no bus activity or frame for %llu cycles (%d pushed, %d done, %d reads outstanding)",
               (unsigned long long)opt.stall_limit, pushed, done, mem.reads_outstanding());
      break;
    }
    if (Log::get().errors > 2000000) break;
  }

  // completion of every reference read and every evaluator seen
  for (int slot = 0; slot < pushed; slot++) {
    size_t missing = tracker.missing(slot, 0, NUM_REF_PLANES);
    if (missing) TB_ERROR("job %d: %zu reference bytes not read exactly once", slot, missing);
    missing = tracker.missing(slot, FIRST_MESH_PLANE, FIRST_POSE_PLANE);
    if (missing) TB_ERROR("job %d: %zu mesh bytes not read exactly once", slot, missing);
    missing = tracker.missing(slot, FIRST_POSE_PLANE, NUM_PLANES);
    if (missing) TB_ERROR("job %d: %zu pose table bytes not read exactly once", slot, missing);
  }
  if (opt.check_mesh_ahead) {
    if (!plan[0]->mesh_en) TB_ERROR("--check-mesh-ahead needs a first job with the mesh enabled");
    else if (mesh_ahead_bursts == 0) TB_ERROR("job 0: no read of knot row 0 or 1 seen");
    for (int e = 0; e < 2; e++)
      if (mesh_ahead_late[e])
        TB_ERROR("job 0 eye %d: knot row 0 or 1 requested only after reference row 0 was ready", e);
  }
  for (int i = 0; i < NUM_EVALUATORS; i++) {
    if (!((opt.pos_mask >> i) & 1)) continue;
    if (pos_monitor().stats[i].checked == 0)
      TB_ERROR("evaluator %d reported no position (monitor not bound or evaluator idle)", i);
    for (int slot = tracker.first_live(); slot < done; slot++) pos_monitor().check_row_count(i, slot);
  }
  if ((opt.reset_after_reads >= 0 || opt.reset_in_frame >= 0 || !opt.reset_in_wait.empty()) && !reset_done_once)
    TB_ERROR("the mid-traffic reset never happened");
  check_wraps();
  report_timed_reads();
  if (opt.expect_rotation && !pos_monitor().zero_increment_maps)
    TB_ERROR("no evaluator ran a map between cameras that share a centre");
  if (opt.expect_identity && !pos_monitor().identity_maps) TB_ERROR("no evaluator ran a map between identical cameras");

  // target figures missed, each line led by the figure's name
  if (latency_missed_rows)
    std::printf("MISSED latency %.2f row times against 48, eye rows over the limit: %llu\n", latency_missed_max,
                (unsigned long long)latency_missed_rows);
  if (frame_time_missed_frames)
    std::printf("MISSED frame-time %.4f x W x H against 1.1, frames over the limit: %llu\n",
                double(frame_time_missed_max) / (double(jobs[0].width) * jobs[0].height),
                (unsigned long long)frame_time_missed_frames);
  summary();
  if (Log::get().errors) return 1;
  return Log::get().misses ? STATUS_FIGURES_MISSED : 0;
}

// Each phase, before and after the reset, must carry the running numbers past their wraps.
void Harness::check_wraps() {
  if (!opt.wrap_rows) return;
  const uint64_t wraps = opt.reset_between_wraps ? 1 : 2;
  auto check = [](const char* what, const char* when, uint64_t seen, uint64_t needed) {
    if (seen < needed)
      TB_ERROR("%s %s: %llu, short of the %llu that wrap the numbers", what, when, (unsigned long long)seen,
               (unsigned long long)needed);
  };
  check("running rows", "since the reset", running_rows, wraps * opt.wrap_rows);
  check("running knot rows", "since the reset", running_knot_rows, wraps * opt.wrap_knot_rows);
  if (!opt.reset_between_wraps) return;
  check("running rows", "before the reset", rows_before_reset, opt.wrap_rows);
  check("running knot rows", "before the reset", knot_rows_before_reset, opt.wrap_knot_rows);
}

// A read burst of fixed latency shows a frame's completion against a late response only when it is
// the last read burst of its job.
void Harness::report_timed_reads() {
  for (const auto& entry : mem.timed_reads) {
    int slot, plane, row, chunk;
    std::tie(slot, plane, row, chunk) = entry.first;
    const AxiMemory::TimedRead& timed = entry.second;
    if (!timed.seen || !timed.done || slot >= int(last_reads.size())) {
      TB_ERROR("read burst %d:%d:%d:%d of fixed latency: %s", slot, plane, row, chunk,
               timed.seen ? "no RLAST handshake" : "never requested");
      continue;
    }
    TB_INFO("read burst %d:%d:%d:%d (%s row %d) of latency %u: AR in cycle %llu, RLAST in cycle %llu", slot, plane,
            row, chunk, plane_name(plane), row, timed.latency, (unsigned long long)timed.accepted,
            (unsigned long long)timed.last);
    const LastRead& last = last_reads[slot];
    const BurstKey last_key(last.owner.slot, last.owner.plane, last.owner.row, last.owner.column / 256);
    if (last_key != entry.first)
      TB_ERROR("read burst %d:%d:%d:%d is not the last read burst of job %d, which was %s row %d chunk %d in cycle %llu",
               slot, plane, row, chunk, slot, plane_name(last.owner.plane), last.owner.row, last.owner.column / 256,
               (unsigned long long)last.cycle);
    else
      TB_INFO("job %d: read burst %d:%d:%d:%d is its last read burst", slot, slot, plane, row, chunk);
    if (slot < int(done_cycles.size())) {
      const uint64_t done_cycle = done_cycles[slot];
      const char* order = done_cycle < timed.last ? "before" : done_cycle == timed.last ? "in the cycle of" : "after";
      TB_INFO("frame %d done in cycle %llu, %s the RLAST of read burst %d:%d:%d:%d", slot,
              (unsigned long long)done_cycle, order, slot, plane, row, chunk);
    }
  }
}

void Harness::summary() {
  Log::get().summary();
  double max_pos = 0;
  uint64_t checked = 0, stripless_rows = 0, stripless_positions = 0;
  for (auto& s : pos_monitor().stats) {
    max_pos = std::max(max_pos, s.max_error);
    checked += s.checked;
    stripless_rows += s.rows_without_strip;
    stripless_positions += s.positions_without_strip;
  }
  char margin[32] = "none";
  if (worst_psnr_margin < 1e9) std::snprintf(margin, sizeof(margin), "%.3f", worst_psnr_margin);
  char text[3072];
  std::snprintf(text, sizeof(text),
                "cycles %llu\nframes %d\nframe_time_max %llu\nframe_time_ratio %.4f\nlatency_rows_max %.2f\n"
                "positions_checked %llu\nposition_error_max_px %.5f\npsnr_margin_min_db %s\n"
                "read_bursts %llu\nwrite_bursts %llu\nread_errors %llu\nwrite_errors %llu\n"
                "early_read_bursts %llu\nbytes_read_outside %llu\nbytes_written_outside %llu\n"
                "frames_compared %llu\nsample_mismatches %llu\ndone_info_compared %d\neye_rows_checked %llu\n"
                "cnt_band %u\ncnt_win %u\nmodel_ztests %llu\nmesh_bursts %llu\nmesh_read_errors %llu\n"
                "cover_mesh_outside_pixels %llu\ncover_mesh_drops %llu\ncover_mesh_ring_limit_rows %llu\n"
                "cover_mesh_pace_frames %llu\ncover_mesh_read_errors %llu\ncover_mesh_smaller_frames %llu\n"
                "frames_planned %zu\nrunning_rows_before_reset %llu\nrunning_rows_since_reset %llu\n"
                "running_knot_rows_before_reset %llu\nrunning_knot_rows_since_reset %llu\nisp_rows_ignored %llu\n"
                "pose_bursts %llu\npose_read_errors %llu\nrefused_pushes %d\ncover_strip_frames %llu\n"
                "cover_long_last_strip %llu\ncover_frame_below_strip %llu\nrows_without_strip %llu\n"
                "positions_without_strip %llu\nerrors %d\n",
                (unsigned long long)cycle, done, (unsigned long long)frame_time_max,
                double(frame_time_max) / (double(jobs[0].width) * jobs[0].height), worst_latency,
                (unsigned long long)checked, max_pos, margin, (unsigned long long)mem.stats.read_bursts,
                (unsigned long long)mem.stats.write_bursts, (unsigned long long)mem.stats.read_errors,
                (unsigned long long)mem.stats.write_errors, (unsigned long long)mem.stats.early_reads,
                (unsigned long long)mem.stats.read_bytes_outside, (unsigned long long)mem.stats.write_bytes_outside,
                (unsigned long long)frames_compared, (unsigned long long)mismatches, done_info_compared,
                (unsigned long long)eye_rows_checked, cnt_band, cnt_win, (unsigned long long)model_ztests,
                (unsigned long long)mem.stats.mesh_bursts,
                (unsigned long long)mem.stats.mesh_errors, (unsigned long long)cover_outside,
                (unsigned long long)cover_drops, (unsigned long long)cover_ring_limit, (unsigned long long)cover_pace,
                (unsigned long long)mem.stats.mesh_errors, (unsigned long long)cover_smaller, plan.size(),
                (unsigned long long)rows_before_reset, (unsigned long long)running_rows,
                (unsigned long long)knot_rows_before_reset, (unsigned long long)running_knot_rows,
                (unsigned long long)isp.orphan_rows, (unsigned long long)mem.stats.pose_bursts,
                (unsigned long long)mem.stats.pose_errors, refused, (unsigned long long)cover_strip_frames,
                (unsigned long long)cover_long_last, (unsigned long long)cover_one_strip,
                (unsigned long long)stripless_rows, (unsigned long long)stripless_positions, Log::get().errors);
  std::fputs(text, stdout);
  if (!opt.report.empty()) {
    std::ofstream out(opt.report);
    out << text;
  }
}

// ----------------------------------------------------------------------------
// Entry
// ----------------------------------------------------------------------------
int main(int argc, char** argv) {
  Options opt = parse_options(argc, argv);
  BuildParams build;

  std::vector<Job> jobs(opt.jobs);
  bool prepare = !opt.prepare_dir.empty();
  for (int j = 0; j < opt.jobs; j++)
    if (!load_job(opt.case_dir, opt.expect_dir, j, jobs[j], !prepare)) return 1;
  if (prepare) return prepare_error_case(opt, jobs);
  if (!plan_frames(opt, jobs)) return 2;
  uint64_t end = 0;
  const uint64_t span = address_span(jobs, end);
  const uint64_t repeats = uint64_t(opt.frames - 1) / jobs.size();
  if (repeats * span + end > AXI_ADDRESS_END) {
    std::fprintf(stderr, "%d frames of this case do not fit the 40-bit address space\n", opt.frames);
    return 2;
  }
  if (opt.frames != opt.jobs)
    TB_INFO("plan of %d frames from the case's %d jobs%s", opt.frames, opt.jobs,
            opt.reset_in_frame >= 0 ? ", with a reset in mid-frame" : "");
  if (opt.reset_in_frame >= 0) TB_INFO("reset planned in frame %d", opt.reset_in_frame);

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Harness harness(opt, jobs, span, context.get());
  int rc = harness.run();
#if VM_COVERAGE
  if (!opt.coverage.empty()) context->coveragep()->write(opt.coverage.c_str());
#endif
  std::printf("%s\n", rc == 0 ? "PASS" : rc == STATUS_FIGURES_MISSED ? "FAIL (target figures only)" : "FAIL");
  return rc;
}
