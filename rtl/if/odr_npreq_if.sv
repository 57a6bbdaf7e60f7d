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

  // The request left on the transmit stream (end beat handshake, not nullified)
  logic                    sent_valid;
  logic     [         7:0] sent_tag;

  // stamp is the buffer's tail when the request entered the port. The request is granted
  // only after every line below the stamp has been sent or found dead.

  modport src(
      output valid, kind, addr, bdf, len, first_be, last_be, wdata, tag, stamp,
      input ready, sent_valid, sent_tag
  );

  modport snk(
      input valid, kind, addr, bdf, len, first_be, last_be, wdata, tag, stamp,
      output ready, sent_valid, sent_tag
  );

  modport mon(
      input valid, ready, kind, addr, bdf, len, first_be, last_be, wdata, tag, stamp,
      input sent_valid, sent_tag
  );

endinterface
