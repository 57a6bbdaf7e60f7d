// Sent pointer lag property

module odr_wcb_lag #(
    parameter  int SEQ_W  = 4,
    localparam int HALF   = 2 ** (SEQ_W - 1),
    localparam int OPEN_W = SEQ_W + 1
) (
    input logic clk,
    input logic rst_n,
    input logic init,
    input logic ring_clear,
    input logic line_open,

    // Data queue of the line port
    input logic       data_push,
    input logic       data_pop,
    input logic [1:0] data_count
);

  logic              waiting_q;
  logic [OPEN_W-1:0] opens_q;

  // Count the lines opened while a line pushed into the empty data queue waits unsent
  // The waiting line is at or above sent and below the tail of its push, so the tail runs at least
  // one more line ahead of sent than the count.
  always_ff @(posedge clk) begin
    if (!rst_n || ring_clear) begin
      waiting_q <= 1'b0;
      opens_q   <= '0;
    end else if (!waiting_q) begin
      waiting_q <= data_push && (data_count == '0);
      opens_q   <= '0;
    end else if (data_pop) begin
      waiting_q <= 1'b0;
    end else if (line_open && (opens_q != '1)) begin
      opens_q <= opens_q + 1'b1;
    end
  end

  // Keep sent within half the sequence range of the tail, where stamp compares hold
  always_comb begin
    if (rst_n && !init) begin
      a_wcb_sent_lag : assert (32'(opens_q) < HALF);
    end
  end

endmodule
