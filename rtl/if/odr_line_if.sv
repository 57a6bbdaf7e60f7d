// Committed lines from the buffer to the transmit unit

interface odr_line_if;

  import odr_pkg::*;

  logic                   desc_valid;
  logic                   desc_ready;
  logic [LINE_ADDR_W-1:0] desc_addr;
  logic [ LINE_BYTES-1:0] desc_be;
  logic                   desc_db;
  logic                   desc_more;
  logic                   data_valid;
  logic                   data_ready;
  logic [     LINE_W-1:0] data;
  logic                   done;

  // desc_more is high while a committed live line is waiting in the buffer or on desc, so a
  // descriptor is certain to follow. It can lag by a cycle. done pulses once per line with
  // enabled bytes, in line order, after the eop handshake of the TLP that carries the line's
  // last byte.

  modport src(
      output desc_valid, desc_addr, desc_be, desc_db, desc_more, data_valid, data,
      input desc_ready, data_ready, done
  );

  modport snk(
      input desc_valid, desc_addr, desc_be, desc_db, desc_more, data_valid, data,
      output desc_ready, data_ready, done
  );

  modport mon(
      input desc_valid, desc_ready, desc_addr, desc_be, desc_db, desc_more, data_valid, data_ready,
      input data, done
  );

endinterface
