`verilator_config

// the package holds constants for every unit, and one build uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/vx_pkg.sv"

// assertions sample rst_n in disable iff, which counts as a synchronous use
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n*"
