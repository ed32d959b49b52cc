[tasks]
small
full

[options]
mode bmc
small: depth 7
full: depth 6

[engines]
abc bmc3

[script]
small: read_slang -D SB_ORDER lod_pkg_small_sb.sv lod_lsu_sb.sv lod_lsu_sb_formal.sv --top lod_lsu_sb_formal
full: read_slang -D SB_ORDER lod_pkg.sv lod_lsu_sb.sv lod_lsu_sb_formal.sv --top lod_lsu_sb_formal
prep -top lod_lsu_sb_formal

[files]
../rtl/lod_pkg.sv
../rtl/lod_lsu_sb.sv
lod_pkg_small_sb.sv
lod_lsu_sb_formal.sv
