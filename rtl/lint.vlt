`verilator_config
// Lint waivers, each with its reason
// The package holds constants for every unit and both builds, so each
// compilation uses only some of them.
lint_off -rule UNUSEDPARAM -file "*clm_pkg.sv"
