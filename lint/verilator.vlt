`verilator_config

// The package also holds the register map and interrupt bits for software, which the RTL need not read
lint_off -rule UNUSEDPARAM -file "*frb_pkg.sv"
