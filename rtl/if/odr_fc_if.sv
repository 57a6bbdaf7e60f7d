// Credit limit updates from the data link layer

interface odr_fc_if;

  import odr_pkg::*;

  logic                 p_valid;
  logic [ FC_HDR_W-1:0] p_hdr;
  logic [FC_DATA_W-1:0] p_data;
  logic                 np_valid;
  logic [ FC_HDR_W-1:0] np_hdr;
  logic [FC_DATA_W-1:0] np_data;
  logic                 cpl_valid;
  logic [ FC_HDR_W-1:0] cpl_hdr;
  logic [FC_DATA_W-1:0] cpl_data;

  modport src(
      output p_valid, p_hdr, p_data, np_valid, np_hdr, np_data, cpl_valid, cpl_hdr, cpl_data
  );
  modport snk(
      input p_valid, p_hdr, p_data, np_valid, np_hdr, np_data, cpl_valid, cpl_hdr, cpl_data
  );

endinterface
