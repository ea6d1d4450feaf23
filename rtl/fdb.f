-f rtl/common.f
-f rtl/ctrl/fdb_ctrl.f
-f rtl/xfm/xfm.f
-f rtl/rd/rd.f
-f rtl/fwd/fwd.f
-f rtl/rev/rev.f
-f rtl/mesh/mesh.f
-f rtl/back/back.f
rtl/fdb_top.sv
