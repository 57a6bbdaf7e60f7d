`verilator_config

// The package defines constants for every unit, so a build that leaves some unused is expected
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/odr_pkg.sv"

// Stamps of the non-posted and completion sources will read the sequence counters
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/odr_seq_if.sv"

// The completion tracker writes whole 64-byte words, so it does not need the lane enables
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/odr_cplin_if.sv" -match "*dw_en*"
