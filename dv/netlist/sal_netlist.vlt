// ============================================================================
// sal_netlist.vlt: lint waivers for netlist builds
// ============================================================================

`verilator_config

// The netlist and the cell library are generated, so they are not linted
lint_off -file "*/sal_demod_netlist.v"
lint_off -file "*/asap7_cells.v"

// Monitors of internal nets are left out of the testbench, and the variables
// they keep are then never driven or read.
lint_off -rule UNUSEDSIGNAL -file "*dv/top/tb_sal_demod.sv"
lint_off -rule UNDRIVEN -file "*dv/top/tb_sal_demod.sv"
