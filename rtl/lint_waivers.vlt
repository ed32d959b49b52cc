`verilator_config
// The shared package defines every encoding and width of the specification;
// a unit uses only the ones it needs.
lint_off -rule UNUSEDPARAM -file "*/lod_pkg.sv"
// The bound checkers sample the reset on the clock to disable their properties.
lint_off -rule SYNCASYNCNET -file "*/lod_core.sv" -match "*rst_n*"
