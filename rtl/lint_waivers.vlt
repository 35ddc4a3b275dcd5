// Lint waivers, each with its reason
`verilator_config

// The package serves every unit, so a build of one unit leaves most of it unused.
lint_off -rule UNUSEDPARAM -file "*rtl/ldg_pkg.sv"

// The table package file is named after its generator output, not the package. Builds
// without the reciprocal unit leave the tables unused.
lint_off -rule DECLFILENAME -file "*rtl/ldg_recip_tables.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/ldg_recip_tables.sv"

// Assertions read the reset in disable iff, which Verilator counts as a synchronous use.
lint_off -rule SYNCASYNCNET -file "*" -match "*'*rst_n*'*"

// Only the bits after the leading one address the table.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ldg_recip.sv" -match "*'norm_x'*"

// The synchronizer output is every unit's asynchronous reset and is also read by the units'
// assertions in disable iff, which Verilator counts as a synchronous use.
lint_off -rule SYNCASYNCNET -file "*rtl/ldg_reset_sync.sv" -match "*sync_q*"
