// ============================================================================
// waivers.vlt : lint waivers of the design
// ============================================================================
`verilator_config

// Shared localparam include files are read by every module, and each module
// uses only part of them.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'AHS_*"

// The SRAM macro's port view has no body, because the macro is a hard block.
lint_off -rule UNDRIVEN -file "*syn/macros/*"
lint_off -rule UNUSEDSIGNAL -file "*syn/macros/*"

// The link side reads the sort domain's reset state from its crossing hold,
// so the separate status output of the crossing control is left open here.
lint_off -rule PINCONNECTEMPTY -file "*rtl/ahs_top.v" -match "*link_sees_sort_reset*"
