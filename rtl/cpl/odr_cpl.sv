// Completion tracker

module odr_cpl
  import odr_pkg::*;
  import odr_cpl_pkg::*;
#(
    parameter int SEQ_W = 5,
    parameter int TAGS  = NP_TAGS
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  port_cfg_t                     cfg,
    // Only the error response mode and the timeout are read here
    // verilator lint_off UNUSEDSIGNAL
    input  glb_cfg_t                      glb_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                          tick_us,
           odr_np_if.snk                  np,
           odr_seq_if.np                  seq,
           odr_npreq_if.src               npreq,
           odr_cplin_if.snk               cplin,
           odr_rd_if.src                  rd,
           odr_ctl_if.cpl                 ctl,
           odr_err_if.src                 err,
    output logic            [TAG_IDX_W:0] tags_used
);

  // The free list and the fence queue are sized to the tag count, so their room and
  // occupancy are left open
  // verilator lint_off PINCONNECTEMPTY

  localparam int TAG_W = $clog2(TAGS);
  localparam int FWD_DEPTH = 2;
  localparam int FWD_W = 2 + (ADDR_W - 2) + 16 + NP_LEN_W + 4 + 4 + 32 + 8 + SEQ_W;
  localparam int FENCE_W = TAG_W + 2 * UP_FENCE_W;

  // Tag table and list heads, under the register names that the bound checkers read
  tag_state_e                           state_q         [TAGS];
  logic       [         TAGS-1:0]       failed_q;
  logic       [         TAGS-1:0]       armed_q;
  logic       [    TAG_GEN_W-1:0]       gen_q           [TAGS];
  np_kind_e                             kind_q          [TAGS];
  logic       [     AXI_ID_W-1:0]       id_q            [TAGS];
  logic       [HOST_B_SLOT_W-1:0]       b_slot_q        [TAGS];
  rd_shape_t                            shape_q         [TAGS];
  logic       [              7:0]       next_q          [TAGS];
  logic       [              8:0]       end_q           [TAGS];
  logic       [              6:0]       end_dw_q        [TAGS];
  logic       [         TAGS-1:0]       trigger_wait_q;
  np_kind_e                             check_kind_q    [TAGS];
  logic       [      AXI_IDS-1:0]       list_valid_q;
  logic       [        TAG_W-1:0]       list_head_q     [AXI_IDS];

  // Allocation
  logic       [          TAG_W:0]       fresh_q;
  logic                                 fresh_left;
  logic                                 free_valid;
  logic       [        TAG_W-1:0]       free_head;
  logic                                 free_push;
  logic       [        TAG_W-1:0]       free_push_idx;
  logic                                 tag_avail;
  logic                                 alloc;
  logic       [        TAG_W-1:0]       alloc_idx;
  logic       [    TAG_IDX_W-1:0]       alloc_tag;
  logic                                 alloc_listed;
  logic       [              7:0]       alloc_start;
  logic       [              8:0]       alloc_end;
  logic       [              6:0]       alloc_end_dw;
  logic                                 release_q;

  // Forwarding
  logic                                 fwd_in_ready;
  logic                                 fwd_out_valid;
  logic       [        FWD_W-1:0]       fwd_in_data;
  logic       [        FWD_W-1:0]       fwd_out_data;

  // Completion checks
  logic       [    TAG_IDX_W-1:0]       look_idx;
  logic       [        TAG_W-1:0]       look_slot;
  logic       [    TAG_IDX_W-1:0]       live_idx;
  logic       [        TAG_W-1:0]       live_slot;
  logic                                 live_known;
  logic       [1:0][TAG_IDX_W-1:0]      screen_idx;
  logic       [1:0][    TAG_W-1:0]      screen_slot;
  logic       [1:0]                     screen_known;
  logic       [1:0]                     screen_wait;
  logic       [1:0][TAG_GEN_W-1:0]      screen_gen;
  logic                                 apply_valid;
  logic       [    TAG_IDX_W-1:0]       apply_idx;
  logic       [        TAG_W-1:0]       apply_slot;
  logic       [              7:0]       apply_next;
  logic                                 apply_end;
  logic                                 apply_failed;
  logic                                 late_valid;
  logic                                 wq_word;
  logic                                 wq_done;
  logic       [    TAG_IDX_W-1:0]       wq_done_idx;
  logic       [        TAG_W-1:0]       done_slot;
  logic       [   UP_FENCE_W-1:0]       wq_wr_fence;
  logic       [   UP_FENCE_W-1:0]       wq_msi_fence;
  logic                                 wq_valid;
  logic                                 wq_ready;
  logic                                 wq_urgent;
  logic       [              7:0]       wq_addr;
  logic       [       LINE_W-1:0]       wq_data;
  logic       [    ERR_TYPES-1:0]       check_evt;
  logic                                 check_repeat;
  logic                                 check_hdr_valid;
  logic       [              3:0][31:0] check_hdr;

  // Upstream fence queue
  logic                                 fence_valid;
  logic       [      FENCE_W-1:0]       fence_head;
  logic       [        TAG_W-1:0]       fence_idx;
  logic       [   UP_FENCE_W-1:0]       fence_wr;
  logic       [   UP_FENCE_W-1:0]       fence_msi;
  logic       [   UP_FENCE_W-1:0]       fence_wr_gap;
  logic       [   UP_FENCE_W-1:0]       fence_msi_gap;

  logic                                 fence_pop;

  // Timeout scan
  logic                                 timeout_valid;
  logic                                 timeout_fire;
  logic       [        TAG_W-1:0]       scan2_idx_q;
  logic                                 sent_hit;
  logic       [        TAG_W-1:0]       sent_idx;

  // Read-out
  logic                                 sel_fire;
  logic       [    TAG_IDX_W-1:0]       sel_tag;
  logic                                 sel_room;
  logic       [    TAG_IDX_W-1:0]       out_look_tag;
  logic       [        TAG_W-1:0]       out_look_slot;
  logic                                 rd_free_valid;
  logic       [    TAG_IDX_W-1:0]       rd_free_idx;
  logic       [        TAG_W-1:0]       rd_free_slot;

  // Configuration write responses
  logic       [         TAGS-1:0]       wd_pend;
  logic                                 wd_any;
  logic       [        TAG_W-1:0]       wd_pick;
  logic                                 wd_valid_q;
  logic       [        TAG_W-1:0]       wd_idx_q;
  logic                                 wd_go;
  logic       [              1:0]       err_resp;

  assign err_resp = glb_cfg.err_all_ones ? AXI_OKAY : AXI_SLVERR;

  // Release, registered for fanout
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_q <= 1'b0;
    end else begin
      release_q <= ctl.release_pulse;
    end
  end

  // Pick a tag, never-used indices first, then the one freed longest ago
  assign fresh_left = !fresh_q[TAG_W];
  assign tag_avail = fresh_left || free_valid;
  assign alloc_idx = fresh_left ? fresh_q[TAG_W-1:0] : free_head;

  assign np.ready = tag_avail && (ctl.contained || fwd_in_ready) && !release_q;

  // Tell the MMIO target to answer new requests itself
  assign np.contained = ctl.contained;
  assign alloc = np.valid && np.ready;
  assign alloc_listed = (np.kind != NP_CFGWR);
  assign seq.flush_np = alloc;

  always_ff @(posedge clk) begin
    if (!rst_n || release_q) begin
      fresh_q <= '0;
    end else if (alloc && fresh_left) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  // Return freed tags. A write response waits a cycle when the read-out frees one.
  assign wd_go = wd_valid_q && !rd_free_valid;
  assign free_push = rd_free_valid || wd_go;
  assign free_push_idx = rd_free_valid ? rd_free_slot : wd_idx_q;

  odr_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(TAGS)
  ) u_free (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (release_q),
      .in_valid (free_push),
      .in_ready (),
      .in_data  (free_push_idx),
      .out_valid(free_valid),
      .out_ready(alloc && !fresh_left),
      .out_data (free_head),
      .count    ()
  );

  // Find the bytes of a segment within its slot
  function automatic logic [1:0] first_byte(input logic [3:0] be);
    casez (be)
      4'b???1: return 2'd0;
      4'b??10: return 2'd1;
      4'b?100: return 2'd2;
      4'b1000: return 2'd3;
      default: return 2'd0;
    endcase
  endfunction

  function automatic logic [1:0] last_byte(input logic [3:0] be);
    casez (be)
      4'b1???: return 2'd3;
      4'b01??: return 2'd2;
      4'b001?: return 2'd1;
      default: return 2'd0;
    endcase
  endfunction

  always_comb begin
    logic [3:0] end_be;
    end_be = (np.len == NP_LEN_W'(1)) ? np.first_be : np.last_be;
    alloc_start = {np.addr[7:2], (np.kind == NP_MRD) ? first_byte(np.first_be) : 2'd0};
    alloc_end = {1'b0, np.addr[7:2], 2'b00} + {np.len - 1'b1, 2'b00} + 9'(last_byte(end_be)) + 9'd1;
    alloc_end_dw = 7'(np.addr[7:2]) + np.len;
  end

  // Queue tagged requests for the transmit unit
  assign fwd_in_data = {
    np.kind,
    np.addr,
    np.bdf,
    np.len,
    np.first_be,
    np.last_be,
    np.wdata,
    gen_q[alloc_idx],
    alloc_tag,
    seq.tail
  };

  odr_fifo #(
      .WIDTH(FWD_W),
      .DEPTH(FWD_DEPTH)
  ) u_fwd (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (ctl.contained || release_q),
      .in_valid (alloc && !ctl.contained),
      .in_ready (fwd_in_ready),
      .in_data  (fwd_in_data),
      .out_valid(fwd_out_valid),
      .out_ready(npreq.ready),
      .out_data (fwd_out_data),
      .count    ()
  );

  assign npreq.valid = fwd_out_valid;
  assign {npreq.kind, npreq.addr, npreq.bdf, npreq.len, npreq.first_be, npreq.last_be,
          npreq.wdata, npreq.tag, npreq.stamp} = fwd_out_data;

  // Widen the allocated index to the tag field
  always_comb begin
    alloc_tag = '0;
    alloc_tag[TAG_W-1:0] = alloc_idx;
  end

  // Map tag fields onto table slots
  // A tracker with fewer tags than the tag field can name treats the unused indices as never
  // waiting, so their completions are unexpected.
  assign look_slot = look_idx[TAG_W-1:0];
  assign live_slot = live_idx[TAG_W-1:0];
  assign live_known = 32'(live_idx) < TAGS;
  // Look up the tag at each start position, so that the start position selects only the result
  always_comb begin
    for (int pos = 0; pos < 2; pos++) begin
      screen_slot[pos]  = screen_idx[pos][TAG_W-1:0];
      screen_known[pos] = 32'(screen_idx[pos]) < TAGS;
      screen_wait[pos]  = screen_known[pos] && (state_q[screen_slot[pos]] == TAG_WAIT);
      screen_gen[pos]   = gen_q[screen_slot[pos]];
    end
  end
  assign apply_slot = apply_idx[TAG_W-1:0];
  assign done_slot = wq_done_idx[TAG_W-1:0];
  assign out_look_slot = out_look_tag[TAG_W-1:0];
  assign rd_free_slot = rd_free_idx[TAG_W-1:0];

  // Check completions against the table
  odr_cpl_check u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (release_q),
      .cfg         (cfg),
      .contained   (ctl.contained),
      .cplin       (cplin),
      .look_idx    (look_idx),
      .look_kind   (check_kind_q[look_slot]),
      .look_next   (next_q[look_slot]),
      .look_end    (end_q[look_slot]),
      .look_end_dw (end_dw_q[look_slot]),
      .live_idx    (live_idx),
      .live_wait   (live_known && (state_q[live_slot] == TAG_WAIT)),
      .live_gen    (gen_q[live_slot]),
      .trigger_wait(live_known && trigger_wait_q[live_slot]),
      .screen_idx  (screen_idx),
      .screen_wait (screen_wait),
      .screen_gen  (screen_gen),
      .apply_valid (apply_valid),
      .apply_idx   (apply_idx),
      .apply_next  (apply_next),
      .apply_end   (apply_end),
      .apply_failed(apply_failed),
      .late_valid  (late_valid),
      .wq_valid    (wq_valid),
      .wq_ready    (wq_ready),
      .wq_urgent   (wq_urgent),
      .wq_word     (wq_word),
      .wq_addr     (wq_addr),
      .wq_data     (wq_data),
      .wq_done     (wq_done),
      .wq_done_idx (wq_done_idx),
      .wq_wr_fence (wq_wr_fence),
      .wq_msi_fence(wq_msi_fence),
      .evt         (check_evt),
      .evt_repeat  (check_repeat),
      .hdr_valid   (check_hdr_valid),
      .hdr         (check_hdr)
  );

  // Hold ended requests until their upstream writes and MSI-X writes are through
  odr_fifo #(
      .WIDTH(FENCE_W),
      .DEPTH(TAGS)
  ) u_fence (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (ctl.contained || release_q),
      .in_valid (wq_valid && wq_ready && wq_done && !ctl.contained),
      .in_ready (),
      .in_data  ({done_slot, wq_wr_fence, wq_msi_fence}),
      .out_valid(fence_valid),
      .out_ready(fence_pop),
      .out_data (fence_head),
      .count    ()
  );

  assign {fence_idx, fence_wr, fence_msi} = fence_head;
  assign fence_wr_gap = cplin.bresp_count - fence_wr;
  assign fence_msi_gap = cplin.msi_count - fence_msi;
  assign fence_pop = fence_valid && !ctl.contained && !fence_wr_gap[UP_FENCE_W-1] &&
      !fence_msi_gap[UP_FENCE_W-1];

  // Watch the waiting tags for their timeout
  odr_cpl_scan #(
      .TAGS(TAGS)
  ) u_scan (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (release_q),
      .contained    (ctl.contained),
      .tick_us      (tick_us),
      .timeout_us   (glb_cfg.cpl_timeout_us),
      .state        (state_q),
      .armed        (armed_q),
      .gen          (gen_q),
      .sent_valid   (npreq.sent_valid),
      .sent_tag     (npreq.sent_tag),
      .sent_hit     (sent_hit),
      .sent_idx     (sent_idx),
      .timeout_valid(timeout_valid),
      .timeout_idx  (scan2_idx_q)
  );

  // A final completion in the same cycle wins over the timeout
  assign timeout_fire = timeout_valid && (state_q[scan2_idx_q] == TAG_WAIT) &&
      armed_q[scan2_idx_q] && !(apply_valid && apply_end && (apply_slot == scan2_idx_q));

  // Keep the state and request of every tag
  odr_cpl_tags #(
      .TAGS(TAGS)
  ) u_tags (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (release_q),
      .contained       (ctl.contained),
      .alloc           (alloc),
      .alloc_idx       (alloc_idx),
      .alloc_kind      (np.kind),
      .alloc_id        (np.id),
      .alloc_b_slot    (np.b_slot),
      .alloc_shape     (np.shape),
      .alloc_start     (alloc_start),
      .alloc_end       (alloc_end),
      .alloc_end_dw    (alloc_end_dw),
      .apply_valid     (apply_valid),
      .apply_slot      (apply_slot),
      .apply_next      (apply_next),
      .apply_end       (apply_end),
      .apply_failed    (apply_failed),
      .late_valid      (late_valid),
      .sent_hit        (sent_hit),
      .sent_idx        (sent_idx),
      .timeout_fire    (timeout_fire),
      .timeout_idx     (scan2_idx_q),
      .fence_pop       (fence_pop),
      .fence_idx       (fence_idx),
      .read_free_valid (rd_free_valid),
      .read_free_slot  (rd_free_slot),
      .write_free_valid(wd_go),
      .write_free_slot (wd_idx_q),
      .state           (state_q),
      .failed          (failed_q),
      .armed           (armed_q),
      .gen             (gen_q),
      .kind            (kind_q),
      .id              (id_q),
      .b_slot          (b_slot_q),
      .shape           (shape_q),
      .next            (next_q),
      .end_byte        (end_q),
      .end_dw          (end_dw_q),
      .trigger_wait    (trigger_wait_q),
      .check_kind      (check_kind_q)
  );

  // Keep per ID the segments of the port in request order
  assign sel_fire = rd.sel_valid && rd.sel_ready;

  always_comb begin
    sel_tag = '0;
    sel_tag[TAG_W-1:0] = list_head_q[rd.sel_id];
  end

  odr_cpl_lists #(
      .TAGS(TAGS)
  ) u_lists (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (release_q),
      .append_valid(alloc && alloc_listed),
      .append_id   (np.id),
      .append_idx  (alloc_idx),
      .pop_valid   (sel_fire),
      .pop_id      (rd.sel_id),
      .head_valid  (list_valid_q),
      .head_idx    (list_head_q)
  );

  // Show the head of every list to the read return
  always_comb begin
    for (int i = 0; i < AXI_IDS; i++) begin
      rd.head_valid[i] = list_valid_q[i];
      rd.head_ready[i] = list_valid_q[i] && (state_q[list_head_q[i]] == TAG_READY);
      rd.head_rlast[i] = shape_q[list_head_q[i]].rlast;
    end
  end

  // Stream the selected segments
  odr_cpl_rdout u_rdout (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (release_q),
      .contained   (ctl.contained),
      .err_all_ones(glb_cfg.err_all_ones),
      .sel_valid   (sel_fire),
      .sel_tag     (sel_tag),
      .sel_ready   (sel_room),
      .look_tag    (out_look_tag),
      .look_shape  (shape_q[out_look_slot]),
      .look_failed (failed_q[out_look_slot]),
      .wq_valid    (wq_valid),
      .wq_urgent   (wq_urgent),
      .wq_word     (wq_word),
      .wq_addr     (wq_addr),
      .wq_data     (wq_data),
      .wq_ready    (wq_ready),
      .beat_valid  (rd.beat_valid),
      .beat_ready  (rd.beat_ready),
      .beat_data   (rd.beat_data),
      .beat_resp   (rd.beat_resp),
      .beat_last   (rd.beat_last),
      .beat_rlast  (rd.beat_rlast),
      .free_valid  (rd_free_valid),
      .free_idx    (rd_free_idx)
  );

  assign rd.sel_ready = sel_room && !release_q;

  // Pick one finished configuration write per cycle
  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      wd_pend[t] = (state_q[t] == TAG_READY) && (kind_q[t] == NP_CFGWR) &&
          !(wd_valid_q && (wd_idx_q == TAG_W'(t)));
    end
    wd_any  = |wd_pend;
    wd_pick = '0;
    for (int t = TAGS - 1; t >= 0; t--) begin
      if (wd_pend[t]) begin
        wd_pick = TAG_W'(t);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || release_q) begin
      wd_valid_q     <= 1'b0;
      np.wdone_valid <= 1'b0;
    end else begin
      if (!wd_valid_q || wd_go) begin
        wd_valid_q <= wd_any;
      end
      np.wdone_valid <= wd_go;
    end
  end

  always_ff @(posedge clk) begin
    if (!wd_valid_q || wd_go) begin
      wd_idx_q <= wd_pick;
    end
    if (wd_go) begin
      np.wdone_id   <= id_q[wd_idx_q];
      np.wdone_slot <= b_slot_q[wd_idx_q];
      np.wdone_resp <= failed_q[wd_idx_q] ? err_resp : AXI_OKAY;
    end
  end

  // Count tags in use
  always_ff @(posedge clk) begin
    if (!rst_n || release_q) begin
      tags_used <= '0;
    end else begin
      tags_used <= tags_used + (TAG_IDX_W + 1)'(alloc) - (TAG_IDX_W + 1)'(rd_free_valid) -
          (TAG_IDX_W + 1)'(wd_go);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl.cpl_idle <= 1'b1;
    end else begin
      ctl.cpl_idle <= (tags_used == '0) && !alloc;
    end
  end

  // Report errors
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.evt        <= '0;
      err.hdr_valid  <= 1'b0;
      ctl.cpl_repeat <= 1'b0;
    end else begin
      err.evt <= check_evt;
      err.evt[ERR_CPL_TIMEOUT] <= timeout_fire;
      err.hdr_valid <= check_hdr_valid;
      ctl.cpl_repeat <= check_repeat;
    end
  end

  always_ff @(posedge clk) begin
    err.hdr <= check_hdr;
  end

  // verilator lint_on PINCONNECTEMPTY

endmodule
