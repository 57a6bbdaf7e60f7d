odr_regs_port.sv
odr_regs.sv
odr_irq.sv
