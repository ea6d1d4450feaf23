-f rtl/common.f
-f rtl/mesh/mesh.f
dv/unit/mesh/tb_mesh_ref_pkg.sv
dv/unit/mesh/tb_mesh.sv
