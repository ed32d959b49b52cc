dv/tb/lod_tb_pkg.sv
dv/tb/lod_tb_store_pkg.sv
dv/tb/lod_tb_line_pkg.sv
dv/model/lod_native_pkg.sv
dv/model/lod_native_model.sv
dv/tb/lod_tb_device.sv
dv/tb/lod_tb_axi_mem.sv
dv/tb/lod_tb_commit_monitor.sv
dv/tb/lod_tb_store_monitor.sv
dv/tb/lod_tb_drain_monitor.sv
dv/tb/lod_tb_invalid_monitor.sv
dv/tb/lod_tb_dcache_monitor.sv
dv/tb/lod_tb_branch_monitor.sv
dv/tb/lod_tb_decode_monitor.sv
dv/tb/lod_tb_lookup_monitor.sv
dv/tb/lod_tb_top.sv
