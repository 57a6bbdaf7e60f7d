// Receive parser

module odr_rx_parse
  import odr_pkg::*;
  import odr_rx_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             link_up,
    input  logic      [           2:0]       mps,
    input  logic                             msi_en,
    input  logic      [    ADDR_W-1:2]       msi_base,
    input  logic      [    ADDR_W-1:2]       msi_mask,
    input  logic                             contained,
    input  logic                             in_waiting,
    input  logic      [ ERR_TYPES-1:0]       in_cpl_evt,
    input  logic                             in_valid,
    output logic                             in_ready,
    input  logic                             in_cut,
    input  logic                             in_stale,
    input  logic      [    DATA_W-1:0]       in_data,
    input  logic                             in_sop,
    input  logic                             in_sop_pos,
    input  logic                             in_eop,
    input  logic      [  DW_IDX_W-1:0]       in_eop_dw,
    output logic                             out_valid,
    input  logic                             out_ready,
    output rx_beat_t                         out_beat,
    output logic      [           1:0]       np_push,
    output rx_np_t    [           1:0]       np_entry,
    output logic                             np_stale,
    input  logic      [           1:0]       np_room,
    output logic      [           1:0]       msi_push,
    output rx_msi_t   [           1:0]       msi_entry,
    input  logic      [           1:0]       msi_room,
    output logic                             cplin_push,
    output rx_cplin_t                        cplin_entry,
    input  logic                             cplin_ready,
    output logic      [           1:0]       np_drop,
    output logic      [ ERR_TYPES-1:0]       err_evt,
    output logic      [ ERR_TYPES-1:0]       err_second,
    output logic                             err_hdr_valid,
    output logic      [           3:0][31:0] err_hdr,
    output logic      [UP_FENCE_W-1:0]       wr_seq,
    output logic      [UP_FENCE_W-1:0]       msi_seq,
    output logic                             idle
);

  localparam logic [BEAT_DW_W-1:0] BEAT_DWS = BEAT_DW_W'(DW_PER_BEAT);

  logic                         take;
  logic                         drop_take;

  // Open TLP
  logic                         in_tlp;
  logic                         open_wr;
  logic                         open_td;
  rx_cls_e                      open_cls;
  rx_cls_e                      open_seen_cls;
  logic         [     4*32-1:0] open_hdr;
  rx_np_t                       open_np;
  logic         [   ADDR_W-1:2] open_msi_addr;
  logic         [         31:0] open_msi_data;
  logic                         open_msi_next;
  logic         [ TLP_DW_W-1:0] payload_left;

  // Beat framing
  logic                         eop_new;
  logic                         eop_old;
  logic                         old_end;
  logic         [BEAT_DW_W-1:0] old_dws;
  logic         [BEAT_DW_W-1:0] old_kept;
  logic         [BEAT_DW_W-1:0] old_count;
  logic                         old_length_bad;

  // TLP starting in this beat
  logic         [     4*32-1:0] hdr;
  // Only the fields that go into the NP queue and the completion header are read.
  // verilator lint_off UNUSEDSIGNAL
  tlp_dw0_t                     dw0;
  tlp_req_dw1_t                 dw1;
  tlp_cpl_dw1_t                 cpl_dw1;
  tlp_cpl_dw2_t                 cpl_dw2;
  // verilator lint_on UNUSEDSIGNAL
  rx_hdr_t                      decoded;
  rx_cls_e                      new_cls;
  rx_cls_e                      seen_cls;
  logic         [BEAT_DW_W-1:0] start_dw;
  logic         [BEAT_DW_W-1:0] hdr_dws;
  logic         [BEAT_DW_W-1:0] new_dws;
  logic         [BEAT_DW_W-1:0] new_kept;
  logic         [BEAT_DW_W-1:0] new_payload;
  logic         [BEAT_DW_W-1:0] new_count;
  logic                         new_length_bad;
  logic                         new_wr;
  logic                         new_cpl_data;
  logic         [BEAT_DW_W-1:0] first_dw;
  logic         [         31:0] payload_dw0;
  logic         [ TLP_DW_W-1:0] end_lane;
  rx_wr_t                       wr;
  rx_np_t                       new_np;

  // Outcomes of the old and the new TLP in this beat
  logic                         old_settle;
  logic                         new_settle;
  rx_cls_e                      old_cls;
  logic                         old_np;
  logic                         new_np_type;
  logic                         old_msi_push;
  logic                         new_msi_push;
  logic                         old_np_push;
  logic                         new_np_push;
  logic                         old_np_drop;
  logic                         new_np_drop;
  logic                         old_malformed;
  logic                         new_malformed;
  logic         [ERR_TYPES-1:0] old_evt;
  logic         [ERR_TYPES-1:0] new_evt;
  logic         [         31:0] old_msi_data;
  logic                         new_cplin_push;
  rx_np_t       [          1:0] np_load;
  rx_msi_t      [          1:0] msi_load;
  rx_cplin_t                    cplin_load;

  // Hand-over register to the queues
  logic         [          1:0] hand_np_push;
  rx_np_t       [          1:0] hand_np_entry;
  logic         [          1:0] hand_msi_push;
  rx_msi_t      [          1:0] hand_msi_entry;
  logic                         hand_cplin_push;
  rx_cplin_t                    hand_cplin_entry;
  logic                         hand_stale;
  logic                         hand_room;

  function automatic logic is_np_cls(input rx_cls_e cls);
    return (cls == RX_CLS_MRD) || (cls == RX_CLS_UNSUP);
  endfunction

  // Decode the header at the start position
  assign hdr = in_sop_pos ? in_data[DATA_W-1-:4*32] : in_data[4*32-1:0];
  assign dw0 = hdr[31:0];
  assign dw1 = hdr[63:32];
  assign cpl_dw1 = hdr[63:32];
  assign cpl_dw2 = hdr[95:64];

  odr_rx_hdr u_hdr (
      .hdr     (hdr),
      .mps     (mps),
      .msi_en  (msi_en),
      .msi_base(msi_base),
      .msi_mask(msi_mask),
      .decoded (decoded)
  );

  // Frame the beat, checking the DW count of a TLP that ends in its start beat to drop it before
  // it is forwarded
  odr_rx_frame u_frame (
      .clk           (clk),
      .rst_n         (rst_n),
      .take          (take),
      .cut           (in_cut),
      .sop           (in_sop),
      .sop_pos       (in_sop_pos),
      .eop           (in_eop),
      .eop_dw        (in_eop_dw),
      .hdr_4dw       (decoded.hdr_4dw),
      .td            (decoded.td),
      .payload_dws   (decoded.payload_dws),
      .in_tlp        (in_tlp),
      .eop_old       (eop_old),
      .old_end       (old_end),
      .old_dws       (old_dws),
      .old_length_bad(old_length_bad),
      .eop_new       (eop_new),
      .start_dw      (start_dw),
      .new_dws       (new_dws),
      .new_length_bad(new_length_bad)
  );

  // Drop the digest and any DWs past the header length
  assign old_kept = old_dws - BEAT_DW_W'(in_tlp && eop_old && open_td);
  assign old_count = (payload_left < TLP_DW_W'(old_kept)) ? BEAT_DW_W'(payload_left) : old_kept;

  // Classify the new TLP, and as outside containment for its errors
  // A TLP dropped in containment still reports its errors, as the receive screen judged it, and
  // only a completion then goes without a report.
  assign seen_cls = rx_classify(decoded);
  assign new_cls = contained ? RX_CLS_DROP : seen_cls;

  // Count the new TLP's payload in this beat
  assign hdr_dws = decoded.hdr_4dw ? BEAT_DW_W'(4) : BEAT_DW_W'(3);
  assign new_kept = new_dws - BEAT_DW_W'(eop_new && decoded.td);
  assign new_payload = (new_kept > hdr_dws) ? new_kept - hdr_dws : '0;
  assign new_count = (decoded.payload_dws < TLP_DW_W'(new_payload)) ? BEAT_DW_W'(decoded.payload_dws) :
      new_payload;

  assign new_cpl_data = (new_cls == RX_CLS_CPL) && (decoded.payload_dws != '0);
  assign new_wr = ((new_cls == RX_CLS_WRITE) || new_cpl_data) && !new_length_bad;

  // Place the payload on the AXI lanes
  assign first_dw = start_dw + hdr_dws;
  assign end_lane = TLP_DW_W'(decoded.addr[4:2]) + decoded.payload_dws - 1'b1;
  assign payload_dw0 = in_data[32*first_dw[DW_IDX_W-1:0]+:32];

  assign wr = '{
          addr: decoded.addr,
          awlen: end_lane[TLP_DW_W-1:DW_IDX_W],
          shift: decoded.addr[4:2] - first_dw[DW_IDX_W-1:0],
          first_lane: decoded.addr[4:2],
          last_lane: end_lane[DW_IDX_W-1:0],
          late_start: first_dw > BEAT_DW_W'(decoded.addr[4:2]),
          first_be: (new_cls == RX_CLS_CPL) ? 4'hF : decoded.first_be,
          last_be:
          (
          (new_cls == RX_CLS_CPL) || (decoded.length_dws == TLP_DW_W'(1))
          ) ?
          4'hF
          :
          decoded.last_be
      };

  assign new_np = '{
          unsup: (new_cls == RX_CLS_UNSUP),
          addr: decoded.addr,
          length: dw0.length,
          first_be: dw1.first_be,
          last_be: dw1.last_be,
          requester_id: dw1.requester_id,
          tag: dw1.tag,
          tc: dw0.tc,
          attr: {dw0.attr2, dw0.attr},
          wr_fence: '0,
          msi_fence: '0
      };

  // Settle the old TLP at its end
  assign old_settle = in_tlp && old_end;
  assign old_cls = contained ? RX_CLS_DROP : open_cls;
  assign old_np = is_np_cls(open_cls);
  assign old_np_push = old_settle && !old_length_bad && is_np_cls(old_cls);
  assign old_np_drop = old_settle && old_np && (old_length_bad || contained);
  assign old_msi_push = old_settle && !old_length_bad && (old_cls == RX_CLS_MSI);
  assign old_malformed = old_settle && old_length_bad && (open_seen_cls != RX_CLS_BAD);
  assign old_evt = (old_settle && !old_length_bad) ? rx_cls_events(open_seen_cls) : '0;
  assign old_msi_data = open_msi_next ? in_data[31:0] : open_msi_data;

  // Settle the new TLP in its start beat, or record it
  assign new_settle = in_sop && eop_new;
  assign new_np_type = decoded.np_type;
  assign new_np_push = new_settle && !new_length_bad && is_np_cls(new_cls);
  assign new_np_drop = in_sop && ((new_np_type && ((new_cls == RX_CLS_DROP) ||
      (new_cls == RX_CLS_BAD))) || (new_settle && new_length_bad && is_np_cls(
      new_cls
  )));
  assign new_msi_push = new_settle && !new_length_bad && (new_cls == RX_CLS_MSI);
  assign new_malformed = in_sop && ((seen_cls == RX_CLS_BAD) || new_length_bad);
  assign new_evt = ((new_settle && !new_length_bad) ? rx_cls_events(
      seen_cls
  ) : '0) | (in_sop ? in_cpl_evt : '0);

  // Stamp the queue entries, oldest first
  assign new_cplin_push = in_sop && (new_cls == RX_CLS_CPL) && !new_length_bad;

  always_comb begin
    np_load[0] = open_np;
    np_load[0].wr_fence = wr_seq;
    np_load[0].msi_fence = msi_seq;
    np_load[1] = new_np;
    np_load[1].wr_fence = wr_seq;
    np_load[1].msi_fence = msi_seq + UP_FENCE_W'(old_msi_push);
  end

  assign msi_load[0] = '{addr: open_msi_addr, data: old_msi_data, wr_fence: wr_seq};
  assign msi_load[1] = '{addr: decoded.addr, data: payload_dw0, wr_fence: wr_seq};

  assign cplin_load = '{
          no_data: !new_cpl_data,
          hdr: '{
              completer_id: cpl_dw1.completer_id,
              status: cpl_dw1.status,
              bcm: cpl_dw1.bcm,
              byte_count: cpl_dw1.byte_count,
              requester_id: cpl_dw2.requester_id,
              tag: cpl_dw2.tag,
              lower_addr: cpl_dw2.lower_addr,
              length: dw0.length,
              has_data: dw0.fmt[1],
              poisoned: dw0.ep
          },
          raw: hdr,
          wr_fence: wr_seq,
          msi_fence: msi_seq + UP_FENCE_W'(old_msi_push),
          waiting: in_waiting
      };

  // Hand the pushes of a beat to the queues in the next cycle
  // The pushes leave the parser from flops, because the decode of in_data does not fit in the
  // same cycle as the queue writes. A beat's pushes go out together once every queue they
  // feed has room, and the parser takes no new beat before then.
  always_comb begin
    hand_room = 1'b1;
    if (hand_np_push == 2'b11) begin
      hand_room = np_room[1];
    end else if (hand_np_push != '0) begin
      hand_room = np_room[0];
    end
    if (hand_msi_push == 2'b11) begin
      hand_room = hand_room && msi_room[1];
    end else if (hand_msi_push != '0) begin
      hand_room = hand_room && msi_room[0];
    end
    if (hand_cplin_push) begin
      hand_room = hand_room && cplin_ready;
    end
  end

  assign in_ready = (!out_valid || out_ready) && hand_room;
  assign take = in_valid && in_ready;

  // Hand-over register
  // A request taken or held while link_up is low is marked stale, so that the NP queue gives it
  // no release, as if it had been queued at the fall. So is a request from a beat that the
  // receive register held at the fall or took while link_up was low.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hand_np_push    <= '0;
      hand_msi_push   <= '0;
      hand_cplin_push <= 1'b0;
      hand_stale      <= 1'b0;
    end else if (take) begin
      hand_np_push    <= {new_np_push, old_np_push};
      hand_msi_push   <= {new_msi_push, old_msi_push};
      hand_cplin_push <= new_cplin_push;
      hand_stale      <= !link_up || in_stale;
    end else if (hand_room) begin
      hand_np_push    <= '0;
      hand_msi_push   <= '0;
      hand_cplin_push <= 1'b0;
      hand_stale      <= 1'b0;
    end else if (!link_up) begin
      hand_stale <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      hand_np_entry    <= np_load;
      hand_msi_entry   <= msi_load;
      hand_cplin_entry <= cplin_load;
    end
  end

  assign np_push = hand_np_push & {2{hand_room}};
  assign np_entry = hand_np_entry;
  assign np_stale = hand_stale;
  assign msi_push = hand_msi_push & {2{hand_room}};
  assign msi_entry = hand_msi_entry;
  assign cplin_push = hand_cplin_push && hand_room;
  assign cplin_entry = hand_cplin_entry;
  assign idle = (hand_np_push == '0) && (hand_msi_push == '0) && !hand_cplin_push;

  // Track the open TLP
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_wr       <= 1'b0;
      open_td       <= 1'b0;
      open_cls      <= RX_CLS_DROP;
      open_seen_cls <= RX_CLS_DROP;
      open_msi_next <= 1'b0;
      payload_left  <= '0;
    end else if (take) begin
      if (in_sop) begin
        open_wr       <= new_wr && !contained;
        open_td       <= decoded.td;
        open_cls      <= new_cls;
        open_seen_cls <= seen_cls;
        open_msi_next <= first_dw >= BEAT_DWS;
        payload_left  <= decoded.payload_dws - TLP_DW_W'(new_count);
      end else if (in_tlp && !old_end) begin
        open_msi_next <= 1'b0;
        payload_left  <= payload_left - TLP_DW_W'(old_count);
      end
      if (contained) begin
        open_wr <= 1'b0;
      end
    end else if (contained) begin
      open_wr <= 1'b0;
    end
  end

  // Header fields of the open TLP
  always_ff @(posedge clk) begin
    if (take && in_sop) begin
      open_hdr      <= hdr;
      open_np       <= new_np;
      open_msi_addr <= decoded.addr;
      open_msi_data <= payload_dw0;
    end else if (take && in_tlp && open_msi_next) begin
      open_msi_data <= in_data[31:0];
    end
  end

  // Upstream sequence numbers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_seq  <= '0;
      msi_seq <= '0;
    end else if (take) begin
      wr_seq  <= wr_seq + UP_FENCE_W'(in_sop && new_wr && (new_cls == RX_CLS_WRITE));
      msi_seq <= msi_seq + UP_FENCE_W'(old_msi_push) + UP_FENCE_W'(new_msi_push);
    end
  end

  // Beat register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (take) begin
      out_valid <= 1'b1;
    end else if (out_ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      out_beat <= '{
          data: in_data,
          old_wr: in_tlp && open_wr,
          old_count: old_count,
          old_end: old_end,
          new_wr: in_sop && new_wr,
          new_count: new_count,
          new_end: eop_new,
          new_cpl: new_cls == RX_CLS_CPL,
          wr: wr
      };
    end
  end

  // Drop a stale beat's requests without a release
  // A beat taken while link_up is low was received before the fall too, and its drop pulse
  // would meet link_up high again after a one-cycle link down.
  assign drop_take = take && link_up && !in_stale;

  // Release and error pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      np_drop       <= '0;
      err_evt       <= '0;
      err_second    <= '0;
      err_hdr_valid <= 1'b0;
    end else begin
      np_drop <= {1'b0, drop_take && old_np_drop} + {1'b0, drop_take && new_np_drop};
      err_evt <= '0;
      err_second <= '0;
      err_hdr_valid <= 1'b0;
      if (take) begin
        err_evt <= old_evt | new_evt;
        err_evt[ERR_MALFORMED] <= old_malformed || new_malformed;
        err_second <= old_evt & new_evt;
        err_second[ERR_MALFORMED] <= old_malformed && new_malformed;
        err_hdr_valid <= old_malformed || new_malformed || (old_evt != '0) || (new_evt != '0);
      end
    end
  end

  // Report the older TLP's header when both raise an error
  always_ff @(posedge clk) begin
    if (take) begin
      err_hdr <= (old_malformed || (old_evt != '0)) ? open_hdr : hdr;
    end
  end

endmodule
