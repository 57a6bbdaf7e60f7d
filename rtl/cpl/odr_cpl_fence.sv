// Upstream fence queue

module odr_cpl_fence
  import odr_pkg::*;
#(
    parameter  int TAGS  = NP_TAGS,
    localparam int TAG_W = $clog2(TAGS)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  flush,
    input  logic                  contained,
    // Request ended by the checks
    input  logic                  push_valid,
    input  logic [     TAG_W-1:0] push_idx,
    input  logic [UP_FENCE_W-1:0] push_wr_fence,
    input  logic [UP_FENCE_W-1:0] push_msi_fence,
    // Upstream writes and MSI-X writes through
    input  logic [UP_FENCE_W-1:0] bresp_count,
    input  logic [UP_FENCE_W-1:0] msi_count,
    // Request released to the read-out
    output logic                  pop_valid,
    output logic [     TAG_W-1:0] pop_idx
);

  // The queue is sized to the tag count, so its room and occupancy are left open
  // verilator lint_off PINCONNECTEMPTY

  localparam int FENCE_W = TAG_W + 2 * UP_FENCE_W;

  logic                  fence_valid;
  logic [   FENCE_W-1:0] fence_head;
  logic [UP_FENCE_W-1:0] fence_wr;
  logic [UP_FENCE_W-1:0] fence_msi;
  logic [UP_FENCE_W-1:0] fence_wr_gap;
  logic [UP_FENCE_W-1:0] fence_msi_gap;

  // Hold ended requests until their upstream writes and MSI-X writes are through
  odr_fifo #(
      .WIDTH(FENCE_W),
      .DEPTH(TAGS)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (contained || flush),
      .in_valid (push_valid && !contained),
      .in_ready (),
      .in_data  ({push_idx, push_wr_fence, push_msi_fence}),
      .out_valid(fence_valid),
      .out_ready(pop_valid),
      .out_data (fence_head),
      .count    ()
  );

  // Release the head once both counters have passed its fences
  assign {pop_idx, fence_wr, fence_msi} = fence_head;
  assign fence_wr_gap = bresp_count - fence_wr;
  assign fence_msi_gap = msi_count - fence_msi;
  assign pop_valid = fence_valid && !contained && !fence_wr_gap[UP_FENCE_W-1] &&
      !fence_msi_gap[UP_FENCE_W-1];

  // verilator lint_on PINCONNECTEMPTY

endmodule
