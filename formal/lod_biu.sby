[tasks]
handshake
order

[options]
handshake: mode prove
order: mode bmc
order: depth 15

[engines]
handshake: abc pdr
order: abc bmc3

[script]
handshake: read_slang lod_pkg.sv lod_biu_skid.sv lod_biu.sv lod_biu_formal.sv --top lod_biu_formal
order: read_slang -D BIU_ORDER lod_pkg.sv lod_biu_skid.sv lod_biu.sv lod_biu_formal.sv --top lod_biu_formal
prep -top lod_biu_formal

[files]
../rtl/lod_pkg.sv
../rtl/lod_biu_skid.sv
../rtl/lod_biu.sv
lod_biu_formal.sv
