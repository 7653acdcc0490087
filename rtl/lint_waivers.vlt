`verilator_config

// Every module includes the shared localparam files whole, so most of their
// constants are unused in any one module. Unused constants elsewhere still warn.
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh"
