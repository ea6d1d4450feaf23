rtl/mesh/fdb_mesh_pkg.sv
rtl/mesh/fdb_mesh_load.sv
rtl/mesh/fdb_mesh_col.sv
rtl/mesh/fdb_mesh_check.sv
rtl/mesh/fdb_mesh.sv
