rtl/lod_vpu_fp_estimate_table_pkg.sv
rtl/lod_vpu_fp_pkg.sv
rtl/lod_vpu_fp_widen.sv
rtl/lod_vpu_fp_estimate.sv
rtl/lod_vpu_fp_operands.sv
rtl/lod_vpu_fp_pipe.sv
rtl/lod_vpu_fp_divide.sv
rtl/lod_vpu_fp.sv
