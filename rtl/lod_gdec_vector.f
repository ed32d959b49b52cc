rtl/lod_gdec_vector_pkg.sv
rtl/lod_gdec_vector_decode.sv
rtl/lod_gdec_vector.sv
