rtl/lod_vpu_pkg.sv
rtl/lod_vpu_int_prepare.sv
rtl/lod_vpu_int_alu.sv
rtl/lod_vpu_int_round.sv
rtl/lod_vpu_int_write.sv
rtl/lod_vpu_int_mul.sv
rtl/lod_vpu_int_div.sv
rtl/lod_vpu_int_pipe.sv
