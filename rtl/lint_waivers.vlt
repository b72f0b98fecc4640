`verilator_config
// Each waiver names its file and rule and carries its reason on the line above.

// Package constants serve every unit and the testbenches, so a constant that
// one build does not reference (RESP_EXOKAY, CDC_AW) is still part of the
// shared definitions.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/sgn_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/acq/sgn_acq_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/lock/sgn_lock_pkg.sv"
