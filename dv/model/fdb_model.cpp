// ============================================================================
// fdb_model.cpp : model frame sequence and case folder I/O
// ============================================================================

#include "fdb_internal.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <sstream>
#include <stdexcept>

namespace fdb {

// ============================================================================
// Job files
// ============================================================================
namespace {

std::map<std::string, uint64_t*> job_fields(Job& job, std::vector<uint64_t>& store) {
  std::map<std::string, uint64_t*> fields;
  store.assign(160, 0);
  size_t next = 0;
  const auto add = [&](const std::string& name) { fields[name] = &store[next++]; };
  static const char* cam_names[] = {"FX", "FY", "CX", "CY"};
  static const char* trans_names[] = {"TX", "TY", "TZ"};
  for (int c = 0; c < 4; ++c) {
    const std::string prefix = "CAM" + std::to_string(c) + "_";
    for (const char* n : cam_names) add(prefix + n);
    for (int i = 0; i < 3; ++i)
      for (int j = 0; j < 3; ++j) add(prefix + "R" + std::to_string(i) + std::to_string(j));
    for (const char* n : trans_names) add(prefix + n);
  }
  for (const char* n : {"NEAR", "FAR", "WIDTH", "HEIGHT", "BLEND_THR", "BG_THR", "EXPAND", "NARROW",
                        "ISP_FRAME0", "ISP_FRAME1", "MESH_EN", "OUT_WIDTH", "OUT_HEIGHT"})
    add(n);
  for (int p = 0; p < NUM_PLANES; ++p) {
    add("PLANE" + std::to_string(p) + "_ADDR");
    add("PLANE" + std::to_string(p) + "_STRIDE");
  }
  for (const char* n : {"STRIP_EN", "STRIP_ROWS", "POSE0_ADDR", "POSE1_ADDR"}) add(n);
  for (const char* n : {"TEMPORAL_EN", "HIST0_ADDR", "HIST0_STRIDE", "HIST1_ADDR", "HIST1_STRIDE"})
    add(n);
  for (int i = 0; i < 3; ++i)
    for (int j = 0; j < 3; ++j) add("MOTION_R" + std::to_string(i) + std::to_string(j));
  for (const char* n : {"MOTION_TX", "MOTION_TY", "MOTION_TZ", "HIST_THR", "AGE_LIMIT"}) add(n);
  (void)job;
  return fields;
}

void store_to_job(const std::vector<uint64_t>& v, Job& job) {
  size_t k = 0;
  for (int c = 0; c < 4; ++c) {
    job.cam[c].fx = uint32_t(v[k++]);
    job.cam[c].fy = uint32_t(v[k++]);
    job.cam[c].cx = uint32_t(v[k++]);
    job.cam[c].cy = uint32_t(v[k++]);
    for (int i = 0; i < 9; ++i) job.cam[c].rot[i] = uint32_t(v[k++]);
    for (int i = 0; i < 3; ++i) job.cam[c].trans[i] = uint32_t(v[k++]);
  }
  job.near_mm = uint32_t(v[k++]);
  job.far_mm = uint32_t(v[k++]);
  job.width = uint32_t(v[k++]);
  job.height = uint32_t(v[k++]);
  job.blend_thr = uint32_t(v[k++]);
  job.bg_thr = uint32_t(v[k++]);
  job.expand = uint32_t(v[k++]);
  job.narrow = uint32_t(v[k++]);
  job.isp_frame[0] = uint32_t(v[k++]);
  job.isp_frame[1] = uint32_t(v[k++]);
  job.mesh_en = uint32_t(v[k++]);
  job.out_width = uint32_t(v[k++]);
  job.out_height = uint32_t(v[k++]);
  for (int p = 0; p < NUM_PLANES; ++p) {
    job.plane_addr[p] = v[k++] & ((uint64_t(1) << 40) - 1);
    job.plane_stride[p] = uint32_t(v[k++]);
  }
  job.strip_en = uint32_t(v[k++]);
  job.strip_rows = uint32_t(v[k++]);
  for (int r = 0; r < 2; ++r) job.pose_addr[r] = v[k++] & ((uint64_t(1) << 40) - 1);
  job.temporal_en = uint32_t(v[k++]);
  for (int e = 0; e < 2; ++e) {
    job.hist_addr[e] = v[k++] & ((uint64_t(1) << 40) - 1);
    job.hist_stride[e] = uint32_t(v[k++]);
  }
  for (int i = 0; i < 9; ++i) job.motion_rot[i] = uint32_t(v[k++]);
  for (int i = 0; i < 3; ++i) job.motion_trans[i] = uint32_t(v[k++]);
  job.hist_thr = uint32_t(v[k++]);
  job.age_limit = uint32_t(v[k++]);
}

void job_to_store(const Job& job, std::vector<uint64_t>& v) {
  size_t k = 0;
  for (int c = 0; c < 4; ++c) {
    v[k++] = job.cam[c].fx;
    v[k++] = job.cam[c].fy;
    v[k++] = job.cam[c].cx;
    v[k++] = job.cam[c].cy;
    for (int i = 0; i < 9; ++i) v[k++] = job.cam[c].rot[i];
    for (int i = 0; i < 3; ++i) v[k++] = job.cam[c].trans[i];
  }
  for (uint64_t value : {uint64_t(job.near_mm), uint64_t(job.far_mm), uint64_t(job.width),
                         uint64_t(job.height), uint64_t(job.blend_thr), uint64_t(job.bg_thr),
                         uint64_t(job.expand), uint64_t(job.narrow), uint64_t(job.isp_frame[0]),
                         uint64_t(job.isp_frame[1]), uint64_t(job.mesh_en),
                         uint64_t(job.out_width), uint64_t(job.out_height)})
    v[k++] = value;
  for (int p = 0; p < NUM_PLANES; ++p) {
    v[k++] = job.plane_addr[p];
    v[k++] = job.plane_stride[p];
  }
  v[k++] = job.strip_en;
  v[k++] = job.strip_rows;
  for (int r = 0; r < 2; ++r) v[k++] = job.pose_addr[r];
  v[k++] = job.temporal_en;
  for (int e = 0; e < 2; ++e) {
    v[k++] = job.hist_addr[e];
    v[k++] = job.hist_stride[e];
  }
  for (int i = 0; i < 9; ++i) v[k++] = job.motion_rot[i];
  for (int i = 0; i < 3; ++i) v[k++] = job.motion_trans[i];
  v[k++] = job.hist_thr;
  v[k++] = job.age_limit;
}

// Keys that older case folders leave out
bool optional_field(const std::string& name) {
  return name == "MESH_EN" || name == "OUT_WIDTH" || name == "OUT_HEIGHT" ||
         name.rfind("PLANE10_", 0) == 0 || name.rfind("PLANE11_", 0) == 0 ||
         name == "STRIP_EN" || name == "STRIP_ROWS" || name == "POSE0_ADDR" ||
         name == "POSE1_ADDR" || name == "TEMPORAL_EN" || name.rfind("HIST", 0) == 0 ||
         name.rfind("MOTION_", 0) == 0 || name == "AGE_LIMIT";
}

}  // namespace

bool read_job(const std::string& path, Job& job, std::string& error) {
  std::ifstream in(path);
  if (!in) {
    error = "cannot open " + path;
    return false;
  }
  std::vector<uint64_t> store;
  auto fields = job_fields(job, store);
  std::map<std::string, bool> seen;
  std::string line;
  int number = 0;
  while (std::getline(in, line)) {
    ++number;
    std::istringstream words(line);
    std::string name, text;
    if (!(words >> name) || name[0] == '#') continue;
    if (!(words >> text)) {
      error = path + ":" + std::to_string(number) + ": missing value";
      return false;
    }
    auto it = fields.find(name);
    if (it == fields.end()) {
      error = path + ":" + std::to_string(number) + ": unknown register " + name;
      return false;
    }
    const bool hex = text.size() > 2 && text[0] == '0' && (text[1] == 'x' || text[1] == 'X');
    char* end = nullptr;
    const long long value = std::strtoll(text.c_str(), &end, hex ? 16 : 10);
    if (*end != '\0') {
      error = path + ":" + std::to_string(number) + ": bad value " + text;
      return false;
    }
    *it->second = uint64_t(value);
    seen[name] = true;
  }
  for (const auto& field : fields) {
    if (!seen.count(field.first) && !optional_field(field.first)) {
      error = path + ": missing register " + field.first;
      return false;
    }
  }
  store_to_job(store, job);
  if (!seen.count("OUT_WIDTH")) job.out_width = job.width;
  if (!seen.count("OUT_HEIGHT")) job.out_height = job.height;
  return true;
}

bool job_accepted(const Job& job, const BuildParams& build, std::string& reason) {
  reason.clear();
  const uint32_t width = job.width & 0xFFFF;
  const uint32_t height = job.height & 0xFFFF;
  const uint32_t narrow = job.narrow & 7;
  if ((width % 64) != 0 || width < 64 || width > uint32_t(build.max_width))
    reason = "width " + std::to_string(width);
  else if ((height % 2) != 0 || height < 2 || height > uint32_t(MAX_HEIGHT))
    reason = "height " + std::to_string(height);
  else if (job.near_mm == 0 || job.near_mm >= job.far_mm)
    reason = "near and far planes";
  else if (narrow < 1 || narrow > 4)
    reason = "narrow limit " + std::to_string(narrow);
  for (int p = 0; p < 10 && reason.empty(); ++p) {
    if ((job.plane_addr[p] % 256) != 0 || (job.plane_stride[p] % 256) != 0 ||
        job.plane_stride[p] < 2 * width)
      reason = "plane " + std::to_string(p) + " address or stride";
  }

  // Output size and mesh planes, checked only with the mesh on
  if ((job.mesh_en & 1) && reason.empty()) {
    const uint32_t out_width = job.out_width & 0xFFFF;
    const uint32_t out_height = job.out_height & 0xFFFF;
    if ((out_width % 64) != 0 || out_width < 64 || out_width > width)
      reason = "output width " + std::to_string(out_width);
    else if ((out_height % 2) != 0 || out_height < 2 || out_height > height)
      reason = "output height " + std::to_string(out_height);
    const uint32_t row_bytes = 8 * (out_width / CELL + 1);
    for (int p = 10; p < NUM_PLANES && reason.empty(); ++p) {
      if ((job.plane_addr[p] % 256) != 0 || (job.plane_stride[p] % 256) != 0 ||
          job.plane_stride[p] < row_bytes)
        reason = "mesh plane " + std::to_string(p) + " address or stride";
    }
  }
  // Strip size and table bases, checked only with strips on
  if ((job.strip_en & 1) && reason.empty()) {
    const uint32_t rows = job.strip_rows;
    if ((rows & (rows - 1)) != 0 || rows < uint32_t(strip_min(build)) ||
        rows > uint32_t(MAX_HEIGHT))
      reason = "strip rows " + std::to_string(rows);
    else if (rows * width < uint32_t(STRIP_PIX_MIN))
      reason = "strip of " + std::to_string(rows * width) + " pixels";
    for (int r = 0; r < 2 && reason.empty(); ++r)
      if ((job.pose_addr[r] % POSE_BURST) != 0)
        reason = "pose table " + std::to_string(r) + " address";
  }

  // History planes and temporal fields, checked only with temporal filling on
  if ((job.temporal_en & 1) && reason.empty()) {
    if (job.mesh_en & 1)
      reason = "temporal filling with the mesh";
    else if ((job.age_limit & 7) == 0)
      reason = "age limit 0";
    for (int e = 0; e < 2 && reason.empty(); ++e)
      if ((job.hist_addr[e] % 256) != 0 || (job.hist_stride[e] % 256) != 0 ||
          job.hist_stride[e] < 2 * width)
        reason = "history plane " + std::to_string(e) + " address or stride";
  }
  for (int c = 0; c < 4 && reason.empty(); ++c) {
    const uint32_t lo = 64u << 16, hi = 8192u << 16;
    if (job.cam[c].fx < lo || job.cam[c].fx > hi || job.cam[c].fy < lo || job.cam[c].fy > hi)
      reason = "focal length of camera " + std::to_string(c);
  }
  return reason.empty();
}

bool write_job(const std::string& path, const Job& job) {
  Job copy = job;
  std::vector<uint64_t> store;
  auto fields = job_fields(copy, store);
  job_to_store(job, store);
  std::ofstream out(path);
  for (const auto& field : fields) {
    char text[32];
    std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)*field.second);
    out << field.first << " " << text << "\n";
  }
  return bool(out);
}

