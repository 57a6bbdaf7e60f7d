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

  localparam int CNT_W = TAG_W + 1;
  localparam int FENCE_W = TAG_W + 2 * UP_FENCE_W;

  // The queue holds one entry per tag and is never full, so its room is not checked
  logic [   FENCE_W-1:0] mem            [TAGS];
  logic [UP_FENCE_W-1:0] wr_scan_fence;
  logic [UP_FENCE_W-1:0] msi_scan_fence;
  // Each read uses one field of its entry
  // verilator lint_off UNUSEDSIGNAL
  logic [   FENCE_W-1:0] wr_scan_entry;
  logic [   FENCE_W-1:0] msi_scan_entry;
  logic [   FENCE_W-1:0] head;
  // verilator lint_on UNUSEDSIGNAL
  logic [     TAG_W-1:0] wr_ptr;
  logic [     TAG_W-1:0] rd_ptr;
  logic [     CNT_W-1:0] count;
  logic                  push;
  logic                  clear;

  // Fence scans
  logic [     TAG_W-1:0] wr_scan_ptr;
  logic [     TAG_W-1:0] msi_scan_ptr;
  logic [UP_FENCE_W-1:0] fence_wr_gap;
  logic [UP_FENCE_W-1:0] fence_msi_gap;
  logic [UP_FENCE_W-1:0] push_wr_gap;
  logic [UP_FENCE_W-1:0] push_msi_gap;
  logic                  wr_scan_pass;
  logic                  msi_scan_pass;
  logic                  wr_push_pass;
  logic                  msi_push_pass;
  logic                  wr_mark;
  logic                  msi_mark;
  logic [     CNT_W-1:0] wr_passed;
  logic [     CNT_W-1:0] msi_passed;
  logic                  wr_reached;
  logic                  msi_reached;

  // Hold ended requests until their upstream writes and MSI-X writes are through
  assign clear = contained || flush;
  assign push  = push_valid && !contained;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      wr_ptr <= wr_ptr + TAG_W'(push);
      rd_ptr <= rd_ptr + TAG_W'(pop_valid);
      count  <= count + CNT_W'(push) - CNT_W'(pop_valid);
    end
  end

  // Storage, not reset
  always_ff @(posedge clk) begin
    if (push) begin
      mem[wr_ptr] <= {push_idx, push_wr_fence, push_msi_fence};
    end
  end

  // Mark entries through each fence, oldest first and one a cycle
  // An ended request can wait on one fence while the other counter runs on, far past the half
  // range in which the gap is valid, and the requests behind it wait too. The mark holds until
  // the pop. Requests end in receive order, so the fences rise along the queue and the next
  // entry is still within range when the scan reaches it.
  assign wr_scan_entry  = mem[wr_scan_ptr];
  assign msi_scan_entry = mem[msi_scan_ptr];
  assign wr_scan_fence  = wr_scan_entry[2*UP_FENCE_W-1:UP_FENCE_W];
  assign msi_scan_fence = msi_scan_entry[UP_FENCE_W-1:0];
  assign fence_wr_gap   = bresp_count - wr_scan_fence;
  assign fence_msi_gap  = msi_count - msi_scan_fence;
  assign wr_scan_pass   = (wr_passed != count) && !fence_wr_gap[UP_FENCE_W-1];
  assign msi_scan_pass  = (msi_passed != count) && !fence_msi_gap[UP_FENCE_W-1];

  // Mark an entry at its push when every entry ahead is marked and its fence is already through.
  // This keeps the release one cycle after the push without a path from the queue read to it.
  assign push_wr_gap    = bresp_count - push_wr_fence;
  assign push_msi_gap   = msi_count - push_msi_fence;
  assign wr_push_pass   = push && (wr_passed == count) && !push_wr_gap[UP_FENCE_W-1];
  assign msi_push_pass  = push && (msi_passed == count) && !push_msi_gap[UP_FENCE_W-1];
  assign wr_mark        = wr_scan_pass || wr_push_pass;
  assign msi_mark       = msi_scan_pass || msi_push_pass;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_scan_ptr  <= '0;
      msi_scan_ptr <= '0;
      wr_passed    <= '0;
      msi_passed   <= '0;
    end else begin
      wr_scan_ptr  <= wr_scan_ptr + TAG_W'(wr_mark);
      msi_scan_ptr <= msi_scan_ptr + TAG_W'(msi_mark);
      wr_passed    <= wr_passed + CNT_W'(wr_mark) - CNT_W'(pop_valid);
      msi_passed   <= msi_passed + CNT_W'(msi_mark) - CNT_W'(pop_valid);
    end
  end

  // Release the head once both scans have marked it
  assign wr_reached  = wr_passed != '0;
  assign msi_reached = msi_passed != '0;
  assign pop_valid   = !contained && wr_reached && msi_reached;
  assign head        = mem[rd_ptr];
  assign pop_idx     = head[FENCE_W-1:2*UP_FENCE_W];

endmodule
