`verilator_config

// Every module includes the shared localparam files whole, so most of their
// constants are unused in any one module. Only the shared HSL_ names are
// waived, and unused local constants still warn.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'HSL_*'"

// The synchronizer's flops form a shift chain, and the chain's last stage
// drives the asynchronous resets of the block by design.
lint_off -rule SYNCASYNCNET -file "*rtl/common/hsl_rst_sync.v"
