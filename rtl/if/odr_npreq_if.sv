// Tagged non-posted requests from the completion tracker to the transmit unit

interface odr_npreq_if #(
    parameter int SEQ_W = 5
);

  import odr_pkg::*;

  logic                    valid;
  logic                    ready;
  np_kind_e                kind;
  logic     [  ADDR_W-1:2] addr;
  logic     [        15:0] bdf;
  logic     [NP_LEN_W-1:0] len;
  logic     [         3:0] first_be;
  logic     [         3:0] last_be;
  logic     [        31:0] wdata;
  logic     [         7:0] tag;
  logic     [   SEQ_W-1:0] stamp;
  logic                    reached;

  // The request left on the transmit stream (end beat handshake, not nullified)
  logic                    sent_valid;
  logic     [         7:0] sent_tag;

  // stamp is the buffer's tail when the request entered the port. The request is granted
  // only after every line below the stamp has been sent or found dead. reached is set when
  // sent has been at or past the stamp in some cycle since the stamp was taken, because a
  // request can wait until sent has run more than half the sequence range past it.

  modport src(
      output valid, kind, addr, bdf, len, first_be, last_be, wdata, tag, stamp, reached,
      input ready, sent_valid, sent_tag
  );

  modport snk(
      input valid, kind, addr, bdf, len, first_be, last_be, wdata, tag, stamp, reached,
      output ready, sent_valid, sent_tag
  );

  modport mon(
      input valid, ready, kind, addr, bdf, len, first_be, last_be, wdata, tag, stamp, reached,
      input sent_valid, sent_tag
  );

endinterface
