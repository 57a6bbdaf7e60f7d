// Transmit unit testbench

module odr_tx_tb
  import odr_pkg::*;
#(
    parameter int SEQ_W = 7
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic         [           15:0] requester_id,
    input  logic         [            2:0] mps,
    input  logic                           link_up,
    input  logic         [           19:0] stall_timeout_us,
    input  logic                           tick_us,
    input  logic         [      SEQ_W-1:0] seq_tail,
    input  logic         [      SEQ_W-1:0] seq_sent,
    output logic                           flush_cpl,
    input  logic                           np_valid,
    output logic                           np_ready,
    input  logic         [            1:0] np_kind,
    input  logic         [     ADDR_W-1:2] np_addr,
    input  logic         [           15:0] np_bdf,
    input  logic         [   NP_LEN_W-1:0] np_len,
    input  logic         [            3:0] np_first_be,
    input  logic         [            3:0] np_last_be,
    input  logic         [           31:0] np_wdata,
    input  logic         [            7:0] np_tag,
    input  logic         [      SEQ_W-1:0] np_stamp,
    input  logic                           np_reached,
    output logic                           np_sent_valid,
    output logic         [            7:0] np_sent_tag,
    input  logic                           cpl_valid,
    output logic                           cpl_ready,
    input  logic         [     DATA_W-1:0] cpl_data,
    input  logic                           cpl_sop,
    input  logic                           cpl_eop,
    input  logic         [   DW_IDX_W-1:0] cpl_eop_dw,
    input  logic                           contained,
    input  logic                           tx_block,
    input  logic                           release_pulse,
    output logic                           tx_idle,
    output logic         [  ERR_TYPES-1:0] err_evt,
    output logic                           err_hdr_valid,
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
  glb_cfg_t  glb_cfg;

  always_comb begin
    cfg                      = '0;
    cfg.requester_id         = requester_id;
    cfg.mps                  = mps;
    glb_cfg                  = '0;
    glb_cfg.stall_timeout_us = stall_timeout_us;
  end

  odr_line_if line_if ();
  odr_fc_if fc_if ();
  odr_tlp_if tx_if ();
  odr_tlp_if cpl_if ();
  odr_seq_if #(.SEQ_W(SEQ_W)) seq_if ();
  odr_npreq_if #(.SEQ_W(SEQ_W)) np_if ();
  odr_ctl_if ctl_if ();
  odr_err_if err_if ();

  assign seq_if.tail          = seq_tail;
  assign seq_if.commit        = seq_tail;
  assign seq_if.sent          = seq_sent;
  assign seq_if.flush_np      = 1'b0;
  assign flush_cpl            = seq_if.flush_cpl;

  assign np_if.valid          = np_valid;
  assign np_ready             = np_if.ready;
  assign np_if.kind           = np_kind_e'(np_kind);
  assign np_if.addr           = np_addr;
  assign np_if.bdf            = np_bdf;
  assign np_if.len            = np_len;
  assign np_if.first_be       = np_first_be;
  assign np_if.last_be        = np_last_be;
  assign np_if.wdata          = np_wdata;
  assign np_if.tag            = np_tag;
  assign np_if.stamp          = np_stamp;
  assign np_if.reached        = np_reached;
  assign np_sent_valid        = np_if.sent_valid;
  assign np_sent_tag          = np_if.sent_tag;

  assign cpl_if.valid         = cpl_valid;
  assign cpl_ready            = cpl_if.ready;
  assign cpl_if.data          = cpl_data;
  assign cpl_if.sop           = cpl_sop;
  assign cpl_if.sop_pos       = 1'b0;
  assign cpl_if.eop           = cpl_eop;
  assign cpl_if.eop_dw        = cpl_eop_dw;
  assign cpl_if.nullify       = 1'b0;

  assign ctl_if.contained     = contained;
  assign ctl_if.tx_block      = tx_block;
  assign ctl_if.release_pulse = release_pulse;
  assign ctl_if.wcb_idle      = 1'b1;
  assign ctl_if.cpl_idle      = 1'b1;
  assign ctl_if.rx_idle       = 1'b1;
  assign tx_idle              = ctl_if.tx_idle;

  assign err_evt              = err_if.evt;
  assign err_hdr_valid        = err_if.hdr_valid;

  assign line_if.desc_valid   = desc_valid;
  assign desc_ready           = line_if.desc_ready;
  assign line_if.desc_addr    = desc_addr;
  assign line_if.desc_be      = desc_be;
  assign line_if.desc_db      = desc_db;
  assign line_if.desc_more    = desc_more;
  assign line_if.data_valid   = data_valid;
  assign data_ready           = line_if.data_ready;
  assign line_if.data         = data;
  assign line_done            = line_if.done;

  assign fc_if.p_valid        = fc_p_valid;
  assign fc_if.p_hdr          = fc_p_hdr;
  assign fc_if.p_data         = fc_p_data;
  assign fc_if.np_valid       = fc_np_valid;
  assign fc_if.np_hdr         = fc_np_hdr;
  assign fc_if.np_data        = fc_np_data;
  assign fc_if.cpl_valid      = fc_cpl_valid;
  assign fc_if.cpl_hdr        = fc_cpl_hdr;
  assign fc_if.cpl_data       = fc_cpl_data;

  assign tx_valid             = tx_if.valid;
  assign tx_if.ready          = tx_ready;
  assign tx_data              = tx_if.data;
  assign tx_sop               = tx_if.sop;
  assign tx_sop_pos           = tx_if.sop_pos;
  assign tx_eop               = tx_if.eop;
  assign tx_eop_dw            = tx_if.eop_dw;
  assign tx_nullify           = tx_if.nullify;

  odr_tx #(
      .SEQ_W(SEQ_W)
  ) u_tx (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .glb_cfg   (glb_cfg),
      .tick_us   (tick_us),
      .link_up   (link_up),
      .line      (line_if),
      .seq       (seq_if),
      .np        (np_if),
      .cpl       (cpl_if),
      .fc        (fc_if),
      .tx        (tx_if),
      .ctl       (ctl_if),
      .err       (err_if),
      .evt       (evt),
      .credit_p  (credit_p),
      .credit_np (credit_np),
      .credit_cpl(credit_cpl)
  );

endmodule
