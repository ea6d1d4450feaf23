// ============================================================================
// tb_rd_pkg.sv : read engine testbench memory and job tables
// ============================================================================

package tb_rd_pkg;

  localparam int MAX_JOBS = 12;
  localparam int REF_PLANES = 6;
  localparam int PLANES = 8;  // reference planes, then the meshes of eye 0 and 1
  localparam int POSE_PLANE = PLANES;  // pose table of reference r decodes as plane 8 + r
  localparam int ID_LIMIT = 32;  // reorder slots, ARID 0 to 31
  localparam int ENTRY_BYTES = 64;
  localparam int BURST_ENTRIES = 4;

  // Response order of the slave
  typedef enum int {
    ORDER_RANDOM,
    ORDER_IN,
    ORDER_REVERSE,
    ORDER_SHORT
  } order_e;

  // ==========================================================================
  // Jobs of the running session
  // ==========================================================================
  int job_count;
  int job_width[MAX_JOBS];
  int job_height[MAX_JOBS];
  longint job_base[MAX_JOBS][PLANES];
  longint job_stride[MAX_JOBS][PLANES];
  int job_isp[MAX_JOBS][2];
  bit job_mesh[MAX_JOBS];
  int job_out_width[MAX_JOBS];
  int job_out_height[MAX_JOBS];
  int job_strips[MAX_JOBS];  // NS, 0 with strips disabled
  longint job_pose[MAX_JOBS][2];

  // Pose bursts in the order the specification gives them: burst k of
  // reference 0, burst k of reference 1, then burst k + 1, job after job
  typedef struct {
    int job;
    int pose_ref;
    int block;
    int entries;
  } pose_burst_t;

  pose_burst_t pose_plan[$];

  // Bursts answered with an error response, by burst address
  bit err_burst[longint];
  int err_injected[2];
  int err_job[MAX_JOBS];
  int err_kind[4];  // texture, depth, mesh, pose

  // Beats accepted by the read engine, by burst address
  int arrived[longint];

  // ==========================================================================
  // Response order figures
  // ==========================================================================
  int overtakes;  // RLAST while an earlier burst is open
  int short_ahead;  // short RLAST while an earlier full burst is open
  int id_switches;  // beat of another ID while a burst is open
  int reversed_run;  // most bursts returned newest first in one batch
  int longest_ar_stall;
  int longest_r_gap;

  // ==========================================================================
  // Memory contents
  // ==========================================================================
  // Every 16-bit container holds a hash of its address, upper bits included,
  // so a read engine that keeps container bits above the sample width fails.
  function automatic logic [15:0] mem_word(longint addr);
    logic [63:0] x;
    x = 64'(addr) * 64'h9E37_79B9_7F4A_7C15;
    x = x ^ (x >> 29);
    x = x * 64'hBF58_476D_1CE4_E5B9;
    x = x ^ (x >> 32);
    return x[15:0];
  endfunction

  // A mesh has one knot row per 32 output rows and one more below, and
  // one 8-byte knot per 32 output columns and one more at the right.
  function automatic int plane_rows(int job, int plane);
    if (plane >= POSE_PLANE) begin
      return (job_strips[job] + BURST_ENTRIES - 1) / BURST_ENTRIES;
    end
    if (plane >= REF_PLANES) begin
      return job_mesh[job] ? (job_out_height[job] + 31) / 32 + 1 : 0;
    end
    return (plane % 3 == 1) ? job_height[job] / 2 : job_height[job];
  endfunction

  function automatic int row_beats(int job);
    return job_width[job] / 16;
  endfunction

  function automatic int mesh_beats(int job);
    return ((job_out_width[job] / 32 + 1) * 8 + 31) / 32;
  endfunction

  function automatic int row_bytes(int job, int plane);
    return (plane >= REF_PLANES) ? 32 * mesh_beats(job) : 2 * job_width[job];
  endfunction

  function automatic longint pose_addr(int job, int pose_ref, int entry, int beat);
    return job_pose[job][pose_ref] + longint'(entry * ENTRY_BYTES + beat * 32);
  endfunction

  function automatic longint beat_addr(int job, int plane, int row, int word);
    return job_base[job][plane] + longint'(row) * job_stride[job][plane] + longint'(word) * 32;
  endfunction

  // Finds the job, plane, row and byte column of an address, or returns 0.
  function automatic bit decode(longint addr, output int job, output int plane, output int row,
                                output int column);
    for (int j = 0; j < job_count; j++) begin
      for (int p = 0; p < PLANES; p++) begin
        longint offset;
        offset = addr - job_base[j][p];
        if (offset >= 0 && offset < longint'(plane_rows(j, p)) * job_stride[j][p]) begin
          job    = j;
          plane  = p;
          row    = int'(offset / job_stride[j][p]);
          column = int'(offset % job_stride[j][p]);
          return 1'b1;
        end
      end
      for (int r = 0; r < 2; r++) begin
        longint offset;
        offset = addr - job_pose[j][r];
        if (job_strips[j] > 0 && offset >= 0 && offset < longint'(job_strips[j] * ENTRY_BYTES)) begin
          job    = j;
          plane  = POSE_PLANE + r;
          row    = int'(offset / 256);
          column = int'(offset % 256);
          return 1'b1;
        end
      end
    end
    job    = -1;
    plane  = -1;
    row    = -1;
    column = -1;
    return 1'b0;
  endfunction

  function automatic void clear_session();
    job_count = 0;
    err_burst.delete();
    err_injected[0] = 0;
    err_injected[1] = 0;
    for (int j = 0; j < MAX_JOBS; j++) begin
      err_job[j] = 0;
    end
    for (int k = 0; k < 4; k++) begin
      err_kind[k] = 0;
    end
    pose_plan.delete();
    arrived.delete();
    overtakes        = 0;
    short_ahead      = 0;
    id_switches      = 0;
    reversed_run     = 0;
    longest_ar_stall = 0;
    longest_r_gap    = 0;
  endfunction

endpackage
