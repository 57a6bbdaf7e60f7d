// Transmit unit checker

module odr_tx_checker
  import odr_pkg::*;
(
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
    input credit_stat_t                  credit_p,
    input logic                          p_take,
    input logic         [ FC_DATA_W-1:0] p_need,
    input logic         [          10:0] p_len,
    input logic                          desc_valid,
    input logic                          desc_ready,
    input logic         [LINE_BYTES-1:0] desc_be,
    input logic                          done
);

  localparam int TOTAL_W = 12;
  localparam int COUNT_W = 16;

  logic                 beat_taken;
  logic                 in_tlp;
  logic [  TOTAL_W-1:0] tlp_total;
  logic [  TOTAL_W-1:0] tlp_sent;
  logic [          1:0] sop_fmt;
  logic [          9:0] sop_length;
  logic [  TOTAL_W-1:0] sop_total;
  logic [  TOTAL_W-1:0] beat_total;
  logic [  TOTAL_W-1:0] beat_base;
  logic [   DATA_W-1:0] above_eop;
  logic [ FC_HDR_W-1:0] hdr_gap;
  logic [FC_DATA_W-1:0] data_gap;
  logic [FC_DATA_W-1:0] need_check;
  logic                 credit_fits;
  logic [  COUNT_W-1:0] used_count_q;
  logic [  COUNT_W-1:0] done_count_q;
  logic [  COUNT_W-1:0] tlp_count_q;

  assign beat_taken = tx_valid && tx_ready;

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

  // Recompute the posted credit test from the counters
  assign need_check = FC_DATA_W'((p_len + 11'd3) >> 2);
  assign hdr_gap = credit_p.hdr_limit - (credit_p.hdr_used + 1'b1);
  assign data_gap = credit_p.data_limit - (credit_p.data_used + need_check);
  assign credit_fits = credit_p.init &&
      (credit_p.hdr_inf || (hdr_gap <= FC_HDR_W'(1 << (FC_HDR_W - 1)))) &&
      (credit_p.data_inf || (data_gap <= FC_DATA_W'(1 << (FC_DATA_W - 1))));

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

  // Handshake
  a_tx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && !tx_ready |=> tx_valid && $stable(
      tx_data
  ) && $stable(
      tx_sop
  ) && $stable(
      tx_eop
  ) && $stable(
      tx_eop_dw
  ) && $stable(
      tx_nullify
  ) && $stable(
      tx_sop_pos
  ))
  else $error("odr_tx: tx beat changed or withdrawn before ready");
  c_tx_hold :
  cover property (@(posedge clk) disable iff (!rst_n) tx_valid && !tx_ready);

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

  // Length field against the beats sent
  a_tx_len_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && tx_eop |-> beat_base + TOTAL_W'(tx_eop_dw) + 1'b1 == beat_total)
  else $error("odr_tx: TLP ends at a DW other than its length gives");
  c_tx_len_end :
  cover property (@(posedge clk) disable iff (!rst_n) beat_taken && tx_eop && !tx_sop);

  a_tx_len_more :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && !tx_eop |-> beat_base + TOTAL_W'(DW_PER_BEAT) < beat_total)
  else $error("odr_tx: TLP runs past its length without eop");
  c_tx_len_more :
  cover property (@(posedge clk) disable iff (!rst_n) beat_taken && !tx_eop);

  // Posted credits
  a_tx_credit :
  assert property (@(posedge clk) disable iff (!rst_n) p_take |-> credit_fits)
  else $error("odr_tx: posted TLP started without credits");
  c_tx_credit :
  cover property (@(posedge clk) disable iff (!rst_n) p_take && !credit_p.data_inf);

  a_tx_need :
  assert property (@(posedge clk) disable iff (!rst_n) p_take |-> p_need == need_check)
  else $error("odr_tx: posted data credits differ from the TLP length");
  c_tx_need :
  cover property (@(posedge clk) disable iff (!rst_n) p_take && (p_len > 11'd4));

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

bind odr_tx odr_tx_checker u_odr_tx_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .tx_valid  (tx.valid),
    .tx_ready  (tx.ready),
    .tx_data   (tx.data),
    .tx_sop    (tx.sop),
    .tx_sop_pos(tx.sop_pos),
    .tx_eop    (tx.eop),
    .tx_eop_dw (tx.eop_dw),
    .tx_nullify(tx.nullify),
    .credit_p  (credit_p),
    .p_take    (p_take),
    .p_need    (p_need),
    .p_len     (p_req.len),
    .desc_valid(line.desc_valid),
    .desc_ready(line.desc_ready),
    .desc_be   (line.desc_be),
    .done      (line.done)
);
