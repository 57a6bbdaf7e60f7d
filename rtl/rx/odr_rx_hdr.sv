// Receive header decode

module odr_rx_hdr
  import odr_pkg::*;
  import odr_rx_pkg::*;
(
    // The reserved address bits 1:0 of a 4-DW header are not checked.
    // verilator lint_off UNUSEDSIGNAL
    input  logic    [       4*32-1:0] hdr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic    [SIZE_CODE_W-1:0] mps,
    input  logic                      msi_en,
    input  logic    [     ADDR_W-1:2] msi_base,
    input  logic    [     ADDR_W-1:2] msi_mask,
    output rx_hdr_t                   decoded
);

  // Traffic class, attributes, hints, requester ID and tag do not change how a TLP is routed.
  // verilator lint_off UNUSEDSIGNAL
  tlp_dw0_t                    dw0;
  tlp_req_dw1_t                dw1;
  // verilator lint_on UNUSEDSIGNAL
  logic                        hdr_4dw;
  logic                        has_data;
  logic         [  ADDR_W-1:2] req_addr;
  logic         [  ADDR_W-1:2] addr;
  logic         [TLP_DW_W-1:0] length_dws;
  logic         [TLP_DW_W-1:0] payload_dws;
  logic         [TLP_DW_W-1:0] mps_dws;
  logic         [  TLP_DW_W:0] page_end;
  rx_kind_e                    kind;
  logic                        np_type;
  logic                        mem_request;
  logic                        be_request;
  logic                        over_mps;
  logic                        cross_4k;
  logic                        be_bad;

  // Header fields
  assign dw0 = hdr[31:0];
  assign dw1 = hdr[63:32];
  assign hdr_4dw = dw0.fmt[0];
  assign has_data = dw0.fmt[1];
  assign req_addr = hdr_4dw ? {hdr[95:64], hdr[127:98]} : {32'h0, hdr[95:66]};

  // Place completion data by its lower address
  assign addr = (kind == RX_KIND_CPL) ? {{(ADDR_W - 7) {1'b0}}, hdr[70:66]} : req_addr;
  assign length_dws = (dw0.length == '0) ? TLP_DW_W'(MAX_PAYLOAD_DWS) : {1'b0, dw0.length};
  assign payload_dws = has_data ? length_dws : '0;

  // Classify format and type
  always_comb begin
    kind        = RX_KIND_BAD;
    mem_request = 1'b0;
    be_request  = 1'b0;
    if (!dw0.fmt[2]) begin
      casez (dw0.typ)
        TYPE_MEM: begin
          kind        = has_data ? RX_KIND_MWR : RX_KIND_NP;
          mem_request = 1'b1;
        end
        TYPE_MEM_LOCKED: begin
          if (!has_data) begin
            kind        = RX_KIND_NP;
            mem_request = 1'b1;
          end
        end
        TYPE_IO, TYPE_CFG0, TYPE_CFG1: begin
          if (!hdr_4dw) begin
            kind    = RX_KIND_NP;
            be_request = 1'b1;
          end
        end
        TYPE_FETCH_ADD, TYPE_SWAP, TYPE_CAS: begin
          if (has_data) begin
            kind = RX_KIND_NP;
          end
        end
        TYPE_CPL, TYPE_CPL_LOCKED: begin
          if (!hdr_4dw) begin
            kind = RX_KIND_CPL;
          end
        end
        {
          TYPE_MSG_HI, 3'b???
        } : begin
          if (hdr_4dw) begin
            kind = RX_KIND_MSG;
          end
        end
        default: kind = RX_KIND_BAD;
      endcase
    end
  end

  // Decode the NP credit class from Type alone. The link partner counts a malformed request by
  // its Type too, whatever the Fmt.
  always_comb begin
    case (dw0.typ)
      TYPE_MEM, TYPE_MEM_LOCKED: np_type = !has_data;
      TYPE_IO, TYPE_CFG0, TYPE_CFG1, TYPE_FETCH_ADD, TYPE_SWAP, TYPE_CAS: np_type = 1'b1;
      default: np_type = 1'b0;
    endcase
  end

  // Check size, page and byte enables
  assign mps_dws  = TLP_DW_W'(32) << ((mps > MPS_4096) ? MPS_4096 : mps);
  assign over_mps = has_data && (length_dws > mps_dws);
  assign page_end = {2'b00, addr[11:2]} + {1'b0, length_dws};
  assign cross_4k = mem_request && (page_end > (TLP_DW_W + 1)'(MAX_PAYLOAD_DWS));

  always_comb begin
    be_bad = 1'b0;
    if (mem_request || be_request) begin
      if (length_dws == TLP_DW_W'(1)) begin
        be_bad = (dw1.last_be != '0);
      end else begin
        be_bad = (dw1.first_be == '0) || (dw1.last_be == '0);
      end
    end
  end

  assign decoded = '{
          kind: kind,
          mrd: (dw0.typ == TYPE_MEM) && !has_data && !dw0.fmt[2],
          msg_code: hdr[39:32],
          np_type: np_type,
          malformed: (kind == RX_KIND_BAD) || over_mps || cross_4k || be_bad,
          poisoned: dw0.ep,
          msi_hit:
          msi_en
          && (
          ((req_addr ^ msi_base) & msi_mask) == '0
          ) && (
          length_dws == TLP_DW_W'(1)
          ),
          zero_length: (length_dws == TLP_DW_W'(1)) && (dw1.first_be == '0),
          td: dw0.td,
          hdr_4dw: hdr_4dw,
          length_dws: length_dws,
          payload_dws: payload_dws,
          tlp_dws: TLP_DW_W'(hdr_4dw ? 4 : 3) + payload_dws + TLP_DW_W'(dw0.td),
          addr: addr,
          first_be: dw1.first_be,
          last_be: dw1.last_be
      };

endmodule
