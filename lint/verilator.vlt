`verilator_config

// a package holds constants for several units and every build, so one that a build leaves unused is
// not at fault, and slang raises no such warning
lint_off -rule UNUSEDPARAM -file "*rtl/bcr_*pkg.sv"
// the carrier phase needs only the angle of the shared CORDIC, so its magnitude output is left open
lint_off -rule PINCONNECTEMPTY -file "*rtl/bcr_cpe.sv" -match "*o_mag*"
// the detector reads the squares of the correlation sums, so the sums themselves, which the proofs
// of the correlation read, are left open
lint_off -rule PINCONNECTEMPTY -file "*rtl/bcr_tr_detect.sv" -match "*o_re*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/bcr_tr_detect.sv" -match "*o_im*"
