// MSI-X queue

module odr_rx_msi
  import odr_pkg::*;
  import odr_rx_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           contained,
    input  logic                           release_pulse,
    input  logic          [           1:0] push,
    input  rx_msi_t       [           1:0] entry,
    output logic          [           1:0] room,
    input  logic          [UP_FENCE_W-1:0] bresp_count,
    output logic          [UP_FENCE_W-1:0] msi_count,
    output logic                           idle,
           odr_msi_if.src                  msi
);

  localparam int PTR_W = $clog2(MSI_DEPTH);
  localparam int CNT_W = $clog2(MSI_DEPTH + 1);

  logic                     head_valid;
  logic                     head_ready;
  // The head's fence is read through the scan
  // verilator lint_off UNUSEDSIGNAL
  rx_msi_t                  head;
  // verilator lint_on UNUSEDSIGNAL
  // Only the fence of the scanned entry is read
  // verilator lint_off UNUSEDSIGNAL
  rx_msi_t                  scan;
  // verilator lint_on UNUSEDSIGNAL
  logic    [     PTR_W-1:0] scan_ptr;
  logic    [UP_FENCE_W-1:0] scan_gap;
  logic                     scan_pass;
  logic    [     CNT_W-1:0] passed;
  logic                     reached;
  logic    [     CNT_W-1:0] count;
  logic                     flush;
  logic    [UP_FENCE_W-1:0] discarded;

  odr_rx_fifo2 #(
      .WIDTH($bits(rx_msi_t)),
      .DEPTH(MSI_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (push),
      .in_data  (entry),
      .in_room  (room),
      .out_valid(head_valid),
      .out_ready(head_ready),
      .out_data (head),
      .count    (count),
      .peek_ptr (scan_ptr),
      .peek_data(scan)
  );

  assign flush = contained || release_pulse;

  // Wait until every earlier DMA write has its BRESP
  // The gap to a fence is only valid within half the count range, and writes received after an
  // entry go on while it waits for the output. Entries are therefore marked once through their
  // fence, oldest first and one a cycle, and the mark holds until the pop. The fences rise along
  // the queue, so the entry after a marked one is still within range when the scan reaches it.
  assign scan_gap = bresp_count - scan.wr_fence;
  assign scan_pass = (passed != count) && !scan_gap[UP_FENCE_W-1];
  assign reached = (passed != '0) || scan_pass;
  assign head_ready = head_valid && reached && !flush && (!msi.valid || msi.ready);

  // Count the marked entries from the head
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      scan_ptr <= '0;
      passed   <= '0;
    end else begin
      scan_ptr <= scan_ptr + PTR_W'(scan_pass);
      passed   <= passed + CNT_W'(scan_pass) - CNT_W'(head_ready);
    end
  end

  // Retire the writes that containment discards along with the accepted ones. Reads stamp
  // the sequence number of every earlier MSI-X write, so a discarded write left out of the
  // count would hold every later read of the port after the release. A TLP that ended in
  // the trigger cycle can still be pushed in a contained cycle, and it is discarded too.
  assign discarded = flush ? UP_FENCE_W'(count) + UP_FENCE_W'(push[0]) + UP_FENCE_W'(push[1]) : '0;

  // Output register, kept until accepted
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      msi.valid <= 1'b0;
      msi_count <= '0;
    end else begin
      if (head_ready) begin
        msi.valid <= 1'b1;
      end else if (msi.ready) begin
        msi.valid <= 1'b0;
      end
      msi_count <= msi_count + UP_FENCE_W'(msi.valid && msi.ready) + discarded;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      msi.addr <= '0;
      msi.data <= '0;
    end else if (head_ready) begin
      msi.addr <= {head.addr, 2'b00};
      msi.data <= head.data;
    end
  end

  assign idle = (count == '0) && !msi.valid;

endmodule
