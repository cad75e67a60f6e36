`verilator_config

// PACKAGE
lint_off -rule UNUSEDPARAM -file "*rtl/tul_pkg.sv"  // the package also holds constants that only the testbench and the register map use

// RESET
lint_off -rule SYNCASYNCNET -file "*rtl/tul_reset_sync.sv"  // the first synchronizer flop feeds the second, which drives every asynchronous reset
lint_off -rule SYNCASYNCNET -file "*" -match "*: 'rst_n*'"  // disable iff in the assertion macros samples the asynchronous reset on the clock
