rtl/lod_axi_checker.sv
rtl/lod_biu_checker.sv
rtl/lod_gdec_checker.sv
rtl/lod_int_checker.sv
rtl/lod_ndec_checker.sv
rtl/lod_runahead_checker.sv