// ============================================================================
// Mesh output grid
// ============================================================================
int output_width(const Job& job) {
  return int(((job.mesh_en & 1) ? job.out_width : job.width) & 0xFFFF);
}

int output_height(const Job& job) {
  return int(((job.mesh_en & 1) ? job.out_height : job.height) & 0xFFFF);
}

int mesh_knot_columns(const Job& job) { return output_width(job) / CELL + 1; }

int mesh_knot_rows(const Job& job) { return (output_height(job) + CELL - 1) / CELL + 1; }

bool read_knots(const std::string& path, const Job& job, std::vector<int32_t>& knots) {
  const size_t count = 2 * size_t(mesh_knot_columns(job)) * mesh_knot_rows(job);
  std::ifstream in(path, std::ios::binary);
  if (!in) return false;
  std::vector<unsigned char> bytes(4 * count);
  in.read(reinterpret_cast<char*>(bytes.data()), std::streamsize(bytes.size()));
  if (size_t(in.gcount()) != bytes.size()) return false;
  knots.resize(count);
  for (size_t i = 0; i < count; ++i) {
    const uint32_t word = uint32_t(bytes[4 * i]) | uint32_t(bytes[4 * i + 1]) << 8 |
                          uint32_t(bytes[4 * i + 2]) << 16 | uint32_t(bytes[4 * i + 3]) << 24;
    knots[i] = int32_t(word);
  }
  return true;
}

