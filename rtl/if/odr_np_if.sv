// Non-posted requests from the MMIO target to one port

interface odr_np_if;

  import odr_pkg::*;

  logic                          valid;
  logic                          ready;
  np_kind_e                      kind;
  logic      [       ADDR_W-1:2] addr;
  logic      [             15:0] bdf;
  logic      [     NP_LEN_W-1:0] len;
  logic      [              3:0] first_be;
  logic      [              3:0] last_be;
  logic      [             31:0] wdata;
  logic      [     AXI_ID_W-1:0] id;
  logic      [HOST_B_SLOT_W-1:0] b_slot;
  rd_shape_t                     shape;

  // Configuration write responses, in any order across IDs
  logic                          wdone_valid;
  logic      [     AXI_ID_W-1:0] wdone_id;
  logic      [HOST_B_SLOT_W-1:0] wdone_slot;
  logic      [              1:0] wdone_resp;

  // The port is contained, so new requests to it are answered without forwarding
  logic                          contained;

  // A host request of the port is outstanding on the MMIO slave
  logic                          host_busy;

  // One request is one MRd segment of at most 256 bytes that never crosses 256 bytes, or
  // one configuration access. addr is the PCIe DW address of an MRd and carries the
  // register number in bits 11:2 for a configuration access, whose bus, device and function
  // are in bdf. shape tells the read return how the segment maps onto R beats.
  //
  // Every NP_CFGWR gets one wdone with its id and b_slot, and wdone_resp is the B response as
  // issued, so the tracker applies ERR_ALL_ONES to a failed write. Requests that were queued
  // before contained rose are still presented. The tracker must take them and answer each one
  // with the error response, because the target has already sent their read order entry.
  //
  // host_busy is high from the decode of a host write to the port until the cycle after its B
  // handshake, and from the decode of a host read until the cycle after its last R handshake.
  // A request still in the address slices belongs to no port yet.

  modport src(
      output valid, kind, addr, bdf, len, first_be, last_be, wdata, id, b_slot, shape, host_busy,
      input ready, wdone_valid, wdone_id, wdone_slot, wdone_resp, contained
  );

  modport snk(
      input valid, kind, addr, bdf, len, first_be, last_be, wdata, id, b_slot, shape, host_busy,
      output ready, wdone_valid, wdone_id, wdone_slot, wdone_resp, contained
  );

  modport mon(
      input valid, ready, kind, addr, bdf, len, first_be, last_be, wdata, id, b_slot, shape,
      input wdone_valid, wdone_id, wdone_slot, wdone_resp, contained, host_busy
  );

endinterface
