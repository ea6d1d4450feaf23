// ============================================================================
// fdb_cov_dump.sv : coverage write for testbenches with their own main
// ============================================================================

module fdb_cov_dump;

  import "DPI-C" function void fdb_cov_write();

  final fdb_cov_write();

endmodule

bind `FDB_COV_TOP fdb_cov_dump u_cov_dump ();
