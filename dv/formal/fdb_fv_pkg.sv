// ============================================================================
// fdb_fv_pkg.sv : helpers shared by the proof harnesses
// ============================================================================

package fdb_fv_pkg;

  // Position offset places after ptr in a ring of size entries
  function automatic int ring_add(input int ptr, input int offset, input int size);
    return (ptr + offset >= size) ? ptr + offset - size : ptr + offset;
  endfunction

endpackage
