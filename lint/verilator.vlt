`verilator_config

// a package holds constants for several units and every build, so one that a build leaves unused is
// not at fault; slang raises no such warning
lint_off -rule UNUSEDPARAM -file "*rtl/bcr_*pkg.sv"
