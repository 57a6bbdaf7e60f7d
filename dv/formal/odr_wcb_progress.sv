// Line progress property

module odr_wcb_progress #(
    parameter  int WCB_LINES = 4,
    parameter  int SEQ_W     = 4,
    parameter  int BOUND     = 6,
    localparam int IDX_W     = $clog2(WCB_LINES),
    localparam int WAIT_W    = $clog2(BOUND + 2)
) (
    input logic clk,
    input logic rst_n,
    input logic init,
    input logic ring_clear,

    // Line port
    input logic desc_ready,
    input logic data_valid,
    input logic data_ready,

    // Committed lines still in the buffer
    input logic [    SEQ_W-1:0] commit,
    input logic [    SEQ_W-1:0] data_seq,
    input logic [WCB_LINES-1:0] line_live,
    input logic                 data_busy
);

  logic [   WAIT_W-1:0] wait_q;
  logic                 waiting;
  logic [WCB_LINES-1:0] held;

  // Find committed lines with bytes still to send
  always_comb begin
    for (int slot = 0; slot < WCB_LINES; slot++) begin
      logic [IDX_W-1:0] offset;
      offset = IDX_W'(slot) - data_seq[IDX_W-1:0];
      held[slot] = line_live[slot] && (SEQ_W'(offset) < (commit - data_seq));
    end
  end

  // Count the cycles without a line sent while committed lines wait and both readies are high
  // Lines leave in order, so every committed line is sent within BOUND cycles per line ahead.
  assign waiting = desc_ready && data_ready && !ring_clear && !(data_valid && data_ready) &&
      ((held != '0) || data_busy);

  always_ff @(posedge clk) begin
    if (!rst_n || !waiting) begin
      wait_q <= '0;
    end else if (wait_q != WAIT_W'(BOUND + 1)) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // Check the bound
  always_comb begin
    if (rst_n && !init) begin
      a_wcb_progress : assert (32'(wait_q) <= BOUND);
      c_wcb_progress : cover (32'(wait_q) == BOUND);
    end
  end

endmodule