bool write_knots(const std::string& path, const std::vector<int32_t>& knots) {
  std::ofstream out(path, std::ios::binary);
  std::vector<unsigned char> bytes(4 * knots.size());
  for (size_t i = 0; i < knots.size(); ++i)
    for (int k = 0; k < 4; ++k) bytes[4 * i + k] = uint8_t(uint32_t(knots[i]) >> (8 * k));
  out.write(reinterpret_cast<const char*>(bytes.data()), std::streamsize(bytes.size()));
  return bool(out);
}

bool read_mesh(const std::string& folder, int index, Job& job, std::string& error) {
  if (!(job.mesh_en & 1)) return true;
  for (int e = 0; e < 2; ++e) {
    const std::string path =
        folder + "/k" + std::to_string(index) + "_" + std::to_string(e) + ".raw";
    if (!read_knots(path, job, job.knots[e])) {
      error = "missing or short knots " + path;
      return false;
    }
  }
  return true;
}

// ============================================================================
// Per-strip poses
// ============================================================================
int strip_count(const Job& job) {
  if (!(job.strip_en & 1) || job.strip_rows == 0) return 1;
  return std::max(1, int((job.height & 0xFFFF) / job.strip_rows));
}

int strip_of_row(const Job& job, int row) {
  if (!(job.strip_en & 1) || job.strip_rows == 0) return 0;
  return std::min(row / int(job.strip_rows), strip_count(job) - 1);
}

