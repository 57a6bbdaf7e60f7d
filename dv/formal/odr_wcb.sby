[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 6
bmc: mode bmc
bmc: depth 13
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --top odr_wcb_formal odr_pkg.sv odr_wr_if.sv odr_line_if.sv odr_seq_if.sv odr_ctl_if.sv odr_fifo.sv odr_wcb_store.sv odr_wcb_data.sv odr_wcb_deadline.sv odr_wcb_doorbell.sv odr_wcb_barrier.sv odr_wcb_beat.sv odr_wcb_supersede.sv odr_wcb_commit.sv odr_wcb.sv odr_fifo_inv.sv odr_wcb_track.sv odr_wcb_order.sv odr_wcb_formal.sv
prep -top odr_wcb_formal
memory_map
opt -fast
splitcells
opt_clean
opt -fast

[files]
../../rtl/pkg/odr_pkg.sv
../../rtl/if/odr_wr_if.sv
../../rtl/if/odr_line_if.sv
../../rtl/if/odr_seq_if.sv
../../rtl/if/odr_ctl_if.sv
../../rtl/lib/odr_fifo.sv
../../rtl/wcb/odr_wcb_store.sv
../../rtl/wcb/odr_wcb_data.sv
../../rtl/wcb/odr_wcb_deadline.sv
../../rtl/wcb/odr_wcb_doorbell.sv
../../rtl/wcb/odr_wcb_barrier.sv
../../rtl/wcb/odr_wcb_beat.sv
../../rtl/wcb/odr_wcb_supersede.sv
../../rtl/wcb/odr_wcb_commit.sv
../../rtl/wcb/odr_wcb.sv
odr_fifo_inv.sv
odr_wcb_track.sv
odr_wcb_order.sv
odr_wcb_formal.sv
