// Posted request register

module odr_tx_preq
  import odr_pkg::*;
  import odr_tx_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            flush,
    input  logic     [15:0] requester_id,
    input  logic            rec_valid,
    output logic            rec_ready,
    input  tx_prec_t        rec,
    output logic            held,
    output logic            req_valid,
    input  logic            req_ready,
    output tx_req_t         req
);

  logic                         held_valid;
  tx_prec_t                     held_rec;
  logic                         held_hdr4;
  logic         [FC_DATA_W-1:0] held_need;
  logic                         held_ready;
  tlp_dw0_t                     dw0;
  tlp_req_dw1_t                 dw1;

  // Hold the TLP at the head of the posted queue
  // Credits are tested where the TLP starts on the stream, so the request moves on without them.
  assign held_ready = (!held_valid || req_ready) && !flush;
  assign rec_ready  = held_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      held_valid <= 1'b0;
    end else if (held_ready) begin
      held_valid <= rec_valid;
    end
  end

  // Data credits are 4 DWs each
  always_ff @(posedge clk) begin
    if (held_ready && rec_valid) begin
      held_rec  <= rec;
      held_hdr4 <= (rec.addr[DW_ADDR_W-1:30] != '0);
      held_need <= FC_DATA_W'((rec.len + LEN_W'(3)) >> 2);
    end
  end

  assign held = held_valid;

  // Build the MWr header
  always_comb begin
    dw0              = '0;
    dw0.fmt          = held_hdr4 ? FMT_4DW_DATA : FMT_3DW_DATA;
    dw0.typ          = TYPE_MEM;
    dw0.length       = held_rec.len[9:0];

    dw1              = '0;
    dw1.requester_id = requester_id;
    dw1.last_be      = held_rec.last_be;
    dw1.first_be     = held_rec.first_be;
  end

  always_comb begin
    req.hdr[0] = dw0;
    req.hdr[1] = dw1;
    if (held_hdr4) begin
      req.hdr[2] = held_rec.addr[DW_ADDR_W-1:30];
      req.hdr[3] = {held_rec.addr[29:0], 2'b00};
    end else begin
      req.hdr[2] = {held_rec.addr[29:0], 2'b00};
      req.hdr[3] = '0;
    end
    req.hdr4        = held_hdr4;
    req.start       = held_rec.start;
    req.len         = held_rec.len;
    req.line_last   = held_rec.line_last;
    req.lines       = held_rec.lines;
    req.need        = held_need;
    req.evt         = '0;
    req.evt.mwr_tlp = 1'b1;
    req.evt.db_tlp  = held_rec.db;
  end

  assign req_valid = held_valid;

endmodule
