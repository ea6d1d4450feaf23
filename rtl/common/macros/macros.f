rtl/common/macros/fdb_regfile_model.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/macros/fdb_ram_box.sv
