odr_mmio.sv
