`verilator_config

// the assertion macros read rst_ni in disable iff, which is not a second reset style
lint_off -rule SYNCASYNCNET

// the package holds constants for every unit, and each build uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/atd_pkg.sv"

// package functions take whole words or polynomials and read only the fields they need
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/atd_pkg.sv" -match "Bits of function variable are not used*"