std::vector<int> row_strips(const Job& job) {
  std::vector<int> strips(size_t(job.height & 0xFFFF));
  for (size_t row = 0; row < strips.size(); ++row) strips[row] = strip_of_row(job, int(row));
  return strips;
}

static uint32_t entry_word(const uint8_t* entry, int k) {
  return uint32_t(entry[4 * k]) | uint32_t(entry[4 * k + 1]) << 8 |
         uint32_t(entry[4 * k + 2]) << 16 | uint32_t(entry[4 * k + 3]) << 24;
}

PoseRegs entry_to_pose(const uint8_t entry[POSE_ENTRY]) {
  PoseRegs pose;
  for (int k = 0; k < 9; ++k) pose.rot[k] = entry_word(entry, k);
  for (int k = 0; k < 3; ++k) pose.trans[k] = entry_word(entry, 9 + k);
  return pose;
}

void pose_to_entry(const PoseRegs& pose, uint8_t entry[POSE_ENTRY]) {
  std::fill(entry, entry + POSE_ENTRY, uint8_t(0));
  for (int k = 0; k < 12; ++k) {
    const uint32_t word = k < 9 ? pose.rot[k] : pose.trans[k - 9];
    for (int b = 0; b < 4; ++b) entry[4 * k + b] = uint8_t(word >> (8 * b));
  }
}

