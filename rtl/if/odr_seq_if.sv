// Line sequence counters exported by the buffer

interface odr_seq_if #(
    parameter int SEQ_W = 5
);

  logic [SEQ_W-1:0] tail;
  logic [SEQ_W-1:0] commit;
  logic [SEQ_W-1:0] sent;

  modport src(output tail, commit, sent);
  modport snk(input tail, commit, sent);

endinterface
