// ============================================================================
// tb_common.h : shared harness types, logging and random source
// ============================================================================
#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <map>
#include <random>
#include <string>

struct Kind {
  uint64_t count = 0;
  std::string first;
  const char* label = "";
};

#ifndef FDB_MAX_WIDTH
#define FDB_MAX_WIDTH 2048
#endif
#ifndef FDB_BAND
#define FDB_BAND 32
#endif
#ifndef FDB_DEPTH_BITS
#define FDB_DEPTH_BITS 12
#endif
#ifndef FDB_MESH_ROWS
#define FDB_MESH_ROWS 32
#endif

// ----------------------------------------------------------------------------
// Error log
// ----------------------------------------------------------------------------
class Log {
public:
  static Log& get() {
    static Log log;
    return log;
  }

  uint64_t cycle = 0;
  int errors = 0;
  int misses = 0;  // target figures missed, counted apart from errors
  uint64_t per_kind = 5;
  std::map<const char*, Kind> kinds;

  void error(const char* fmt, ...) __attribute__((format(printf, 2, 3))) {
    errors++;
    va_list args;
    va_start(args, fmt);
    report("ERROR", fmt, args);
    va_end(args);
  }

  void miss(const char* fmt, ...) __attribute__((format(printf, 2, 3))) {
    misses++;
    va_list args;
    va_start(args, fmt);
    report("MISS", fmt, args);
    va_end(args);
  }

  void summary() {
    for (auto& k : kinds)
      if (k.second.count > per_kind)
        std::fprintf(stderr, "%-6s %llu times in all: %s\n", k.second.label, (unsigned long long)k.second.count,
                     k.second.first.c_str());
  }

  void info(const char* fmt, ...) __attribute__((format(printf, 2, 3))) {
    va_list args;
    va_start(args, fmt);
    std::fprintf(stdout, "INFO   @%-9llu ", (unsigned long long)cycle);
    std::vfprintf(stdout, fmt, args);
    std::fprintf(stdout, "\n");
    va_end(args);
  }

private:
  // Each kind of message, told apart by its format, is printed a few times and then only counted.
  void report(const char* label, const char* fmt, va_list args) {
    Kind& kind = kinds[fmt];
    kind.label = label;
    if (kind.count++ >= per_kind) return;
    char text[512];
    std::vsnprintf(text, sizeof(text), fmt, args);
    std::fprintf(stderr, "%-6s @%-9llu %s\n", label, (unsigned long long)cycle, text);
    if (kind.count == 1) kind.first = text;
  }
};

#define TB_ERROR(...) Log::get().error(__VA_ARGS__)
#define TB_MISS(...) Log::get().miss(__VA_ARGS__)
#define TB_INFO(...) Log::get().info(__VA_ARGS__)

// ----------------------------------------------------------------------------
// Random source
// ----------------------------------------------------------------------------
class Random {
public:
  explicit Random(uint64_t seed = 1) : engine(seed) {}

  void seed(uint64_t value) { engine.seed(value); }
  uint32_t range(uint32_t low, uint32_t high) {
    return std::uniform_int_distribution<uint32_t>(low, high)(engine);
  }
  bool chance(double probability) { return std::uniform_real_distribution<double>(0.0, 1.0)(engine) < probability; }

private:
  std::mt19937_64 engine;
};

// ----------------------------------------------------------------------------
// Build parameters
// ----------------------------------------------------------------------------
struct BuildParams {
  int max_width = FDB_MAX_WIDTH;
  int band = FDB_BAND;
  int depth_bits = FDB_DEPTH_BITS;
  int mesh_rows = FDB_MESH_ROWS;
};

// Planes: 0 R0_Y, 1 R0_C, 2 R0_D, 3 R1_Y, 4 R1_C, 5 R1_D, 6 E0_Y, 7 E0_C, 8 E1_Y, 9 E1_C,
// 10 E0_M, 11 E1_M, and the pose tables 12 P0, 13 P1, which have no PLANEp registers
constexpr int NUM_PLANES = 14;
constexpr int NUM_REG_PLANES = 12;
constexpr int NUM_REF_PLANES = 6;
constexpr int FIRST_EYE_PLANE = 6;
constexpr int FIRST_MESH_PLANE = 10;
constexpr int FIRST_POSE_PLANE = 12;
constexpr int NUM_OLD_PLANES = 10;  // planes of a job file that names no mesh
inline bool plane_is_chroma(int plane) { return plane == 1 || plane == 4 || plane == 7 || plane == 9; }
inline bool plane_is_eye(int plane) { return plane >= FIRST_EYE_PLANE && plane < FIRST_MESH_PLANE; }
inline bool plane_is_mesh(int plane) { return plane >= FIRST_MESH_PLANE && plane < FIRST_POSE_PLANE; }
inline bool plane_is_pose(int plane) { return plane >= FIRST_POSE_PLANE && plane < NUM_PLANES; }
inline int plane_reference(int plane) { return plane_is_pose(plane) ? plane - FIRST_POSE_PLANE : plane / 3; }
inline const char* plane_name(int plane) {
  static const char* names[NUM_PLANES] = {"R0_Y", "R0_C", "R0_D", "R1_Y", "R1_C", "R1_D", "E0_Y",
                                          "E0_C", "E1_Y", "E1_C", "E0_M", "E1_M", "P0",   "P1"};
  return (plane >= 0 && plane < NUM_PLANES) ? names[plane] : "?";
}