std::vector<uint8_t> pose_table_of(const std::vector<PoseRegs>& poses) {
  std::vector<uint8_t> table(poses.size() * POSE_ENTRY);
  for (size_t s = 0; s < poses.size(); ++s) pose_to_entry(poses[s], &table[s * POSE_ENTRY]);
  return table;
}

bool strip_pose_failed(const Job& job, int ref, int strip) {
  const std::vector<int>& errors = job.pose_errors[ref];
  return std::find(errors.begin(), errors.end(), strip * POSE_ENTRY / POSE_BURST) != errors.end();
}

PoseRegs strip_pose(const Job& job, int ref, int strip) {
  PoseRegs pose;
  std::copy(job.cam[ref].rot, job.cam[ref].rot + 9, pose.rot);
  std::copy(job.cam[ref].trans, job.cam[ref].trans + 3, pose.trans);
  if (!(job.strip_en & 1) || strip_pose_failed(job, ref, strip)) return pose;
  const size_t at = size_t(strip) * POSE_ENTRY;
  if (at + POSE_ENTRY > job.pose_table[ref].size())
    throw std::invalid_argument("pose table of reference " + std::to_string(ref) +
                                " has no entry for strip " + std::to_string(strip));
  return entry_to_pose(&job.pose_table[ref][at]);
}

Job strip_job(const Job& job, int strip) {
  Job out = job;
  for (int r = 0; r < 2; ++r) {
    const PoseRegs pose = strip_pose(job, r, strip);
    std::copy(pose.rot, pose.rot + 9, out.cam[r].rot);
    std::copy(pose.trans, pose.trans + 3, out.cam[r].trans);
  }
  return out;
}

bool read_poses(const std::string& folder, int index, Job& job, std::string& error) {
  if (!(job.strip_en & 1)) return true;
  const std::string tag = std::to_string(index);
  const size_t bytes = size_t(strip_count(job)) * POSE_ENTRY;
  for (int r = 0; r < 2; ++r) {
    const std::string path = folder + "/s" + tag + "_" + std::to_string(r) + ".raw";
    std::ifstream in(path, std::ios::binary);
    job.pose_table[r].assign(bytes, 0);
    if (in) in.read(reinterpret_cast<char*>(job.pose_table[r].data()), std::streamsize(bytes));
    if (!in || size_t(in.gcount()) != bytes) {
      error = "missing or short pose table " + path;
      return false;
    }
    job.pose_errors[r].clear();
  }

  // Failed bursts, one "REF BURST" pair a line
  std::ifstream fail(folder + "/s" + tag + "_fail.txt");
  int ref = 0, burst = 0;
  while (fail >> ref >> burst) {
    if (ref < 0 || ref > 1 || burst < 0) {
      error = "bad pose burst " + std::to_string(ref) + " " + std::to_string(burst);
      return false;
    }
    job.pose_errors[ref].push_back(burst);
  }
  if (fail.is_open() && !fail.eof()) {
    error = "unreadable s" + tag + "_fail.txt";
    return false;
  }
  return true;
}

