// TLP stream

interface odr_tlp_if;

  import odr_pkg::*;

  logic                valid;
  logic                ready;
  logic [  DATA_W-1:0] data;
  logic                sop;
  logic                sop_pos;
  logic                eop;
  logic [DW_IDX_W-1:0] eop_dw;
  logic                nullify;

  modport src(output valid, data, sop, sop_pos, eop, eop_dw, nullify, input ready);
  modport snk(input valid, data, sop, sop_pos, eop, eop_dw, nullify, output ready);
  modport mon(input valid, ready, data, sop, sop_pos, eop, eop_dw, nullify);

endinterface
