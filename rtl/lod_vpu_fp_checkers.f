rtl/lod_vpu_fp_checker.sv
