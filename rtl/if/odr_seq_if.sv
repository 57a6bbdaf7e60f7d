// Line sequence counters exported by the buffer, and flush requests to it

interface odr_seq_if #(
    parameter int SEQ_W = 5
);

  logic [SEQ_W-1:0] tail;
  logic [SEQ_W-1:0] commit;
  logic [SEQ_W-1:0] sent;
  logic             flush_np;
  logic             flush_cpl;

  // A flush pulse commits every line opened before its cycle, so a requester that pulses it
  // and takes tail in the same cycle as its stamp is granted only after those lines. tail
  // in any cycle includes every write whose B has been issued.

  modport src(output tail, commit, sent, input flush_np, flush_cpl);
  modport tx(input tail, commit, sent, output flush_cpl);
  modport np(input tail, commit, sent, output flush_np);
  modport snk(input tail, commit, sent);

endinterface
