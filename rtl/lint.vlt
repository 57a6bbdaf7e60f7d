`verilator_config

// The stamps read tail and sent, and no unit reads the commit count that the buffer exports
lint_off -rule UNUSEDSIGNAL -file "*/odr_seq_if.sv" -match "*commit*"

// The completion tracker writes whole 64-byte words, so it does not need the lane enables
lint_off -rule UNUSEDSIGNAL -file "*/odr_cplin_if.sv" -match "*dw_en*"
