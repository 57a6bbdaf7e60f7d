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
    output port_stat_t       stat,
           odr_wr_if.snk     wr,
           odr_tlp_if.snk    rx,
           odr_tlp_if.src    tx,
           odr_fc_if.snk     fc,
    input  logic             link_up,
           odr_axi_if.master dma,
    output logic             rx_np_release
);

  odr_line_if line_if ();
  odr_seq_if #(.SEQ_W(SEQ_W)) seq_if ();

  wcb_evt_t     wcb_evt;
  tx_evt_t      tx_evt;
  credit_stat_t credit_p;
  credit_stat_t credit_np;
  credit_stat_t credit_cpl;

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
      .evt  (wcb_evt)
  );

  odr_tx u_tx (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .link_up   (link_up),
      .line      (line_if),
      .fc        (fc),
      .tx        (tx),
      .evt       (tx_evt),
      .credit_p  (credit_p),
      .credit_np (credit_np),
      .credit_cpl(credit_cpl)
  );

  odr_rx u_rx (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .glb_cfg      (glb_cfg),
      .rx           (rx),
      .dma          (dma),
      .rx_np_release(rx_np_release)
  );

  assign stat = '{
          wcb_evt: wcb_evt,
          tx_evt: tx_evt,
          credit_p: credit_p,
          credit_np: credit_np,
          credit_cpl: credit_cpl,
          link_up: link_up
      };

endmodule
