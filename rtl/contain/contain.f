odr_contain.sv
