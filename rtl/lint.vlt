`verilator_config

// The package defines constants for every unit, so a build that leaves some unused is expected
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/odr_pkg.sv"

// The stamps read tail and sent, and no unit reads the commit count that the buffer exports
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/odr_seq_if.sv" -match "*commit*"

// The completion tracker writes whole 64-byte words, so it does not need the lane enables
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/odr_cplin_if.sv" -match "*dw_en*"
