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

  localparam int TAG_W = $clog2(TAGS);

  // Tag table and list heads, under the register names that the bound checkers read
  tag_state_e                                    state_q         [   TAGS];
  logic       [         TAGS-1:0]                failed_q;
  logic       [         TAGS-1:0]                armed_q;
  logic       [    TAG_GEN_W-1:0]                gen_q           [   TAGS];
  np_kind_e                                      kind_q          [   TAGS];
  logic       [     AXI_ID_W-1:0]                id_q            [   TAGS];
  logic       [HOST_B_SLOT_W-1:0]                b_slot_q        [   TAGS];
  rd_shape_t                                     shape_q         [   TAGS];
  logic       [              7:0]                next_q          [   TAGS];
  logic       [              8:0]                end_q           [   TAGS];
  logic       [              6:0]                end_dw_q        [   TAGS];
  logic       [         TAGS-1:0]                trigger_wait_q;
  np_kind_e                                      check_kind_q    [   TAGS];
  logic       [      AXI_IDS-1:0]                list_valid_q;
  logic       [        TAG_W-1:0]                list_head_q     [AXI_IDS];

  // Allocation
  logic                                          release_q;
  logic                                          alloc;
  logic       [        TAG_W-1:0]                alloc_idx;
  logic                                          alloc_listed;
  logic       [              7:0]                alloc_start;
  logic       [              8:0]                alloc_end;
  logic       [              6:0]                alloc_end_dw;

  // Completion checks
  logic       [    TAG_IDX_W-1:0]                look_idx;
  np_kind_e                                      look_kind;
  logic       [              7:0]                look_next;
  logic       [              8:0]                look_end;
  logic       [              6:0]                look_end_dw;
  logic       [    TAG_IDX_W-1:0]                live_idx;
  logic                                          live_wait;
  logic       [    TAG_GEN_W-1:0]                live_gen;
  logic                                          live_trigger;
  logic       [              1:0][TAG_IDX_W-1:0] screen_idx;
  logic       [              1:0]                screen_wait;
  logic       [              1:0][TAG_GEN_W-1:0] screen_gen;
  logic                                          apply_valid;
  logic       [    TAG_IDX_W-1:0]                apply_idx;
  logic       [        TAG_W-1:0]                apply_slot;
  logic       [              7:0]                apply_next;
  logic                                          apply_end;
  logic                                          apply_failed;
  logic                                          late_valid;
  logic                                          cut_valid;
  logic       [    TAG_IDX_W-1:0]                cut_idx;
  logic       [        TAG_W-1:0]                cut_slot;
  logic       [    TAG_GEN_W-1:0]                cut_gen;
  logic                                          judge_waiting;
  logic       [    TAG_GEN_W-1:0]                judge_gen;
  logic                                          check_busy;
  logic                                          wq_word;
  logic                                          wq_done;
  logic       [    TAG_IDX_W-1:0]                wq_done_idx;
  logic       [   UP_FENCE_W-1:0]                wq_wr_fence;
  logic       [   UP_FENCE_W-1:0]                wq_msi_fence;
  logic                                          wq_valid;
  logic                                          wq_ready;
  logic                                          wq_urgent;
  logic       [              7:0]                wq_addr;
  logic       [       LINE_W-1:0]                wq_data;
  logic       [    ERR_TYPES-1:0]                check_evt;
  logic                                          check_repeat;
  logic                                          check_hdr_valid;
  logic       [              3:0][         31:0] check_hdr;

  // Upstream fence queue
  logic                                          fence_pop;
  logic       [        TAG_W-1:0]                fence_idx;

  // Timeout scan and hold
  logic                                          timeout_valid;
  logic                                          timeout_fire;
  logic       [        TAG_W-1:0]                scan2_idx_q;
  logic       [        TAG_W-1:0]                timeout_slot;
  logic                                          sent_hit;
  logic       [        TAG_W-1:0]                sent_idx;
  logic       [              1:0]                mark;
  logic       [              1:0][    TAG_W-1:0] mark_slot;
  logic       [         TAGS-1:0]                closed;
  logic       [         TAGS-1:0]                unjudged;
  logic                                          settled;
  logic       [        TAG_W-1:0]                settled_slot;
  logic       [         TAGS-1:0]                resting;

  // Read-out
  logic                                          sel_fire;
  logic       [    TAG_IDX_W-1:0]                sel_tag;
  logic                                          sel_room;
  logic       [    TAG_IDX_W-1:0]                out_look_tag;
  rd_shape_t                                     out_look_shape;
  logic                                          out_look_failed;
  logic                                          rd_free_valid;
  logic       [    TAG_IDX_W-1:0]                rd_free_idx;
  logic       [        TAG_W-1:0]                rd_free_slot;

  // Configuration write responses
  logic                                          wd_go;
  logic       [        TAG_W-1:0]                wd_idx;

  // Tell the MMIO target to answer new requests itself
  assign np.contained = ctl.contained;
  assign seq.flush_np = alloc;

  // Map tag fields onto table slots
  assign apply_slot   = apply_idx[TAG_W-1:0];
  assign cut_slot     = cut_idx[TAG_W-1:0];
  assign rd_free_slot = rd_free_idx[TAG_W-1:0];

  // Take requests and hand out tags
  odr_cpl_intake #(
      .SEQ_W(SEQ_W),
      .TAGS (TAGS)
  ) u_intake (
      .clk             (clk),
      .rst_n           (rst_n),
      .release_pulse   (ctl.release_pulse),
      .contained       (ctl.contained),
      .release_q       (release_q),
      .np_valid        (np.valid),
      .np_ready        (np.ready),
      .np_kind         (np.kind),
      .np_addr         (np.addr),
      .np_bdf          (np.bdf),
      .np_len          (np.len),
      .np_first_be     (np.first_be),
      .np_last_be      (np.last_be),
      .np_wdata        (np.wdata),
      .seq_tail        (seq.tail),
      .seq_sent        (seq.sent),
      .gen             (gen_q),
      .alloc           (alloc),
      .alloc_idx       (alloc_idx),
      .alloc_listed    (alloc_listed),
      .alloc_start     (alloc_start),
      .alloc_end       (alloc_end),
      .alloc_end_dw    (alloc_end_dw),
      .npreq_valid     (npreq.valid),
      .npreq_ready     (npreq.ready),
      .npreq_kind      (npreq.kind),
      .npreq_addr      (npreq.addr),
      .npreq_bdf       (npreq.bdf),
      .npreq_len       (npreq.len),
      .npreq_first_be  (npreq.first_be),
      .npreq_last_be   (npreq.last_be),
      .npreq_wdata     (npreq.wdata),
      .npreq_tag       (npreq.tag),
      .npreq_stamp     (npreq.stamp),
      .npreq_reached   (npreq.reached),
      .read_free_valid (rd_free_valid),
      .read_free_slot  (rd_free_slot),
      .write_free_valid(wd_go),
      .write_free_slot (wd_idx),
      .unjudged        (unjudged),
      .settled         (settled),
      .settled_slot    (settled_slot),
      .resting         (resting),
      .tags_used       (tags_used)
  );

  // Look up the table for the checks
  odr_cpl_lookup #(
      .TAGS(TAGS)
  ) u_lookup (
      .state       (state_q),
      .closed      (closed),
      .gen         (gen_q),
      .next        (next_q),
      .end_byte    (end_q),
      .end_dw      (end_dw_q),
      .trigger_wait(trigger_wait_q),
      .check_kind  (check_kind_q),
      .look_idx    (look_idx),
      .look_kind   (look_kind),
      .look_next   (look_next),
      .look_end    (look_end),
      .look_end_dw (look_end_dw),
      .live_idx    (live_idx),
      .live_wait   (live_wait),
      .live_gen    (live_gen),
      .live_trigger(live_trigger),
      .screen_idx  (screen_idx),
      .screen_wait (screen_wait),
      .screen_gen  (screen_gen)
  );

  // Check completions against the table
  odr_cpl_check u_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (release_q),
      .cfg          (cfg),
      .contained    (ctl.contained),
      .cplin        (cplin),
      .look_idx     (look_idx),
      .look_kind    (look_kind),
      .look_next    (look_next),
      .look_end     (look_end),
      .look_end_dw  (look_end_dw),
      .live_idx     (live_idx),
      .live_wait    (live_wait),
      .live_gen     (live_gen),
      .trigger_wait (live_trigger),
      .screen_idx   (screen_idx),
      .screen_wait  (screen_wait),
      .screen_gen   (screen_gen),
      .apply_valid  (apply_valid),
      .apply_idx    (apply_idx),
      .apply_next   (apply_next),
      .apply_end    (apply_end),
      .apply_failed (apply_failed),
      .late_valid   (late_valid),
      .cut_valid    (cut_valid),
      .cut_idx      (cut_idx),
      .cut_gen      (cut_gen),
      .judge_waiting(judge_waiting),
      .judge_gen    (judge_gen),
      .busy         (check_busy),
      .wq_valid     (wq_valid),
      .wq_ready     (wq_ready),
      .wq_urgent    (wq_urgent),
      .wq_word      (wq_word),
      .wq_addr      (wq_addr),
      .wq_data      (wq_data),
      .wq_done      (wq_done),
      .wq_done_idx  (wq_done_idx),
      .wq_wr_fence  (wq_wr_fence),
      .wq_msi_fence (wq_msi_fence),
      .evt          (check_evt),
      .evt_repeat   (check_repeat),
      .hdr_valid    (check_hdr_valid),
      .hdr          (check_hdr)
  );

  // Hold ended requests behind their upstream writes
  odr_cpl_fence #(
      .TAGS(TAGS)
  ) u_fence (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (release_q),
      .contained     (ctl.contained),
      .push_valid    (wq_valid && wq_ready && wq_done),
      .push_idx      (wq_done_idx[TAG_W-1:0]),
      .push_wr_fence (wq_wr_fence),
      .push_msi_fence(wq_msi_fence),
      .bresp_count   (cplin.bresp_count),
      .msi_count     (cplin.msi_count),
      .pop_valid     (fence_pop),
      .pop_idx       (fence_idx)
  );

  // Watch the waiting tags for their timeout, and the resting ones for the end of their rest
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
      .timeout_idx  (scan2_idx_q),
      .timeout_fire (timeout_fire),
      .timeout_slot (timeout_slot),
      .resting      (resting)
  );

  // Hold a timeout behind the completions that the screen took by its timeout cycle
  always_comb begin
    for (int pos = 0; pos < 2; pos++) begin
      mark[pos] = cplin.look_start[pos] && cplin.look_waiting[pos];
      mark_slot[pos] = cplin.look_tag[pos][TAG_W-1:0];
    end
  end

  odr_cpl_hold #(
      .TAGS(TAGS)
  ) u_hold (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (release_q),
      .contained    (ctl.contained),
      .state        (state_q),
      .gen          (gen_q),
      .alloc        (alloc),
      .alloc_idx    (alloc_idx),
      .mark         (mark),
      .mark_slot    (mark_slot),
      .judge_valid  (judge_waiting),
      .judge_slot   (apply_slot),
      .judge_gen    (judge_gen),
      .timeout_valid(timeout_valid),
      .timeout_idx  (scan2_idx_q),
      .sent_hit     (sent_hit),
      .sent_idx     (sent_idx),
      .apply_valid  (apply_valid),
      .apply_slot   (apply_slot),
      .apply_end    (apply_end),
      .timeout_fire (timeout_fire),
      .timeout_slot (timeout_slot),
      .closed       (closed),
      .unjudged     (unjudged),
      .settled      (settled),
      .settled_slot (settled_slot)
  );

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
      .cut_valid       (cut_valid),
      .cut_slot        (cut_slot),
      .cut_gen         (cut_gen),
      .sent_hit        (sent_hit),
      .sent_idx        (sent_idx),
      .timeout_fire    (timeout_fire),
      .timeout_idx     (timeout_slot),
      .fence_pop       (fence_pop),
      .fence_idx       (fence_idx),
      .read_free_valid (rd_free_valid),
      .read_free_slot  (rd_free_slot),
      .write_free_valid(wd_go),
      .write_free_slot (wd_idx),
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

  // Offer the list heads to the read return
  odr_cpl_select #(
      .TAGS(TAGS)
  ) u_select (
      .flush      (release_q),
      .state      (state_q),
      .shape      (shape_q),
      .failed     (failed_q),
      .list_valid (list_valid_q),
      .list_head  (list_head_q),
      .head_valid (rd.head_valid),
      .head_ready (rd.head_ready),
      .head_rlast (rd.head_rlast),
      .sel_valid  (rd.sel_valid),
      .sel_ready  (rd.sel_ready),
      .sel_id     (rd.sel_id),
      .sel_fire   (sel_fire),
      .sel_tag    (sel_tag),
      .sel_room   (sel_room),
      .look_tag   (out_look_tag),
      .look_shape (out_look_shape),
      .look_failed(out_look_failed)
  );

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
      .look_shape  (out_look_shape),
      .look_failed (out_look_failed),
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

  // Answer finished configuration writes
  odr_cpl_wdone #(
      .TAGS(TAGS)
  ) u_wdone (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (release_q),
      .err_all_ones   (glb_cfg.err_all_ones),
      .state          (state_q),
      .kind           (kind_q),
      .id             (id_q),
      .b_slot         (b_slot_q),
      .failed         (failed_q),
      .read_free_valid(rd_free_valid),
      .free_valid     (wd_go),
      .free_slot      (wd_idx),
      .wdone_valid    (np.wdone_valid),
      .wdone_id       (np.wdone_id),
      .wdone_slot     (np.wdone_slot),
      .wdone_resp     (np.wdone_resp)
  );

  // Report errors and the drain status
  odr_cpl_report u_report (
      .clk            (clk),
      .rst_n          (rst_n),
      .contained      (ctl.contained),
      .tags_used      (tags_used),
      .alloc          (alloc),
      .check_busy     (check_busy),
      .cpl_idle       (ctl.cpl_idle),
      .check_evt      (check_evt),
      .check_repeat   (check_repeat),
      .check_hdr_valid(check_hdr_valid),
      .check_hdr      (check_hdr),
      .timeout_fire   (timeout_fire),
      .err_evt        (err.evt),
      .err_hdr_valid  (err.hdr_valid),
      .err_hdr        (err.hdr),
      .cpl_repeat     (ctl.cpl_repeat)
  );

endmodule
