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

  // Open TLP
  rx_cls_e                      open_cls;

  // Beat framing
  logic                         eop_new;
  // The parser's DW bookkeeping of the framing is not needed here.
  // verilator lint_off UNUSEDSIGNAL
  logic                         in_tlp;
  logic                         eop_old;
  logic         [BEAT_DW_W-1:0] old_dws;
  logic         [BEAT_DW_W-1:0] start_dw;
  logic         [BEAT_DW_W-1:0] new_dws;
  // verilator lint_on UNUSEDSIGNAL
  logic                         old_end;
  logic                         old_length_bad;
  logic                         new_length_bad;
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
  logic                         new_malformed;
  logic         [ERR_TYPES-1:0] new_evt;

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

  // Frame the beat as the parser does
  odr_rx_frame u_frame (
      .clk           (clk),
      .rst_n         (rst_n),
      .take          (in_take),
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

  // Settle the old TLP at its end
  assign old_cls = contained ? RX_CLS_DROP : open_cls;
  assign old_malformed = old_end && old_length_bad && (old_cls != RX_CLS_DROP) &&
      (old_cls != RX_CLS_BAD);
  assign old_evt = (old_end && !old_length_bad) ? rx_cls_events(old_cls) : '0;

  // Judge the new TLP in its start beat
  assign new_malformed = in_sop && ((new_cls == RX_CLS_BAD) || (new_length_bad &&
      (new_cls != RX_CLS_DROP)));
  assign new_evt = (in_sop && eop_new && !new_length_bad) ? rx_cls_events(new_cls) : '0;

  // Keep the class of the open TLP
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_cls <= RX_CLS_DROP;
    end else if (in_take && in_sop) begin
      open_cls <= new_cls;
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
