[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 5
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang --top odr_wcb_store_formal rtl/pkg/odr_pkg.sv rtl/lib/odr_spram.sv rtl/wcb/odr_wcb_store.sv odr_wcb_store_formal.sv
cover: read_slang --top odr_wcb_store_formal -G INVARIANTS=0 rtl/pkg/odr_pkg.sv rtl/lib/odr_spram.sv rtl/wcb/odr_wcb_store.sv odr_wcb_store_formal.sv
prep -top odr_wcb_store_formal
opt_clean
memory_map
opt -fast

[files]
rtl ../../rtl
odr_wcb_store_formal.sv