bool write_poses(const std::string& folder, int index, const Job& job) {
  const std::string tag = std::to_string(index);
  bool ok = true;
  for (int r = 0; r < 2; ++r) {
    std::ofstream out(folder + "/s" + tag + "_" + std::to_string(r) + ".raw", std::ios::binary);
    out.write(reinterpret_cast<const char*>(job.pose_table[r].data()),
              std::streamsize(job.pose_table[r].size()));
    ok = ok && bool(out);
  }
  if (job.pose_errors[0].empty() && job.pose_errors[1].empty()) return ok;
  std::ofstream fail(folder + "/s" + tag + "_fail.txt");
  for (int r = 0; r < 2; ++r)
    for (int burst : job.pose_errors[r]) fail << r << " " << burst << "\n";
  return ok && bool(fail);
}

std::vector<MeshRange> mesh_ranges(const Job& job, int eye) {
  const int height = int(job.height & 0xFFFF);
  const int columns = mesh_knot_columns(job);
  std::vector<MeshRange> ranges(size_t(output_height(job)));
  for (int y = 0; y < output_height(job); ++y) {
    int lo = 0, hi = 0;
    for (int i = 0; i < columns; ++i) {
      const int row = round_pixel(mesh_column(job, eye, i, y, 1), KNOT_FRAC + CELL_LOG2);
      lo = i == 0 ? row : std::min(lo, row);
      hi = i == 0 ? row : std::max(hi, row);
    }
    MeshRange& range = ranges[size_t(y)];
    range.lit = hi >= 0 && lo <= height - 1;
    range.y_lo = std::clamp(lo, 0, height - 1);
    range.y_hi = std::clamp(hi, 0, height - 1);
  }
  return ranges;
}

MeshFrame mesh_frame(const Job& job, const BuildParams& build) {
  const int64_t width = job.width & 0xFFFF;
  const int64_t out_width = output_width(job);
  const int zrows = build.mesh_rows + 4;
  MeshFrame frame;
  for (int e = 0; e < 2; ++e) {
    const std::vector<MeshRange> ranges = mesh_ranges(job, e);
    int release = 0;
    bool first = true;
    int64_t lead_max = 0;
    for (size_t y = 0; y < ranges.size(); ++y) {
      const MeshRange& range = ranges[y];
      RowWindow window;
      window.lit = range.lit;
      if (range.lit) {
        // Ring wider than its rows, or going back above released rows
        if (range.y_hi - range.y_lo >= zrows || range.y_lo < release) ++frame.flag_rows[e];
        window.lo_eff = std::max(range.y_lo, release);
        window.y_top = std::min(range.y_hi, window.lo_eff + zrows - 1);
        release = window.lo_eff;

        // Pace against the forward path with the ring slack of the build
        const int64_t lead = range.y_lo * width - int64_t(y) * out_width;
        if (!first && lead < lead_max - int64_t(pace_slack(build)) * width) frame.pace[e] = true;
        lead_max = first ? lead : std::max(lead_max, lead);
        first = false;
      }
      frame.rows[e].push_back(window);
    }
  }
  return frame;
}

FrameContext frame_context(const Job& job, const Bank& bank, const RefFrame* ref,
                           const BuildParams& build, const std::vector<Bank>* strips) {
  FrameContext ctx{job,
                   bank,
                   ref,
                   int(job.width & 0xFFFF),
                   int(job.height & 0xFFFF),
                   build.band,
                   output_width(job),
                   output_height(job),
                   mesh_frame(job, build),
                   {},
                   {},
                   row_strips(job)};
  if (strips)
    ctx.strips = *strips;
  else if (job.strip_en & 1)
    ctx.strips = generate_strips(job, build);
  else
    ctx.strips = {bank};
  for (int s = 0; s < int(ctx.strips.size()); ++s)
    ctx.strip_geometry.emplace_back(strip_job(job, s), build);
  return ctx;
}

// ============================================================================
// Planes
// ============================================================================
bool read_plane(const std::string& path, size_t count, std::vector<uint16_t>& plane) {
  std::ifstream in(path, std::ios::binary);
  if (!in) return false;
  std::vector<unsigned char> bytes(2 * count);
  in.read(reinterpret_cast<char*>(bytes.data()), std::streamsize(bytes.size()));
  if (size_t(in.gcount()) != bytes.size()) return false;
  plane.resize(count);
  for (size_t i = 0; i < count; ++i) plane[i] = uint16_t(bytes[2 * i] | (bytes[2 * i + 1] << 8));
  return true;
}

