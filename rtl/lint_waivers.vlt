`verilator_config
// The shared package defines every encoding and width of the specification;
// a unit uses only the ones it needs.
lint_off -rule UNUSEDPARAM -file "*/lod_pkg.sv"
// The bound checkers sample the reset on the clock to disable their properties.
lint_off -rule SYNCASYNCNET -file "*/lod_core.sv" -match "*rst_n*"
// The same holds for the vector lanes and the vector front, linted as tops of
// their own with their checkers.
lint_off -rule SYNCASYNCNET -file "*/lod_vpu_int_pipe.sv" -match "*rst_n*"
lint_off -rule SYNCASYNCNET -file "*/lod_gdec_vector.sv" -match "*rst_n*"
lint_off -rule SYNCASYNCNET -file "*/lod_vpu_regs.sv" -match "*rst_n*"
// issue_pipe is one packed struct: the load/store unit's E3 stall reads its
// kill field, which comes from registered sources only, while issue builds
// the hold field from that stall. The loop exists only at struct granularity;
// the synthesis design check finds no combinational loop.
lint_off -rule UNOPTFLAT -file "*/lod_issue.sv" -match "*Circular combinational logic*"
