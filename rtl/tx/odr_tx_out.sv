// Transmit arbiter and output stage

module odr_tx_out
  import odr_pkg::*;
  import odr_tx_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   contained,
    input  logic                                   link_up,
    input  logic                                   p_valid,
    output logic                                   p_ready,
    input  tx_beat_t                               p_beat,
    input  logic                                   p_ok,
    output logic                                   p_take,
    output logic                                   p_waiting,
    input  logic                                   np_valid,
    output logic                                   np_take,
    input  tx_beat_t                               np_beat,
    input  logic                                   cpl_req,
    output logic                                   cpl_take,
    input  logic                                   cpl_valid,
    output logic                                   cpl_ready,
    input  tx_beat_t                               cpl_beat,
    input  logic     [ SOURCES-1:0]                consume,
    input  logic     [ SOURCES-1:0][FC_DATA_W-1:0] consume_data,
    output logic     [ SOURCES-1:0][ FC_HDR_W-1:0] refund_hdr,
    output logic     [ SOURCES-1:0][FC_DATA_W-1:0] refund_data,
    output logic                                   tx_valid,
    input  logic                                   tx_ready,
    output logic     [  DATA_W-1:0]                tx_data,
    output logic                                   tx_sop,
    output logic                                   tx_eop,
    output logic     [DW_IDX_W-1:0]                tx_eop_dw,
    output logic                                   tx_nullify,
    output logic                                   done,
    output tx_evt_t                                evt,
    output logic                                   np_sent_valid,
    output logic     [         7:0]                np_sent_tag,
    output logic                                   idle
);

  // A TLP finishes at most 64 lines and the buffer supplies at most one line per cycle, so the
  // count of lines waiting to be reported stays far below 256.
  localparam int BACKLOG_W = 8;
  localparam int SRC_W = $bits(tx_src_e);

  logic                                      head_valid;
  logic                                      head_ready;
  tx_beat_t                                  head;

  logic     [    SOURCES-1:0]                start_req;
  logic     [    SOURCES-1:0]                start_grant;
  logic     [      SRC_W-1:0]                start_idx;
  logic                                      lock;
  tx_src_e                                   lock_src;
  tx_src_e                                   sel;
  logic                                      in_valid;
  logic                                      in_ready;
  logic                                      accept;
  tx_beat_t                                  in_beat;

  logic                                      out_valid;
  tx_beat_t                                  out;
  logic                                      out_nullify;
  logic                                      skid_valid;
  tx_beat_t                                  skid;
  tx_beat_t                                  end_beat;
  logic                                      taken;

  logic                                      on_tlp;
  tx_src_e                                   tlp_src;
  logic     [  FC_DATA_W-1:0]                tlp_need;
  tx_src_e                                   end_src;
  logic     [  FC_DATA_W-1:0]                end_need;
  logic                                      end_cut;
  logic                                      end_ok;
  logic                                      end_null;
  logic                                      end_old;
  logic                                      keep;
  logic                                      out_old;
  logic                                      skid_old;
  logic                                      tlp_old;

  logic     [    SOURCES-1:0]                consume_q;
  logic     [    SOURCES-1:0][FC_DATA_W-1:0] consume_data_q;
  logic     [    SOURCES-1:0][ FC_HDR_W-1:0] held_hdr;
  logic     [    SOURCES-1:0][FC_DATA_W-1:0] held_data;
  logic     [    SOURCES-1:0][ FC_HDR_W-1:0] held_hdr_next;
  logic     [    SOURCES-1:0][FC_DATA_W-1:0] held_data_next;
  logic     [    SOURCES-1:0][ FC_HDR_W-1:0] return_hdr;
  logic     [    SOURCES-1:0][FC_DATA_W-1:0] return_data;
  logic                                      ret_contained;
  logic     [    SOURCES-1:0][ FC_HDR_W-1:0] ret_held_hdr;
  logic     [    SOURCES-1:0][FC_DATA_W-1:0] ret_held_data;
  logic     [    SOURCES-1:0]                ret_kept;
  logic     [    SOURCES-1:0]                ret_end;
  logic     [  FC_DATA_W-1:0]                ret_kept_need;
  logic     [  FC_DATA_W-1:0]                ret_end_need;

  logic     [  BACKLOG_W-1:0]                done_backlog;
  logic     [RUN_LINES_W-1:0]                done_arrive;

  // Posted TLPs arrive formed and are tested for credit here
  assign head_valid = p_valid;
  assign head = p_beat;
  assign p_ready = head_ready;
  assign p_waiting = head_valid;

  // Pick the source of the next TLP round robin among those ready to start
  assign start_req = lock ? '0 :
      {cpl_req && cpl_valid && cpl_beat.sop, np_valid, head_valid && head.sop && p_ok};

  odr_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (start_req),
      .advance  (accept && !lock),
      .grant    (start_grant),
      .grant_idx(start_idx)
  );

  // Keep the source until its TLP has passed
  assign sel = lock ? lock_src : tx_src_e'(start_idx);

  always_comb begin
    case (sel)
      SRC_NP: begin
        in_valid = !lock && start_grant[SRC_NP];
        in_beat  = np_beat;
      end
      SRC_CPL: begin
        in_valid = lock ? cpl_valid : start_grant[SRC_CPL];
        in_beat  = cpl_beat;
      end
      default: begin
        in_valid = lock ? head_valid : start_grant[SRC_P];
        in_beat  = head;
      end
    endcase
  end

  assign in_ready   = !skid_valid && !contained;
  assign accept     = in_valid && in_ready;
  assign head_ready = in_ready && (sel == SRC_P) && (lock || start_grant[SRC_P]);
  assign p_take     = in_ready && !lock && start_grant[SRC_P];
  assign np_take    = in_ready && !lock && start_grant[SRC_NP];
  assign cpl_ready  = in_ready && (sel == SRC_CPL) && (lock || start_grant[SRC_CPL]);
  assign cpl_take   = cpl_ready && !lock;

  always_ff @(posedge clk) begin
    if (!rst_n || contained) begin
      lock     <= 1'b0;
      lock_src <= SRC_P;
    end else if (accept) begin
      lock     <= !in_beat.eop;
      lock_src <= sel;
    end
  end

  // End beat for a TLP cut short by containment
  always_comb begin
    end_beat        = '0;
    end_beat.eop    = 1'b1;
    end_beat.eop_dw = '0;
    end_beat.src    = tlp_src;
  end

  // Output register and overflow slot. In containment the slot is dropped, a waiting beat gets
  // eop and nullify in place, and a TLP already on the stream is ended by an empty beat.
  assign taken = out_valid && tx_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid   <= 1'b0;
      out_nullify <= 1'b0;
      skid_valid  <= 1'b0;
    end else if (contained) begin
      skid_valid <= 1'b0;
      if (out_valid && !tx_ready) begin
        out_nullify <= 1'b1;
      end else begin
        out_valid   <= (taken && !out.eop) || (!out_valid && on_tlp);
        out_nullify <= 1'b1;
      end
    end else if (!out_valid || tx_ready) begin
      out_valid   <= skid_valid || accept;
      out_nullify <= 1'b0;
      skid_valid  <= 1'b0;
    end else if (accept) begin
      skid_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (contained) begin
      if (out_valid && !tx_ready) begin
        out.eop <= 1'b1;
      end else begin
        out <= end_beat;
      end
    end else if (!out_valid || tx_ready) begin
      out <= skid_valid ? skid : in_beat;
    end
    if (!contained && accept && out_valid && !tx_ready) begin
      skid <= in_beat;
    end
  end

  // Qualify the flags with valid, so that they are known from reset on. The beat register
  // itself is not reset.
  assign tx_valid   = out_valid;
  assign tx_data    = out.data;
  assign tx_sop     = out_valid && out.sop;
  assign tx_eop     = out_valid && out.eop;
  assign tx_eop_dw  = out.eop_dw;
  assign tx_nullify = end_cut;

  // Follow the TLP on the stream
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      on_tlp <= 1'b0;
    end else if (taken) begin
      on_tlp <= !out.eop;
    end
  end

  always_ff @(posedge clk) begin
    if (taken && out.sop) begin
      tlp_src  <= out.src;
      tlp_need <= out.need;
    end
  end

  assign end_src  = out.sop ? out.src : tlp_src;
  assign end_need = out.sop ? out.need : tlp_need;
  // End a TLP of a link period that has ended with nullify
  // A TLP granted up to a cycle with link_up low can reach its last beat before containment
  // has cut it, and the link partner must not receive it whole in the next period.
  assign end_cut  = out_nullify || (out_valid && out.eop && end_old);
  assign end_ok   = taken && out.eop && !end_cut;
  assign end_null = taken && out.eop && end_cut;
  assign end_old  = out.sop ? out_old : tlp_old;

  // Mark the TLPs granted up to a cycle with link_up low. The counters clear their consumed
  // counts in every such cycle, so these TLPs must never return credits to the next link period.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_old  <= 1'b0;
      skid_old <= 1'b0;
      tlp_old  <= 1'b0;
    end else if (!link_up) begin
      out_old  <= 1'b1;
      skid_old <= 1'b1;
      tlp_old  <= 1'b1;
    end else begin
      if (!contained && (!out_valid || tx_ready)) begin
        out_old <= skid_valid && skid_old;
      end
      if (!contained && accept && out_valid && !tx_ready) begin
        skid_old <= 1'b0;
      end
      if (taken && out.sop) begin
        tlp_old <= out_old;
      end
    end
  end

  // Credits of granted TLPs that have not started on the stream. A beat that waits with sop is
  // kept, because it still starts and then returns its credits as a nullified TLP.
  assign keep = out_valid && out.sop && !tx_ready && !out_old;

  // Count a grant into the held credits a cycle later, because the grant comes at the end of
  // the arbiter. No grant is made in containment, so a grant of the cycle before still counts.
  always_ff @(posedge clk) begin
    if (!rst_n || !link_up) begin
      consume_q <= '0;
    end else begin
      consume_q <= consume;
    end
  end

  always_ff @(posedge clk) begin
    consume_data_q <= consume_data;
  end

  // The stream handshake arrives late, so each source's held count is worked out for every
  // pair of grant and start and selected by them at the end.
  always_comb begin
    for (int t = 0; t < SOURCES; t++) begin
      logic                 started;
      logic [ FC_HDR_W-1:0] hdr_up;
      logic [ FC_HDR_W-1:0] hdr_down;
      logic [FC_DATA_W-1:0] data_up;
      logic [FC_DATA_W-1:0] data_down;
      logic [FC_DATA_W-1:0] data_swap;
      logic [          1:0] step;
      started   = taken && out.sop && !out_old && (out.src == tx_src_e'(t));
      hdr_up    = held_hdr[t] + 1'b1;
      hdr_down  = held_hdr[t] - 1'b1;
      data_up   = held_data[t] + consume_data_q[t];
      data_down = held_data[t] - out.need;
      data_swap = held_data[t] + consume_data_q[t] - out.need;
      step      = {consume_q[t], started};
      case (step)
        2'b10:   held_hdr_next[t] = hdr_up;
        2'b01:   held_hdr_next[t] = hdr_down;
        default: held_hdr_next[t] = held_hdr[t];
      endcase
      case (step)
        2'b11:   held_data_next[t] = data_swap;
        2'b10:   held_data_next[t] = data_up;
        2'b01:   held_data_next[t] = data_down;
        default: held_data_next[t] = held_data[t];
      endcase
    end
  end

  // In containment the held credits return, but for those of a kept beat, and a nullified TLP
  // returns its own at its end. The terms are registered and summed in the next cycle, which
  // returns the credits one cycle later and keeps the sums off the grant and handshake paths.
  // Credits of the link period that link_up ends are dropped at both steps, so none reaches the
  // counters in the next period.
  always_ff @(posedge clk) begin
    if (!rst_n || !link_up) begin
      held_hdr      <= '0;
      held_data     <= '0;
      ret_contained <= 1'b0;
      ret_kept      <= '0;
      ret_end       <= '0;
    end else begin
      ret_contained <= contained;
      for (int t = 0; t < SOURCES; t++) begin
        ret_kept[t] <= keep && (out.src == tx_src_e'(t));
        ret_end[t]  <= end_null && !end_old && (end_src == tx_src_e'(t));
        if (contained) begin
          held_hdr[t]  <= FC_HDR_W'(keep && (out.src == tx_src_e'(t)));
          held_data[t] <= (keep && (out.src == tx_src_e'(t))) ? out.need : '0;
        end else begin
          held_hdr[t]  <= held_hdr_next[t];
          held_data[t] <= held_data_next[t];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    ret_held_hdr  <= held_hdr_next;
    ret_held_data <= held_data_next;
    ret_kept_need <= out.need;
    ret_end_need  <= end_need;
  end

  always_comb begin
    for (int t = 0; t < SOURCES; t++) begin
      return_hdr[t]  = '0;
      return_data[t] = '0;
      if (ret_contained) begin
        return_hdr[t]  = ret_held_hdr[t] - FC_HDR_W'(ret_kept[t]);
        return_data[t] = ret_held_data[t] - (ret_kept[t] ? ret_kept_need : '0);
      end
      if (ret_end[t]) begin
        return_hdr[t]  = return_hdr[t] + 1'b1;
        return_data[t] = return_data[t] + ret_end_need;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !link_up) begin
      refund_hdr  <= '0;
      refund_data <= '0;
    end else begin
      refund_hdr  <= return_hdr;
      refund_data <= return_data;
    end
  end

  // Report finished lines one per cycle
  assign done_arrive = end_ok ? out.lines : '0;
  assign done        = (done_backlog != '0) && !contained;

  always_ff @(posedge clk) begin
    if (!rst_n || contained) begin
      done_backlog <= '0;
    end else begin
      done_backlog <= done_backlog + BACKLOG_W'(done_arrive) - BACKLOG_W'(done);
    end
  end

  // Count TLPs and release tags as the end beat leaves without nullify
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt           <= '0;
      np_sent_valid <= 1'b0;
      np_sent_tag   <= '0;
    end else begin
      evt           <= end_ok ? out.evt : '0;
      np_sent_valid <= end_ok && (out.src == SRC_NP);
      np_sent_tag   <= out.tag;
    end
  end

  assign idle = !head_valid && !out_valid && !skid_valid && !on_tlp && !lock &&
      (done_backlog == '0);

endmodule
