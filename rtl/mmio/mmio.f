odr_mmio_pkg.sv
odr_mmio_window.sv
odr_mmio_count.sv
odr_mmio_decode.sv
odr_mmio_wpath.sv
odr_mmio_bresp.sv
odr_mmio_rdec.sv
odr_mmio_rseg.sv
odr_mmio.sv
