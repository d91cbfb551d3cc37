`verilator_config

// The package also holds the register map and interrupt bits for software, which the RTL need not read
lint_off -rule UNUSEDPARAM -file "*frb_pkg.sv"

// The engine's package holds the register map and header fields for software as well
lint_off -rule UNUSEDPARAM -file "*frb_reduce_pkg.sv"
