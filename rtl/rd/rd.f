rtl/rd/fdb_rd_stream.sv
rtl/rd/fdb_rd_pose.sv
rtl/rd/fdb_rd_dfifo.sv
rtl/rd/fdb_rd.sv
