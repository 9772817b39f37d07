`verilator_config

// The wrapper reads a few of the package's parameters
lint_off -rule UNUSEDPARAM -file "*/cpn_pkg.sv"
