// Receive error screen

module odr_rx_screen
  import odr_pkg::*;
  import odr_rx_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [          2:0] mps,
    input  logic                 contained,
    input  logic                 in_take,
    // Only the header DWs at the two start positions are decoded here.
    // verilator lint_off UNUSEDSIGNAL
    input  logic [   DATA_W-1:0] in_data,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                 in_sop,
    input  logic                 in_sop_pos,
    input  logic                 in_eop,
    input  logic [ DW_IDX_W-1:0] in_eop_dw,
    output logic [ERR_TYPES-1:0] detect
);

  localparam logic [BEAT_DW_W-1:0] BEAT_DWS = BEAT_DW_W'(DW_PER_BEAT);
  localparam int SLACK_W = BEAT_DW_W + 1;

  // Open TLP
  logic                         in_tlp;
  rx_cls_e                      open_cls;
  logic         [ TLP_DW_W-1:0] dws_left;

  // Beat framing
  logic                         eop_new;
  logic                         eop_old;
  logic                         old_end;
  logic         [BEAT_DW_W-1:0] old_dws;
  logic                         old_length_bad;
  rx_cls_e                      old_cls;
  logic                         old_malformed;
  logic         [ERR_TYPES-1:0] old_evt;

  // TLP starting in this beat
  logic         [     4*32-1:0] hdr;
  // The address, byte enables and totals of the decode are not needed here.
  // verilator lint_off UNUSEDSIGNAL
  rx_hdr_t                      decoded;
  // verilator lint_on UNUSEDSIGNAL
  rx_cls_e                      new_cls;
  logic         [BEAT_DW_W-1:0] start_dw;
  logic         [BEAT_DW_W-1:0] new_dws;
  logic         [  SLACK_W-1:0] new_slack;
  logic         [ TLP_DW_W+1:0] new_left;
  logic                         new_length_bad;
  logic                         new_malformed;
  logic         [ERR_TYPES-1:0] new_evt;

  // Frame the beat as the parser does
  assign eop_new = in_sop && in_eop && (!in_sop_pos || (in_eop_dw >= DW_IDX_W'(HALF_BEAT_DWS)));
  assign eop_old = in_eop && !eop_new;
  assign old_end = in_tlp && (eop_old || in_sop);

  always_comb begin
    if (!in_tlp) begin
      old_dws = '0;
    end else if (eop_old) begin
      old_dws = BEAT_DW_W'(in_eop_dw) + 1'b1;
    end else if (in_sop) begin
      old_dws = in_sop_pos ? BEAT_DW_W'(HALF_BEAT_DWS) : '0;
    end else begin
      old_dws = BEAT_DWS;
    end
  end

  // Settle the old TLP at its end
  assign old_length_bad = old_end && (TLP_DW_W'(old_dws) != dws_left);
  assign old_cls = contained ? RX_CLS_DROP : open_cls;
  assign old_malformed = old_end && old_length_bad && (old_cls != RX_CLS_DROP) &&
      (old_cls != RX_CLS_BAD);
  assign old_evt = (old_end && !old_length_bad) ? rx_cls_events(old_cls) : '0;

  // Decode the header at the start position
  assign hdr = in_sop_pos ? in_data[DATA_W-1-:4*32] : in_data[4*32-1:0];

  odr_rx_hdr u_hdr (
      .hdr     (hdr),
      .mps     (mps),
      .msi_en  (1'b0),
      .msi_base('0),
      .msi_mask('0),
      .decoded (decoded)
  );

  assign new_cls = contained ? RX_CLS_DROP : rx_classify(decoded);

  // Compare the new TLP's length in this beat
  // The DWs past the header and digest are compared with the payload length directly, so that
  // the decision does not wait for the sum of header, payload and digest. The trigger takes it
  // in the cycle of the beat at the port's input.
  assign start_dw = in_sop_pos ? BEAT_DW_W'(HALF_BEAT_DWS) : '0;
  assign new_dws = (eop_new ? BEAT_DW_W'(in_eop_dw) + 1'b1 : BEAT_DWS) - start_dw;
  assign new_slack = SLACK_W'(new_dws) - (decoded.hdr_4dw ? SLACK_W'(4) : SLACK_W'(3)) -
      SLACK_W'(decoded.td);
  assign new_length_bad = eop_new && (new_slack[SLACK_W-1] ||
      (decoded.payload_dws != TLP_DW_W'(new_slack[SLACK_W-2:0])));
  assign new_malformed = in_sop && ((new_cls == RX_CLS_BAD) || (new_length_bad &&
      (new_cls != RX_CLS_DROP)));
  assign new_evt = (in_sop && eop_new && !new_length_bad) ? rx_cls_events(new_cls) : '0;

  // DWs of the new TLP after this beat, the payload less the signed slack
  assign new_left = (TLP_DW_W + 2)'(decoded.payload_dws) - {{(TLP_DW_W + 2 - SLACK_W) {
      new_slack[SLACK_W-1]}}, new_slack};

  // Track the open TLP
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_tlp   <= 1'b0;
      open_cls <= RX_CLS_DROP;
      dws_left <= '0;
    end else if (in_take) begin
      if (in_sop) begin
        in_tlp   <= !eop_new;
        open_cls <= new_cls;
        dws_left <= new_left[TLP_DW_W+1] ? '0 : new_left[TLP_DW_W-1:0];
      end else if (old_end) begin
        in_tlp <= 1'b0;
      end else if (in_tlp) begin
        dws_left <= (dws_left > TLP_DW_W'(BEAT_DWS)) ? dws_left - TLP_DW_W'(BEAT_DWS) : '0;
      end
    end
  end

  // Raise the codes of this beat
  always_comb begin
    detect = '0;
    if (in_take) begin
      detect = old_evt | new_evt;
      detect[ERR_MALFORMED] = old_malformed || new_malformed;
    end
  end

endmodule
