// FIFO pointer invariant for proofs

module odr_fifo_inv #(
    parameter  int DEPTH = 4,
    localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic [PTR_W-1:0] wr_ptr,
    input logic [PTR_W-1:0] rd_ptr,
    input logic [CNT_W-1:0] count
);

  logic [31:0] reach;

  // Keep the count between the pointers
  // The write pointer lies count entries past the read pointer, wrapping at DEPTH, and both
  // pointers stay below DEPTH.
  always_comb begin
    reach = 32'(rd_ptr) + 32'(count);
    if (reach >= DEPTH) begin
      reach = reach - DEPTH;
    end
    if (rst_n) begin
      a_fifo_count :
      assert ((32'(count) <= DEPTH) && (32'(wr_ptr) == reach) && (32'(rd_ptr) < DEPTH));
    end
  end

endmodule

bind odr_fifo odr_fifo_inv #(
    .DEPTH(DEPTH)
) u_fifo_inv (
    .clk   (clk),
    .rst_n (rst_n),
    .wr_ptr(wr_ptr),
    .rd_ptr(rd_ptr),
    .count (count)
);
