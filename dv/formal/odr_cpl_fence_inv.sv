// Fence queue invariants for proofs

module odr_cpl_fence_inv #(
    parameter  int TAGS  = 64,
    localparam int TAG_W = $clog2(TAGS),
    localparam int CNT_W = TAG_W + 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic [TAG_W-1:0] rd_ptr,
    input logic [CNT_W-1:0] count,
    input logic [TAG_W-1:0] wr_scan_ptr,
    input logic [TAG_W-1:0] msi_scan_ptr,
    input logic [CNT_W-1:0] wr_passed,
    input logic [CNT_W-1:0] msi_passed
);

  // Keep each scan the number of its marked entries past the head
  // The pointers wrap at the tag count, which is a power of two.
  always_comb begin
    if (rst_n) begin
      a_fence_wr_marks :
      assert ((wr_passed <= count) && (wr_scan_ptr == rd_ptr + TAG_W'(wr_passed)));
      a_fence_msi_marks :
      assert ((msi_passed <= count) && (msi_scan_ptr == rd_ptr + TAG_W'(msi_passed)));
    end
  end

endmodule

bind odr_cpl_fence odr_cpl_fence_inv #(
    .TAGS(TAGS)
) u_fence_inv (
    .clk         (clk),
    .rst_n       (rst_n),
    .rd_ptr      (rd_ptr),
    .count       (count),
    .wr_scan_ptr (wr_scan_ptr),
    .msi_scan_ptr(msi_scan_ptr),
    .wr_passed   (wr_passed),
    .msi_passed  (msi_passed)
);

bind odr_cpl_fence odr_fifo_inv #(
    .DEPTH(TAGS)
) u_fifo_inv (
    .clk   (clk),
    .rst_n (rst_n),
    .wr_ptr(wr_ptr),
    .rd_ptr(rd_ptr),
    .count (count)
);