bool write_plane(const std::string& path, const std::vector<uint16_t>& plane) {
  std::ofstream out(path, std::ios::binary);
  std::vector<unsigned char> bytes(2 * plane.size());
  for (size_t i = 0; i < plane.size(); ++i) {
    bytes[2 * i] = uint8_t(plane[i] & 0xFF);
    bytes[2 * i + 1] = uint8_t(plane[i] >> 8);
  }
  out.write(reinterpret_cast<const char*>(bytes.data()), std::streamsize(bytes.size()));
  return bool(out);
}

// ============================================================================
// Quality
// ============================================================================
double psnr(const std::vector<uint16_t>& image, const std::vector<uint16_t>& truth) {
  std::vector<double> as_double(image.begin(), image.end());
  return psnr(as_double, truth);
}

double psnr(const std::vector<double>& image, const std::vector<uint16_t>& truth) {
  double sum = 0.0;
  for (size_t i = 0; i < image.size(); ++i) {
    const double delta = image[i] - double(truth[i]);
    sum += delta * delta;
  }
  const double mse = sum / double(image.size());
  if (mse == 0.0) return INFINITY;
  return 10.0 * std::log10(double(PIX_MAX) * PIX_MAX / mse);
}

// ============================================================================
// Frame
// ============================================================================
Result run_frame(const Job& job, const RefFrame ref[2], const BuildParams& build,
                 const Options& options) {
  History history;
  return run_frame(job, ref, build, options, history);
}

