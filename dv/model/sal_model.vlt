// ============================================================================
// sal_model.vlt: lint waivers for model and testbench builds
// ============================================================================

`verilator_config

// A testbench uses a few of the shared constants, so the rest are unused there.
lint_off -rule UNUSEDPARAM -file "*sal_pkg.sv"

// Model functions take whole configuration and state structs and read only
// the fields that their step defines.
lint_off -rule UNUSEDSIGNAL -file "*dv/model/*.svh"

// Register decoders leave the reserved bits of each word unread.
lint_off -rule UNUSEDSIGNAL -file "*dv/model/sal_model_pkg.sv"
