`verilator_config

// The stamps read tail and sent, and no unit reads the commit count that the buffer exports
lint_off -rule UNUSEDSIGNAL -file "*/odr_seq_if.sv" -match "*commit*"
