odr_rx_pkg.sv
odr_rx_hdr.sv
odr_rx_parse.sv
odr_rx_dma.sv
odr_rx.sv
