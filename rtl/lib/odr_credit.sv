// Transmit credit counter for one TLP type

module odr_credit
  import odr_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         link_up,
    input  logic                         upd_valid,
    input  logic         [ FC_HDR_W-1:0] upd_hdr,
    input  logic         [FC_DATA_W-1:0] upd_data,
    input  logic         [FC_DATA_W-1:0] need_data,
    output logic                         ok,
    input  logic                         consume,
    input  logic         [ FC_HDR_W-1:0] refund_hdr,
    input  logic         [FC_DATA_W-1:0] refund_data,
    output credit_stat_t                 stat
);

  localparam logic [FC_HDR_W-1:0] HDR_HALF = FC_HDR_W'(1 << (FC_HDR_W - 1));
  localparam logic [FC_DATA_W-1:0] DATA_HALF = FC_DATA_W'(1 << (FC_DATA_W - 1));

  logic                 init;
  logic                 hdr_inf;
  logic                 data_inf;
  logic [ FC_HDR_W-1:0] hdr_limit;
  logic [FC_DATA_W-1:0] data_limit;
  logic [ FC_HDR_W-1:0] hdr_used;
  logic [FC_DATA_W-1:0] data_used;
  logic [ FC_HDR_W-1:0] hdr_left;
  logic [FC_DATA_W-1:0] data_left;
  logic [ FC_HDR_W-1:0] hdr_used_rest;
  logic [FC_DATA_W-1:0] data_used_rest;
  logic [ FC_HDR_W-1:0] hdr_used_take;
  logic [FC_DATA_W-1:0] data_used_take;
  logic [ FC_HDR_W-1:0] hdr_base;
  logic [FC_DATA_W-1:0] data_base;
  logic [ FC_HDR_W-1:0] hdr_left_rest;
  logic [FC_DATA_W-1:0] data_left_rest;
  logic [ FC_HDR_W-1:0] hdr_left_take;
  logic [FC_DATA_W-1:0] data_left_take;
  logic [FC_DATA_W-1:0] data_gap;
  logic                 hdr_ok;
  logic                 data_ok;

  // Test the remaining credit modulo the field
  // A header needs exactly one credit, so its gap test becomes a range check on hdr_left
  // (1 to HDR_HALF + 1) with no subtract.
  assign data_gap = data_left - need_data;
  assign hdr_ok   = hdr_inf || ((hdr_left != '0) && (hdr_left <= HDR_HALF + 1'b1));
  assign data_ok  = data_inf || (data_gap <= DATA_HALF);
  // Give no credit in a cycle with link_up low, because init is cleared only at its end and a
  // grant request registered from it would reach the next link period
  assign ok       = init && link_up && hdr_ok && data_ok;

  // Limits, set by the first update after link-up
  always_ff @(posedge clk) begin
    if (!rst_n || !link_up) begin
      init       <= 1'b0;
      hdr_inf    <= 1'b0;
      data_inf   <= 1'b0;
      hdr_limit  <= '0;
      data_limit <= '0;
    end else if (upd_valid) begin
      init       <= 1'b1;
      hdr_limit  <= upd_hdr;
      data_limit <= upd_data;
      if (!init) begin
        hdr_inf  <= (upd_hdr == '0);
        data_inf <= (upd_data == '0);
      end
    end
  end

  // Work out both outcomes of a take and select by consume at the end
  // The take decision arrives late, from the credit test and the arbiter, so it only steers
  // the register inputs.
  assign hdr_used_rest  = hdr_used - refund_hdr;
  assign data_used_rest = data_used - refund_data;
  assign hdr_used_take  = hdr_used_rest + 1'b1;
  assign data_used_take = data_used_rest + need_data;

  // Consumed credits
  always_ff @(posedge clk) begin
    if (!rst_n || !link_up) begin
      hdr_used  <= '0;
      data_used <= '0;
    end else begin
      hdr_used  <= consume ? hdr_used_take : hdr_used_rest;
      data_used <= consume ? data_used_take : data_used_rest;
    end
  end

  // Rebase the remaining credit on a limit update
  assign hdr_base       = upd_valid ? upd_hdr - hdr_used : hdr_left;
  assign data_base      = upd_valid ? upd_data - data_used : data_left;
  assign hdr_left_rest  = hdr_base + refund_hdr;
  assign data_left_rest = data_base + refund_data;
  assign hdr_left_take  = hdr_left_rest - 1'b1;
  assign data_left_take = data_left_rest - need_data;

  // Remaining credits, limit minus consumed
  always_ff @(posedge clk) begin
    if (!rst_n || !link_up) begin
      hdr_left  <= '0;
      data_left <= '0;
    end else begin
      hdr_left  <= consume ? hdr_left_take : hdr_left_rest;
      data_left <= consume ? data_left_take : data_left_rest;
    end
  end

  assign stat = '{
          init: init,
          hdr_inf: hdr_inf,
          data_inf: data_inf,
          hdr_limit: hdr_limit,
          data_limit: data_limit,
          hdr_used: hdr_used,
          data_used: data_used
      };

endmodule
