// Transmit unit

module odr_tx
  import odr_pkg::*;
  import odr_tx_pkg::*;
#(
    parameter int SEQ_W = 5
) (
    input  logic           clk,
    input  logic           rst_n,
    // Only the requester ID and Max Payload Size are read here
    // verilator lint_off UNUSEDSIGNAL
    input  port_cfg_t      cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  glb_cfg_t       glb_cfg,
    input  logic           tick_us,
    input  logic           link_up,
           odr_line_if.snk line,
           odr_seq_if.tx   seq,
           odr_npreq_if.snk np,
           odr_tlp_if.snk  cpl,
           odr_fc_if.snk   fc,
           odr_tlp_if.src  tx,
           odr_ctl_if.tx   ctl,
           odr_err_if.src  err,
    output tx_evt_t        evt,
    output credit_stat_t   credit_p,
    output credit_stat_t   credit_np,
    output credit_stat_t   credit_cpl
);

  localparam int PREC_W = $bits(tx_prec_t);
  localparam int PREC_DEPTH = 4;

  logic                                flag_valid;
  logic                                flag_ready;
  logic                                flag_used;

  logic                                scan_pending;
  logic                                scan_valid;
  logic                                scan_ready;
  tx_line_t                            scan_line;

  logic                                plan_valid;
  logic                                plan_ready;
  tx_prec_t                            plan_rec;

  logic                                queue_valid;
  logic                                queue_ready;
  tx_prec_t                            queue_rec;
  logic     [$clog2(PREC_DEPTH+1)-1:0] queue_count;

  logic     [           FC_DATA_W-1:0] p_need;
  logic                                p_ok;
  logic                                p_take;
  logic                                p_valid;
  logic                                p_ready;
  tx_req_t                             p_req;

  logic                                sel_valid;
  logic                                sel_ready;
  tx_req_t                             sel_req;
  logic                                form_busy;

  // No non-posted or completion source consumes these credits yet
  // verilator lint_off UNUSEDSIGNAL
  logic                                np_ok;
  logic                                cpl_ok;
  // verilator lint_on UNUSEDSIGNAL

  // Posted planning
  odr_tx_scan u_scan (
      .clk       (clk),
      .rst_n     (rst_n),
      .desc_valid(line.desc_valid),
      .desc_ready(line.desc_ready),
      .desc_addr (line.desc_addr),
      .desc_be   (line.desc_be),
      .desc_db   (line.desc_db),
      .flag_valid(flag_valid),
      .flag_ready(flag_ready),
      .flag_used (flag_used),
      .pending   (scan_pending),
      .out_valid (scan_valid),
      .out_ready (scan_ready),
      .out_line  (scan_line)
  );

  odr_tx_plan u_plan (
      .clk       (clk),
      .rst_n     (rst_n),
      .mps       (cfg.mps),
      .busy      ((queue_count > 1) || form_busy),
      .coming    (line.desc_more || line.desc_valid || scan_pending),
      .line_valid(scan_valid),
      .line_ready(scan_ready),
      .line      (scan_line),
      .rec_valid (plan_valid),
      .rec_ready (plan_ready),
      .rec       (plan_rec)
  );

  odr_fifo #(
      .WIDTH(PREC_W),
      .DEPTH(PREC_DEPTH)
  ) u_plan_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (plan_valid),
      .in_ready (plan_ready),
      .in_data  (plan_rec),
      .out_valid(queue_valid),
      .out_ready(queue_ready),
      .out_data (queue_rec),
      .count    (queue_count)
  );

  odr_tx_pgate u_pgate (
      .clk         (clk),
      .rst_n       (rst_n),
      .requester_id(cfg.requester_id),
      .rec_valid   (queue_valid),
      .rec_ready   (queue_ready),
      .rec         (queue_rec),
      .credit_need (p_need),
      .credit_ok   (p_ok),
      .credit_take (p_take),
      .req_valid   (p_valid),
      .req_ready   (p_ready),
      .req         (p_req)
  );

  // Credit counters
  odr_credit u_credit_p (
      .clk        (clk),
      .rst_n      (rst_n),
      .link_up    (link_up),
      .upd_valid  (fc.p_valid),
      .upd_hdr    (fc.p_hdr),
      .upd_data   (fc.p_data),
      .need_data  (p_need),
      .ok         (p_ok),
      .consume    (p_take),
      .refund     (1'b0),
      .refund_data('0),
      .stat       (credit_p)
  );

  odr_credit u_credit_np (
      .clk        (clk),
      .rst_n      (rst_n),
      .link_up    (link_up),
      .upd_valid  (fc.np_valid),
      .upd_hdr    (fc.np_hdr),
      .upd_data   (fc.np_data),
      .need_data  ('0),
      .ok         (np_ok),
      .consume    (1'b0),
      .refund     (1'b0),
      .refund_data('0),
      .stat       (credit_np)
  );

  odr_credit u_credit_cpl (
      .clk        (clk),
      .rst_n      (rst_n),
      .link_up    (link_up),
      .upd_valid  (fc.cpl_valid),
      .upd_hdr    (fc.cpl_hdr),
      .upd_data   (fc.cpl_data),
      .need_data  ('0),
      .ok         (cpl_ok),
      .consume    (1'b0),
      .refund     (1'b0),
      .refund_data('0),
      .stat       (credit_cpl)
  );

  // Source select
  odr_tx_sel u_sel (
      .clk      (clk),
      .rst_n    (rst_n),
      .p_valid  (p_valid),
      .p_ready  (p_ready),
      .p_req    (p_req),
      .out_valid(sel_valid),
      .out_ready(sel_ready),
      .out_req  (sel_req)
  );

  // Formation and output
  odr_tx_form u_form (
      .clk       (clk),
      .rst_n     (rst_n),
      .flag_valid(flag_valid),
      .flag_ready(flag_ready),
      .flag_used (flag_used),
      .data_valid(line.data_valid),
      .data_ready(line.data_ready),
      .data      (line.data),
      .req_valid (sel_valid),
      .req_ready (sel_ready),
      .req       (sel_req),
      .tx_valid  (tx.valid),
      .tx_ready  (tx.ready),
      .tx_data   (tx.data),
      .tx_sop    (tx.sop),
      .tx_eop    (tx.eop),
      .tx_eop_dw (tx.eop_dw),
      .busy      (form_busy),
      .done      (line.done),
      .evt       (evt)
  );

  // PLACEHOLDER non-posted and completion sources, containment and stall
  logic unused_new;
  assign unused_new = ^{glb_cfg, tick_us, seq.tail, seq.commit, seq.sent, np.valid, np.kind,
                        np.addr, np.bdf, np.len, np.first_be, np.last_be, np.wdata, np.tag,
                        np.stamp, cpl.valid, cpl.data, cpl.sop, cpl.sop_pos, cpl.eop,
                        cpl.eop_dw, cpl.nullify, ctl.contained, ctl.tx_block,
                        ctl.release_pulse};
  assign seq.flush_cpl = 1'b0;
  assign np.ready = 1'b0;
  assign np.sent_valid = 1'b0;
  assign np.sent_tag = '0;
  assign cpl.ready = 1'b0;
  assign ctl.tx_idle = 1'b1;
  assign err.evt = '0;
  assign err.hdr_valid = 1'b0;
  assign err.hdr = '0;

  // Every TLP starts at DW0 and nothing is nullified
  assign tx.sop_pos = 1'b0;
  assign tx.nullify = 1'b0;

endmodule
