[options]
mode prove

[engines]
abc pdr

[script]
read_slang lod_pkg.sv lod_issue_ctrl.sv lod_issue_ctrl_formal.sv --top lod_issue_ctrl_formal
prep -top lod_issue_ctrl_formal

[files]
../rtl/lod_pkg.sv
../rtl/lod_issue_ctrl.sv
lod_issue_ctrl_formal.sv
