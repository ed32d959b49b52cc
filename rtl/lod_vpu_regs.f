rtl/lod_vpu_regs_pkg.sv
rtl/lod_vpu_regs.sv
