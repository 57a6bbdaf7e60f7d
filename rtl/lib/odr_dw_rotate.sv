// DW rotator with carry

module odr_dw_rotate
  import odr_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic [DW_IDX_W-1:0] shift,
    input  logic [  DATA_W-1:0] cur,
    input  logic                step,
    input  logic                preload,
    input  logic [  DATA_W-1:0] preload_data,
    output logic [  DATA_W-1:0] out
);

  logic [  DATA_W-1:0] carry;
  logic [2*DATA_W-1:0] joined;

  // Window of the current beat above the carried one
  assign joined = {cur, carry};

  always_comb begin
    out = cur;
    for (int s = 1; s < DW_PER_BEAT; s++) begin
      if (shift == DW_IDX_W'(s)) begin
        out = joined[(DW_PER_BEAT-s)*32+:DATA_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carry <= '0;
    end else if (preload) begin
      carry <= preload_data;
    end else if (step) begin
      carry <= cur;
    end
  end

endmodule
