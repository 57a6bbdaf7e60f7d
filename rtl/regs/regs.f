odr_regs.sv
