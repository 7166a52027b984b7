`verilator_config
// Unused outputs of library instances (FIFO counts, arbiter indices) are left open on purpose
lint_off -rule PINCONNECTEMPTY
// Package constants and build names serve every unit, not each one
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
// The panel address helper computes in 32 bits and keeps the line address bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/abx_pkg.sv" -match "*line*"
