rtl/xfm/fdb_xfm_pkg.sv
rtl/xfm/fdb_xfm_rom_pkg.sv
rtl/xfm/fdb_xfm_fmul.sv
rtl/xfm/fdb_xfm_fadd.sv
rtl/xfm/fdb_xfm_aux.sv
rtl/xfm/fdb_xfm_cvt.sv
rtl/xfm/fdb_xfm_strip.sv
rtl/xfm/fdb_xfm.sv
rtl/xfm/fdb_xfm_ring.sv
