[options]
mode prove

[engines]
abc pdr

[script]
read_slang lod_biu_skid.sv lod_biu_skid_formal.sv --top lod_biu_skid_formal
prep -top lod_biu_skid_formal

[files]
../rtl/lod_biu_skid.sv
lod_biu_skid_formal.sv
