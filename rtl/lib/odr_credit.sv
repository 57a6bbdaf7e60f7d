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
    input  logic                         refund,
    input  logic         [FC_DATA_W-1:0] refund_data,
    output credit_stat_t                 stat
);

  logic                 init;
  logic                 hdr_inf;
  logic                 data_inf;
  logic [ FC_HDR_W-1:0] hdr_limit;
  logic [FC_DATA_W-1:0] data_limit;
  logic [ FC_HDR_W-1:0] hdr_used;
  logic [FC_DATA_W-1:0] data_used;
  logic [ FC_HDR_W-1:0] hdr_gap;
  logic [FC_DATA_W-1:0] data_gap;
  logic                 hdr_ok;
  logic                 data_ok;

  // PCIe modular test on the credits after this TLP
  assign hdr_gap  = hdr_limit - (hdr_used + 1'b1);
  assign data_gap = data_limit - (data_used + need_data);
  assign hdr_ok   = hdr_inf || (hdr_gap <= FC_HDR_W'(1 << (FC_HDR_W - 1)));
  assign data_ok  = data_inf || (data_gap <= FC_DATA_W'(1 << (FC_DATA_W - 1)));
  assign ok       = init && hdr_ok && data_ok;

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

  // Consumed credits
  always_ff @(posedge clk) begin
    if (!rst_n || !link_up) begin
      hdr_used  <= '0;
      data_used <= '0;
    end else begin
      hdr_used  <= hdr_used + FC_HDR_W'(consume) - FC_HDR_W'(refund);
      data_used <= data_used + (consume ? need_data : '0) - (refund ? refund_data : '0);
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
