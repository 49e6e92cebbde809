`verilator_config

// Package constants serve every unit and every build; a build need not use each one
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/plc_pkg.sv"

// The partial tag is by definition the upper part of the key
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/plc_pkg.sv" -match "*'key'*"

// Assertions sample the asynchronous reset through disable iff, which is intended
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"
