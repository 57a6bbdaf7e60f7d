// Read order entries from the MMIO target to the read return

interface odr_rdord_if #(
    parameter int PORT_W = 1
);

  import odr_pkg::*;

  logic                 valid;
  logic                 ready;
  logic [ AXI_ID_W-1:0] id;
  logic                 local_resp;
  logic [   PORT_W-1:0] port;
  logic [AXI_LEN_W-1:0] len;
  logic [          1:0] resp;
  logic                 ones;

  // One entry per AR, pushed in AR handshake order. A forwarded read names its port, whose
  // segments for this ID are then returned in order up to the one marked rlast. A read
  // answered here (decode miss, bad shape, contained port) gives len + 1 beats of resp,
  // with all-ones data when ones is set.
  //
  // The target keeps no count of reads per ID. The read return lowers ready while it cannot
  // hold another entry, and AR then stalls for every ID. Segments of a forwarded read can
  // reach the port before its entry is taken, but not before the entry is first offered.
  // The read return holds 8 reads per ID, local or forwarded, until their last R beat, and
  // ready is low while the offered entry's ID holds 8, so ready depends on id.

  modport src(output valid, id, local_resp, port, len, resp, ones, input ready);
  modport snk(input valid, id, local_resp, port, len, resp, ones, output ready);
  modport mon(input valid, ready, id, local_resp, port, len, resp, ones);

endinterface
