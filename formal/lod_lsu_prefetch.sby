[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang lod_pkg.sv lod_lsu_pkg.sv lod_lsu_prefetch_table.sv lod_lsu_prefetch_queue.sv lod_lsu_prefetch.sv lod_lsu_prefetch_formal.sv --top lod_lsu_prefetch_formal
prep -top lod_lsu_prefetch_formal

[files]
../rtl/lod_pkg.sv
../rtl/lod_lsu_pkg.sv
../rtl/lod_lsu_prefetch_table.sv
../rtl/lod_lsu_prefetch_queue.sv
../rtl/lod_lsu_prefetch.sv
lod_lsu_prefetch_formal.sv
