[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16

[engines]
# Restart the solver for every check. Incremental solving kept bitwuzla from substituting the
# assumed steps and cancelling the credit sums as words, and the proof then took minutes.
prove: smtbmc bitwuzla -- --noincr
cover: smtbmc yices

[script]
prove: read_slang --top odr_tx_out_formal rtl/pkg/odr_pkg.sv rtl/tx/odr_tx_pkg.sv rtl/lib/odr_rr_arb.sv rtl/tx/odr_tx_out.sv odr_tx_out_formal.sv
cover: read_slang --top odr_tx_out_formal -G INVARIANTS=0 rtl/pkg/odr_pkg.sv rtl/tx/odr_tx_pkg.sv rtl/lib/odr_rr_arb.sv rtl/tx/odr_tx_out.sv odr_tx_out_formal.sv
prep -top odr_tx_out_formal
opt_clean
opt -fast
splitcells
opt_clean
opt -fast

[files]
rtl ../../rtl
odr_tx_out_formal.sv
