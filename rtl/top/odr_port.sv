// One root port

module odr_port
  import odr_pkg::*;
#(
    parameter int WCB_LINES = 8,
    parameter int SEQ_W = 5
) (
    input  logic             clk,
    input  logic             rst_n,
    input  port_cfg_t        cfg,
    input  glb_cfg_t         glb_cfg,
    input  port_ctl_t        ctl,
    output port_stat_t       stat,
    input  logic             tick_us,
           odr_wr_if.snk     wr,
           odr_np_if.snk     np,
           odr_rd_if.src     rd,
           odr_tlp_if.snk    rx,
           odr_tlp_if.src    tx,
           odr_fc_if.snk     fc,
    input  logic             link_up,
           odr_axi_if.master dma,
    output logic             rx_np_release,
           odr_msi_if.src    msi
);

  odr_line_if line_if ();
  odr_seq_if #(.SEQ_W(SEQ_W)) seq_if ();
  odr_npreq_if #(.SEQ_W(SEQ_W)) npreq_if ();
  odr_cplin_if cplin_if ();
  odr_tlp_if cpl_tlp_if ();
  odr_ctl_if ctl_if ();
  odr_err_if err_tx_if ();
  odr_err_if err_cpl_if ();
  odr_err_if err_rx_if ();

  wcb_evt_t                                     wcb_evt;
  tx_evt_t                                      tx_evt;
  credit_stat_t                                 credit_p;
  credit_stat_t                                 credit_np;
  credit_stat_t                                 credit_cpl;
  logic         [ERR_TYPES-1:0][ERR_STEP_W-1:0] err_evt;
  logic         [ERR_TYPES-1:0]                 err_status;
  err_log_t                                     err_log;
  logic                                         contained;
  logic                                         drained;
  logic                                         armed;
  logic         [  TAG_IDX_W:0]                 tags_used;

  odr_wcb #(
      .WCB_LINES(WCB_LINES),
      .SEQ_W    (SEQ_W)
  ) u_wcb (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .wr   (wr),
      .line (line_if),
      .seq  (seq_if),
      .ctl  (ctl_if),
      .evt  (wcb_evt)
  );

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
      .np        (npreq_if),
      .cpl       (cpl_tlp_if),
      .fc        (fc),
      .tx        (tx),
      .ctl       (ctl_if),
      .err       (err_tx_if),
      .evt       (tx_evt),
      .credit_p  (credit_p),
      .credit_np (credit_np),
      .credit_cpl(credit_cpl)
  );

  odr_cpl #(
      .SEQ_W(SEQ_W)
  ) u_cpl (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .glb_cfg  (glb_cfg),
      .tick_us  (tick_us),
      .np       (np),
      .seq      (seq_if),
      .npreq    (npreq_if),
      .cplin    (cplin_if),
      .rd       (rd),
      .ctl      (ctl_if),
      .err      (err_cpl_if),
      .tags_used(tags_used)
  );

  odr_rx u_rx (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .glb_cfg      (glb_cfg),
      .link_up      (link_up),
      .rx           (rx),
      .dma          (dma),
      .rx_np_release(rx_np_release),
      .cplin        (cplin_if),
      .cpl_tlp      (cpl_tlp_if),
      .msi          (msi),
      .ctl          (ctl_if),
      .err          (err_rx_if)
  );

  odr_contain u_contain (
      .clk       (clk),
      .rst_n     (rst_n),
      .link_up   (link_up),
      .ctl_in    (ctl),
      .ctl       (ctl_if),
      .err_tx    (err_tx_if),
      .err_cpl   (err_cpl_if),
      .err_rx    (err_rx_if),
      .host_busy (np.host_busy),
      .err_evt   (err_evt),
      .err_status(err_status),
      .err_log   (err_log),
      .contained (contained),
      .drained   (drained),
      .armed     (armed)
  );

  assign stat = '{
          wcb_evt: wcb_evt,
          tx_evt: tx_evt,
          credit_p: credit_p,
          credit_np: credit_np,
          credit_cpl: credit_cpl,
          link_up: link_up,
          err_evt: err_evt,
          err_status: err_status,
          err_log: err_log,
          contained: contained,
          drained: drained,
          armed: armed,
          tags_used: tags_used
      };

endmodule
