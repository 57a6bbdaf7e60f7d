odr_rx_pkg.sv
odr_rx_fifo2.sv
odr_rx_hdr.sv
odr_rx_frame.sv
odr_rx_screen.sv
odr_rx_parse.sv
odr_rx_dma.sv
odr_rx_cplin.sv
odr_rx_msi.sv
odr_rx_rd.sv
odr_rx_cpld.sv
odr_rx.sv
