// Completion checks and reassembly writes

module odr_cpl_check
  import odr_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            flush,
    // Only the requester ID and RCB are read here
    // verilator lint_off UNUSEDSIGNAL
    input  port_cfg_t                                       cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                            contained,
           odr_cplin_if.snk                                 cplin,
    // Tag table lookup
    output logic            [ TAG_IDX_W-1:0]                look_idx,
    input  np_kind_e                                        look_kind,
    input  logic            [           7:0]                look_next,
    input  logic            [           8:0]                look_end,
    input  logic            [           6:0]                look_end_dw,
    output logic            [ TAG_IDX_W-1:0]                live_idx,
    input  logic                                            live_wait,
    input  logic            [ TAG_GEN_W-1:0]                live_gen,
    input  logic                                            trigger_wait,
    output logic            [           1:0][TAG_IDX_W-1:0] screen_idx,
    input  logic            [           1:0]                screen_wait,
    input  logic            [           1:0][TAG_GEN_W-1:0] screen_gen,
    // Tag table update
    output logic                                            apply_valid,
    output logic            [ TAG_IDX_W-1:0]                apply_idx,
    output logic            [           7:0]                apply_next,
    output logic                                            apply_end,
    output logic                                            apply_failed,
    output logic                                            late_valid,
    // The last beat of a completion that ended short, against the request it was applied to
    output logic                                            cut_valid,
    output logic            [ TAG_IDX_W-1:0]                cut_idx,
    output logic            [ TAG_GEN_W-1:0]                cut_gen,
    // A completion that the receive screen found waiting is judged
    output logic                                            judge_waiting,
    output logic            [ TAG_GEN_W-1:0]                judge_gen,
    // A completion is taken or in the checks
    output logic                                            busy,
    // Reassembly buffer writes
    output logic                                            wq_valid,
    input  logic                                            wq_ready,
    output logic                                            wq_urgent,
    output logic                                            wq_word,
    output logic            [           7:0]                wq_addr,
    output logic            [    LINE_W-1:0]                wq_data,
    // The entry ends a request, which may go once the entry leaves the queue
    output logic                                            wq_done,
    output logic            [ TAG_IDX_W-1:0]                wq_done_idx,
    output logic            [UP_FENCE_W-1:0]                wq_wr_fence,
    output logic            [UP_FENCE_W-1:0]                wq_msi_fence,
    // Errors of this cycle
    output logic            [ ERR_TYPES-1:0]                evt,
    output logic                                            evt_repeat,
    output logic                                            hdr_valid,
    output logic            [           3:0][         31:0] hdr
);

  // The write queue has room by the credit on cplin.ready, so its own ready is left open
  // verilator lint_off PINCONNECTEMPTY

  localparam int WQ_DEPTH = 4;
  localparam int WQ_CNT_W = $clog2(WQ_DEPTH + 1);

  typedef struct packed {
    logic                  sop;
    logic                  eop;
    logic                  cut;
    logic                  waiting;
    cpl_hdr_t              hdr;
    logic [3:0][31:0]      raw;
    logic [DATA_W-1:0]     data;
    logic [UP_FENCE_W-1:0] wr_fence;
    logic [UP_FENCE_W-1:0] msi_fence;
  } beat_t;

  // Input stage
  logic                      take;
  logic                      in_parity_q;
  logic                      in_parity;
  logic                      in_push;
  logic     [           2:0] in_last_lane_q;
  logic     [           2:0] in_last_lane;
  logic                      in_cut;
  logic                      s1_valid_q;
  logic                      s1_push_q;
  beat_t                     s1_q;

  // Check stage
  logic                      s2_valid_q;
  logic                      s2_push_q;
  beat_t                     s2_q;
  np_kind_e                  s2_kind_q;
  logic     [           7:0] s2_next_q;
  logic     [           8:0] s2_end_q;
  logic     [           6:0] s2_end_dw_q;
  logic     [           7:0] bypass_next;

  // Checks, which leave the completer ID and BCM alone
  // verilator lint_off UNUSEDSIGNAL
  cpl_hdr_t                  h;
  // verilator lint_on UNUSEDSIGNAL
  logic                      rid_match;
  logic                      match;
  logic                      clean;
  logic                      status_sc;
  logic                      status_fail;
  logic     [           8:0] remaining;
  logic     [          10:0] cpl_end_dw;
  logic                      final_cpl;
  logic                      rcb_ok;
  logic                      mrd_ok;
  logic                      cfgrd_ok;
  logic                      cfgwr_ok;
  logic                      kind_ok;
  logic                      good;
  logic                      judge;
  logic                      live;
  logic                      view_wait;
  logic                      view_gen_ok;

  // Reassembly
  logic                      cur_write_q;
  logic     [ TAG_IDX_W-1:0] cur_idx_q;
  np_kind_e                  cur_kind_q;
  logic     [           2:0] cur_block_q;
  logic     [ TAG_GEN_W-1:0] cur_gen_q;
  logic                      cut_end;
  logic                      write_beat;
  logic     [ TAG_IDX_W-1:0] write_idx;
  np_kind_e                  write_kind;
  logic     [           2:0] write_block;
  logic     [    DATA_W-1:0] low_q;
  logic                      wq_push;
  logic     [           7:0] wq_push_addr;
  logic     [    LINE_W-1:0] wq_push_data;
  logic     [  WQ_CNT_W-1:0] wq_count;
  logic                      cur_end_q;
  logic     [UP_FENCE_W-1:0] cur_wr_fence_q;
  logic     [UP_FENCE_W-1:0] cur_msi_fence_q;
  logic                      wq_push_word;
  logic                      done_valid;
  logic     [UP_FENCE_W-1:0] done_wr_fence;
  logic     [UP_FENCE_W-1:0] done_msi_fence;

  // Accept a beat only if every beat in flight can still place its word
  assign cplin.ready = (32'(wq_count) + 32'(s1_push_q) + 32'(s2_push_q) + 1) <= WQ_DEPTH;
  assign take = cplin.valid && cplin.ready;
  assign busy = take || s1_valid_q || s2_valid_q;

  // Predict whether the beat will close a 64-byte word
  assign in_parity = cplin.sop ? cplin.hdr.lower_addr[5] : in_parity_q;
  assign in_push = cplin.eop || in_parity;

  // Find the lane of the completion's last payload DW
  assign in_last_lane = cplin.sop ? cplin.hdr.lower_addr[4:2] + cplin.hdr.length[2:0] - 1'b1 :
      in_last_lane_q;

  // Mark a last beat without its last payload DW
  // The receive path closes a CplD that ends before its Length with beats whose lanes past the
  // received DWs are disabled, and those beats carry bytes of other TLPs.
  assign in_cut = cplin.eop && (!cplin.sop || cplin.hdr.has_data) && !cplin.dw_en[in_last_lane];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid_q     <= 1'b0;
      s1_push_q      <= 1'b0;
      in_parity_q    <= 1'b0;
      in_last_lane_q <= '0;
    end else begin
      s1_valid_q <= take;
      s1_push_q  <= take && in_push;
      if (take) begin
        in_parity_q    <= !in_parity;
        in_last_lane_q <= in_last_lane;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      s1_q <= '{
          sop: cplin.sop,
          eop: cplin.eop,
          cut: in_cut,
          waiting: cplin.waiting,
          hdr: cplin.hdr,
          raw: cplin.raw,
          data: cplin.data,
          wr_fence: cplin.wr_fence,
          msi_fence: cplin.msi_fence
      };
    end
  end

  // Tell the receive screen whether the tag of a completion at the port's input waits
  // Keep the index and the answer in separate blocks, so that the simulator sees no loop through
  // the lookup
  always_comb begin
    for (int pos = 0; pos < 2; pos++) begin
      screen_idx[pos] = cplin.look_tag[pos][TAG_IDX_W-1:0];
    end
  end

  always_comb begin
    for (int pos = 0; pos < 2; pos++) begin
      cplin.look_waiting[pos] = screen_wait[pos] && (screen_gen[pos] == cplin.look_tag[pos][7:6]);
    end
  end

  // Look up the tag, taking the next address from an update in flight
  assign look_idx = s1_q.hdr.tag[TAG_IDX_W-1:0];
  assign bypass_next = ((apply_valid || late_valid) && (apply_idx == look_idx)) ? apply_next :
      look_next;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s2_valid_q <= 1'b0;
      s2_push_q  <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_push_q  <= s1_valid_q && s1_push_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_q        <= s1_q;
      s2_kind_q   <= look_kind;
      s2_next_q   <= bypass_next;
      s2_end_q    <= look_end;
      s2_end_dw_q <= look_end_dw;
    end
  end

  // Check the header against the request
  // The tag must be waiting both when the completion was received and now. A completion that
  // reaches the checks in containment was received before the trigger, so it is judged against
  // the tags as they stood at the end of the trigger cycle, because containment fails them all.
  // Containment advances the generation of a waiting tag as it fails it, a cycle later.
  assign h = s2_q.hdr;
  assign live_idx = h.tag[TAG_IDX_W-1:0];
  assign rid_match = h.requester_id == cfg.requester_id;
  assign view_wait = contained ? trigger_wait : live_wait;
  assign view_gen_ok = (contained && !live_wait) ? (live_gen == h.tag[7:6] + 1'b1) :
      (live_gen == h.tag[7:6]);
  assign match = s2_q.waiting && view_wait && view_gen_ok && rid_match;
  assign status_sc = h.status == CPL_SC;
  assign status_fail = (h.status == CPL_UR) || (h.status == CPL_CA) || (h.status == CPL_CRS);

  assign remaining = s2_end_q - 9'(s2_next_q);
  assign cpl_end_dw = 11'(s2_next_q[7:2]) + 11'(h.length);
  assign final_cpl = cpl_end_dw == 11'(s2_end_dw_q);
  assign rcb_ok = (cpl_end_dw[3:0] == '0) && (!cfg.rcb128 || !cpl_end_dw[4]);
  assign mrd_ok = h.has_data && (h.byte_count == 12'(remaining)) &&
      (h.lower_addr == s2_next_q[6:0]) && (h.length != '0) &&
      (final_cpl || ((cpl_end_dw < 11'(s2_end_dw_q)) && rcb_ok));
  assign cfgrd_ok = h.has_data && (h.byte_count == 12'd4) && (h.lower_addr == '0) &&
      (h.length == 10'd1);
  assign cfgwr_ok = !h.has_data && (h.byte_count == 12'd4) && (h.lower_addr == '0);

  always_comb begin
    case (s2_kind_q)
      NP_MRD:   kind_ok = mrd_ok;
      NP_CFGRD: kind_ok = cfgrd_ok;
      NP_CFGWR: kind_ok = cfgwr_ok;
      default:  kind_ok = 1'b0;
    endcase
  end

  assign good          = match && (status_fail || (status_sc && kind_ok));
  assign judge         = s2_valid_q && s2_q.sop;
  assign live          = judge && !contained;
  assign judge_waiting = judge && s2_q.waiting;
  assign judge_gen     = h.tag[7:6];

  // Apply a good completion to its tag
  assign apply_valid   = live && good;
  assign apply_idx     = live_idx;
  assign apply_next    = {cpl_end_dw[5:0], 2'b00};
  assign apply_end     = status_fail || (s2_kind_q != NP_MRD) || final_cpl;
  assign apply_failed  = status_fail || h.poisoned || (s2_q.sop && s2_q.eop && s2_q.cut);

  // End a good completion's request in the view of the checks only, while contained
  assign late_valid    = judge && contained && good;

  // Raise the errors of the completion
  always_comb begin
    evt                = '0;
    evt[ERR_CPL_UNEXP] = judge && !good;
    evt[ERR_POISONED]  = judge && good && h.poisoned;
    evt[ERR_CPL_UR]    = judge && good && (h.status == CPL_UR);
    evt[ERR_CPL_CA]    = judge && good && (h.status == CPL_CA);
    evt[ERR_CPL_CRS]   = judge && good && (h.status == CPL_CRS);
  end

  assign hdr_valid = judge && (!good || h.poisoned || status_fail);
  assign hdr = s2_q.raw;

  // Mark the errors that the receive side has already reported from the header
  // It reports a completion whose tag was not waiting at receipt, whose requester ID or status
  // is wrong, or which is poisoned, UR, CA or CRS. Only a clean header leaves a new error here,
  // a successful completion that fails the check of its request type or whose tag has ended or
  // timed out since receipt.
  assign clean = s2_q.waiting && rid_match && status_sc && !h.poisoned;
  assign evt_repeat = judge && !clean;

  // Follow the completion's beats into its slot
  assign write_beat = s2_valid_q && !contained &&
      (s2_q.sop ? (apply_valid && status_sc && !h.poisoned && (s2_kind_q != NP_CFGWR)) :
                  cur_write_q);
  assign write_idx = s2_q.sop ? live_idx : cur_idx_q;
  assign write_kind = s2_q.sop ? s2_kind_q : cur_kind_q;
  assign write_block = s2_q.sop ? s2_next_q[7:5] : cur_block_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      cur_write_q <= 1'b0;
    end else if (s2_valid_q) begin
      cur_write_q <= write_beat && !s2_q.eop;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      cur_end_q <= 1'b0;
      cur_idx_q <= '0;
    end else if (s2_valid_q) begin
      if (s2_q.sop) begin
        cur_end_q <= apply_valid && apply_end;
      end
      cur_idx_q <= write_idx;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q && s2_q.sop) begin
      cur_wr_fence_q  <= s2_q.wr_fence;
      cur_msi_fence_q <= s2_q.msi_fence;
      cur_gen_q       <= h.tag[7:6];
    end
    if (s2_valid_q) begin
      cur_kind_q  <= write_kind;
      cur_block_q <= write_block + 1'b1;
    end
    if (write_beat && !write_block[0]) begin
      low_q <= s2_q.data;
    end
  end

  // Close a word on an odd block or at the end. A configuration DW fills every lane.
  always_comb begin
    wq_push_word = 1'b0;
    wq_push_addr = {write_idx, write_block[2:1]};
    wq_push_data = {s2_q.data, low_q};
    if (write_beat) begin
      if (write_kind == NP_CFGRD) begin
        wq_push_word = 1'b1;
        wq_push_data = {LINE_DWS{s2_q.data[31:0]}};
      end else if (write_block[0]) begin
        wq_push_word = 1'b1;
      end else if (s2_q.eop) begin
        wq_push_word = 1'b1;
        wq_push_data = {{DATA_W{1'b0}}, s2_q.data};
      end
    end
  end

  // A request without a word to place ends through an entry of its own
  assign wq_push = wq_push_word || done_valid;

  odr_fifo #(
      .WIDTH(1 + 8 + LINE_W + 1 + TAG_IDX_W + 2 * UP_FENCE_W),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(wq_push),
      .in_ready(),
      .in_data({
        wq_push_word,
        wq_push_addr,
        wq_push_data,
        done_valid,
        write_idx,
        done_wr_fence,
        done_msi_fence
      }),
      .out_valid(wq_valid),
      .out_ready(wq_ready),
      .out_data({wq_word, wq_addr, wq_data, wq_done, wq_done_idx, wq_wr_fence, wq_msi_fence}),
      .count(wq_count)
  );

  assign wq_urgent = wq_count >= WQ_CNT_W'(2);

  // End the request with its last beat
  assign done_valid = s2_valid_q && s2_q.eop && !contained &&
      (s2_q.sop ? (apply_valid && apply_end) : cur_end_q);
  assign done_wr_fence = s2_q.sop ? s2_q.wr_fence : cur_wr_fence_q;
  assign done_msi_fence = s2_q.sop ? s2_q.msi_fence : cur_msi_fence_q;

  // Fail the request of a completion that ends short
  // A completion of one beat fails its request through apply_failed. A longer one was applied at
  // its first beat, so its last beat names the request by index and generation.
  assign cut_end = write_beat && s2_q.eop && s2_q.cut;
  assign cut_valid = cut_end && !s2_q.sop;
  assign cut_idx = cur_idx_q;
  assign cut_gen = cur_gen_q;

  // verilator lint_on PINCONNECTEMPTY

endmodule
