// ============================================================================
// vl_lint.vlt : lint waivers, each with its reason
// ============================================================================
`verilator_config

// Shared VL_ constants from the include files: not every module that
// includes them uses every one. The file filter does not reach included
// text, so the waiver matches on the constant prefix.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'VL_*"

// Qualified-peak strobes are read only by the bound peak checkers
lint_off -rule UNUSEDSIGNAL -file "*rtl/vl_top.v" -match "*'pk?_qualified'"

// The actuator has no use for the CFR context tag
lint_off -rule UNUSEDSIGNAL -file "*rtl/vl_top.v" -match "*'cpg2_y_tag'"

// The SHARE field of a root keeps only its exponent and top fraction bits,
// and a reciprocal square root is never negative
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/vl_fsc_ctl_fp.v" -match "*'rsqrt_y'*"

// The kept copy of the CFR hold is read only by the gate-level testbench
lint_off -rule UNUSEDSIGNAL -file "*rtl/vl_top.v" -match "*'top_cfr_hold'"
