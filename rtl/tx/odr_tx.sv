// Transmit unit

module odr_tx
  import odr_pkg::*;
  import odr_tx_pkg::*;
#(
    parameter int SEQ_W = 5
) (
    input  logic            clk,
    input  logic            rst_n,
    // Only the requester ID, Max Payload Size and stall limit are read here
    // verilator lint_off UNUSEDSIGNAL
    input  port_cfg_t       cfg,
    input  glb_cfg_t        glb_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic            tick_us,
    input  logic            link_up,
           odr_line_if.snk  line,
           odr_seq_if.tx    seq,
           odr_npreq_if.snk np,
           odr_tlp_if.snk   cpl,
           odr_fc_if.snk    fc,
           odr_tlp_if.src   tx,
           odr_ctl_if.tx    ctl,
           odr_err_if.src   err,
    output tx_evt_t         evt,
    output credit_stat_t    credit_p,
    output credit_stat_t    credit_np,
    output credit_stat_t    credit_cpl
);

  localparam int PREC_W = $bits(tx_prec_t);
  localparam int PREC_DEPTH = 4;
  localparam int NP_DEPTH = 4;

  logic                                               flush;

  logic                                               flag_valid;
  logic                                               flag_ready;
  logic                                               flag_used;

  logic                                               scan_pending;
  logic                                               scan_valid;
  logic                                               scan_ready;
  tx_line_t                                           scan_line;

  logic                                               plan_valid;
  logic                                               plan_ready;
  tx_prec_t                                           plan_rec;
  logic                                               plan_idle;

  logic                                               queue_valid;
  logic                                               queue_ready;
  tx_prec_t                                           queue_rec;
  logic     [$clog2(PREC_DEPTH+1)-1:0]                queue_count;

  logic     [           FC_DATA_W-1:0]                p_need;
  logic                                               p_ok;
  logic                                               p_take;
  logic                                               p_held;
  logic                                               p_valid;
  logic                                               p_ready;
  tx_req_t                                            p_req;
  logic                                               p_waiting;
  logic                                               form_busy;
  logic                                               form_taken;
  logic     [             DRAIN_W-1:0]                done_count;
  logic     [             DRAIN_W-1:0]                held_lines;
  logic                                               form_idle;
  logic                                               beat_valid;
  logic                                               beat_ready;
  tx_beat_t                                           beat;

  logic     [           FC_DATA_W-1:0]                np_need;
  logic                                               np_ok;
  logic                                               np_waiting;
  logic                                               np_valid;
  logic                                               np_take;
  tx_beat_t                                           np_beat;

  logic     [           FC_DATA_W-1:0]                cpl_need;
  logic                                               cpl_ok;
  logic                                               cpl_waiting;
  logic                                               cpl_req;
  logic                                               cpl_take;
  logic                                               cpl_ready;
  tx_beat_t                                           cpl_beat;

  logic     [             SOURCES-1:0]                consume;
  logic     [             SOURCES-1:0][FC_DATA_W-1:0] consume_data;
  logic     [             SOURCES-1:0][ FC_HDR_W-1:0] refund_hdr;
  logic     [             SOURCES-1:0][FC_DATA_W-1:0] refund_data;
  logic     [             SOURCES-1:0]                stall;
  logic     [             SOURCES-1:0]                stall_waiting;
  logic                                               out_idle;
  // The stream is cut from contained, three cycles before tx_block, which only the checker reads
  // verilator lint_off UNUSEDSIGNAL
  logic                                               block;
  // verilator lint_on UNUSEDSIGNAL

  // Drop all work while contained and start from reset state after release
  assign flush = ctl.contained || ctl.release_pulse;
  assign block = ctl.tx_block;

  // Posted planning
  odr_tx_scan u_scan (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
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
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .mps         (cfg.mps),
      .busy        ((queue_count > 1) || form_busy),
      .coming      (line.desc_more || line.desc_valid || scan_pending),
      .stream_valid(tx.valid),
      .line_valid  (scan_valid),
      .line_ready  (scan_ready),
      .line        (scan_line),
      .rec_valid   (plan_valid),
      .rec_ready   (plan_ready),
      .rec         (plan_rec),
      .idle        (plan_idle)
  );

  odr_fifo #(
      .WIDTH(PREC_W),
      .DEPTH(PREC_DEPTH)
  ) u_plan_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (plan_valid),
      .in_ready (plan_ready),
      .in_data  (plan_rec),
      .out_valid(queue_valid),
      .out_ready(queue_ready),
      .out_data (queue_rec),
      .count    (queue_count)
  );

  odr_tx_preq u_preq (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .requester_id(cfg.requester_id),
      .rec_valid   (queue_valid),
      .rec_ready   (queue_ready),
      .rec         (queue_rec),
      .held        (p_held),
      .req_valid   (p_valid),
      .req_ready   (p_ready),
      .req         (p_req)
  );

  // Posted formation
  odr_tx_form u_form (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .flag_valid(flag_valid),
      .flag_ready(flag_ready),
      .flag_used (flag_used),
      .data_valid(line.data_valid),
      .data_ready(line.data_ready),
      .data      (line.data),
      .req_valid (p_valid),
      .req_ready (p_ready),
      .req       (p_req),
      .out_valid (beat_valid),
      .out_ready (beat_ready),
      .out_beat  (beat),
      .busy      (form_busy),
      .taken     (form_taken),
      .idle      (form_idle)
  );

  // Count posted lines taken from the buffer and not yet done
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      done_count <= '0;
      held_lines <= '0;
    end else begin
      done_count <= done_count + DRAIN_W'(line.done);
      held_lines <= held_lines + DRAIN_W'(form_taken) - DRAIN_W'(line.done);
    end
  end

  // Non-posted source
  odr_tx_npq #(
      .SEQ_W(SEQ_W),
      .DEPTH(NP_DEPTH)
  ) u_npq (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .requester_id(cfg.requester_id),
      .sent        (seq.sent),
      .done_count  (done_count),
      .held_lines  (held_lines),
      .in_valid    (np.valid),
      .in_ready    (np.ready),
      .in_kind     (np.kind),
      .in_addr     (np.addr),
      .in_bdf      (np.bdf),
      .in_len      (np.len),
      .in_first_be (np.first_be),
      .in_last_be  (np.last_be),
      .in_wdata    (np.wdata),
      .in_tag      (np.tag),
      .in_stamp    (np.stamp),
      .in_reached  (np.reached),
      .credit_need (np_need),
      .credit_ok   (np_ok),
      .waiting     (np_waiting),
      .req_valid   (np_valid),
      .req_take    (np_take),
      .req         (np_beat)
  );

  // Completion source
  odr_tx_cplq #(
      .SEQ_W(SEQ_W)
  ) u_cplq (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .tail       (seq.tail),
      .sent       (seq.sent),
      .done_count (done_count),
      .held_lines (held_lines),
      .flush_cpl  (seq.flush_cpl),
      .head_valid (cpl.valid),
      .head_sop   (cpl.sop),
      .head_dw0   (cpl.data[31:0]),
      .credit_need(cpl_need),
      .credit_ok  (cpl_ok),
      .waiting    (cpl_waiting),
      .req_valid  (cpl_req),
      .req_take   (cpl_take)
  );

  // Clear DWs past the end and mark every other beat full, so that a beat ended in place by
  // containment still has nothing above its last DW
  always_comb begin
    cpl_beat        = '0;
    cpl_beat.sop    = cpl.sop;
    cpl_beat.eop    = cpl.eop;
    cpl_beat.eop_dw = cpl.eop ? cpl.eop_dw : DW_IDX_W'(DW_PER_BEAT - 1);
    cpl_beat.src    = SRC_CPL;
    cpl_beat.need   = cpl_need;
    for (int k = 0; k < DW_PER_BEAT; k++) begin
      if (!cpl.eop || (DW_IDX_W'(k) <= cpl.eop_dw)) begin
        cpl_beat.data[32*k+:32] = cpl.data[32*k+:32];
      end
    end
  end

  // Accept and discard completions while contained
  assign cpl.ready = cpl_ready || flush;

  // Credit counters
  // Test a posted TLP on its formed first beat, so that a TLP waiting only for credit reaches
  // tx_valid two cycles after the update.
  assign p_need = beat.need;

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
      .refund_hdr (refund_hdr[SRC_P]),
      .refund_data(refund_data[SRC_P]),
      .stat       (credit_p)
  );

  odr_credit u_credit_np (
      .clk        (clk),
      .rst_n      (rst_n),
      .link_up    (link_up),
      .upd_valid  (fc.np_valid),
      .upd_hdr    (fc.np_hdr),
      .upd_data   (fc.np_data),
      .need_data  (np_need),
      .ok         (np_ok),
      .consume    (np_take),
      .refund_hdr (refund_hdr[SRC_NP]),
      .refund_data(refund_data[SRC_NP]),
      .stat       (credit_np)
  );

  odr_credit u_credit_cpl (
      .clk        (clk),
      .rst_n      (rst_n),
      .link_up    (link_up),
      .upd_valid  (fc.cpl_valid),
      .upd_hdr    (fc.cpl_hdr),
      .upd_data   (fc.cpl_data),
      .need_data  (cpl_need),
      .ok         (cpl_ok),
      .consume    (cpl_take),
      .refund_hdr (refund_hdr[SRC_CPL]),
      .refund_data(refund_data[SRC_CPL]),
      .stat       (credit_cpl)
  );

  assign consume               = {cpl_take, np_take, p_take};
  assign consume_data[SRC_P]   = p_need;
  assign consume_data[SRC_NP]  = np_need;
  assign consume_data[SRC_CPL] = cpl_need;

  // Arbitration and output
  odr_tx_out u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .contained    (ctl.contained),
      .link_up      (link_up),
      .p_valid      (beat_valid),
      .p_ready      (beat_ready),
      .p_beat       (beat),
      .p_ok         (p_ok),
      .p_take       (p_take),
      .p_waiting    (p_waiting),
      .np_valid     (np_valid && link_up),
      .np_take      (np_take),
      .np_beat      (np_beat),
      .cpl_req      (cpl_req && link_up),
      .cpl_take     (cpl_take),
      .cpl_valid    (cpl.valid),
      .cpl_ready    (cpl_ready),
      .cpl_beat     (cpl_beat),
      .consume      (consume),
      .consume_data (consume_data),
      .refund_hdr   (refund_hdr),
      .refund_data  (refund_data),
      .tx_valid     (tx.valid),
      .tx_ready     (tx.ready),
      .tx_data      (tx.data),
      .tx_sop       (tx.sop),
      .tx_eop       (tx.eop),
      .tx_eop_dw    (tx.eop_dw),
      .tx_nullify   (tx.nullify),
      .done         (line.done),
      .evt          (evt),
      .np_sent_valid(np.sent_valid),
      .np_sent_tag  (np.sent_tag),
      .idle         (out_idle)
  );

  assign tx.sop_pos = 1'b0;

  // Stall timers, one per source
  assign stall_waiting[SRC_P] = p_waiting || p_held || queue_valid || scan_valid;
  assign stall_waiting[SRC_NP] = np_waiting;
  assign stall_waiting[SRC_CPL] = cpl_waiting;

  for (genvar s = 0; s < SOURCES; s++) begin : g_stall
    odr_tx_stall u_stall (
        .clk    (clk),
        .rst_n  (rst_n),
        .flush  (flush),
        .tick_us(tick_us),
        .limit  (glb_cfg.stall_timeout_us),
        .waiting(stall_waiting[s]),
        .grant  (consume[s]),
        .stall  (stall[s])
    );
  end

  always_comb begin
    err.evt               = '0;
    err.evt[ERR_TX_STALL] = |stall;
  end

  assign err.hdr_valid = 1'b0;
  assign err.hdr = '0;

  // Nothing held in any source or on the stream
  assign ctl.tx_idle = !scan_pending && !scan_valid && plan_idle && !queue_valid && !p_held &&
      form_idle && !np_waiting && !cpl_waiting && out_idle;

endmodule
