// Microsecond tick

module odr_tick (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [15:0] prescale,
    output logic        tick
);

  logic [15:0] count_q;
  logic        wrap;

  // Count cycles and wrap at the prescaler value, treating zero as one
  assign wrap = (count_q + 16'd1) >= prescale;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
      tick    <= 1'b0;
    end else begin
      count_q <= wrap ? '0 : count_q + 16'd1;
      tick    <= wrap;
    end
  end

endmodule
