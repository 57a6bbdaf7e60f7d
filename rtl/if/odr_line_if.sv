// Committed lines from the buffer to the transmit unit

interface odr_line_if;

  import odr_pkg::*;

  logic                   desc_valid;
  logic                   desc_ready;
  logic [LINE_ADDR_W-1:0] desc_addr;
  logic [LINE_BYTES-1:0]  desc_be;
  logic                   desc_db;
  logic                   data_valid;
  logic                   data_ready;
  logic [LINE_W-1:0]      data;

  modport src(
      output desc_valid, desc_addr, desc_be, desc_db, data_valid, data,
      input desc_ready, data_ready
  );

  modport snk(
      input desc_valid, desc_addr, desc_be, desc_db, data_valid, data,
      output desc_ready, data_ready
  );

  modport mon(
      input desc_valid, desc_ready, desc_addr, desc_be, desc_db, data_valid, data_ready, data
  );

endinterface
