odr_rx_pkg.sv
odr_rx_fifo2.sv
odr_rx_hdr.sv
odr_rx_frame.sv
odr_rx_screen.sv
odr_rx_parse.sv
odr_rx_dma.sv
odr_rx_cplin.sv
odr_rx_msi.sv
odr_rx_rd_queue.sv
odr_rx_rd_plan.sv
odr_rx_rd_place.sv
odr_rx_rd.sv
odr_rx_cpld_walk.sv
odr_rx_cpld_fetch.sv
odr_rx_cpld_form.sv
odr_rx_cpld.sv
odr_rx.sv
