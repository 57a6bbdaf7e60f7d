// Transmit unit checker

module odr_tx_checker
  import odr_pkg::*;
#(
    parameter int SEQ_W = 5
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          tx_valid,
    input logic                          tx_ready,
    input logic         [    DATA_W-1:0] tx_data,
    input logic                          tx_sop,
    input logic                          tx_sop_pos,
    input logic                          tx_eop,
    input logic         [  DW_IDX_W-1:0] tx_eop_dw,
    input logic                          tx_nullify,
    input logic                          contained,
    input logic                          link_up,
    input logic                          tx_block,
    input credit_stat_t                  credit_p,
    input credit_stat_t                  credit_np,
    input credit_stat_t                  credit_cpl,
    input logic                          p_take,
    input logic                          p_head_valid,
    input logic                          p_head_sop,
    input logic         [ FC_DATA_W-1:0] p_need,
    input logic         [          31:0] p_dw0,
    input logic                          np_take,
    input logic         [ FC_DATA_W-1:0] np_need,
    input logic         [          31:0] np_dw0,
    input logic                          np_push,
    input logic         [     SEQ_W-1:0] np_stamp,
    input logic                          np_reached,
    input logic                          cpl_take,
    input logic         [ FC_DATA_W-1:0] cpl_need,
    input logic         [          31:0] cpl_dw0,
    input logic                          flush_cpl,
    input logic         [     SEQ_W-1:0] tail,
    input logic         [     SEQ_W-1:0] sent,
    input logic                          release_pulse,
    input logic                          np_sent_valid,
    input logic         [           7:0] np_sent_tag,
    input logic                          desc_valid,
    input logic                          desc_ready,
    input logic         [LINE_BYTES-1:0] desc_be,
    input logic                          done
);

  localparam int TOTAL_W = 12;
  localparam int COUNT_W = 16;
  localparam int NP_SLOTS = 8;
  localparam int SLOT_W = $clog2(NP_SLOTS);
  localparam int PERIOD_W = 16;
  localparam int TYPES = 3;

  logic                 beat_taken;
  logic                 in_tlp;
  logic [          2:0] granted_open;
  logic [          2:0] old_left;
  logic [  TOTAL_W-1:0] tlp_total;
  logic [  TOTAL_W-1:0] tlp_sent;
  logic [          1:0] sop_fmt;
  logic [          9:0] sop_length;
  logic [  TOTAL_W-1:0] sop_total;
  logic [  TOTAL_W-1:0] beat_total;
  logic [  TOTAL_W-1:0] beat_base;
  logic [   DATA_W-1:0] above_eop;
  logic [FC_DATA_W-1:0] need_check;
  logic [FC_DATA_W-1:0] np_need_check;
  logic [FC_DATA_W-1:0] cpl_need_check;
  logic                 np_type;
  logic                 np_end;
  logic [          7:0] np_end_tag;
  logic                 flush;
  logic [    SEQ_W-1:0] np_slot_stamp  [NP_SLOTS];
  logic [ NP_SLOTS-1:0] np_slot_seen;
  logic [   SLOT_W-1:0] np_in_slot;
  logic [   SLOT_W-1:0] np_out_slot;
  logic [    SEQ_W-1:0] cpl_stamp;
  logic                 np_ok_stamp;
  logic                 cpl_at_stamp;
  logic                 cpl_seen;
  logic [  COUNT_W-1:0] used_count_q;
  logic [  COUNT_W-1:0] done_count_q;
  logic [  COUNT_W-1:0] tlp_count_q;
  logic [    TYPES-1:0] period_take;
  logic [FC_DATA_W-1:0] period_need    [   TYPES];
  logic [ FC_HDR_W-1:0] used_hdr       [   TYPES];
  logic [FC_DATA_W-1:0] used_data      [   TYPES];
  logic [ PERIOD_W-1:0] taken_hdr_q    [   TYPES];
  logic [ PERIOD_W-1:0] taken_data_q   [   TYPES];
  logic [    TYPES-1:0] period_over;

  // PCIe modular credit test on the reported limit and used counts
  function automatic logic fits(input credit_stat_t stat, input logic [FC_DATA_W-1:0] need);
    logic [ FC_HDR_W-1:0] hdr_gap;
    logic [FC_DATA_W-1:0] data_gap;
    hdr_gap  = stat.hdr_limit - (stat.hdr_used + 1'b1);
    data_gap = stat.data_limit - (stat.data_used + need);
    return stat.init && (stat.hdr_inf || (hdr_gap <= FC_HDR_W'(1 << (FC_HDR_W - 1)))) &&
        (stat.data_inf || (data_gap <= FC_DATA_W'(1 << (FC_DATA_W - 1))));
  endfunction

  // Data credits of a header, where a zero length means 1024 DWs
  function automatic logic [FC_DATA_W-1:0] data_credits(input logic [31:0] dw0);
    logic [TOTAL_W-1:0] length;
    length = (dw0[9:0] == '0) ? TOTAL_W'(1024) : TOTAL_W'(dw0[9:0]);
    return dw0[30] ? FC_DATA_W'((length + TOTAL_W'(3)) >> 2) : '0;
  endfunction

  assign beat_taken = tx_valid && tx_ready;

  // Count TLPs granted and not yet ended, and those of them granted up to a cycle with link_up
  // low, which end in grant order and may end nullified without containment
  always_ff @(posedge clk) begin
    if (!rst_n || (contained && !tx_valid && !in_tlp)) begin
      granted_open <= '0;
      old_left     <= '0;
    end else begin
      granted_open <= granted_open + 3'(p_take || np_take || cpl_take) - 3'(beat_taken && tx_eop);
      if (!link_up) begin
        old_left <= granted_open - 3'(beat_taken && tx_eop);
      end else if (beat_taken && tx_eop && (old_left != '0)) begin
        old_left <= old_left - 1'b1;
      end
    end
  end

  // Decode the TLP size from its first header DW
  always_comb begin
    logic [TOTAL_W-1:0] payload;
    sop_fmt    = tx_data[30:29];
    sop_length = tx_data[9:0];
    payload    = '0;
    if (sop_fmt[1]) begin
      payload = (sop_length == '0) ? TOTAL_W'(1024) : TOTAL_W'(sop_length);
    end
    sop_total = payload + (sop_fmt[0] ? TOTAL_W'(4) : TOTAL_W'(3));
  end

  assign beat_total = tx_sop ? sop_total : tlp_total;
  assign beat_base  = tx_sop ? '0 : tlp_sent;

  // Track the TLP in progress
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_tlp    <= 1'b0;
      tlp_total <= '0;
      tlp_sent  <= '0;
    end else if (beat_taken) begin
      in_tlp    <= !tx_eop;
      tlp_total <= beat_total;
      tlp_sent  <= beat_base + TOTAL_W'(DW_PER_BEAT);
    end
  end

  // Mask of the DWs past the end of the last beat
  always_comb begin
    for (int k = 0; k < DW_PER_BEAT; k++) begin
      above_eop[32*k+:32] = (DW_IDX_W'(k) > tx_eop_dw) ? '1 : '0;
    end
  end

  // Expected data credits of each grant
  assign need_check = data_credits(p_dw0);
  assign np_need_check = data_credits(np_dw0);
  assign cpl_need_check = data_credits(cpl_dw0);

  // Non-posted TLP leaving whole, MRd or configuration type without data or CfgWr0
  assign np_type = (tx_data[28:24] == TYPE_CFG0) || ((tx_data[28:24] == TYPE_MEM) && !tx_data[30]);
  assign np_end = beat_taken && tx_sop && tx_eop && !tx_nullify && np_type;

  always_ff @(posedge clk) begin
    np_end_tag <= tx_data[47:40];
  end

  // Stamp compare, made here from the sequence counters
  function automatic logic at_stamp(input logic [SEQ_W-1:0] stamp, input logic [SEQ_W-1:0] now);
    logic [SEQ_W-1:0] ahead;
    ahead = now - stamp;
    return !ahead[SEQ_W-1];
  endfunction

  assign flush = contained || release_pulse;

  // Follow every accepted request, because sent can run far past an old stamp while it waits
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      np_in_slot   <= '0;
      np_out_slot  <= '0;
      np_slot_seen <= '0;
    end else begin
      for (int i = 0; i < NP_SLOTS; i++) begin
        if (np_push && (np_in_slot == SLOT_W'(i))) begin
          np_slot_stamp[i] <= np_stamp;
          np_slot_seen[i]  <= np_reached || at_stamp(np_stamp, sent);
        end else if (at_stamp(np_slot_stamp[i], sent)) begin
          np_slot_seen[i] <= 1'b1;
        end
      end
      np_in_slot  <= np_in_slot + SLOT_W'(np_push);
      np_out_slot <= np_out_slot + SLOT_W'(np_take);
    end
  end

  assign np_ok_stamp  = np_slot_seen[np_out_slot] || at_stamp(np_slot_stamp[np_out_slot], sent);

  // Stamp of the completion at the head, taken with its flush pulse
  assign cpl_at_stamp = at_stamp(cpl_stamp, sent);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_seen <= 1'b0;
    end else if (flush_cpl) begin
      cpl_stamp <= tail;
      cpl_seen  <= at_stamp(tail, sent);
    end else begin
      cpl_seen <= cpl_seen || cpl_at_stamp;
    end
  end

  // Count lines with bytes, done pulses and finished TLPs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_count_q <= '0;
      done_count_q <= '0;
      tlp_count_q  <= '0;
    end else begin
      used_count_q <= used_count_q + COUNT_W'(desc_valid && desc_ready && (desc_be != '0));
      done_count_q <= done_count_q + COUNT_W'(done);
      tlp_count_q  <= tlp_count_q + COUNT_W'(beat_taken && tx_eop);
    end
  end

  // Credits taken in this link period, saturated, since the counters clear while link_up is low
  assign period_take = {cpl_take, np_take, p_take};
  assign period_need = '{p_need, np_need, cpl_need};
  assign used_hdr    = '{credit_p.hdr_used, credit_np.hdr_used, credit_cpl.hdr_used};
  assign used_data   = '{credit_p.data_used, credit_np.data_used, credit_cpl.data_used};

  always_ff @(posedge clk) begin
    if (!rst_n || !link_up) begin
      taken_hdr_q  <= '{default: '0};
      taken_data_q <= '{default: '0};
    end else begin
      for (int k = 0; k < TYPES; k++) begin
        if (period_take[k] && (taken_hdr_q[k] != '1)) begin
          taken_hdr_q[k] <= taken_hdr_q[k] + 1'b1;
        end
        if (period_take[k]) begin
          taken_data_q[k] <= (taken_data_q[k] > ~PERIOD_W'(period_need[k])) ? '1 :
              taken_data_q[k] + PERIOD_W'(period_need[k]);
        end
      end
    end
  end

  // A consumed count below zero reads as more returned than taken in the period
  always_comb begin
    for (int k = 0; k < TYPES; k++) begin
      logic [ FC_HDR_W-1:0] hdr_back;
      logic [FC_DATA_W-1:0] data_back;
      hdr_back = FC_HDR_W'(taken_hdr_q[k]) - used_hdr[k];
      data_back = FC_DATA_W'(taken_data_q[k]) - used_data[k];
      period_over[k] = (PERIOD_W'(hdr_back) > taken_hdr_q[k]) ||
          (PERIOD_W'(data_back) > taken_data_q[k]);
    end
  end

  // Handshake, where containment may raise eop and nullify on a waiting beat
  a_tx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && !tx_ready |=> tx_valid && $stable(
      tx_data
  ) && $stable(
      tx_sop
  ) && $stable(
      tx_eop_dw
  ) && $stable(
      tx_sop_pos
  ))
  else $error("odr_tx: tx beat changed or withdrawn before ready");
  c_tx_hold :
  cover property (@(posedge clk) disable iff (!rst_n) tx_valid && !tx_ready);

  a_tx_raise :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid && !tx_ready |=> ($stable(
      tx_eop
  ) && $stable(
      tx_nullify
  )) || ($past(
      contained || !link_up
  ) && tx_eop && tx_nullify))
  else $error("odr_tx: eop or nullify changed on a waiting beat outside containment");
  c_tx_raise :
  cover property (@(posedge clk) disable iff (!rst_n) tx_valid && !tx_ready ##1 tx_valid && $rose(
      tx_nullify
  ));

  // Nullify only comes from containment, or ends a TLP granted up to a cycle with link_up low
  a_tx_nullify :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid && tx_nullify |-> tx_eop && (
      old_left != '0 || $past(
      contained
  ) || $past(
      tx_valid && tx_nullify
  )))
  else $error("odr_tx: nullify outside containment or on a beat without eop");
  c_tx_nullify :
  cover property (@(posedge clk) disable iff (!rst_n) beat_taken && tx_nullify && !tx_sop);

  // No TLP starts while the stream is blocked, and every beat there ends its TLP nullified
  a_tx_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_block && tx_valid |-> tx_eop && tx_nullify)
  else $error("odr_tx: beat on the stream while blocked without eop and nullify");
  c_tx_block :
  cover property (@(posedge clk) disable iff (!rst_n) tx_block && beat_taken);

  a_tx_block_start :
  assert property (@(posedge clk) disable iff (!rst_n) tx_block && tx_valid && tx_sop |-> $past(
      tx_valid && !tx_ready
  ))
  else $error("odr_tx: TLP started while the stream is blocked");
  c_tx_block_start :
  cover property (@(posedge clk) disable iff (!rst_n) tx_block && beat_taken && tx_sop);

  // TLP boundaries
  a_tx_sop_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && !in_tlp |-> tx_sop && !tx_sop_pos)
  else $error("odr_tx: beat outside a TLP without sop at DW0");
  c_tx_sop_start :
  cover property (@(posedge clk) disable iff (!rst_n) beat_taken && tx_sop);

  a_tx_sop_inside :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid && in_tlp |-> !tx_sop)
  else $error("odr_tx: sop before eop closed the previous TLP");
  c_tx_sop_inside :
  cover property (@(posedge clk) disable iff (!rst_n) beat_taken && in_tlp && tx_eop);

  a_tx_eop_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && tx_eop |-> (tx_data & above_eop) == '0)
  else $error("odr_tx: DWs above eop_dw are not zero");
  c_tx_eop_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
      beat_taken && tx_eop && (tx_eop_dw != DW_IDX_W'(DW_PER_BEAT - 1)));

  // Length field against the beats sent, for every TLP that is not cut short
  a_tx_len_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && tx_eop && !tx_nullify |-> beat_base + TOTAL_W'(tx_eop_dw) + 1'b1 == beat_total)
  else $error("odr_tx: TLP ends at a DW other than its length gives");
  c_tx_len_end :
  cover property (@(posedge clk) disable iff (!rst_n) beat_taken && tx_eop && !tx_sop);

  a_tx_len_more :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && !tx_eop |-> beat_base + TOTAL_W'(DW_PER_BEAT) < beat_total)
  else $error("odr_tx: TLP runs past its length without eop");
  c_tx_len_more :
  cover property (@(posedge clk) disable iff (!rst_n) beat_taken && !tx_eop);

  // Credits of each type
  a_tx_credit :
  assert property (@(posedge clk) disable iff (!rst_n) p_take |-> fits(credit_p, need_check))
  else $error("odr_tx: posted TLP started without credits");
  c_tx_credit :
  cover property (@(posedge clk) disable iff (!rst_n) p_take && !credit_p.data_inf);

  // Take posted credit once per TLP, on its formed first beat
  a_tx_take_sop :
  assert property (@(posedge clk) disable iff (!rst_n) p_take |-> p_head_valid && p_head_sop)
  else $error("odr_tx: posted credit taken without a first beat at the head");
  c_tx_take_sop :
  cover property (@(posedge clk) disable iff (!rst_n) p_head_valid && p_head_sop && !p_take);

  a_tx_need :
  assert property (@(posedge clk) disable iff (!rst_n) p_take |-> p_need == need_check)
  else $error("odr_tx: posted data credits differ from the TLP length");
  c_tx_need :
  cover property (@(posedge clk) disable iff (!rst_n) p_take && (need_check > FC_DATA_W'(1)));

  a_tx_np_credit :
  assert property (@(posedge clk) disable iff (!rst_n) np_take |-> fits(
      credit_np, np_need_check
  ) && (np_need == np_need_check))
  else $error("odr_tx: non-posted TLP granted without credits");
  c_tx_np_credit :
  cover property (@(posedge clk) disable iff (!rst_n)
      np_take && !credit_np.hdr_inf && (np_need_check != '0));

  a_tx_cpl_credit :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_take |-> fits(
      credit_cpl, cpl_need_check
  ) && (cpl_need == cpl_need_check))
  else $error("odr_tx: completion granted without credits");
  c_tx_cpl_credit :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_take && !credit_cpl.data_inf && (cpl_need_check > FC_DATA_W'(1)));

  // Returned credits of each type stay within the credits taken since link_up last rose
  a_tx_credit_period :
  assert property (@(posedge clk) disable iff (!rst_n) period_over == '0)
  else
    $error("odr_tx: consumed credits of type mask %b below zero for the link period", period_over);
  c_tx_credit_period :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(link_up) && tx_valid && tx_nullify);

  // Stamps of non-posted requests and completions
  a_tx_np_stamp :
  assert property (@(posedge clk) disable iff (!rst_n) np_take |-> np_ok_stamp)
  else $error("odr_tx: non-posted request granted before sent reached its stamp");
  c_tx_np_stamp :
  cover property (@(posedge clk) disable iff (!rst_n)
      np_take && (sent != np_slot_stamp[np_out_slot]));

  a_tx_cpl_stamp :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_take |-> cpl_seen)
  else $error("odr_tx: completion granted before sent reached its stamp");
  c_tx_cpl_stamp :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_take && (sent != cpl_stamp));

  a_tx_cpl_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush_cpl |-> !flush)
  else $error("odr_tx: completion flush pulse while contained");
  c_tx_cpl_flush :
  cover property (@(posedge clk) disable iff (!rst_n) flush_cpl && (tail != sent));

  // Tag release after a whole non-posted TLP
  a_tx_np_sent :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> np_sent_valid == $past(np_end))
  else $error("odr_tx: sent pulse differs from the non-posted TLPs that left");
  c_tx_np_sent :
  cover property (@(posedge clk) disable iff (!rst_n) np_sent_valid);

  a_tx_np_tag :
  assert property (@(posedge clk) disable iff (!rst_n) np_sent_valid |-> np_sent_tag == np_end_tag)
  else $error("odr_tx: sent tag differs from the tag of the TLP");
  c_tx_np_tag :
  cover property (@(posedge clk) disable iff (!rst_n) np_sent_valid && (np_sent_tag != '0));

  // Line completions
  a_tx_done_line :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> used_count_q != done_count_q)
  else $error("odr_tx: done pulse with every line already reported");
  c_tx_done_line :
  cover property (@(posedge clk) disable iff (!rst_n) done && $past(done));

  a_tx_done_tlp :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> tlp_count_q != '0)
  else $error("odr_tx: done pulse before any TLP has ended");
  c_tx_done_tlp :
  cover property (@(posedge clk) disable iff (!rst_n) done && !tx_valid);

endmodule

bind odr_tx odr_tx_checker #(
    .SEQ_W(SEQ_W)
) u_odr_tx_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .tx_valid     (tx.valid),
    .tx_ready     (tx.ready),
    .tx_data      (tx.data),
    .tx_sop       (tx.sop),
    .tx_sop_pos   (tx.sop_pos),
    .tx_eop       (tx.eop),
    .tx_eop_dw    (tx.eop_dw),
    .tx_nullify   (tx.nullify),
    .contained    (ctl.contained),
    .link_up      (link_up),
    .tx_block     (ctl.tx_block),
    .credit_p     (credit_p),
    .credit_np    (credit_np),
    .credit_cpl   (credit_cpl),
    .p_take       (p_take),
    .p_head_valid (beat_valid),
    .p_head_sop   (beat.sop),
    .p_need       (p_need),
    .p_dw0        (beat.data[31:0]),
    .np_take      (np_take),
    .np_need      (np_need),
    .np_dw0       (np_beat.data[31:0]),
    .np_push      (np.valid && np.ready && !ctl.contained && !ctl.release_pulse),
    .np_stamp     (np.stamp),
    .np_reached   (np.reached),
    .cpl_take     (cpl_take),
    .cpl_need     (cpl_need),
    .cpl_dw0      (cpl.data[31:0]),
    .flush_cpl    (seq.flush_cpl),
    .tail         (seq.tail),
    .sent         (seq.sent),
    .release_pulse(ctl.release_pulse),
    .np_sent_valid(np.sent_valid),
    .np_sent_tag  (np.sent_tag),
    .desc_valid   (line.desc_valid),
    .desc_ready   (line.desc_ready),
    .desc_be      (line.desc_be),
    .done         (line.done)
);
