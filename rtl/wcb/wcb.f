odr_wcb_store.sv
odr_wcb_data.sv
odr_wcb_deadline.sv
odr_wcb_doorbell.sv
odr_wcb_barrier.sv
odr_wcb_beat.sv
odr_wcb_supersede.sv
odr_wcb_commit.sv
odr_wcb_lines.sv
odr_wcb_desc.sv
odr_wcb.sv
