rtl/lod_pkg.sv
dv/model/lod_native_pkg.sv
dv/model/lod_native_model.sv
