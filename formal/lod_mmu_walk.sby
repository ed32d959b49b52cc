[tasks]
safety
progress

[options]
mode prove

[engines]
abc pdr

[script]
safety: read_slang lod_pkg.sv lod_mmu_walk.sv lod_mmu_walk_formal.sv --top lod_mmu_walk_formal
progress: read_slang -D WALK_PROGRESS lod_pkg.sv lod_mmu_walk.sv lod_mmu_walk_formal.sv --top lod_mmu_walk_formal
prep -top lod_mmu_walk_formal

[files]
../rtl/lod_pkg.sv
../rtl/lod_mmu_walk.sv
lod_mmu_walk_formal.sv
