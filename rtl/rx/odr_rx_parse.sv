// Receive parser

module odr_rx_parse
  import odr_pkg::*;
  import odr_rx_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic     [         2:0] mps,
    input  logic                    msi_en,
    input  logic     [  ADDR_W-1:2] msi_base,
    input  logic     [  ADDR_W-1:2] msi_mask,
    input  logic                    in_valid,
    output logic                    in_ready,
    input  logic     [  DATA_W-1:0] in_data,
    input  logic                    in_sop,
    input  logic                    in_sop_pos,
    input  logic                    in_eop,
    input  logic     [DW_IDX_W-1:0] in_eop_dw,
    output logic                    out_valid,
    input  logic                    out_ready,
    output rx_beat_t                out_beat,
    output logic                    np_release,
    output logic                    err_malformed_old,
    output logic                    err_malformed_new,
    output logic                    err_poisoned
);

  localparam logic [BEAT_DW_W-1:0] BEAT_DWS = BEAT_DW_W'(DW_PER_BEAT);

  logic                    take;

  // Open TLP
  logic                    in_tlp;
  logic                    open_wr;
  logic                    open_td;
  logic                    open_bad;
  logic    [ TLP_DW_W-1:0] payload_left;
  logic    [ TLP_DW_W-1:0] dws_left;

  // Beat framing
  logic                    eop_new;
  logic                    eop_old;
  logic                    old_end;
  logic    [BEAT_DW_W-1:0] old_dws;
  logic    [BEAT_DW_W-1:0] old_kept;
  logic    [BEAT_DW_W-1:0] old_count;
  logic                    old_length_bad;

  // TLP starting in this beat
  logic    [     4*32-1:0] hdr;
  rx_hdr_t                 decoded;
  logic    [BEAT_DW_W-1:0] start_dw;
  logic    [BEAT_DW_W-1:0] hdr_dws;
  logic    [BEAT_DW_W-1:0] new_dws;
  logic    [BEAT_DW_W-1:0] new_kept;
  logic    [BEAT_DW_W-1:0] new_payload;
  logic    [BEAT_DW_W-1:0] new_count;
  logic                    new_bad;
  logic                    new_wr;
  logic    [BEAT_DW_W-1:0] first_dw;
  logic    [ TLP_DW_W-1:0] end_lane;
  rx_wr_t                  wr;

  assign in_ready = !out_valid || out_ready;
  assign take = in_valid && in_ready;

  // Assign the end of beat to the old or the new TLP
  assign eop_new = in_sop && in_eop && (!in_sop_pos || (in_eop_dw >= DW_IDX_W'(HALF_BEAT_DWS)));
  assign eop_old = in_eop && !eop_new;
  assign old_end = in_tlp && (eop_old || in_sop);

  // Count the old TLP's DWs in this beat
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

  // Drop the digest and any DWs past the header length
  assign old_kept = old_dws - BEAT_DW_W'(in_tlp && eop_old && open_td);
  assign old_count = (payload_left < TLP_DW_W'(old_kept)) ? BEAT_DW_W'(payload_left) : old_kept;
  assign old_length_bad = old_end && (TLP_DW_W'(old_dws) != dws_left);

  // Decode the header at the start position
  assign hdr = in_sop_pos ? in_data[DATA_W-1-:4*32] : in_data[4*32-1:0];

  odr_rx_hdr u_hdr (
      .hdr     (hdr),
      .mps     (mps),
      .msi_en  (msi_en),
      .msi_base(msi_base),
      .msi_mask(msi_mask),
      .decoded (decoded)
  );

  // Count the new TLP's payload in this beat
  assign start_dw = in_sop_pos ? BEAT_DW_W'(HALF_BEAT_DWS) : '0;
  assign hdr_dws = decoded.hdr_4dw ? BEAT_DW_W'(4) : BEAT_DW_W'(3);
  assign new_dws = (eop_new ? BEAT_DW_W'(in_eop_dw) + 1'b1 : BEAT_DWS) - start_dw;
  assign new_kept = new_dws - BEAT_DW_W'(eop_new && decoded.td);
  assign new_payload = (new_kept > hdr_dws) ? new_kept - hdr_dws : '0;
  assign new_count = (decoded.payload_dws < TLP_DW_W'(new_payload)) ? BEAT_DW_W'(decoded.payload_dws) :
      new_payload;

  // Check the DW count of a TLP that ends in its start beat, to drop it before it is written
  assign new_bad = decoded.malformed || (eop_new && (TLP_DW_W'(new_dws) != decoded.tlp_dws));
  assign new_wr = (decoded.kind == RX_KIND_MWR) && !new_bad && !decoded.poisoned && !decoded.msi_hit &&
      !decoded.zero_length;

  // Place the payload on the AXI lanes
  assign first_dw = start_dw + hdr_dws;
  assign end_lane = TLP_DW_W'(decoded.addr[4:2]) + decoded.payload_dws - 1'b1;

  assign wr = '{
          addr: decoded.addr,
          awlen: end_lane[TLP_DW_W-1:DW_IDX_W],
          shift: decoded.addr[4:2] - first_dw[DW_IDX_W-1:0],
          first_lane: decoded.addr[4:2],
          last_lane: end_lane[DW_IDX_W-1:0],
          late_start: first_dw > BEAT_DW_W'(decoded.addr[4:2]),
          first_be: decoded.first_be,
          last_be: (decoded.length_dws == TLP_DW_W'(1)) ? 4'hF : decoded.last_be
      };

  // Track the open TLP
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_tlp       <= 1'b0;
      open_wr      <= 1'b0;
      open_td      <= 1'b0;
      open_bad     <= 1'b0;
      payload_left <= '0;
      dws_left     <= '0;
    end else if (take) begin
      if (in_sop) begin
        in_tlp <= !eop_new;
        open_wr <= new_wr;
        open_td <= decoded.td;
        open_bad <= new_bad;
        payload_left <= decoded.payload_dws - TLP_DW_W'(new_count);
        dws_left     <= (decoded.tlp_dws > TLP_DW_W'(new_dws)) ? decoded.tlp_dws - TLP_DW_W'(new_dws) : '0;
      end else if (old_end) begin
        in_tlp <= 1'b0;
      end else if (in_tlp) begin
        payload_left <= payload_left - TLP_DW_W'(old_count);
        dws_left     <= (dws_left > TLP_DW_W'(BEAT_DWS)) ? dws_left - TLP_DW_W'(BEAT_DWS) : '0;
      end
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
          wr: wr
      };
    end
  end

  // Release and error pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      np_release        <= 1'b0;
      err_malformed_old <= 1'b0;
      err_malformed_new <= 1'b0;
      err_poisoned      <= 1'b0;
    end else begin
      // Release the credit of every NP type, malformed or not
      np_release        <= take && in_sop && decoded.np_type;
      err_malformed_old <= take && old_length_bad && !open_bad;
      err_malformed_new <= take && in_sop && new_bad;
      err_poisoned      <= take && in_sop && !new_bad && decoded.poisoned;
    end
  end

endmodule
