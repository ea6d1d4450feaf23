// ============================================================================
// fdb_ref.cpp : run the reference model on a case folder
// ============================================================================

#include "fdb_model.h"

#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <string>

namespace {

void usage() {
  std::fprintf(stderr,
               "usage: fdb_ref [--max-width N] [--band N] [--depth-bits N] [--mesh-rows N] "
               "[--no-truth] CASE\n");
}

bool exists(const std::string& path) { return bool(std::ifstream(path)); }

}  // namespace

int main(int argc, char** argv) {
  fdb::BuildParams build;
  bool truth = true;
  std::string folder;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    const bool has_value = i + 1 < argc;
    if (arg == "--max-width" && has_value)
      build.max_width = std::atoi(argv[++i]);
    else if (arg == "--band" && has_value)
      build.band = std::atoi(argv[++i]);
    else if (arg == "--depth-bits" && has_value)
      build.depth_bits = std::atoi(argv[++i]);
    else if (arg == "--mesh-rows" && has_value)
      build.mesh_rows = std::atoi(argv[++i]);
    else if (arg == "--no-truth")
      truth = false;
    else if (folder.empty() && arg[0] != '-')
      folder = arg;
    else {
      usage();
      return 2;
    }
  }
  if (folder.empty()) {
    usage();
    return 2;
  }

  // Each job's history is the output of the job before it
  fdb::History history;
  int jobs = 0;
  for (int j = 0; exists(folder + "/job" + std::to_string(j) + ".txt"); ++j, ++jobs) {
    const std::string tag = std::to_string(j);
    fdb::Job job;
    std::string error;
    if (!fdb::read_job(folder + "/job" + tag + ".txt", job, error)) {
      std::fprintf(stderr, "fdb_ref: %s\n", error.c_str());
      return 1;
    }
    if (!fdb::job_accepted(job, build, error)) {
      std::fprintf(stderr, "fdb_ref: job %d would be refused: %s\n", j, error.c_str());
      return 1;
    }
    if (!fdb::read_mesh(folder, j, job, error) || !fdb::read_poses(folder, j, job, error) ||
        !fdb::read_history_faults(folder, j, job, error)) {
      std::fprintf(stderr, "fdb_ref: job %d: %s\n", j, error.c_str());
      return 1;
    }
    const int width = int(job.width & 0xFFFF);
    const int height = int(job.height & 0xFFFF);
    const size_t luma = size_t(width) * height;
    const size_t chroma = size_t(width) * (height / 2);
    const size_t out_luma = size_t(fdb::output_width(job)) * fdb::output_height(job);

    fdb::RefFrame ref[2];
    for (int r = 0; r < 2; ++r) {
      const std::string stem = folder + "/r" + tag + "_" + std::to_string(r);
      if (!fdb::read_plane(stem + "_y.raw", luma, ref[r].luma) ||
          !fdb::read_plane(stem + "_c.raw", chroma, ref[r].chroma) ||
          !fdb::read_plane(stem + "_d.raw", luma, ref[r].depth)) {
        std::fprintf(stderr, "fdb_ref: job %d: missing or short reference planes %s\n", j,
                     stem.c_str());
        return 1;
      }
    }

    const fdb::Result result = fdb::run_frame(job, ref, build, fdb::Options(), history);
    const bool temporal = job.temporal_en & 1;

    std::ofstream counters(folder + "/m" + tag + "_counters.txt");
    counters << "BAND_DROPS " << result.band_drops << "\n";
    counters << "WIN_DROPS " << result.win_drops << "\n";
    counters << "ZTESTS " << result.ztests << "\n";
    counters << "POSE " << (result.pose ? 1 : 0) << "\n";
    counters << "MESH_DROPS " << result.mesh_drops << "\n";
    counters << "MESH_FLAG " << (result.mesh_flag ? 1 : 0) << "\n";
    for (int e = 0; e < 2; ++e) counters << "MESH_PACE" << e << " " << result.mesh_pace[e] << "\n";
    for (int e = 0; e < 2; ++e) {
      const std::string stem = tag + "_" + std::to_string(e);
      fdb::write_plane(folder + "/m" + stem + "_y.raw", result.eye[e].luma);
      fdb::write_plane(folder + "/m" + stem + "_c.raw", result.eye[e].chroma);
      std::vector<uint16_t> rounded(result.luma_double[e].size());
      for (size_t i = 0; i < rounded.size(); ++i)
        rounded[i] = uint16_t(std::fmin(1023.0, std::fmax(0.0, std::round(result.luma_double[e][i]))));
      fdb::write_plane(folder + "/d" + stem + "_y.raw", rounded);
      if (temporal) fdb::write_plane(folder + "/m" + stem + "_h.raw", result.hist_words[e]);
      counters << "EYE_ROWS" << e << " " << result.eye_rows[e] << "\n";
    }
    if (temporal) {
      counters << "HIST_DROPS " << result.hist_drops << "\n";
      counters << "HIST_RD_ERR " << result.hist_read_errors << "\n";
      counters << "HIST_SKIPPED " << (result.hist_skipped ? 1 : 0) << "\n";
      counters << "HIST_BAND " << (result.history_maps.flag ? 1 : 0) << "\n";
      for (int e = 0; e < 2; ++e)
        counters << "HIST_TAKEN" << e << " " << result.hist_taken[e] << "\n";
      for (int e = 0; e < 2; ++e)
        counters << "HIST_TAKEN_DOUBLE" << e << " " << result.hist_taken_double[e] << "\n";
    }
    if (truth) {
      char line[96];
      for (int e = 0; e < 2; ++e) {
        std::vector<uint16_t> true_luma;
        const std::string path = folder + "/t" + tag + "_" + std::to_string(e) + "_y.raw";
        if (!fdb::read_plane(path, out_luma, true_luma)) {
          std::fprintf(stderr, "fdb_ref: job %d: missing true view %s\n", j, path.c_str());
          return 1;
        }
        const double pd = fdb::psnr(result.luma_double[e], true_luma);
        const double pf = fdb::psnr(result.eye[e].luma, true_luma);
        std::snprintf(line, sizeof line, "PSNR_DOUBLE_E%d %.4f\nPSNR_FIXED_E%d %.4f\n", e, pd, e, pf);
        counters << line;
        if (!temporal) continue;

        // Double path over the pixels its hole filler filled, with and without history
        std::vector<double> temporal_luma, spatial_luma;
        std::vector<uint16_t> true_filled;
        for (size_t i = 0; i < true_luma.size(); ++i) {
          if (!result.filled_double[e][i]) continue;
          temporal_luma.push_back(result.luma_double[e][i]);
          spatial_luma.push_back(result.luma_spatial_double[e][i]);
          true_filled.push_back(true_luma[i]);
        }
        std::snprintf(line, sizeof line, "PSNR_FILLED_TEMPORAL_E%d %.4f\nPSNR_FILLED_SPATIAL_E%d %.4f\n",
                      e, fdb::psnr(temporal_luma, true_filled), e, fdb::psnr(spatial_luma, true_filled));
        counters << line << "FILLED_DOUBLE_E" << e << " " << true_filled.size() << "\n";
      }
    }
    if (!counters) {
      std::fprintf(stderr, "fdb_ref: job %d: cannot write outputs\n", j);
      return 1;
    }
    std::printf("fdb_ref: job %d %dx%d band drops %llu window drops %llu pose %d", j, width, height,
                (unsigned long long)result.band_drops, (unsigned long long)result.win_drops,
                result.pose ? 1 : 0);
    if (job.strip_en & 1)
      std::printf(" strips %d of %u rows, %zu pose bursts failed", fdb::strip_count(job),
                  job.strip_rows, job.pose_errors[0].size() + job.pose_errors[1].size());
    if (temporal)
      std::printf(" history %s taken %llu %llu drops %llu read errors %llu band %d",
                  result.hist_skipped ? "skipped" : "used",
                  (unsigned long long)result.hist_taken[0], (unsigned long long)result.hist_taken[1],
                  (unsigned long long)result.hist_drops, (unsigned long long)result.hist_read_errors,
                  result.history_maps.flag ? 1 : 0);
    if (job.mesh_en & 1)
      std::printf(" mesh %dx%d drops %llu flag %d pace %d %d", fdb::output_width(job),
                  fdb::output_height(job), (unsigned long long)result.mesh_drops,
                  result.mesh_flag ? 1 : 0, result.mesh_pace[0] ? 1 : 0,
                  result.mesh_pace[1] ? 1 : 0);
    std::printf("\n");
  }
  if (jobs == 0) {
    std::fprintf(stderr, "fdb_ref: no job0.txt in %s\n", folder.c_str());
    return 1;
  }
  return 0;
}
