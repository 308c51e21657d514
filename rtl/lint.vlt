`verilator_config
// Register-map, event and command constants of the package are shared with software and with units not yet built
lint_off -rule UNUSEDPARAM -file "*/stg_pkg.sv"
