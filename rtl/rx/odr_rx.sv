// Inbound path

module odr_rx
  import odr_pkg::*;
  import odr_rx_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    // The window and combining settings belong to the host path.
    // verilator lint_off UNUSEDSIGNAL
    input  port_cfg_t        cfg,
    input  glb_cfg_t         glb_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic             link_up,
           odr_tlp_if.snk    rx,
           odr_axi_if.master dma,
    output logic             rx_np_release,
           odr_cplin_if.src  cplin,
           odr_tlp_if.src    cpl_tlp,
           odr_msi_if.src    msi,
           odr_ctl_if.rx     ctl,
           odr_err_if.src    err
);

  localparam int IN_W = DATA_W + 4 + DW_IDX_W + 6 + ERR_TYPES;

  logic                              link_up_q;
  logic                              link_fall;
  logic                              cut_wait;
  logic                              cut_now;
  logic                              parse_cut;
  logic      [            1:0]       stale_beats;
  logic                              beat_stale;
  logic                              in_valid;
  logic                              in_ready;
  logic      [       IN_W-1:0]       in_data;
  logic      [     DATA_W-1:0]       beat_data;
  logic                              beat_sop;
  logic                              beat_sop_pos;
  logic                              beat_eop;
  logic      [   DW_IDX_W-1:0]       beat_eop_dw;
  logic                              beat_cut;
  logic                              beat_down;
  logic                              beat_contained;
  logic                              beat_waiting;
  logic      [  ERR_TYPES-1:0]       beat_cpl_evt;
  logic      [            2:0]       beat_mps;
  logic      [  ERR_TYPES-1:0]       screen_detect;
  logic      [  ERR_TYPES-1:0]       screen_cpl_detect;
  logic                              screen_waiting;
  logic      [            1:0][ 7:0] screen_look_tag;
  logic      [            1:0]       screen_look_waiting;
  logic      [            1:0]       screen_look_start;
  logic                              parsed_valid;
  logic                              parsed_ready;
  rx_beat_t                          parsed_beat;

  // Parser outputs
  logic      [            1:0]       np_push;
  rx_np_t    [            1:0]       np_entry;
  logic                              np_stale;
  logic      [            1:0]       np_room;
  logic      [            1:0]       np_drop;
  logic      [            1:0]       msi_push;
  rx_msi_t   [            1:0]       msi_entry;
  logic      [            1:0]       msi_room;
  logic                              cplin_push;
  rx_cplin_t                         cplin_entry;
  logic                              cplin_hdr_ready;
  logic      [  ERR_TYPES-1:0]       parse_evt;
  logic      [  ERR_TYPES-1:0]       parse_second;
  logic                              parse_hdr_valid;
  logic      [            3:0][31:0] parse_hdr;
  // The sequence numbers run ahead of the counts and are only stamped into fences.
  // verilator lint_off UNUSEDSIGNAL
  logic      [ UP_FENCE_W-1:0]       wr_seq;
  logic      [ UP_FENCE_W-1:0]       msi_seq;
  // verilator lint_on UNUSEDSIGNAL
  logic                              parse_idle;

  // Write engine
  logic                              cpl_data_push;
  logic                              cpl_data_ready;
  logic                              cpl_data_final;
  logic      [     DATA_W-1:0]       cpl_data;
  logic      [DW_PER_BEAT-1:0]       cpl_dw_en;
  logic      [ UP_FENCE_W-1:0]       bresp_count;
  logic      [ UP_FENCE_W-1:0]       msi_count;
  logic                              write_idle;
  logic                              read_idle;
  logic                              err_b_resp;
  logic                              err_r_resp;
  logic                              cplin_busy;

  // Read engine and CplD formation
  logic                              job_push;
  rx_job_t                           job;
  logic                              job_ready;
  logic                              done_valid;
  rx_done_t                          done;
  logic                              done_ready;
  logic                              buf_read;
  logic      [ CBUF_PTR_W-1:0]       buf_read_word;
  logic                              buf_read_slot;
  logic      [     LINE_W-1:0]       buf_rdata;
  logic      [            6:0]       buf_free;
  // MSI-X idle is not part of the AXI drain condition.
  // verilator lint_off UNUSEDSIGNAL
  logic                              msi_idle;
  // verilator lint_on UNUSEDSIGNAL

  // Detect the fall of link_up
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_up_q <= 1'b0;
    end else begin
      link_up_q <= link_up;
    end
  end

  assign link_fall = link_up_q && !link_up;

  // Cut the parser's open TLP behind the beats received before the fall
  // The first beat received from the fall on carries the cut, and a cut still waiting reaches
  // the parser from its register once the receive register is empty. The parser's cut then comes
  // from flops only. The screen takes the fall itself, because it sees the beats as they arrive.
  assign cut_now   = link_fall || cut_wait;
  assign parse_cut = in_valid ? beat_cut : cut_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cut_wait <= 1'b0;
    end else begin
      cut_wait <= (link_fall || (cut_wait && in_valid)) && !(rx.valid && rx.ready);
    end
  end

  // Receive register
  // Each beat carries the link, containment state, MPS, tag state and completion codes of its
  // receive cycle, so that a TLP whose last beat is in the trigger cycle is still processed and
  // reported, and the parser and the completion checks judge every TLP as the receive screen did.
  odr_skid #(
      .WIDTH(IN_W)
  ) u_in (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rx.valid),
      .in_ready(rx.ready),
      .in_data({
        rx.data,
        rx.sop,
        rx.sop_pos,
        rx.eop,
        rx.eop_dw,
        cut_now,
        !link_up,
        ctl.contained,
        screen_waiting,
        screen_cpl_detect,
        cfg.mps
      }),
      .out_valid(in_valid),
      .out_ready(in_ready),
      .out_data(in_data)
  );

  // Count the beats that the receive register holds at a fall of link_up
  // Their requests were received before the fall and must give no release, even when the parser
  // takes them after link_up has risen again. The count comes from the register's own valid and
  // ready flops, so that nothing is added to the path from the receive input.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale_beats <= '0;
    end else if (link_fall) begin
      stale_beats <= 2'(in_valid) + 2'(!rx.ready) - 2'(in_valid && in_ready);
    end else if (in_valid && in_ready && (stale_beats != '0)) begin
      stale_beats <= stale_beats - 1'b1;
    end
  end

  // Mark a beat received while link_up was low as stale too
  // Its request belongs to no up period, so it gives no release even when the parser takes it
  // after link_up has risen again.
  assign beat_stale = (stale_beats != '0) || beat_down;

  assign {
    beat_data,
    beat_sop,
    beat_sop_pos,
    beat_eop,
    beat_eop_dw,
    beat_cut,
    beat_down,
    beat_contained,
    beat_waiting,
    beat_cpl_evt,
    beat_mps
  } = in_data;

  // Screen each beat for errors as it is received, for the trigger
  odr_rx_screen u_screen (
      .clk         (clk),
      .rst_n       (rst_n),
      .mps         (cfg.mps),
      .requester_id(cfg.requester_id),
      .contained   (ctl.contained),
      .in_take     (rx.valid && rx.ready),
      .in_cut      (link_fall),
      .in_data     (rx.data),
      .in_sop      (rx.sop),
      .in_sop_pos  (rx.sop_pos),
      .in_eop      (rx.eop),
      .in_eop_dw   (rx.eop_dw),
      .detect      (screen_detect),
      .look_tag    (screen_look_tag),
      .look_waiting(screen_look_waiting),
      .look_start  (screen_look_start),
      .cpl_waiting (screen_waiting),
      .cpl_detect  (screen_cpl_detect)
  );

  // Parser
  odr_rx_parse u_parse (
      .clk          (clk),
      .rst_n        (rst_n),
      .link_up      (link_up),
      .mps          (beat_mps),
      .msi_en       (glb_cfg.msi_en),
      .msi_base     (glb_cfg.msi_base),
      .msi_mask     (glb_cfg.msi_mask),
      .contained    (beat_contained),
      .in_waiting   (beat_waiting),
      .in_cpl_evt   (beat_cpl_evt),
      .in_valid     (in_valid),
      .in_ready     (in_ready),
      .in_cut       (parse_cut),
      .in_stale     (beat_stale),
      .in_data      (beat_data),
      .in_sop       (beat_sop),
      .in_sop_pos   (beat_sop_pos),
      .in_eop       (beat_eop),
      .in_eop_dw    (beat_eop_dw),
      .out_valid    (parsed_valid),
      .out_ready    (parsed_ready),
      .out_beat     (parsed_beat),
      .np_push      (np_push),
      .np_entry     (np_entry),
      .np_stale     (np_stale),
      .np_room      (np_room),
      .msi_push     (msi_push),
      .msi_entry    (msi_entry),
      .msi_room     (msi_room),
      .cplin_push   (cplin_push),
      .cplin_entry  (cplin_entry),
      .cplin_ready  (cplin_hdr_ready),
      .np_drop      (np_drop),
      .err_evt      (parse_evt),
      .err_second   (parse_second),
      .err_hdr_valid(parse_hdr_valid),
      .err_hdr      (parse_hdr),
      .wr_seq       (wr_seq),
      .msi_seq      (msi_seq),
      .idle         (parse_idle)
  );

  // DMA write engine, also placing completion data on address lanes
  odr_rx_dma u_dma (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (parsed_valid),
      .in_ready     (parsed_ready),
      .in_beat      (parsed_beat),
      .contained    (ctl.contained),
      .cpl_push     (cpl_data_push),
      .cpl_ready    (cpl_data_ready),
      .cpl_final    (cpl_data_final),
      .cpl_data     (cpl_data),
      .cpl_dw_en    (cpl_dw_en),
      .m_axi_awid   (dma.awid),
      .m_axi_awaddr (dma.awaddr),
      .m_axi_awlen  (dma.awlen),
      .m_axi_awsize (dma.awsize),
      .m_axi_awburst(dma.awburst),
      .m_axi_awcache(dma.awcache),
      .m_axi_awvalid(dma.awvalid),
      .m_axi_awready(dma.awready),
      .m_axi_wdata  (dma.wdata),
      .m_axi_wstrb  (dma.wstrb),
      .m_axi_wlast  (dma.wlast),
      .m_axi_wvalid (dma.wvalid),
      .m_axi_wready (dma.wready),
      .m_axi_bresp  (dma.bresp),
      .m_axi_bvalid (dma.bvalid),
      .m_axi_bready (dma.bready),
      .b_count      (bresp_count),
      .idle         (write_idle),
      .err_axi_resp (err_b_resp)
  );

  // Completions to the tracker
  odr_rx_cplin u_cplin (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (ctl.release_pulse),
      .hdr_push    (cplin_push),
      .hdr_entry   (cplin_entry),
      .hdr_ready   (cplin_hdr_ready),
      .data_push   (cpl_data_push),
      .data_final  (cpl_data_final),
      .data        (cpl_data),
      .dw_en       (cpl_dw_en),
      .data_ready  (cpl_data_ready),
      .bresp_count (bresp_count),
      .msi_count   (msi_count),
      .look_tag    (screen_look_tag),
      .look_waiting(screen_look_waiting),
      .look_start  (screen_look_start),
      .busy        (cplin_busy),
      .cplin       (cplin)
  );

  // MSI-X queue
  odr_rx_msi u_msi (
      .clk          (clk),
      .rst_n        (rst_n),
      .contained    (ctl.contained),
      .release_pulse(ctl.release_pulse),
      .push         (msi_push),
      .entry        (msi_entry),
      .room         (msi_room),
      .bresp_count  (bresp_count),
      .msi_count    (msi_count),
      .idle         (msi_idle),
      .msi          (msi)
  );

  // DMA read engine
  odr_rx_rd u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .link_up      (link_up),
      .contained    (ctl.contained),
      .release_pulse(ctl.release_pulse),
      .np_push      (np_push),
      .np_entry     (np_entry),
      .np_stale     (np_stale),
      .np_room      (np_room),
      .np_drop      (np_drop),
      .np_release   (rx_np_release),
      .bresp_count  (bresp_count),
      .msi_count    (msi_count),
      .ar_valid     (dma.arvalid),
      .ar_ready     (dma.arready),
      .ar_addr      (dma.araddr),
      .ar_len       (dma.arlen),
      .r_valid      (dma.rvalid),
      .r_ready      (dma.rready),
      .r_data       (dma.rdata),
      .r_resp       (dma.rresp),
      .r_last       (dma.rlast),
      .job_push     (job_push),
      .job          (job),
      .job_ready    (job_ready),
      .done_valid   (done_valid),
      .done         (done),
      .done_ready   (done_ready),
      .buf_read     (buf_read),
      .buf_read_word(buf_read_word),
      .buf_read_slot(buf_read_slot),
      .buf_rdata    (buf_rdata),
      .buf_free     (buf_free),
      .idle         (read_idle),
      .err_axi_resp (err_r_resp)
  );

  assign dma.arid = '0;
  assign dma.arsize = DMA_SIZE;
  assign dma.arburst = AXI_BURST_INCR;
  assign dma.arcache = DMA_CACHE;

  // CplD formation
  odr_rx_cpld u_cpld (
      .clk          (clk),
      .rst_n        (rst_n),
      .completer_id (cfg.requester_id),
      .mps          (cfg.mps),
      .rcb128       (cfg.rcb128),
      .cpl_boundary (cfg.cpl_boundary),
      .contained    (ctl.contained),
      .release_pulse(ctl.release_pulse),
      .job_push     (job_push),
      .job_in       (job),
      .job_ready    (job_ready),
      .done_valid   (done_valid),
      .done         (done),
      .done_ready   (done_ready),
      .buf_read     (buf_read),
      .buf_read_word(buf_read_word),
      .buf_read_slot(buf_read_slot),
      .buf_rdata    (buf_rdata),
      .buf_free     (buf_free),
      .cpl_tlp      (cpl_tlp)
  );

  // Keep the port from draining while a TLP received before containment is still on its way
  // A completion received in the trigger cycle is judged after it, and a release before that
  // would judge it against the released port's tags. Beats received in containment are left
  // out, so that receive traffic cannot hold the port. The parser's own flag covers the requests
  // and completion headers that it holds for the queues.
  assign ctl.rx_idle = write_idle && read_idle && !cplin_busy && parse_idle &&
      !(in_valid && !beat_contained);

  // Trigger codes in their error cycle
  // The report below comes from the parser and the engines a cycle or more later, so the trigger
  // takes the receive screen and the AXI response handshakes instead.
  always_comb begin
    ctl.rx_detect = screen_detect | screen_cpl_detect;
    ctl.rx_detect[ERR_AXI_RESP] = (dma.bvalid && dma.bready && (dma.bresp != AXI_OKAY)) ||
        (dma.rvalid && dma.rready && (dma.rresp != AXI_OKAY));
  end

  // Error report
  always_comb begin
    err.evt = parse_evt;
    err.evt[ERR_AXI_RESP] = err_b_resp || err_r_resp;
  end

  always_comb begin
    ctl.rx_second = parse_second;
    ctl.rx_second[ERR_AXI_RESP] = err_b_resp && err_r_resp;
  end

  assign err.hdr_valid = parse_hdr_valid;
  assign err.hdr = parse_hdr;

endmodule
