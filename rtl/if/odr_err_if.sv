// Error events from one unit to its port's containment unit

interface odr_err_if;

  import odr_pkg::*;

  logic [ERR_TYPES-1:0]       evt;
  logic                       hdr_valid;
  logic [          3:0][31:0] hdr;

  // evt bits are one-cycle pulses by error code. hdr_valid marks that hdr holds the four
  // header DWs of the TLP that caused the events of this cycle. Codes 13 (software trigger)
  // and 14 (link down) are raised by the containment unit itself and ignored here.

  modport src(output evt, hdr_valid, hdr);
  modport snk(input evt, hdr_valid, hdr);

endinterface
