// MSI-X writes from one port to the interrupt-message arbiter

interface odr_msi_if;

  import odr_pkg::*;

  logic              valid;
  logic              ready;
  logic [ADDR_W-1:0] addr;
  logic [      31:0] data;

  modport src(output valid, addr, data, input ready);
  modport snk(input valid, addr, data, output ready);
  modport mon(input valid, ready, addr, data);

endinterface
