// Transmit unit testbench

module odr_tx_tb
  import odr_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic         [           15:0] requester_id,
    input  logic         [            2:0] mps,
    input  logic                           link_up,
    input  logic                           desc_valid,
    output logic                           desc_ready,
    input  logic         [LINE_ADDR_W-1:0] desc_addr,
    input  logic         [ LINE_BYTES-1:0] desc_be,
    input  logic                           desc_db,
    input  logic                           desc_more,
    input  logic                           data_valid,
    output logic                           data_ready,
    input  logic         [     LINE_W-1:0] data,
    output logic                           line_done,
    input  logic                           fc_p_valid,
    input  logic         [   FC_HDR_W-1:0] fc_p_hdr,
    input  logic         [  FC_DATA_W-1:0] fc_p_data,
    input  logic                           fc_np_valid,
    input  logic         [   FC_HDR_W-1:0] fc_np_hdr,
    input  logic         [  FC_DATA_W-1:0] fc_np_data,
    input  logic                           fc_cpl_valid,
    input  logic         [   FC_HDR_W-1:0] fc_cpl_hdr,
    input  logic         [  FC_DATA_W-1:0] fc_cpl_data,
    output logic                           tx_valid,
    input  logic                           tx_ready,
    output logic         [     DATA_W-1:0] tx_data,
    output logic                           tx_sop,
    output logic                           tx_sop_pos,
    output logic                           tx_eop,
    output logic         [   DW_IDX_W-1:0] tx_eop_dw,
    output logic                           tx_nullify,
    output tx_evt_t                        evt,
    output credit_stat_t                   credit_p,
    output credit_stat_t                   credit_np,
    output credit_stat_t                   credit_cpl
);

  port_cfg_t cfg;

  always_comb begin
    cfg = '0;
    cfg.requester_id = requester_id;
    cfg.mps = mps;
  end

  odr_line_if line_if ();
  odr_fc_if fc_if ();
  odr_tlp_if tx_if ();

  assign line_if.desc_valid = desc_valid;
  assign desc_ready         = line_if.desc_ready;
  assign line_if.desc_addr  = desc_addr;
  assign line_if.desc_be    = desc_be;
  assign line_if.desc_db    = desc_db;
  assign line_if.desc_more  = desc_more;
  assign line_if.data_valid = data_valid;
  assign data_ready         = line_if.data_ready;
  assign line_if.data       = data;
  assign line_done          = line_if.done;

  assign fc_if.p_valid      = fc_p_valid;
  assign fc_if.p_hdr        = fc_p_hdr;
  assign fc_if.p_data       = fc_p_data;
  assign fc_if.np_valid     = fc_np_valid;
  assign fc_if.np_hdr       = fc_np_hdr;
  assign fc_if.np_data      = fc_np_data;
  assign fc_if.cpl_valid    = fc_cpl_valid;
  assign fc_if.cpl_hdr      = fc_cpl_hdr;
  assign fc_if.cpl_data     = fc_cpl_data;

  assign tx_valid           = tx_if.valid;
  assign tx_if.ready        = tx_ready;
  assign tx_data            = tx_if.data;
  assign tx_sop             = tx_if.sop;
  assign tx_sop_pos         = tx_if.sop_pos;
  assign tx_eop             = tx_if.eop;
  assign tx_eop_dw          = tx_if.eop_dw;
  assign tx_nullify         = tx_if.nullify;

  odr_tx u_tx (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .link_up   (link_up),
      .line      (line_if),
      .fc        (fc_if),
      .tx        (tx_if),
      .evt       (evt),
      .credit_p  (credit_p),
      .credit_np (credit_np),
      .credit_cpl(credit_cpl)
  );

endmodule
