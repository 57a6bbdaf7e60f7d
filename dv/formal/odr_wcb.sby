[tasks]
prove
cover
lag

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 22
lag: mode bmc
lag: depth 20

[engines]
prove: smtbmc yices
cover: smtbmc yices
lag: smtbmc yices

[script]
prove: read_slang --top odr_wcb_formal rtl/pkg/odr_pkg.sv rtl/if/odr_wr_if.sv rtl/if/odr_line_if.sv rtl/if/odr_seq_if.sv rtl/if/odr_ctl_if.sv rtl/lib/odr_fifo.sv -F rtl/wcb/wcb.f odr_fifo_inv.sv odr_wcb_track.sv odr_wcb_order.sv odr_wcb_inv.sv odr_wcb_progress.sv odr_wcb_lag.sv odr_wcb_formal.sv
cover: read_slang --top odr_wcb_formal -G INVARIANTS=0 rtl/pkg/odr_pkg.sv rtl/if/odr_wr_if.sv rtl/if/odr_line_if.sv rtl/if/odr_seq_if.sv rtl/if/odr_ctl_if.sv rtl/lib/odr_fifo.sv -F rtl/wcb/wcb.f odr_fifo_inv.sv odr_wcb_track.sv odr_wcb_order.sv odr_wcb_inv.sv odr_wcb_progress.sv odr_wcb_lag.sv odr_wcb_formal.sv
lag: read_slang --top odr_wcb_formal -G INVARIANTS=0 -G LAG=1 rtl/pkg/odr_pkg.sv rtl/if/odr_wr_if.sv rtl/if/odr_line_if.sv rtl/if/odr_seq_if.sv rtl/if/odr_ctl_if.sv rtl/lib/odr_fifo.sv -F rtl/wcb/wcb.f odr_fifo_inv.sv odr_wcb_track.sv odr_wcb_order.sv odr_wcb_inv.sv odr_wcb_progress.sv odr_wcb_lag.sv odr_wcb_formal.sv
prep -top odr_wcb_formal
lag: select -assert-count 1 c:*a_wcb_sent_lag
lag: chformal -assert -remove t:$check c:*a_wcb_sent_lag %d
prove: select -assert-count 2 */u_wcb.u_barrier.*.a_fifo_count
prove: delete */u_wcb.u_barrier.*.a_fifo_count
prove: select -assert-count 5 w:*u_lines.line_reached w:*u_deadline.expire_valid w:*u_deadline.expire_seq w:u_wcb.barrier_count w:u_wcb.armed_count
prove: cutpoint w:*u_lines.line_reached w:*u_deadline.expire_valid w:*u_deadline.expire_seq w:u_wcb.barrier_count w:u_wcb.armed_count
opt_clean
memory_map
opt -fast
splitcells
opt_clean
opt -fast

[files]
rtl ../../rtl
odr_fifo_inv.sv
odr_wcb_track.sv
odr_wcb_order.sv
odr_wcb_inv.sv
odr_wcb_progress.sv
odr_wcb_lag.sv
odr_wcb_formal.sv