Result run_frame(const Job& job, const RefFrame ref[2], const BuildParams& build,
                 const Options& options, History& history) {
  std::string reason;
  if (!job_accepted(job, build, reason)) throw std::invalid_argument("job refused: " + reason);

  if (job.mesh_en & 1) {
    const size_t count = 2 * size_t(mesh_knot_columns(job)) * mesh_knot_rows(job);
    if (job.knots[0].size() != count || job.knots[1].size() != count)
      throw std::invalid_argument("knots of the mesh missing or of the wrong size");
  }

  if (job.strip_en & 1) {
    const size_t bytes = size_t(strip_count(job)) * POSE_ENTRY;
    if (job.pose_table[0].size() < bytes || job.pose_table[1].size() < bytes)
      throw std::invalid_argument("pose tables missing or shorter than the strips");
  }

  Result result;
  const int width = int(job.width & 0xFFFF);
  const int height = int(job.height & 0xFFFF);
  result.bank = generate_bank(job, build);
  result.strips = (job.strip_en & 1) ? generate_strips(job, build) : std::vector<Bank>{result.bank};
  for (const Bank& strip : result.strips) {
    result.strip_pose_flag.push_back(strip.pose_flag);
    result.pose = result.pose || strip.pose_flag;
  }
  const FrameContext ctx = frame_context(job, result.bank, ref, build, &result.strips);
  for (int e = 0; e < 2; ++e) {
    result.mesh_flag_rows[e] = ctx.mesh.flag_rows[e];
    result.mesh_pace[e] = ctx.mesh.pace[e];
  }
  result.mesh_flag = ctx.mesh.flag_rows[0] + ctx.mesh.flag_rows[1] > 0;

  // Mapped positions on request
  const bool want_forward = options.keep_positions || bool(options.on_forward);
  const bool want_reverse = options.keep_positions || bool(options.on_reverse);
  const auto report_reverse = [&](const ReverseRecord& rec) {
    if (options.on_reverse) options.on_reverse(rec);
    if (options.keep_positions) result.reverse_positions.push_back(rec);
  };
  if (want_forward) {
    for (int r = 0; r < 2; ++r)
      for (int e = 0; e < 2; ++e)
        for (int s = 0; s < height; ++s) {
          const int strip = ctx.row_strip[size_t(s)];
          const Map& map = result.strips[size_t(strip)].fwd[2 * r + e];
          for (int x = 0; x < width; ++x) {
            const int code = ref[r].depth[size_t(s) * width + x];
            const ProjFixed pos = project_fixed(map, x, s, code);
            const ForwardRecord rec{r, e, x, s, code, pos.ok, pos.u, pos.v, strip};
            if (options.on_forward) options.on_forward(rec);
            if (options.keep_positions) result.forward_positions.push_back(rec);
          }
        }
  }

  // Forward warp and post-filter
  for (int r = 0; r < 2; ++r)
    for (int e = 0; e < 2; ++e) {
      const int f = 2 * r + e;
      std::vector<const Map*> maps;
      for (const Bank& strip : result.strips) maps.push_back(&strip.fwd[f]);
      uint64_t drops = 0;
      const StripCodes band = forward_warp_strips(maps, ctx.row_strip, ref[r].depth, width,
                                                  height, build.band, drops, {}, &result.ztests);
      result.band_drops_map[f] = drops;
      result.band_drops += drops;
      StripCodes filtered = median3x3_strips(band, width, height);
      result.codes[f] = std::move(filtered.codes);
      result.code_strips[f] = std::move(filtered.strips);
    }

  // Reverse warp, blend and hole fill per eye
  const bool temporal = job.temporal_en & 1;
  std::vector<EyePixel> blended[2];
  std::vector<int64_t> depth[2];
  for (int e = 0; e < 2; ++e) {
    std::vector<EyePixel> pix[2];
    for (int r = 0; r < 2; ++r) {
      uint64_t drops = 0, mesh_drops = 0;
      pix[r] = reverse_warp(ctx, e, r, result.codes[2 * r + e], drops, mesh_drops,
                            want_reverse ? std::function<void(const ReverseRecord&)>(report_reverse)
                                         : std::function<void(const ReverseRecord&)>(),
                            &result.code_strips[2 * r + e]);
      result.win_drops_map[2 * e + r] = drops;
      result.win_drops += drops;
      result.mesh_drops_map[2 * e + r] = mesh_drops;
      result.mesh_drops += mesh_drops;
    }
    blended[e] = blend(ctx, e, pix[0], pix[1]);
    result.eye[e] = hole_fill(ctx, blended[e], &depth[e]);
    result.eye_rows[e] = uint32_t(ctx.out_height);
    result.filled[e].resize(blended[e].size());
    for (size_t i = 0; i < blended[e].size(); ++i)
      result.filled[e][i] = !blended[e][i].valid && !blended[e][i].outside;
  }
  if (temporal) temporal_frame(ctx, job, build, history, blended, depth, result);
  for (int e = 0; e < 2; ++e) result.depth[e] = std::move(depth[e]);

  // Double-precision path
  if (options.run_double) {
    const Geometry geometry(job, build);
    for (int r = 0; r < 2; ++r)
      for (int e = 0; e < 2; ++e) {
        const int f = 2 * r + e;
        StripCodes filtered = median3x3_strips(
            forward_warp_double_strips(ctx.strip_geometry, ctx.row_strip, r, e, ref[r].depth,
                                       width, height, build.band),
            width, height);
        result.codes_double[f] = std::move(filtered.codes);
        result.code_strips_double[f] = std::move(filtered.strips);
      }
    DoubleFill fill[2];
    for (int e = 0; e < 2; ++e)
      result.luma_double[e] = run_double_eye(ctx, geometry, e, result.codes_double,
                                             result.code_strips_double, &fill[e]);
    std::vector<int> age[2];
    if (temporal) temporal_frame_double(ctx, job, history, fill, result, age);
    for (int e = 0; e < 2; ++e) {
      history.q_double[e] = std::move(fill[e].q);
      history.age_double[e] = std::move(age[e]);
      history.luma_double[e] = result.luma_double[e];
    }
  } else {
    for (int e = 0; e < 2; ++e) {
      history.q_double[e].clear();
      history.age_double[e].clear();
      history.luma_double[e].clear();
    }
  }

  // Output left for the next job
  history.taken = true;
  history.job = job;
  for (int e = 0; e < 2; ++e) {
    history.eye[e] = result.eye[e];
    history.words[e] = result.hist_words[e];
  }
  return result;
}

}  // namespace fdb
