// Host write beats from the MMIO target to one port's buffer

interface odr_wr_if;

  import odr_pkg::*;

  logic                   valid;
  logic                   ready;
  logic [BEAT_ADDR_W-1:0] addr;
  logic [     DATA_W-1:0] data;
  logic [     STRB_W-1:0] strb;
  logic                   first;
  logic                   last;
  logic                   combine;
  logic                   barrier;
  logic                   db_touch;
  logic                   db_full;
  logic [   DB_IDX_W-1:0] db_index;
  logic                   barrier_done;
  logic                   barrier_fail;

  // barrier_done pulses once for every barrier whose last beat the buffer took, in the order
  // of those beats. A barrier that the buffer discarded in containment pulses it together with
  // barrier_fail.

  modport src(
      output valid, addr, data, strb, first, last, combine, barrier, db_touch, db_full, db_index,
      input ready, barrier_done, barrier_fail
  );

  modport snk(
      input valid, addr, data, strb, first, last, combine, barrier, db_touch, db_full, db_index,
      output ready, barrier_done, barrier_fail
  );

  modport mon(
      input valid, ready, addr, data, strb, first, last, combine, barrier, db_touch, db_full,
      input db_index, barrier_done, barrier_fail
  );

endinterface
