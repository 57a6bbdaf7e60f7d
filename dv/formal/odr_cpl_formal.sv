// Completion tracker proof harness

module odr_cpl_formal
  import odr_pkg::*;
  import odr_cpl_pkg::*;
#(
    parameter  int TAGS       = 8,
    parameter  int SEQ_W      = 5,
    parameter  bit INVARIANTS = 1'b1,
    localparam int TAG_W = $clog2(TAGS)
) (
    input logic      clk,
    input logic      rst_n,
    input logic      rcb128,
    input logic      err_all_ones,
    input logic      timeout_us,
    input logic      tick_us,

    // Requests from the MMIO target
    input logic                     np_valid,
    input logic [              1:0] np_kind,
    input logic [              7:2] np_addr,
    input logic [              2:0] np_len,
    input logic [              3:0] np_first_be,
    input logic [              3:0] np_last_be,
    input logic                     np_id,
    input logic [HOST_B_SLOT_W-1:0] np_b_slot,
    input logic                     np_two_beats,
    input logic                     np_rlast,

    // Ring counters
    input logic [SEQ_W-1:0] seq_tail,
    input logic [SEQ_W-1:0] seq_commit,
    input logic [SEQ_W-1:0] seq_sent,

    // Transmit side
    input logic       npreq_ready,
    input logic       sent_valid,
    input logic [7:0] sent_tag,

    // Received completions
    input logic                   cpl_valid,
    input logic                   cpl_sop,
    input logic                   cpl_eop,
    input logic [            2:0] cpl_status,
    input logic [           11:0] cpl_byte_count,
    input logic                   cpl_foreign,
    input logic [            7:0] cpl_tag,
    input logic [            6:0] cpl_lower_addr,
    input logic [            9:0] cpl_length,
    input logic                   cpl_has_data,
    input logic                   cpl_poisoned,
    input logic [      3:0][31:0] cpl_raw,
    input logic [     DATA_W-1:0] cpl_data,
    input logic [DW_PER_BEAT-1:0] cpl_dw_en,
    input logic                   fence_open,
    input logic                   cpl_waiting,
    input logic [            1:0] cpl_look_start,

    // Read return
    input logic                sel_valid,
    input logic                sel_id,
    input logic                beat_ready,

    // Containment
    input logic contained,
    input logic release_pulse,

    // Tag under watch
    input logic [TAG_W-1:0] watch
);

  odr_np_if np ();
  odr_seq_if #(.SEQ_W(SEQ_W)) seq ();
  odr_npreq_if #(.SEQ_W(SEQ_W)) npreq ();
  odr_cplin_if cplin ();
  odr_rd_if rd ();
  odr_ctl_if ctl ();
  odr_err_if err ();

  port_cfg_t cfg;
  glb_cfg_t glb_cfg;
  cpl_hdr_t cpl_hdr;
  logic [TAG_IDX_W:0] tags_used;
  logic [TAG_IDX_W+1:0] beat_meta[4];
  logic [TAG_IDX_W:0] wq_meta[4];
  logic [TAG_IDX_W-1:0] park_tags[4];

  // Settings
  // The timeout is 0 or 1 microsecond, and the free tick places it anywhere after the send.
  always_comb begin
    cfg = '0;
    cfg.rcb128 = rcb128;
    glb_cfg = '0;
    glb_cfg.err_all_ones = err_all_ones;
    glb_cfg.cpl_timeout_us = 20'(timeout_us);
  end

  // Completion header
  // The requester ID either matches the port's or differs from it.
  always_comb begin
    cpl_hdr = '0;
    cpl_hdr.status = cpl_status;
    cpl_hdr.byte_count = cpl_byte_count;
    cpl_hdr.requester_id = 16'(cpl_foreign);
    cpl_hdr.tag = cpl_tag;
    cpl_hdr.lower_addr = cpl_lower_addr;
    cpl_hdr.length = cpl_length;
    cpl_hdr.has_data = cpl_has_data;
    cpl_hdr.poisoned = cpl_poisoned;
  end

  // Drive the unit from free inputs
  // Fields that only travel to the transmit side or the host are tied off, requests use two AXI
  // IDs and segments of one or two 32-byte beats, to keep the state space small.
  assign np.valid = np_valid;
  assign np.kind = np_kind_e'(np_kind);
  assign np.addr = {{(ADDR_W - 8) {1'b0}}, np_addr};
  assign np.bdf = '0;
  assign np.len = NP_LEN_W'(np_len);
  assign np.first_be = np_first_be;
  assign np.last_be = np_last_be;
  assign np.wdata = '0;
  assign np.id = {{(AXI_ID_W - 1) {1'b0}}, np_id};
  assign np.b_slot = np_b_slot;
  assign np.shape = '{addr: 8'd0, size: 3'd5, beats_m1: 8'(np_two_beats), rlast: np_rlast};

  assign seq.tail = seq_tail;
  assign seq.commit = seq_commit;
  assign seq.sent = seq_sent;

  assign npreq.ready = npreq_ready;
  assign npreq.sent_valid = sent_valid;
  assign npreq.sent_tag = sent_tag;

  assign cplin.valid = cpl_valid;
  assign cplin.sop = cpl_sop;
  assign cplin.eop = cpl_eop;
  assign cplin.hdr = cpl_hdr;
  assign cplin.raw = cpl_raw;
  assign cplin.data = cpl_data;
  assign cplin.dw_en = cpl_dw_en;
  // Fences are tied to zero and the counts to either side of them, so a free input decides when
  // a request may go.
  assign cplin.wr_fence = '0;
  assign cplin.msi_fence = '0;
  assign cplin.bresp_count = {!fence_open, {(UP_FENCE_W - 1) {1'b0}}};
  assign cplin.msi_count = '0;
  assign cplin.waiting = cpl_waiting;
  assign cplin.look_tag = {cpl_hdr.tag, cpl_hdr.tag};
  assign cplin.look_start = cpl_look_start;

  assign rd.sel_valid = sel_valid;
  assign rd.sel_id = {{(AXI_ID_W - 1) {1'b0}}, sel_id};
  assign rd.beat_ready = beat_ready;

  assign ctl.contained = contained;
  assign ctl.release_pulse = release_pulse;

  odr_cpl #(
      .SEQ_W(SEQ_W),
      .TAGS (TAGS)
  ) u_cpl (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .glb_cfg  (glb_cfg),
      .tick_us  (tick_us),
      .np       (np),
      .seq      (seq),
      .npreq    (npreq),
      .cplin    (cplin),
      .rd       (rd),
      .ctl      (ctl),
      .err      (err),
      .tags_used(tags_used)
  );

  // Take the tag fields of the read-out and write queues
  // Only these bits are passed on, so the data in the queues and the reassembly RAM drop out.
  always_comb begin
    for (int entry = 0; entry < 4; entry++) begin
      beat_meta[entry] = u_cpl.u_rdout.u_beat.mem[entry][TAG_IDX_W+1:0];
      wq_meta[entry] = u_cpl.u_check.u_wq.mem[entry][2*UP_FENCE_W+:TAG_IDX_W+1];
      park_tags[entry] = u_cpl.u_rdout.u_park.mem[entry][1+$bits(rd_shape_t)+:TAG_IDX_W];
    end
  end

  // Add the invariants that make the proof inductive
  // A bounded run leaves them out, because they only cost time there.
  if (INVARIANTS) begin : g_inv
    odr_cpl_inv #(
        .TAGS(TAGS)
    ) u_inv (
        .clk         (clk),
        .rst_n       (rst_n),
        .init        (u_own.init_q),
        .contained   (contained),
        .tag_state   (u_cpl.state_q),
        .tag_kind    (u_cpl.kind_q),
        .tag_id      (u_cpl.id_q),
        .tag_link    (u_cpl.u_lists.link_q),
        .list_valid  (u_cpl.list_valid_q),
        .list_head   (u_cpl.list_head_q),
        .list_next   (u_cpl.u_lists.list_next_q),
        .list_tail   (u_cpl.u_lists.list_tail_q),
        .alloc       (u_cpl.alloc),
        .alloc_idx   (u_cpl.alloc_idx),
        .alloc_kind  (np.kind),
        .alloc_id    (np.id),
        .sel_fire    (u_cpl.sel_fire),
        .sel_id      (rd.sel_id),
        .release_q   (u_cpl.release_q),
        .cpl_idle    (ctl.cpl_idle),
        .fresh       (u_cpl.u_intake.fresh_q),
        .free_count  (u_cpl.u_intake.u_free.count),
        .free_rd_ptr (u_cpl.u_intake.u_free.rd_ptr),
        .free_mem    (u_cpl.u_intake.u_free.mem),
        .tags_used   (tags_used),
        .held        (u_cpl.u_intake.held_q),
        .unjudged    (u_cpl.unjudged),
        .taken       (u_cpl.u_hold.taken_q),
        .mark        (u_cpl.u_hold.mark_q),
        .mark_slot   (u_cpl.u_hold.mark_slot_q),
        .settled     (u_cpl.u_hold.settled),
        .settled_slot(u_cpl.u_hold.settled_slot),
        .resting     (u_cpl.resting),
        .rest_fire   (u_cpl.u_scan.fire_q),
        .rest_slot   (u_cpl.u_scan.fire_slot_q),
        .sweep       (u_cpl.u_intake.sweep_q),
        .sweep_idx   (u_cpl.u_intake.sweep_idx_q),
        .wd_valid    (u_cpl.u_wdone.wd_valid_q),
        .wd_idx      (u_cpl.wd_idx),
        .sel_count   (u_cpl.u_rdout.u_sel.count),
        .sel_rd_ptr  (u_cpl.u_rdout.u_sel.rd_ptr),
        .sel_mem     (u_cpl.u_rdout.u_sel.mem),
        .load_valid  (u_cpl.u_rdout.load_valid_q),
        .load_tag    (u_cpl.u_rdout.load_tag_q),
        .park_count  (u_cpl.u_rdout.u_park.count),
        .park_rd_ptr (u_cpl.u_rdout.u_park.rd_ptr),
        .park_tags   (park_tags),
        .gen_valid   (u_cpl.u_rdout.gen_valid_q),
        .gen_tag     (u_cpl.u_rdout.gen_tag_q),
        .beat_count  (u_cpl.u_rdout.u_beat.count),
        .beat_rd_ptr (u_cpl.u_rdout.u_beat.rd_ptr),
        .beat_meta   (beat_meta),
        .packet      (u_own.packet_q),
        .cpl_take    (cplin.valid && cplin.ready),
        .cpl_eop     (cplin.eop),
        .s1_valid    (u_cpl.u_check.s1_valid_q),
        .s1_sop      (u_cpl.u_check.s1_q.sop),
        .s1_eop      (u_cpl.u_check.s1_q.eop),
        .s2_valid    (u_cpl.u_check.s2_valid_q),
        .s2_sop      (u_cpl.u_check.s2_q.sop),
        .s2_eop      (u_cpl.u_check.s2_q.eop),
        .cur_end     (u_cpl.u_check.cur_end_q),
        .cur_idx     (u_cpl.u_check.cur_idx_q),
        .wq_count    (u_cpl.u_check.u_wq.count),
        .wq_rd_ptr   (u_cpl.u_check.u_wq.rd_ptr),
        .wq_meta     (wq_meta),
        .fence_count (u_cpl.u_fence.count),
        .fence_rd_ptr(u_cpl.u_fence.rd_ptr),
        .fence_mem   (u_cpl.u_fence.mem)
    );
  end

  odr_cpl_own #(
      .TAGS(TAGS)
  ) u_own (
      .clk          (clk),
      .rst_n        (rst_n),
      .watch        (watch),
      .contained    (contained),
      .release_pulse(release_pulse),
      .cpl_idle     (ctl.cpl_idle),
      .cpl_valid    (cplin.valid),
      .cpl_ready    (cplin.ready),
      .cpl_sop      (cplin.sop),
      .cpl_eop      (cplin.eop),
      .cpl_data     (cpl_has_data),
      .cpl_lower    (cpl_lower_addr),
      .cpl_len      (cpl_length),
      .np_valid     (np.valid),
      .np_ready     (np.ready),
      .np_payload   ({np.kind, np.addr, np.bdf, np.len, np.first_be, np.last_be, np.wdata,
                      np.id, np.b_slot, np.shape}),
      .np_kind      (np_kind),
      .sel_valid    (rd.sel_valid),
      .sel_ready    (rd.sel_ready),
      .sel_id       (rd.sel_id),
      .head_ready   (rd.head_ready),
      .tags_used    (tags_used),
      .held         (u_cpl.u_intake.held_q),
      .unjudged     (u_cpl.u_hold.unjudged),
      .settled      (u_cpl.settled),
      .settled_slot (u_cpl.settled_slot),
      .resting      (u_cpl.resting),
      .rest_over    (u_cpl.u_scan.rest_over),
      .rest_idx     (u_cpl.u_scan.scan2_idx_q),
      .sweep_join   (u_cpl.u_intake.sweep_join),
      .sweep_idx    (u_cpl.u_intake.sweep_idx_q),
      .release_q    (u_cpl.release_q),
      .alloc        (u_cpl.alloc),
      .alloc_idx    (u_cpl.alloc_idx),
      .fresh        (u_cpl.u_intake.fresh_q),
      .free_count   (u_cpl.u_intake.u_free.count),
      .free_rd_ptr  (u_cpl.u_intake.u_free.rd_ptr),
      .free_mem     (u_cpl.u_intake.u_free.mem),
      .judge        (u_cpl.u_check.live),
      .judge_tag    (u_cpl.u_check.h.tag),
      .apply_valid  (u_cpl.apply_valid),
      .apply_end    (u_cpl.apply_end),
      .unexpected   (u_cpl.check_evt[ERR_CPL_UNEXP]),
      .late         (u_cpl.u_check.judge && contained),
      .late_valid   (u_cpl.late_valid),
      .timeout_fire (u_cpl.timeout_fire),
      .timeout_idx  (u_cpl.timeout_slot),
      .fence_pop    (u_cpl.fence_pop),
      .fence_idx    (u_cpl.fence_idx),
      .rd_free_valid(u_cpl.rd_free_valid),
      .rd_free_idx  (u_cpl.rd_free_idx),
      .wd_go        (u_cpl.wd_go),
      .wd_idx       (u_cpl.wd_idx),
      .tag_state    (u_cpl.state_q),
      .tag_gen      (u_cpl.gen_q),
      .trigger_wait (u_cpl.trigger_wait_q)
  );

endmodule
