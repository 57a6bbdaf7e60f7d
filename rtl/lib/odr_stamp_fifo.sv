// Flop FIFO of stamped entries

module odr_stamp_fifo #(
    parameter  int WIDTH = 8,
    parameter  int DEPTH = 2,
    parameter  int SEQ_W = 5,
    localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             flush,
    input  logic [SEQ_W-1:0] sent,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    input  logic [SEQ_W-1:0] in_stamp,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data,
    output logic [SEQ_W-1:0] out_stamp,
    output logic             out_reached,
    output logic [CNT_W-1:0] count
);

  logic [WIDTH-1:0] mem     [DEPTH];
  logic [SEQ_W-1:0] stamp   [DEPTH];
  logic [DEPTH-1:0] reached;
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic             push;
  logic             pop;

  assign in_ready    = (count != CNT_W'(DEPTH));
  assign out_valid   = (count != '0);
  assign out_data    = mem[rd_ptr];
  assign out_stamp   = stamp[rd_ptr];
  assign out_reached = reached[rd_ptr];
  assign push        = in_valid && in_ready;
  assign pop         = out_valid && out_ready;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    if (ptr == PTR_W'(DEPTH - 1)) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  // Sent at or past the stamp, within half the sequence range
  function automatic logic at_stamp(input logic [SEQ_W-1:0] entry, input logic [SEQ_W-1:0] now);
    logic [SEQ_W-1:0] ahead;
    ahead = now - entry;
    return !ahead[SEQ_W-1];
  endfunction

  // Pointers and occupancy
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (push) begin
        wr_ptr <= next_ptr(wr_ptr);
      end
      if (pop) begin
        rd_ptr <= next_ptr(rd_ptr);
      end
      count <= count + CNT_W'(push) - CNT_W'(pop);
    end
  end

  // Storage, not reset
  always_ff @(posedge clk) begin
    if (push) begin
      mem[wr_ptr]   <= in_data;
      stamp[wr_ptr] <= in_stamp;
    end
  end

  // Test every stamp in every cycle and keep the result. Sent can run more than half the range
  // past a stamp while its entry waits, and the compare alone would then read it as not reached.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      reached <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (push && (wr_ptr == PTR_W'(i))) begin
          reached[i] <= at_stamp(in_stamp, sent);
        end else if (!reached[i]) begin
          reached[i] <= at_stamp(stamp[i], sent);
        end
      end
    end
  end

endmodule
