`verilator_config

// The package serves every unit, so any one build leaves some of its constants unused
lint_off -rule UNUSEDPARAM -file "*rtl/tmw_pkg.sv"

// The decoder is generic. For the credit word every syndrome names a codeword position,
// so the out-of-range test is constant there and folds away
lint_off -rule CMPCONST -file "*rtl/tmw_secded_dec.sv"
