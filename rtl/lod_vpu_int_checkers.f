rtl/lod_vpu_int_checker.sv
