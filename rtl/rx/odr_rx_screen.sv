// Receive error screen

module odr_rx_screen
  import odr_pkg::*;
  import odr_rx_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic [SIZE_CODE_W-1:0]      mps,
    input  logic [           15:0]      requester_id,
    input  logic                        contained,
    input  logic                        in_take,
    input  logic                        in_cut,
    // Only the header DWs at the two start positions are decoded here.
    // verilator lint_off UNUSEDSIGNAL
    input  logic [     DATA_W-1:0]      in_data,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                        in_sop,
    input  logic                        in_sop_pos,
    input  logic                        in_eop,
    input  logic [   DW_IDX_W-1:0]      in_eop_dw,
    output logic [  ERR_TYPES-1:0]      detect,
    // Completion header against the tag table
    output logic [            1:0][7:0] look_tag,
    input  logic [            1:0]      look_waiting,
    output logic [            1:0]      look_start,
    output logic                        cpl_waiting,
    output logic [  ERR_TYPES-1:0]      cpl_detect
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

  // Completion starting in this beat
  // Only the status, requester ID, tag and EP bit are judged here.
  // verilator lint_off UNUSEDSIGNAL
  tlp_dw0_t                     dw0;
  tlp_cpl_dw1_t                 cpl_dw1;
  tlp_cpl_dw2_t                 cpl_dw2;
  tlp_cpl_dw2_t [          1:0] look_dw2;
  // verilator lint_on UNUSEDSIGNAL
  logic                         cpl_start;
  logic                         status_known;
  logic                         cpl_good;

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

  // Classify as outside containment, because a TLP dropped in containment still reports its
  // errors, and only a completion then goes without a report
  assign new_cls = rx_classify(decoded);

  // Frame the beat as the parser does
  odr_rx_frame u_frame (
      .clk           (clk),
      .rst_n         (rst_n),
      .take          (in_take),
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

  // Settle the old TLP at its end
  assign old_cls = open_cls;
  assign old_malformed = old_end && old_length_bad && (old_cls != RX_CLS_BAD);
  assign old_evt = (old_end && !old_length_bad) ? rx_cls_events(old_cls) : '0;

  // Judge the new TLP in its start beat
  assign new_malformed = in_sop && ((new_cls == RX_CLS_BAD) || new_length_bad);
  assign new_evt = (in_sop && eop_new && !new_length_bad) ? rx_cls_events(new_cls) : '0;

  // Keep the class of the open TLP
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_cls <= RX_CLS_DROP;
    end else if (in_take && in_sop) begin
      open_cls <= new_cls;
    end
  end

  // Judge a completion on its header and its tag's state at receipt
  // The parser reports these codes with the beat. The completion checks find the rest later: a
  // completion that fails the check of its request type, or whose tag ends or times out before
  // the check.
  assign dw0 = hdr[31:0];
  assign cpl_dw1 = hdr[63:32];
  assign cpl_dw2 = hdr[95:64];
  // Look up the tag of both start positions, because the start position reaches the header
  // select late, and pick the result with it
  assign look_dw2[0] = in_data[3*32-1-:32];
  assign look_dw2[1] = in_data[HALF_BEAT_DWS*32+3*32-1-:32];
  assign look_tag[0] = look_dw2[0].tag;
  assign look_tag[1] = look_dw2[1].tag;
  assign cpl_waiting = in_sop_pos ? look_waiting[1] : look_waiting[0];

  assign cpl_start = in_take && in_sop && !contained && (new_cls == RX_CLS_CPL) && !new_length_bad;
  assign look_start = {cpl_start && in_sop_pos, cpl_start && !in_sop_pos};
  assign status_known = (cpl_dw1.status == CPL_SC) || (cpl_dw1.status == CPL_UR) ||
      (cpl_dw1.status == CPL_CA) || (cpl_dw1.status == CPL_CRS);
  assign cpl_good = cpl_waiting && (cpl_dw2.requester_id == requester_id) && status_known;

  always_comb begin
    cpl_detect                = '0;
    cpl_detect[ERR_CPL_UNEXP] = cpl_start && !cpl_good;
    cpl_detect[ERR_POISONED]  = cpl_start && cpl_good && dw0.ep;
    cpl_detect[ERR_CPL_UR]    = cpl_start && cpl_good && (cpl_dw1.status == CPL_UR);
    cpl_detect[ERR_CPL_CA]    = cpl_start && cpl_good && (cpl_dw1.status == CPL_CA);
    cpl_detect[ERR_CPL_CRS]   = cpl_start && cpl_good && (cpl_dw1.status == CPL_CRS);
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
