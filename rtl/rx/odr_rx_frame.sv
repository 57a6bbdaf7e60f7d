// Receive beat framing

module odr_rx_frame
  import odr_pkg::*;
  import odr_rx_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 take,
    input  logic                 cut,
    input  logic                 sop,
    input  logic                 sop_pos,
    input  logic                 eop,
    input  logic [ DW_IDX_W-1:0] eop_dw,
    // Header of the TLP that starts in this beat
    input  logic                 hdr_4dw,
    input  logic                 td,
    input  logic [ TLP_DW_W-1:0] payload_dws,
    // Old TLP, open before this beat
    output logic                 in_tlp,
    output logic                 eop_old,
    output logic                 old_end,
    output logic [BEAT_DW_W-1:0] old_dws,
    output logic                 old_length_bad,
    // New TLP, starting in this beat
    output logic                 eop_new,
    output logic [BEAT_DW_W-1:0] start_dw,
    output logic [BEAT_DW_W-1:0] new_dws,
    output logic                 new_length_bad
);

  localparam logic [BEAT_DW_W-1:0] BEAT_DWS = BEAT_DW_W'(DW_PER_BEAT);
  localparam int SLACK_W = BEAT_DW_W + 1;

  logic                tlp_open;
  logic [TLP_DW_W-1:0] dws_left;
  logic [ SLACK_W-1:0] new_slack;
  logic [TLP_DW_W+1:0] new_left;

  // End the open TLP at a cut, ahead of this beat
  assign in_tlp  = tlp_open && !cut;

  // Assign the end of beat to the old or the new TLP
  assign eop_new = sop && eop && (!sop_pos || (eop_dw >= DW_IDX_W'(HALF_BEAT_DWS)));
  assign eop_old = eop && !eop_new;
  assign old_end = in_tlp && (eop_old || sop);

  // Count the old TLP's DWs in this beat
  always_comb begin
    if (!in_tlp) begin
      old_dws = '0;
    end else if (eop_old) begin
      old_dws = BEAT_DW_W'(eop_dw) + 1'b1;
    end else if (sop) begin
      old_dws = sop_pos ? BEAT_DW_W'(HALF_BEAT_DWS) : '0;
    end else begin
      old_dws = BEAT_DWS;
    end
  end

  assign old_length_bad = old_end && (TLP_DW_W'(old_dws) != dws_left);

  // Compare the new TLP's length in this beat
  // The DWs past the header and digest are compared with the payload length directly, so that
  // the decision does not wait for the sum of header, payload and digest. The receive screen
  // takes it in the cycle of the beat at the port's input.
  assign start_dw = sop_pos ? BEAT_DW_W'(HALF_BEAT_DWS) : '0;
  assign new_dws = (eop_new ? BEAT_DW_W'(eop_dw) + 1'b1 : BEAT_DWS) - start_dw;
  assign new_slack = SLACK_W'(new_dws) - (hdr_4dw ? SLACK_W'(4) : SLACK_W'(3)) - SLACK_W'(td);
  assign new_length_bad = eop_new && (new_slack[SLACK_W-1] ||
      (payload_dws != TLP_DW_W'(new_slack[SLACK_W-2:0])));

  // DWs of the new TLP after this beat, the payload less the signed slack
  assign new_left = (TLP_DW_W + 2)'(payload_dws) - {{(TLP_DW_W + 2 - SLACK_W) {
      new_slack[SLACK_W-1]}}, new_slack};

  // Track the open TLP
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tlp_open <= 1'b0;
      dws_left <= '0;
    end else if (take && sop) begin
      tlp_open <= !eop_new;
      dws_left <= new_left[TLP_DW_W+1] ? '0 : new_left[TLP_DW_W-1:0];
    end else if (cut || (take && old_end)) begin
      tlp_open <= 1'b0;
    end else if (take && tlp_open) begin
      dws_left <= (dws_left > TLP_DW_W'(BEAT_DWS)) ? dws_left - TLP_DW_W'(BEAT_DWS) : '0;
    end
  end

endmodule
