rtl/fwd/fdb_recip.sv
rtl/fwd/fdb_proj_seed.sv
rtl/fwd/fdb_proj.sv
rtl/fwd/fdb_dband.sv
rtl/fwd/fdb_fwd.sv
rtl/fwd/fdb_median.sv
