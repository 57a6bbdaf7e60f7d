// Transmit stall timer of one source

module odr_tx_stall
  import odr_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    flush,
    input  logic                    tick_us,
    input  logic [TIMEOUT_US_W-1:0] limit,
    input  logic                    waiting,
    input  logic                    grant,
    output logic                    stall
);

  logic [TIMEOUT_US_W-1:0] limit_q;
  logic [TIMEOUT_US_W-1:0] elapsed;
  logic                    at_limit;
  logic                    fired;
  logic                    expire;

  // Register the limit, because it arrives from the register file at the end of a long path
  // and a change that takes effect a cycle later is harmless
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limit_q <= '0;
    end else begin
      limit_q <= limit;
    end
  end

  assign at_limit = (elapsed >= limit_q);
  assign expire   = at_limit && !fired && (limit_q != '0);

  // Count microseconds without a grant while work waits
  always_ff @(posedge clk) begin
    if (!rst_n || flush || grant) begin
      elapsed <= '0;
      fired   <= 1'b0;
    end else begin
      if (waiting && tick_us && !at_limit) begin
        elapsed <= elapsed + 1'b1;
      end
      if (expire) begin
        fired <= 1'b1;
      end
    end
  end

  // Report each stall once
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stall <= 1'b0;
    end else begin
      stall <= expire && !flush && !grant;
    end
  end

endmodule
